// ============================================================================
// alc_derm_ctrl.sv : LLR job set-up, read requests and completion
// ============================================================================

`include "alc_assert.svh"

module alc_derm_ctrl
  import alc_pkg::*;
#(
  localparam int unsigned ValueW      = 15,
  localparam int unsigned BeatCountW  = 11,
  localparam int unsigned ChunkBeatsW = 5,
  localparam int unsigned MagW        = 8,
  localparam int unsigned PhaseW      = $clog2(ALC_MASK_LEN)
) (
  input logic clk_i,
  input logic rst_ni,

  // load port of alc_core
  input  logic          load_valid_i,
  output logic          load_ready_o,
  input  alc_load_ctx_t load_ctx_i,
  output logic          load_done_o,
  output alc_status_e   load_status_o,
  input  logic          abort_i,

  // read client of alc_dma
  output logic         rd_req_valid_o,
  input  logic         rd_req_ready_i,
  output alc_mem_req_t rd_req_o,
  input  logic         rd_valid_i,
  input  logic         rd_ready_i,
  input  logic         rd_last_i,
  input  logic         rd_err_i,

  // job phase and stream sizes
  output logic                   scan_o,
  output logic                   start_o,
  output logic                   run_o,
  output logic                   halt_o,
  output logic [     ValueW-1:0] values_o,
  output logic [ BeatCountW-1:0] beats_o,
  output logic [ChunkBeatsW-1:0] chunk_beats_o,
  output logic [       MagW-1:0] limit_o,

  // mask scan and drain state of the datapath
  input logic [       2:0] need_i,
  input logic [PhaseW-1:0] phase_i,
  input logic              load_we_i,
  input logic              couples_done_i,
  input logic              drained_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam logic [MagW-1:0] LimitDividend = 8'd251;
  localparam int unsigned BitCountW = 18;
  localparam int unsigned BeatAddrW = ALC_ADDR_W - 4;
  localparam int unsigned MaxOutstand = 4;
  localparam int unsigned OutstandW = $clog2(MaxOutstand + 1);
  localparam int unsigned PageBeats = 256;
  localparam int unsigned PageBeatW = 9;
  localparam int unsigned PerPeriodW = 8;
  localparam int unsigned RemW = ALC_PERIOD_W + 1;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DIV,
    ST_SUM,
    ST_MUL,
    ST_PREFIX,
    ST_BITS,
    ST_BEATS,
    ST_LIMIT,
    ST_START,
    ST_RUN,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    RQ_CALC,
    RQ_SEND,
    RQ_DONE
  } req_state_e;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  state_e                                             state_q;
  logic        [     ALC_COUNT_W-1:0]                 n_couples;
  logic        [                 3:0]                 llr_width;
  logic        [                 5:0]                 lsb_scale;
  logic        [                 2:0]                 replicas;
  logic        [ALC_MAX_REPLICAS-1:0][ALC_ADDR_W-1:0] llr_addr;
  logic        [    ALC_PERIOD_W-1:0]                 period;

  logic        [                 3:0]                 step_q;
  logic        [            RemW-1:0]                 rem_q;
  logic        [     ALC_COUNT_W-1:0]                 quot_q;
  logic        [            MagW-1:0]                 limit_q;
  logic        [      PerPeriodW-1:0]                 per_period_q;
  logic        [      PerPeriodW-1:0]                 prefix_q;
  logic        [          ValueW-1:0]                 values_q;
  logic        [       BitCountW-1:0]                 bits_q;
  logic        [      BeatCountW-1:0]                 beats_q;
  logic        [     ChunkBeatsW-1:0]                 chunk_beats_q;

  logic                                               err_q;
  logic                                               abort_q;
  logic                                               halt;
  logic                                               finish;
  logic                                               done_q;
  alc_status_e                                        status_q;

  // ==========================================================================
  // Job fields
  // ==========================================================================

  // The job fields are read straight from the load context, which alc_core
  // holds from the load handshake until load_done_o. They are not copied.
  assign n_couples = load_ctx_i.n_couples;
  assign llr_width = load_ctx_i.llr_width;
  assign lsb_scale = load_ctx_i.lsb_scale;
  assign replicas  = load_ctx_i.replicas;
  assign llr_addr  = load_ctx_i.llr_addr;
  assign period    = load_ctx_i.mask.period;

  // ==========================================================================
  // Stream length
  // ==========================================================================

  logic [     RemW-1:0] divisor;
  logic [     RemW-1:0] rem_shift;
  logic                 rem_fits;
  logic [   ValueW-1:0] values_step;
  logic [BitCountW-1:0] bits_step;

  // One restoring divider serves N / period and 251 / scale.
  assign divisor = (state_q == ST_LIMIT) ? RemW'(lsb_scale) : RemW'(period);
  assign rem_shift = {
    rem_q[RemW-2:0], (state_q == ST_LIMIT) ? LimitDividend[step_q[2:0]] : n_couples[step_q]
  };
  assign rem_fits = (rem_shift >= divisor);
  assign values_step = {values_q[ValueW-2:0], 1'b0} + (quot_q[step_q] ? ValueW'(per_period_q) : '0);
  assign bits_step = {bits_q[BitCountW-2:0], 1'b0} +
                     (llr_width[step_q[1:0]] ? BitCountW'(values_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      step_q        <= '0;
      rem_q         <= '0;
      quot_q        <= '0;
      limit_q       <= '0;
      per_period_q  <= '0;
      prefix_q      <= '0;
      values_q      <= '0;
      bits_q        <= '0;
      beats_q       <= '0;
      chunk_beats_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (load_valid_i) begin
            step_q <= 4'(ALC_COUNT_W - 1);
            rem_q <= '0;
            quot_q <= '0;
            per_period_q <= '0;
            prefix_q <= '0;
            chunk_beats_q <= ChunkBeatsW'({load_ctx_i.llr_width, 1'b0}) +
                             ChunkBeatsW'(load_ctx_i.llr_width);
            state_q <= ST_DIV;
          end
        end

        // N / period, one quotient bit per cycle
        ST_DIV: begin
          rem_q          <= rem_fits ? rem_shift - divisor : rem_shift;
          quot_q[step_q] <= rem_fits;
          step_q         <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_SUM;
          end
        end

        // values per period and before phase N mod period
        ST_SUM: begin
          per_period_q <= per_period_q + PerPeriodW'(need_i);
          if (RemW'(phase_i) < rem_q) begin
            prefix_q <= prefix_q + PerPeriodW'(need_i);
          end
          if (phase_i == PhaseW'(period - 1'b1)) begin
            values_q <= '0;
            step_q   <= 4'(ALC_COUNT_W - 1);
            state_q  <= ST_MUL;
          end
        end

        // quotient times values per period, shift and add from the top bit
        ST_MUL: begin
          values_q <= values_step;
          step_q   <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_PREFIX;
          end
        end

        ST_PREFIX: begin
          values_q <= values_q + ValueW'(prefix_q);
          bits_q   <= '0;
          step_q   <= 4'd3;
          state_q  <= ST_BITS;
        end

        // values times width, one width bit per cycle
        ST_BITS: begin
          bits_q <= bits_step;
          step_q <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_BEATS;
          end
        end

        ST_BEATS: begin
          beats_q <= BeatCountW'((bits_q + BitCountW'(ALC_DATA_W - 1)) >> 7);
          rem_q   <= '0;
          step_q  <= 4'(MagW - 1);
          state_q <= ST_LIMIT;
        end

        // largest magnitude that the scale does not saturate, 255 for scale 0
        ST_LIMIT: begin
          rem_q                <= rem_fits ? rem_shift - divisor : rem_shift;
          limit_q[step_q[2:0]] <= rem_fits;
          step_q               <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_START;
          end
        end

        ST_START: begin
          state_q <= ST_RUN;
        end

        ST_RUN: begin
          if (finish) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign load_ready_o = (state_q == ST_IDLE);
  assign scan_o = (state_q == ST_SUM);
  assign run_o = (state_q == ST_RUN);
  assign values_o = values_q;
  assign beats_o = beats_q;
  assign chunk_beats_o = chunk_beats_q;
  assign limit_o = limit_q;

  // ==========================================================================
  // Read requests
  // ==========================================================================

  req_state_e                   rq_state_q;
  logic       [ BeatCountW-1:0] rq_chunk_q;
  logic       [ChunkBeatsW-1:0] rq_size_q;
  logic       [            1:0] rq_replica_q;
  logic       [ChunkBeatsW-1:0] rq_offset_q;
  logic       [  BeatAddrW-1:0] rq_beat_addr_q;
  alc_len_t                     rq_len_q;
  logic       [  OutstandW-1:0] outstanding_q;
  logic                         run_start;
  logic                         req_fire;
  logic                         burst_end;
  logic       [  PageBeatW-1:0] page_left;
  logic       [ChunkBeatsW-1:0] chunk_left;
  logic       [ChunkBeatsW-1:0] burst_beats;
  logic       [ChunkBeatsW-1:0] next_offset;
  logic       [ChunkBeatsW-1:0] next_offset_q;
  logic       [ BeatCountW-1:0] next_chunk_q;
  logic       [ BeatCountW-1:0] beats_after;
  logic                         next_same_q;
  logic                         next_replica_q;
  logic       [  BeatAddrW-1:0] chunk_base;
  logic       [ BeatCountW-1:0] chunk_offset;
  logic       [  BeatAddrW-1:0] chunk_addr;

  assign run_start = (state_q == ST_START);
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign burst_end = rd_valid_i && rd_ready_i && rd_last_i;
  assign page_left = PageBeatW'(PageBeats) - PageBeatW'(rq_beat_addr_q[7:0]);
  assign chunk_left = rq_size_q - rq_offset_q;
  assign next_offset = rq_offset_q + burst_beats;
  assign beats_after = beats_q - next_chunk_q;

  // start of the next pass, the same chunk of the next replica or the next
  // chunk of replica 0
  assign chunk_base   = next_replica_q ? llr_addr[rq_replica_q+1'b1][ALC_ADDR_W-1:4] :
                                         llr_addr[0][ALC_ADDR_W-1:4];
  assign chunk_offset = next_replica_q ? rq_chunk_q : next_chunk_q;
  assign chunk_addr = chunk_base + BeatAddrW'(chunk_offset);

  always_comb begin
    burst_beats = ChunkBeatsW'(ALC_MAX_BEATS);
    if (chunk_left < burst_beats) begin
      burst_beats = chunk_left;
    end
    if (page_left < PageBeatW'(burst_beats)) begin
      burst_beats = ChunkBeatsW'(page_left);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_state_q     <= RQ_DONE;
      rq_chunk_q     <= '0;
      rq_size_q      <= '0;
      rq_replica_q   <= '0;
      rq_offset_q    <= '0;
      rq_beat_addr_q <= '0;
      rq_len_q       <= '0;
      next_offset_q  <= '0;
      next_chunk_q   <= '0;
      next_same_q    <= 1'b0;
      next_replica_q <= 1'b0;
    end else if (run_start) begin
      rq_state_q <= (beats_q == '0) ? RQ_DONE : RQ_CALC;
      rq_chunk_q <= '0;
      rq_size_q <= (beats_q < BeatCountW'(chunk_beats_q)) ? ChunkBeatsW'(beats_q) : chunk_beats_q;
      rq_replica_q <= '0;
      rq_offset_q <= '0;
      rq_beat_addr_q <= llr_addr[0][ALC_ADDR_W-1:4];
    end else begin
      unique case (rq_state_q)
        RQ_CALC: begin
          if (halt) begin
            rq_state_q <= RQ_DONE;
          end else if (outstanding_q < OutstandW'(MaxOutstand)) begin
            rq_len_q       <= ALC_LEN_W'(burst_beats - 1'b1);
            next_offset_q  <= next_offset;
            next_chunk_q   <= rq_chunk_q + BeatCountW'(rq_size_q);
            next_same_q    <= (next_offset != rq_size_q);
            next_replica_q <= (3'(rq_replica_q) + 3'd1 != replicas);
            rq_state_q     <= RQ_SEND;
          end
        end

        RQ_SEND: begin
          if (rd_req_ready_i) begin
            rq_state_q <= RQ_CALC;
            if (next_same_q) begin
              rq_offset_q <= next_offset_q;
              rq_beat_addr_q <= rq_beat_addr_q + BeatAddrW'(5'(rq_len_q) + 5'd1);
            end else if (next_replica_q) begin
              rq_offset_q <= '0;
              rq_replica_q <= rq_replica_q + 1'b1;
              rq_beat_addr_q <= chunk_addr;
            end else begin
              rq_offset_q <= '0;
              rq_replica_q <= '0;
              rq_chunk_q <= next_chunk_q;
              rq_beat_addr_q <= chunk_addr;
              rq_size_q    <= (beats_after < BeatCountW'(chunk_beats_q)) ?
                              ChunkBeatsW'(beats_after) : chunk_beats_q;
              if (next_chunk_q == beats_q) begin
                rq_state_q <= RQ_DONE;
              end
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign rd_req_valid_o = (rq_state_q == RQ_SEND);
  assign rd_req_o.addr  = {rq_beat_addr_q, 4'h0};
  assign rd_req_o.len   = rq_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandW'(req_fire) - OutstandW'(burst_end);
    end
  end

  assign start_o = run_start;

  // ==========================================================================
  // Completion
  // ==========================================================================

  // After a read error or an abort every outstanding burst still drains
  // before done, with its data dropped.
  assign halt = err_q || abort_q;
  assign finish = (state_q == ST_RUN) && (rq_state_q == RQ_DONE) && (outstanding_q == '0) &&
                  !load_we_i && (halt ? drained_i : couples_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q    <= 1'b0;
      abort_q  <= 1'b0;
      done_q   <= 1'b0;
      status_q <= ALC_ST_OK;
    end else begin
      done_q <= finish;
      if (state_q == ST_IDLE) begin
        abort_q <= load_valid_i && abort_i;
      end else if (abort_i && (state_q != ST_DONE) && !finish) begin
        abort_q <= 1'b1;
      end
      if (run_start) begin
        err_q <= 1'b0;
      end else if (rd_valid_i && rd_ready_i && rd_err_i) begin
        err_q <= 1'b1;
      end
      if (finish) begin
        if (abort_q) begin
          status_q <= ALC_ST_ABORTED;
        end else if (err_q) begin
          status_q <= ALC_ST_LLR_READ_ERR;
        end else begin
          status_q <= ALC_ST_OK;
        end
      end
    end
  end

  assign load_done_o   = done_q;
  assign load_status_o = status_q;
  assign halt_o        = halt;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_derm_rd_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALC_ASSERT_HANDSHAKE(a_derm_load_hold, load_valid_i, load_ready_o, load_ctx_i)
  `ALC_ASSERT_IMPLY(a_derm_ctx_stable, (state_q != ST_IDLE) && (state_q != ST_DONE), $stable(
                                                                                       load_ctx_i))
  `ALC_ASSERT_IMPLY(a_derm_no_4k_cross, rd_req_valid_o,
                    {1'b0, rd_req_o.addr[11:4]} + 9'(rd_req_o.len) < 9'(PageBeats))
  `ALC_ASSERT_IMPLY(
    a_derm_aligned, run_start,
    (llr_addr[0][3:0] == '0) && ((replicas < 3'd2) || (llr_addr[1][3:0] == '0)) && ((replicas < 3'd3) || (llr_addr[2][3:0] == '0)) && ((replicas < 3'd4) || (llr_addr[3][3:0] == '0)))
  `ALC_ASSERT(a_derm_outstanding, outstanding_q <= OutstandW'(MaxOutstand))
  `ALC_ASSERT_IMPLY(a_derm_unexpected_beat, rd_valid_i, outstanding_q != '0)
  `ALC_ASSERT_NEXT(a_derm_abort_no_req, abort_q && !rd_req_valid_o, !rd_req_valid_o)
  `ALC_ASSERT_IMPLY(a_derm_abort_status, load_done_o && abort_q, load_status_o == ALC_ST_ABORTED)

endmodule
