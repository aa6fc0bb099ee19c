// ============================================================================
// tb_ctrl_mem.sv : memory model behind the job queue client
// ============================================================================

module tb_ctrl_mem
  import alc_pkg::*;
  import tb_stream_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         rd_req_valid_i,
  output logic         rd_req_ready_o,
  input  alc_mem_req_t rd_req_i,
  output logic         rd_valid_o,
  input  logic         rd_ready_i,
  output alc_rd_beat_t rd_beat_o,
  input  logic         wr_req_valid_i,
  output logic         wr_req_ready_o,
  input  alc_mem_req_t wr_req_i,
  input  logic         wr_valid_i,
  output logic         wr_ready_o,
  input  alc_wr_beat_t wr_beat_i,
  output logic         wr_rsp_valid_o,
  output logic         wr_rsp_err_o
);

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    longint unsigned due;
  } burst_t;

  typedef struct {
    longint unsigned due;
    bit              err;
  } resp_t;

  logic [127:0]    mem [longint unsigned];
  bit              rd_err_at [longint unsigned];
  bit              wr_err_at [longint unsigned];
  burst_t          rd_queue [$];
  burst_t          wr_queue [$];
  resp_t           rsp_queue [$];
  longint unsigned cycle;
  int unsigned     rd_beat_index;
  int unsigned     wr_beat_index;
  bit              wr_burst_err;
  int unsigned     max_latency = 40;
  int unsigned     rsp_delay = 0;
  int unsigned     ready_percent = 70;
  int unsigned     max_reads_seen;
  int unsigned     reads_in_flight;

  // one stream per side, so read timing does not move write timing
  tb_stream        rd_stream = new("mem rd");
  tb_stream        wr_stream = new("mem wr");

  // ==========================================================================
  // Software access
  // ==========================================================================

  function automatic void write32(longint unsigned addr, logic [31:0] data);
    logic [127:0] beat;
    longint unsigned key;
    key  = addr >> 4;
    beat = mem.exists(key) ? mem[key] : '0;
    beat[32*((addr>>2)&3)+:32] = data;
    mem[key] = beat;
  endfunction

  function automatic logic [31:0] read32(longint unsigned addr);
    longint unsigned key;
    key = addr >> 4;
    if (!mem.exists(key)) begin
      return '0;
    end
    return mem[key][32*((addr>>2)&3)+:32];
  endfunction

  function automatic void write_beat(longint unsigned addr, logic [127:0] data);
    mem[addr>>4] = data;
  endfunction

  function automatic logic [127:0] read_beat(longint unsigned addr);
    return mem.exists(addr >> 4) ? mem[addr>>4] : '0;
  endfunction

  // ==========================================================================
  // Read side
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle          <= 0;
      rd_req_ready_o <= 1'b0;
      rd_valid_o     <= 1'b0;
      rd_beat_o      <= '0;
      rd_beat_index   = 0;
      reads_in_flight = 0;
      rd_queue.delete();
    end else begin
      cycle <= cycle + 1;

      if (rd_req_valid_i && rd_req_ready_o) begin
        burst_t burst;
        burst.addr  = rd_req_i.addr;
        burst.beats = int'(rd_req_i.len) + 1;
        burst.due   = cycle + 2 + rd_stream.range(max_latency);
        rd_queue.push_back(burst);
        reads_in_flight++;
        if (reads_in_flight > max_reads_seen) begin
          max_reads_seen = reads_in_flight;
        end
      end
      rd_req_ready_o <= (rd_stream.range(99) < ready_percent);

      begin
        bit consumed;
        consumed = rd_valid_o && rd_ready_i;
        if (consumed) begin
          rd_beat_index++;
          if (rd_beat_index == rd_queue[0].beats) begin
            void'(rd_queue.pop_front());
            rd_beat_index = 0;
            reads_in_flight--;
          end
          rd_valid_o <= 1'b0;
        end
        if ((!rd_valid_o || consumed) && (rd_queue.size() > 0) && (rd_queue[0].due <= cycle) &&
            (rd_stream.range(99) < ready_percent)) begin
          longint unsigned addr;
          addr = rd_queue[0].addr + 16 * rd_beat_index;
          rd_valid_o     <= 1'b1;
          rd_beat_o.data <= read_beat(addr);
          rd_beat_o.last <= (rd_beat_index == rd_queue[0].beats - 1);
          rd_beat_o.err  <= rd_err_at.exists(addr);
          if (rd_err_at.exists(addr)) begin
            rd_err_at.delete(addr);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Write side
  // ==========================================================================

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_req_ready_o <= 1'b0;
      wr_ready_o     <= 1'b0;
      wr_rsp_valid_o <= 1'b0;
      wr_rsp_err_o   <= 1'b0;
      wr_beat_index   = 0;
      wr_burst_err    = 0;
      wr_queue.delete();
      rsp_queue.delete();
    end else begin
      if (wr_req_valid_i && wr_req_ready_o) begin
        burst_t burst;
        burst.addr  = wr_req_i.addr;
        burst.beats = int'(wr_req_i.len) + 1;
        burst.due   = 0;
        wr_queue.push_back(burst);
      end
      wr_req_ready_o <= (wr_stream.range(99) < ready_percent);

      if (wr_valid_i && wr_ready_o) begin
        longint unsigned addr;
        if (wr_queue.size() == 0) begin
          $display("FAIL: write beat without a request");
          $fatal(1);
        end
        addr = wr_queue[0].addr + 16 * wr_beat_index;
        if (wr_err_at.exists(addr)) begin
          wr_err_at.delete(addr);
          wr_burst_err = 1;
        end else begin
          mem[addr>>4] = wr_beat_i.data;
        end
        wr_beat_index++;
        if (wr_beat_i.last != (wr_beat_index == wr_queue[0].beats)) begin
          $display("FAIL: write last flag misplaced");
          $fatal(1);
        end
        if (wr_beat_index == wr_queue[0].beats) begin
          resp_t resp;
          resp.due = cycle + 2 + rsp_delay + wr_stream.range(max_latency);
          resp.err = wr_burst_err;
          rsp_queue.push_back(resp);
          void'(wr_queue.pop_front());
          wr_beat_index = 0;
          wr_burst_err  = 0;
        end
      end
      wr_ready_o <= (wr_stream.range(99) < ready_percent);

      wr_rsp_valid_o <= 1'b0;
      wr_rsp_err_o   <= 1'b0;
      if (rsp_queue.size() > 0 && rsp_queue[0].due <= cycle) begin
        wr_rsp_valid_o <= 1'b1;
        wr_rsp_err_o   <= rsp_queue[0].err;
        void'(rsp_queue.pop_front());
      end
    end
  end

endmodule
