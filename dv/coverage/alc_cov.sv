// ============================================================================
// alc_cov.sv : functional cover groups bound into the design
// ============================================================================

// ============================================================================
// Instance counts shared by the bound monitors
// ============================================================================

package alc_cov_pkg;

  int unsigned cores_bound      = 0;
  int unsigned cores_overlapped = 0;

  // Tags of the jobs that alc_derm loaded with OK from LLR streams of zero
  // beats without a read request, until alc_core drains them
  bit          zero_beat_tags[int unsigned];

endpackage

// ============================================================================
// AXI4 manager port of alc_top
// ============================================================================

module alc_cov_top (
  input logic clk_i,
  input logic rst_ni,
  input logic m_axi_awvalid_o,
  input logic m_axi_awready_i,
  input logic m_axi_wvalid_o,
  input logic m_axi_wready_i,
  input logic m_axi_wlast_o,
  input logic m_axi_bvalid_i,
  input logic m_axi_bready_o,
  input logic m_axi_arvalid_o,
  input logic m_axi_arready_i,
  input logic m_axi_rvalid_i,
  input logic m_axi_rready_o,
  input logic m_axi_rlast_i
);
  logic       ar_fire;
  logic       r_done;
  logic       aw_fire;
  logic       w_fire;
  logic       w_done;
  logic       b_fire;
  logic [5:0] reads_q;
  logic [5:0] writes_q;
  logic [5:0] addr_ahead_q;
  logic       rst_seen_q = 1'b0;
  logic       reset_cut_q;
  logic       reads_cut_q;

  assign ar_fire = m_axi_arvalid_o && m_axi_arready_i;
  assign r_done  = m_axi_rvalid_i && m_axi_rready_o && m_axi_rlast_i;
  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;
  assign w_done  = w_fire && m_axi_wlast_o;
  assign b_fire  = m_axi_bvalid_i && m_axi_bready_o;

  // Outstanding counts
  // The counters clear on the first edge after rst_ni falls, and that edge
  // also keeps the count that the reset cut off. rst_seen_q starts low because
  // the reset at power-up must not count random initial traffic.
  always_ff @(posedge clk_i) begin
    rst_seen_q  <= rst_ni;
    reset_cut_q <= !rst_ni && rst_seen_q;
    reads_cut_q <= reads_q != '0;
    if (!rst_ni) begin
      reads_q      <= '0;
      writes_q     <= '0;
      addr_ahead_q <= '0;
    end else begin
      reads_q      <= reads_q + 6'(ar_fire) - 6'(r_done);
      writes_q     <= writes_q + 6'(aw_fire) - 6'(b_fire);
      addr_ahead_q <= addr_ahead_q + 6'(aw_fire) - 6'(w_done);
    end
  end

  covergroup cg_axi @(posedge clk_i iff rst_ni);
    cp_reads_outstanding: coverpoint reads_q {
      bins one       = {1};
      bins several   = {[2:15]};
      bins limit     = {16};
    }
    cp_writes_outstanding: coverpoint writes_q {
      bins one     = {1};
      bins several = {[2:7]};
      bins limit   = {8};
    }
    cp_w_before_aw: coverpoint (w_fire && !aw_fire && addr_ahead_q == '0) {
      bins seen = {1'b1};
    }
  endgroup

  // Sampled on the falling edge, like the other one-cycle events
  covergroup cg_reset @(negedge clk_i iff reset_cut_q);
    cp_reset_with_reads: coverpoint reads_cut_q {
      bins in_flight = {1'b1};
    }
  endgroup

  cg_axi   axi_cov   = new();
  cg_reset reset_cov = new();
endmodule

// ============================================================================
// Jobs, records and registers on the ports of alc_top
// ============================================================================

module alc_cov_traffic
  import alc_pkg::*;
#(
  parameter int unsigned ADDR_WIDTH = 40
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  input logic                  s_axil_awvalid_i,
  input logic                  s_axil_awready_o,
  input logic [          15:0] s_axil_awaddr_i,
  input logic                  s_axil_wvalid_i,
  input logic                  s_axil_wready_o,
  input logic [          31:0] s_axil_wdata_i,
  input logic [           3:0] s_axil_wstrb_i,
  input logic                  s_axil_bvalid_o,
  input logic                  s_axil_bready_i,
  input logic [           1:0] s_axil_bresp_o,
  input logic                  s_axil_arvalid_i,
  input logic                  s_axil_arready_o,
  input logic [          15:0] s_axil_araddr_i,
  input logic                  s_axil_rvalid_o,
  input logic                  s_axil_rready_i,
  input logic [          31:0] s_axil_rdata_o,
  input logic [           1:0] s_axil_rresp_o,
  input logic                  m_axi_awvalid_o,
  input logic                  m_axi_awready_i,
  input logic [           4:0] m_axi_awid_o,
  input logic [ADDR_WIDTH-1:0] m_axi_awaddr_o,
  input logic                  m_axi_wvalid_o,
  input logic                  m_axi_wready_i,
  input logic [         127:0] m_axi_wdata_o,
  input logic                  m_axi_wlast_o,
  input logic                  m_axi_bvalid_i,
  input logic                  m_axi_bready_o,
  input logic [           4:0] m_axi_bid_i,
  input logic [           1:0] m_axi_bresp_i,
  input logic                  m_axi_arvalid_o,
  input logic                  m_axi_arready_i,
  input logic [           4:0] m_axi_arid_o,
  input logic [ADDR_WIDTH-1:0] m_axi_araddr_o,
  input logic                  m_axi_rvalid_i,
  input logic                  m_axi_rready_o,
  input logic [           4:0] m_axi_rid_i,
  input logic [         127:0] m_axi_rdata_i,
  input logic [           1:0] m_axi_rresp_i,
  input logic                  m_axi_rlast_i
);
  localparam logic [4:0] JobqId = 5'd0;

  typedef enum logic [1:0] {
    CWERR_NONE,
    CWERR_PROD_HELD,
    CWERR_RETRIED
  } cwerr_event_e;

  typedef enum logic [1:0] {
    SWAP_NONE,
    SWAP_DISABLED_QUEUED,
    SWAP_REWRITTEN,
    SWAP_REENABLED
  } swap_stage_e;

  typedef enum logic [1:0] {
    SWAP_EVENT_NONE,
    SWAP_EVENT_DISABLED_QUEUED,
    SWAP_EVENT_NEW_TABLES
  } swap_event_e;

  typedef struct packed {
    logic [2:0]      profile;
    logic [4:0]      iterations;
    alc_reenc_mode_e reenc_mode;
    logic            new_tables;
  } job_info_t;

  typedef struct packed {
    logic [15:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } lite_write_t;

  typedef struct packed {
    logic [4:0]            id;
    logic [ADDR_WIDTH-1:0] addr;
  } write_addr_t;

  typedef struct packed {
    logic [ADDR_WIDTH-1:0] addr;
    alc_record_t           record;
  } record_write_t;

  // Software view
  logic        [          15:0] lite_aw_q        [$];
  logic        [          35:0] lite_w_q         [$];
  lite_write_t                  lite_writes_q    [$];
  logic        [          15:0] lite_ar_q        [$];
  logic        [ALC_ADDR_W-1:0] cring_base;
  logic        [ALC_NUM_PROFILES-1:0] prof_enabled;
  swap_stage_e                  swap_stage       [ALC_NUM_PROFILES];

  // Memory view
  logic        [ADDR_WIDTH-1:0] desc_reads_q     [$];
  int unsigned                  desc_beat;
  write_addr_t                  write_addrs_q    [$];
  logic        [         127:0] write_data_q     [$];
  logic                         w_first;
  record_write_t                record_writes_q  [$];
  job_info_t                    jobs             [logic [31:0]];
  logic        [          31:0] failed_tag       [logic [ADDR_WIDTH-1:0]];
  logic        [          15:0] failed_slot      [logic [ADDR_WIDTH-1:0]];

  // One-cycle outcomes for the cover groups
  alc_reenc_mode_e              noiseless_q;
  cwerr_event_e                 cwerr_q;
  swap_event_e                  swap_q;

  function automatic logic jobs_of_profile(input logic [2:0] profile);
    foreach (jobs[tag]) begin
      if (jobs[tag].profile == profile) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge clk_i) begin
    noiseless_q <= ALC_REENC_OFF;
    cwerr_q     <= CWERR_NONE;
    swap_q      <= SWAP_EVENT_NONE;

    // Transfers in flight are abandoned with the block
    if (!rst_ni) begin
      lite_aw_q.delete();
      lite_w_q.delete();
      lite_writes_q.delete();
      lite_ar_q.delete();
      desc_reads_q.delete();
      write_addrs_q.delete();
      write_data_q.delete();
      record_writes_q.delete();
      jobs.delete();
      failed_tag.delete();
      failed_slot.delete();
      desc_beat    = 0;
      w_first      = 1'b1;
      cring_base   = '0;
      prof_enabled = '0;
      foreach (swap_stage[p]) swap_stage[p] = SWAP_NONE;
    end else begin

      // Register writes
      if (s_axil_awvalid_i && s_axil_awready_o) lite_aw_q.push_back(s_axil_awaddr_i);
      if (s_axil_wvalid_i && s_axil_wready_o) lite_w_q.push_back({s_axil_wstrb_i, s_axil_wdata_i});
      while (lite_aw_q.size() != 0 && lite_w_q.size() != 0) begin
        lite_write_t write;
        logic [35:0] beat;
        beat       = lite_w_q.pop_front();
        write.addr = lite_aw_q.pop_front();
        write.data = beat[31:0];
        write.strb = beat[35:32];
        lite_writes_q.push_back(write);
      end
      if (s_axil_bvalid_o && s_axil_bready_i && lite_writes_q.size() != 0) begin
        lite_write_t write;
        write = lite_writes_q.pop_front();
        write.addr[1:0] = 2'b00;
        if (s_axil_bresp_o == 2'b00) begin
          if (write.addr == ALC_REG_CRING_BASE + ALC_RING_BASE_LO) begin
            cring_base[31:0] = {write.data[31:4], 4'h0};
          end else if (write.addr == ALC_REG_CRING_BASE + ALC_RING_BASE_HI) begin
            cring_base[47:32] = write.data[15:0];
          end else if (write.addr[15:12] == ALC_REG_PROFILE_BASE[15:12]) begin
            logic [2:0]  profile;
            logic [15:0] offset;
            profile = write.addr[11:9];
            offset  = {7'd0, write.addr[8:0]};
            if (offset == ALC_PROF_CTRL && write.strb[0]) begin
              if (prof_enabled[profile] && !write.data[0] && jobs_of_profile(profile)) begin
                swap_stage[profile] = SWAP_DISABLED_QUEUED;
                swap_q <= SWAP_EVENT_DISABLED_QUEUED;
              end else if (!prof_enabled[profile] && write.data[0] &&
                           swap_stage[profile] == SWAP_REWRITTEN) begin
                swap_stage[profile] = SWAP_REENABLED;
              end
              prof_enabled[profile] = write.data[0];
            end else if (offset >= ALC_PROF_CODE && offset < ALC_PROF_TABLE_END &&
                         swap_stage[profile] == SWAP_DISABLED_QUEUED) begin
              swap_stage[profile] = SWAP_REWRITTEN;
            end
          end
        end
      end

      // Register reads
      if (s_axil_arvalid_i && s_axil_arready_o) lite_ar_q.push_back({s_axil_araddr_i[15:2], 2'b00});
      if (s_axil_rvalid_o && s_axil_rready_i && lite_ar_q.size() != 0) begin
        logic [15:0] addr;
        addr = lite_ar_q.pop_front();
        if (addr == ALC_REG_CRING_BASE + ALC_RING_PROD && s_axil_rresp_o == 2'b00) begin
          foreach (failed_slot[failed]) begin
            if (s_axil_rdata_o[15:0] == failed_slot[failed]) cwerr_q <= CWERR_PROD_HELD;
          end
        end
      end

      // Descriptors, read by the job queue
      if (m_axi_arvalid_o && m_axi_arready_i && m_axi_arid_o == JobqId) begin
        desc_reads_q.push_back(m_axi_araddr_o);
      end
      if (m_axi_rvalid_i && m_axi_rready_o && m_axi_rid_i == JobqId && desc_reads_q.size() != 0) begin
        logic [ADDR_WIDTH-1:0] addr;
        addr = desc_reads_q[0] + ADDR_WIDTH'(16 * desc_beat);
        if (addr[5:4] == 2'b00 && m_axi_rresp_i == 2'b00) begin
          alc_desc_t desc;
          desc        = '0;
          desc[127:0] = m_axi_rdata_i;
          jobs[desc.tag] = '{
            profile: desc.profile,
            iterations: desc.iterations,
            reenc_mode: desc.reenc_mode,
            new_tables: swap_stage[desc.profile] == SWAP_REENABLED
          };
        end
        if (m_axi_rlast_i) begin
          void'(desc_reads_q.pop_front());
          desc_beat = 0;
        end else begin
          desc_beat++;
        end
      end

      // Write bursts, paired with their address in issue order
      if (m_axi_awvalid_o && m_axi_awready_i) begin
        write_addrs_q.push_back('{id: m_axi_awid_o, addr: m_axi_awaddr_o});
      end
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        if (w_first) write_data_q.push_back(m_axi_wdata_o);
        w_first = m_axi_wlast_o;
      end
      while (write_addrs_q.size() != 0 && write_data_q.size() != 0) begin
        write_addr_t       request;
        logic      [127:0] data;
        request = write_addrs_q.pop_front();
        data    = write_data_q.pop_front();
        if (request.id == JobqId) record_writes_q.push_back('{addr: request.addr, record: data});
      end

      // Record write responses
      if (m_axi_bvalid_i && m_axi_bready_o && m_axi_bid_i == JobqId &&
          record_writes_q.size() != 0) begin
        record_write_t write;
        write = record_writes_q.pop_front();
        if (m_axi_bresp_i != 2'b00) begin
          failed_tag[write.addr]  = write.record.tag;
          failed_slot[write.addr] = 16'((ALC_ADDR_W'(write.addr) - cring_base) >> 4);
        end else begin
          if (failed_tag.exists(write.addr)) begin
            if (failed_tag[write.addr] == write.record.tag) cwerr_q <= CWERR_RETRIED;
            failed_tag.delete(write.addr);
            failed_slot.delete(write.addr);
          end
          if (jobs.exists(write.record.tag)) begin
            job_info_t job;
            job = jobs[write.record.tag];
            jobs.delete(write.record.tag);

            // Clean job of one iteration
            if (write.record.status == ALC_ST_OK && job.iterations == 5'd1 &&
                job.reenc_mode != ALC_REENC_OFF && write.record.half_iters == 6'd2 &&
                !write.record.enc_end_err && write.record.chan_errors == '0) begin
              noiseless_q <= job.reenc_mode;
            end

            // Job on rewritten tables
            if (job.new_tables && (write.record.status == ALC_ST_OK ||
                                   write.record.status == ALC_ST_NOT_CONVERGED)) begin
              swap_q <= SWAP_EVENT_NEW_TABLES;
            end
          end
        end
      end
    end
  end

  // The outcomes are held for one cycle and sampled on the falling edge, so
  // that the sampling cannot meet their update at the rising edge.
  covergroup cg_noiseless @(negedge clk_i iff (rst_ni && noiseless_q != ALC_REENC_OFF));
    cp_one_iteration: coverpoint noiseless_q {
      bins mother_rate = {ALC_REENC_MOTHER};
      bins punctured   = {ALC_REENC_PUNCTURE};
    }
  endgroup

  covergroup cg_cwerr @(negedge clk_i iff (rst_ni && cwerr_q != CWERR_NONE));
    cp_record_write_error: coverpoint cwerr_q {
      bins prod_held = {CWERR_PROD_HELD};
      bins retried   = {CWERR_RETRIED};
    }
  endgroup

  // A profile is disabled while descriptors of it wait in the block, then
  // rewritten, enabled again and used by a later job.
  covergroup cg_profile @(negedge clk_i iff (rst_ni && swap_q != SWAP_EVENT_NONE));
    cp_swap: coverpoint swap_q {
      bins disabled_queued   = {SWAP_EVENT_DISABLED_QUEUED};
      bins new_tables_decode = {SWAP_EVENT_NEW_TABLES};
    }
  endgroup

  cg_noiseless noiseless_cov = new();
  cg_cwerr     cwerr_cov     = new();
  cg_profile   profile_cov   = new();
endmodule

// ============================================================================
// Completion records handed to alc_jobq_cmpl
// ============================================================================

module alc_cov_cmpl
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES = 16
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input logic        [ NUM_CORES-1:0] rec_valid_i,
  input logic        [ NUM_CORES-1:0] rec_ready_o,
  input alc_record_t [ NUM_CORES-1:0] rec_i,
  input logic                         local_valid_i,
  input logic                         local_ready_o,
  input alc_record_t                  local_i
);
  logic        core_taken;
  logic        local_taken;
  alc_record_t taken;

  // Record selection
  // alc_jobq_cmpl grants one source per cycle, so at most one record moves.
  always_comb begin
    core_taken  = 1'b0;
    local_taken = local_valid_i && local_ready_o;
    taken       = local_i;
    for (int core = 0; core < NUM_CORES; core++) begin
      if (rec_valid_i[core] && rec_ready_o[core]) begin
        core_taken = 1'b1;
        taken      = rec_i[core];
      end
    end
  end

  covergroup cg_record @(posedge clk_i iff (rst_ni && (core_taken || local_taken)));
    cp_status: coverpoint taken.status {
      bins ok               = {ALC_ST_OK};
      bins not_converged    = {ALC_ST_NOT_CONVERGED};
      bins bad_length       = {ALC_ST_BAD_LENGTH};
      bins profile_disabled = {ALC_ST_PROFILE_DISABLED};
      bins bad_mask         = {ALC_ST_BAD_MASK};
      bins bad_iter         = {ALC_ST_BAD_ITER};
      bins bad_replica      = {ALC_ST_BAD_REPLICA};
      bins bad_llr_format   = {ALC_ST_BAD_LLR_FORMAT};
      bins bad_mode         = {ALC_ST_BAD_MODE};
      bins bad_code         = {ALC_ST_BAD_CODE};
      bins bad_permutation  = {ALC_ST_BAD_PERMUTATION};
      bins bad_circulation  = {ALC_ST_BAD_CIRCULATION};
      bins bad_address      = {ALC_ST_BAD_ADDRESS};
      bins desc_read_err    = {ALC_ST_DESC_READ_ERR};
      bins llr_read_err     = {ALC_ST_LLR_READ_ERR};
      bins write_err        = {ALC_ST_WRITE_ERR};
      bins timeout          = {ALC_ST_TIMEOUT};
      bins aborted          = {ALC_ST_ABORTED};
    }
    cp_ring: coverpoint taken.ring {
      bins ring[] = {[0:ALC_NUM_RINGS-1]};
    }
  endgroup

  // Rejections come from the job queue itself, never from a core.
  covergroup cg_reject @(posedge clk_i iff (rst_ni && local_taken));
    cp_cause: coverpoint local_i.status {
      bins bad_length       = {ALC_ST_BAD_LENGTH};
      bins profile_disabled = {ALC_ST_PROFILE_DISABLED};
      bins bad_mask         = {ALC_ST_BAD_MASK};
      bins bad_iter         = {ALC_ST_BAD_ITER};
      bins bad_replica      = {ALC_ST_BAD_REPLICA};
      bins bad_llr_format   = {ALC_ST_BAD_LLR_FORMAT};
      bins bad_mode         = {ALC_ST_BAD_MODE};
      bins bad_code         = {ALC_ST_BAD_CODE};
      bins bad_permutation  = {ALC_ST_BAD_PERMUTATION};
      bins bad_circulation  = {ALC_ST_BAD_CIRCULATION};
      bins bad_address      = {ALC_ST_BAD_ADDRESS};
    }
  endgroup

  cg_record record_cov = new();
  cg_reject reject_cov = new();
endmodule

// ============================================================================
// Job formats taken by alc_derm
// ============================================================================

module alc_cov_derm
  import alc_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         load_valid_i,
  input logic         load_ready_o,
  input alc_load_ctx_t load_ctx_i,
  input logic         load_done_o,
  input alc_status_e  load_status_o,
  input logic         rd_req_valid_o,
  input logic         rd_req_ready_i,
  input alc_mem_req_t rd_req_o,
  input logic         rd_valid_i,
  input logic         rd_ready_o,
  input alc_rd_beat_t rd_beat_i
);
  typedef logic [ALC_DATA_W-1:0] beat_t;

  alc_load_ctx_t              job;
  int unsigned                stream_beats;
  int unsigned                stream_values;
  alc_mem_req_t               requests_q [$];
  int unsigned                beat_index;
  beat_t                      beats      [int unsigned];
  logic                       opposite_full;
  logic                       punctured_phase;
  logic                       unpacked_q;
  logic                       opposite_full_q;
  logic                       punctured_phase_q;
  logic                       req_now;
  int unsigned                job_reads;

  // Values transmitted by one replica over the whole block
  function automatic int unsigned count_values(input alc_load_ctx_t ctx);
    int unsigned per_phase[ALC_MASK_LEN];
    int unsigned total;
    for (int phase = 0; phase < ALC_MASK_LEN; phase++) begin
      per_phase[phase] = 0;
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        per_phase[phase] += int'(ctx.mask.pattern[s][phase]);
      end
    end
    total = 0;
    for (int k = 0; k < int'(ctx.n_couples); k++) begin
      total += per_phase[k%int'(ctx.mask.period)];
    end
    return total;
  endfunction

  // One phase transmits nothing while another phase does
  function automatic logic has_punctured_phase(input alc_load_ctx_t ctx);
    logic empty;
    logic sent;
    empty = 1'b0;
    sent  = 1'b0;
    for (int phase = 0; phase < int'(ctx.mask.period); phase++) begin
      logic any;
      any = 1'b0;
      for (int s = 0; s < ALC_NUM_STREAMS; s++) any |= ctx.mask.pattern[s][phase];
      if (any) sent = 1'b1;
      else empty = 1'b1;
    end
    return empty && sent;
  endfunction

  function automatic int value_at(input beat_t data, input int unsigned position,
                                  input int unsigned width);
    logic [ALC_LLR_W-1:0] field;
    field = ALC_LLR_W'(data >> position) & ALC_LLR_W'((1 << width) - 1);
    return (field[width-1]) ? int'(field) - (1 << width) : int'(field);
  endfunction

  // Values lying wholly inside one beat are compared across two replicas.
  // The most positive code against the most negative one is full scale of
  // opposite sign.
  function automatic logic has_opposite_full(input beat_t first, input beat_t second,
                                             input int unsigned offset);
    int unsigned width;
    int          high;
    int          low;
    width = int'(job.llr_width);
    high  = (1 << (width - 1)) - 1;
    low   = -(1 << (width - 1));
    for (int unsigned value = (ALC_DATA_W * offset + width - 1) / width;
         value < stream_values && (value + 1) * width <= ALC_DATA_W * (offset + 1); value++) begin
      int a;
      int b;
      a = value_at(first, value * width - ALC_DATA_W * offset, width);
      b = value_at(second, value * width - ALC_DATA_W * offset, width);
      if ((a == high && b == low) || (a == low && b == high)) return 1'b1;
    end
    return 1'b0;
  endfunction

  assign req_now = rd_req_valid_o && rd_req_ready_i;

  always @(posedge clk_i) begin
    unpacked_q <= 1'b0;
    if (!rst_ni) begin
      requests_q.delete();
      beats.delete();
      job             = '0;
      beat_index      = 0;
      stream_beats    = 0;
      job_reads       = 0;
      opposite_full   = 1'b0;
      punctured_phase = 1'b0;
    end else begin
      if (req_now) job_reads++;

      // LLR beats, matched to their replica by address
      if (rd_req_valid_o && rd_req_ready_i) requests_q.push_back(rd_req_o);
      if (rd_valid_i && rd_ready_o && requests_q.size() != 0) begin
        alc_addr_t address;
        address = requests_q[0].addr + ALC_ADDR_W'(16 * beat_index);
        if (!rd_beat_i.err && job.replicas > 3'd1) begin
          for (int r = 0; r < int'(job.replicas); r++) begin
            if (address >= job.llr_addr[r] &&
                address < job.llr_addr[r] + ALC_ADDR_W'(16 * stream_beats)) begin
              int unsigned offset;
              int unsigned present;
              offset  = int'((address - job.llr_addr[r]) >> 4);
              present = 1;
              for (int other = 0; other < int'(job.replicas); other++) begin
                if (other != r && beats.exists(offset * ALC_MAX_REPLICAS + other)) begin
                  present++;
                  if (has_opposite_full(beats[offset*ALC_MAX_REPLICAS+other], rd_beat_i.data,
                                        offset)) begin
                    opposite_full = 1'b1;
                  end
                end
              end
              beats[offset*ALC_MAX_REPLICAS+r] = rd_beat_i.data;

              // Drop the beats of an offset once every replica has been seen
              if (present == int'(job.replicas)) begin
                for (int other = 0; other < int'(job.replicas); other++) begin
                  beats.delete(offset * ALC_MAX_REPLICAS + other);
                end
              end
              break;
            end
          end
        end
        if (rd_beat_i.last) begin
          void'(requests_q.pop_front());
          beat_index = 0;
        end else begin
          beat_index++;
        end
      end

      // Job unpacked
      if (load_done_o && load_status_o == ALC_ST_OK) begin
        unpacked_q        <= 1'b1;
        opposite_full_q   <= opposite_full;
        punctured_phase_q <= punctured_phase;
        if (stream_beats == 0 && job_reads == 0) begin
          alc_cov_pkg::zero_beat_tags[int'(job.tag)] = 1'b1;
        end
      end

      // Job taken
      if (load_valid_i && load_ready_o) begin
        job             = load_ctx_i;
        stream_values   = count_values(load_ctx_i);
        stream_beats    = (stream_values * int'(load_ctx_i.llr_width) + ALC_DATA_W - 1) / ALC_DATA_W;
        opposite_full   = 1'b0;
        punctured_phase = has_punctured_phase(load_ctx_i);
        job_reads       = int'(req_now);
        beats.delete();
      end
    end
  end

  // Cover groups
  // In Verilator 5.052 a clocked group of a module with several instances reads
  // its module variables, those of its iff condition included, from one
  // instance only. The groups of this module and of alc_cov_core are therefore
  // sampled by call from each instance, with their values as arguments.
  covergroup cg_format with function sample (alc_load_ctx_t ctx);
    cp_llr_width: coverpoint ctx.llr_width {
      bins width[] = {[4:8]};
    }
    cp_replicas: coverpoint ctx.replicas {
      bins count[] = {[1:4]};
    }
    cp_mask_period: coverpoint ctx.mask.period {
      bins single       = {1};
      bins power_of_two = {2, 4, 8, 16};
      bins other        = {3, 5, 6, 7, [9:15], [17:31]};
      bins longest      = {32};
    }
  endgroup

  covergroup cg_unpack with function sample (logic opposite_seen, logic punctured_seen);
    cp_opposite_full: coverpoint opposite_seen {
      bins seen = {1'b1};
    }
    cp_punctured_phase: coverpoint punctured_seen {
      bins seen = {1'b1};
    }
  endgroup

  cg_format format_cov = new();
  cg_unpack unpack_cov = new();

  // Sampling
  always @(posedge clk_i) begin
    if (rst_ni && load_valid_i && load_ready_o) format_cov.sample(load_ctx_i);
  end

  // Sampled on the falling edge for the same reason as the traffic points
  always @(negedge clk_i) begin
    if (rst_ni && unpacked_q) unpack_cov.sample(opposite_full_q, punctured_phase_q);
  end
endmodule

// ============================================================================
// Half states, half-iterations and drained jobs of alc_core
// ============================================================================

module alc_cov_core
  import alc_pkg::*;
(
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic            [           1:0] abort_i,
  input alc_half_state_e [           1:0] half_state_o,
  input logic                             hi_start_o,
  input alc_dec_ctx_t                     dec_ctx_o,
  input logic                             drain_valid_o,
  input logic                             drain_ready_i,
  input alc_drain_ctx_t                   drain_ctx_o,
  input alc_status_e                      drain_status_o,
  input logic            [ALC_HALF_W-1:0] drain_half_iters_o
);
  logic            [           1:0] abort_q;
  logic            [           1:0] abort_rise;
  logic                             abort_rise_q;
  alc_half_state_e                  abort_state_q;
  logic                             drained;
  logic            [ALC_HALF_W-1:0] half_limit;
  logic                             stopped;
  alc_es_mode_e                     drain_es_mode;
  logic           [ALC_ITER_W-1:0]  drain_iterations;
  logic                             load_beside_decode;
  logic                             overlap_seen = 1'b0;
  logic                             every_core_q;

  // The drain port carries only the fields the output units read, so the
  // early-stop mode and iteration count are kept by tag from the decode port.
  alc_es_mode_e                     es_mode_by_tag   [logic [ALC_TAG_W-1:0]];
  logic           [ALC_ITER_W-1:0]  iterations_by_tag[logic [ALC_TAG_W-1:0]];

  always @(posedge clk_i) begin
    if (rst_ni && hi_start_o) begin
      es_mode_by_tag[dec_ctx_o.tag]    = dec_ctx_o.es_mode;
      iterations_by_tag[dec_ctx_o.tag] = dec_ctx_o.iterations;
    end
  end

  always_comb begin
    drain_es_mode    = ALC_ES_OFF;
    drain_iterations = '0;
    if (es_mode_by_tag.exists(drain_ctx_o.tag)) begin
      drain_es_mode    = es_mode_by_tag[drain_ctx_o.tag];
      drain_iterations = iterations_by_tag[drain_ctx_o.tag];
    end
  end

  // Abort edges
  // The rise and the half state are registered on the edge where alc_core
  // first sees abort_i, and sampled on the falling edge. The core testbench
  // drives abort_i on the falling edge, so the raw rise lasts half a cycle.
  assign abort_rise = abort_i & ~abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_q       <= '0;
      abort_rise_q  <= 1'b0;
      abort_state_q <= ALC_HALF_FREE;
    end else begin
      abort_q       <= abort_i;
      abort_rise_q  <= abort_rise != '0;
      abort_state_q <= abort_rise[0] ? half_state_o[0] : half_state_o[1];
    end
  end

  // Load beside decode, counted once per core
  assign load_beside_decode =
      (half_state_o[0] == ALC_HALF_LOADING && half_state_o[1] == ALC_HALF_DECODING) ||
      (half_state_o[1] == ALC_HALF_LOADING && half_state_o[0] == ALC_HALF_DECODING);

  initial alc_cov_pkg::cores_bound++;

  // A build with one core closes the point trivially, so it is left out.
  always @(posedge clk_i) begin
    every_core_q <= alc_cov_pkg::cores_bound > 1 &&
                    alc_cov_pkg::cores_overlapped == alc_cov_pkg::cores_bound;
    if (rst_ni && load_beside_decode && !overlap_seen) begin
      overlap_seen = 1'b1;
      alc_cov_pkg::cores_overlapped++;
    end
  end

  // Early-stop outcome
  assign drained    = drain_valid_o && drain_ready_i;
  assign half_limit = ALC_HALF_W'({drain_iterations, 1'b0});
  assign stopped    = (drain_status_o == ALC_ST_OK) && (drain_es_mode != ALC_ES_OFF);

  // Cover groups
  // A FREE half holds no job, so alc_slice never aborts it.
  covergroup cg_abort with function sample (alc_half_state_e state);
    cp_half_state: coverpoint state {
      bins loading  = {ALC_HALF_LOADING};
      bins ready    = {ALC_HALF_READY};
      bins decoding = {ALC_HALF_DECODING};
      bins decoded  = {ALC_HALF_DECODED};
      bins draining = {ALC_HALF_DRAINING};
    }
  endgroup

  covergroup cg_overlap with function sample (logic beside);
    cp_load_beside_decode: coverpoint beside {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_pingpong with function sample (logic every_core);
    cp_every_core: coverpoint every_core {
      bins seen = {1'b1};
    }
  endgroup

  // The stability rule compares two half-iterations, so its first chance is
  // the second half-iteration.
  covergroup cg_stop with function sample (
      alc_es_mode_e es_mode, logic [ALC_HALF_W-1:0] half_iters, logic [ALC_HALF_W-1:0] limit
  );
    cp_crc_first: coverpoint (es_mode == ALC_ES_CRC && half_iters == 6'd1) {
      bins seen = {1'b1};
    }
    cp_crc_last: coverpoint (es_mode == ALC_ES_CRC && limit > 6'd1 && half_iters == limit) {
      bins seen = {1'b1};
    }
    cp_stable_first: coverpoint (es_mode == ALC_ES_STABLE && limit > 6'd2 && half_iters == 6'd2) {
      bins seen = {1'b1};
    }
    cp_stable_last: coverpoint (es_mode == ALC_ES_STABLE && limit > 6'd2 && half_iters == limit) {
      bins seen = {1'b1};
    }
  endgroup

  covergroup cg_unconverged with function sample (
      alc_status_e status, logic [ALC_HALF_W-1:0] half_iters, logic [ALC_HALF_W-1:0] limit
  );
    cp_not_converged: coverpoint (status == ALC_ST_NOT_CONVERGED && half_iters == limit) {
      bins seen = {1'b1};
    }
  endgroup

  // A 64-couple prologue on a 48-couple block runs past the whole circle.
  covergroup cg_prologue with function sample (alc_dec_ctx_t ctx);
    cp_wrap_n48: coverpoint (ctx.n_couples == ALC_COUNT_W'(48) && ctx.code.prologue > 7'd48) {
      bins seen = {1'b1};
    }
  endgroup

  // A job that alc_derm loaded from streams of zero beats without a read,
  // drained after its decode with OK or NOT_CONVERGED
  covergroup cg_zero_llr with function sample (alc_reenc_mode_e reenc_mode);
    cp_decoded: coverpoint reenc_mode {
      bins reenc_off   = {ALC_REENC_OFF};
      bins mother_rate = {ALC_REENC_MOTHER};
      bins punctured   = {ALC_REENC_PUNCTURE};
    }
  endgroup

  cg_abort       abort_cov       = new();
  cg_overlap     overlap_cov     = new();
  cg_pingpong    pingpong_cov    = new();
  cg_stop        stop_cov        = new();
  cg_unconverged unconverged_cov = new();
  cg_prologue    prologue_cov    = new();
  cg_zero_llr    zero_llr_cov    = new();

  // Sampled by call, as in alc_cov_derm
  always @(posedge clk_i) begin
    if (rst_ni) begin
      overlap_cov.sample(load_beside_decode);
      if (every_core_q) pingpong_cov.sample(every_core_q);
      if (hi_start_o) prologue_cov.sample(dec_ctx_o);
      if (drained) unconverged_cov.sample(drain_status_o, drain_half_iters_o, half_limit);
      if (drained && stopped) stop_cov.sample(drain_es_mode, drain_half_iters_o, half_limit);
    end

    if (rst_ni && drained && alc_cov_pkg::zero_beat_tags.exists(int'(drain_ctx_o.tag))) begin
      alc_cov_pkg::zero_beat_tags.delete(int'(drain_ctx_o.tag));
      if ((drain_status_o == ALC_ST_OK || drain_status_o == ALC_ST_NOT_CONVERGED) &&
          drain_half_iters_o != '0) begin
        zero_llr_cov.sample(drain_ctx_o.reenc_mode);
      end
    end
  end

  always @(negedge clk_i) begin
    if (rst_ni && abort_rise_q) abort_cov.sample(abort_state_q);
  end
endmodule

// ============================================================================
// Binds
// ============================================================================

bind alc_top alc_cov_top u_cov_top (.*);
bind alc_top alc_cov_traffic #(.ADDR_WIDTH(ADDR_WIDTH)) u_cov_traffic (.*);
bind alc_jobq_cmpl alc_cov_cmpl #(.NUM_CORES(NUM_CORES)) u_cov_cmpl (.*);
bind alc_derm alc_cov_derm u_cov_derm (.*);
bind alc_core alc_cov_core u_cov_core (.*);
