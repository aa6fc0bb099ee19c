// ============================================================================
// alc_core_ctrl.sv : half ownership and half-iteration sequencing
// ============================================================================

`include "alc_assert.svh"

module alc_core_ctrl
  import alc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // dispatch
  input  logic         disp_valid_i,
  output logic         disp_ready_o,
  input  alc_job_ctx_t disp_ctx_i,
  output logic         idle_o,
  output logic         busy_o,

  // loading
  output logic         load_valid_o,
  input  logic         load_ready_i,
  output alc_job_ctx_t load_ctx_o,
  input  logic         load_we_i,
  input  logic         load_done_i,
  input  alc_status_e  load_status_i,

  // draining
  output logic                          drain_valid_o,
  input  logic                          drain_ready_i,
  output alc_job_ctx_t                  drain_ctx_o,
  output alc_status_e                   drain_status_o,
  output logic         [ALC_HALF_W-1:0] drain_half_iters_o,
  output logic                          drain_last_dec2_o,
  input  logic                          drain_done_i,

  // half owners
  output alc_half_state_e [1:0] half_state_o,
  output logic                  load_ptr_o,
  output logic                  dec_ptr_o,
  output logic                  drain_ptr_o,

  // half-iterations
  output alc_job_ctx_t                  dec_ctx_o,
  output logic                          hi_start_o,
  output logic                          hi_end_o,
  output logic                          hi_last_o,
  output logic                          hi_dec2_o,
  output logic         [ALC_HALF_W-1:0] half_iter_o,
  input  logic                          siso_done_i,
  input  logic                          pipe_busy_i,
  input  logic                          changed_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumHalves = 2;

  typedef logic [ALC_HALF_W-1:0] half_iter_t;

  typedef enum logic [1:0] {
    EngIdle,
    EngStart,
    EngRun
  } engine_state_e;

  // ==========================================================================
  // Half ownership
  // ==========================================================================

  // Halves pass through dispatch, load, decode and drain in strict
  // alternation, so each stage keeps a one-bit pointer to its next half.
  alc_half_state_e half_state_q    [NumHalves];
  alc_half_state_e half_state_d    [NumHalves];
  alc_job_ctx_t    ctx_q           [NumHalves];
  alc_status_e     status_q        [NumHalves];
  alc_status_e     status_d        [NumHalves];
  half_iter_t      half_iters_q    [NumHalves];
  half_iter_t      half_iters_d    [NumHalves];
  logic            last_dec2_q     [NumHalves];
  logic            last_dec2_d     [NumHalves];

  logic            disp_ptr_q;
  logic            load_ptr_q;
  logic            dec_ptr_q;
  logic            drain_ptr_q;
  logic            load_taken_q;
  logic            running_q;

  logic            dispatch;
  logic            load_take;
  logic            drain_take;

  engine_state_e   engine_q;
  engine_state_e   engine_d;
  half_iter_t      half_iter_q;
  half_iter_t      half_iter_d;
  logic            done_seen_q;

  alc_job_ctx_t    dec_ctx;
  logic            dec_ready;
  logic            dec_skip;
  logic            hi_start;
  logic            hi_end;
  logic            hi_last;
  logic            hi_dec2;
  logic            stable_mode;
  logic            stable_stop;
  logic            crc_stop;
  logic            early_stop;
  logic            es_enabled;
  half_iter_t      half_iter_total;

  assign dec_ctx = ctx_q[dec_ptr_q];
  assign dispatch = disp_valid_i && disp_ready_o;
  assign load_take = load_valid_o && load_ready_i;
  assign drain_take = drain_valid_o && drain_ready_i;

  // Dispatch waits one cycle after reset, so nothing is accepted in reset.
  assign disp_ready_o = running_q && (half_state_q[disp_ptr_q] == ALC_HALF_FREE);
  assign idle_o = (half_state_q[0] == ALC_HALF_FREE) && (half_state_q[1] == ALC_HALF_FREE);
  assign busy_o = !idle_o;

  assign load_valid_o = (half_state_q[load_ptr_q] == ALC_HALF_LOADING) && !load_taken_q;
  assign load_ctx_o = ctx_q[load_ptr_q];

  assign drain_valid_o = (half_state_q[drain_ptr_q] == ALC_HALF_DECODED);
  assign drain_ctx_o = ctx_q[drain_ptr_q];
  assign drain_status_o = status_q[drain_ptr_q];
  assign drain_half_iters_o = half_iters_q[drain_ptr_q];
  assign drain_last_dec2_o = last_dec2_q[drain_ptr_q];

  assign dec_ready = (engine_q == EngIdle) && (half_state_q[dec_ptr_q] == ALC_HALF_READY);
  assign dec_skip = dec_ready && (status_q[dec_ptr_q] != ALC_ST_OK);

  // ==========================================================================
  // Half-iteration loop
  // ==========================================================================

  // The CRC rule needs a pass over the decision buffer and is not built yet,
  // so crc_stop never fires and a CRC-only job runs every half-iteration.
  assign half_iter_total = {dec_ctx.iterations, 1'b0};
  assign es_enabled = (dec_ctx.es_mode != ALC_ES_OFF);
  assign stable_mode = (dec_ctx.es_mode == ALC_ES_STABLE) || (dec_ctx.es_mode == ALC_ES_EITHER);
  assign stable_stop = stable_mode && (half_iter_q >= half_iter_t'(2)) && !changed_i;
  assign crc_stop = 1'b0;
  assign early_stop = stable_stop || crc_stop;

  assign hi_dec2 = !half_iter_q[0];
  assign hi_start = (engine_q == EngStart);
  assign hi_last = early_stop || (half_iter_q == half_iter_total);

  assign hi_end = (engine_q == EngRun) && done_seen_q && !pipe_busy_i;

  always_comb begin
    engine_d    = engine_q;
    half_iter_d = half_iter_q;
    unique case (engine_q)
      EngIdle: begin
        if (dec_ready && !dec_skip) begin
          engine_d    = EngStart;
          half_iter_d = half_iter_t'(1);
        end
      end
      EngStart: begin
        engine_d = EngRun;
      end
      EngRun: begin
        if (hi_end) begin
          if (hi_last) begin
            engine_d = EngIdle;
          end else begin
            engine_d    = EngStart;
            half_iter_d = half_iter_q + 1'b1;
          end
        end
      end
      default: begin
        engine_d = EngIdle;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      engine_q    <= EngIdle;
      half_iter_q <= '0;
      done_seen_q <= 1'b0;
    end else begin
      engine_q    <= engine_d;
      half_iter_q <= half_iter_d;
      if (hi_start) begin
        done_seen_q <= 1'b0;
      end else if (siso_done_i) begin
        done_seen_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Half state transitions
  // ==========================================================================

  always_comb begin
    for (int half = 0; half < NumHalves; half++) begin
      half_state_d[half] = half_state_q[half];
      status_d[half]     = status_q[half];
      half_iters_d[half] = half_iters_q[half];
      last_dec2_d[half]  = last_dec2_q[half];
    end

    if (dispatch) begin
      half_state_d[disp_ptr_q] = ALC_HALF_LOADING;
      status_d[disp_ptr_q]     = ALC_ST_OK;
      half_iters_d[disp_ptr_q] = '0;
      last_dec2_d[disp_ptr_q]  = 1'b0;
    end

    if (load_done_i) begin
      half_state_d[load_ptr_q] = ALC_HALF_READY;
      status_d[load_ptr_q]     = load_status_i;
    end

    if (dec_skip) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODED;
    end else if (dec_ready) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODING;
    end

    if (hi_end && hi_last) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODED;
      status_d[dec_ptr_q]     = (es_enabled && !early_stop) ? ALC_ST_NOT_CONVERGED : ALC_ST_OK;
      half_iters_d[dec_ptr_q] = half_iter_q;
      last_dec2_d[dec_ptr_q]  = hi_dec2;
    end

    if (drain_take) begin
      half_state_d[drain_ptr_q] = ALC_HALF_DRAINING;
    end

    if (drain_done_i) begin
      half_state_d[drain_ptr_q] = ALC_HALF_FREE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int half = 0; half < NumHalves; half++) begin
        half_state_q[half] <= ALC_HALF_FREE;
        status_q[half]     <= ALC_ST_OK;
        half_iters_q[half] <= '0;
        last_dec2_q[half]  <= 1'b0;
      end
      running_q    <= 1'b0;
      disp_ptr_q   <= 1'b0;
      load_ptr_q   <= 1'b0;
      dec_ptr_q    <= 1'b0;
      drain_ptr_q  <= 1'b0;
      load_taken_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      for (int half = 0; half < NumHalves; half++) begin
        half_state_q[half] <= half_state_d[half];
        status_q[half]     <= status_d[half];
        half_iters_q[half] <= half_iters_d[half];
        last_dec2_q[half]  <= last_dec2_d[half];
      end
      if (dispatch) begin
        disp_ptr_q <= !disp_ptr_q;
      end
      if (load_done_i) begin
        load_ptr_q <= !load_ptr_q;
      end
      if (dec_skip || (hi_end && hi_last)) begin
        dec_ptr_q <= !dec_ptr_q;
      end
      if (drain_done_i) begin
        drain_ptr_q <= !drain_ptr_q;
      end
      if (load_done_i) begin
        load_taken_q <= 1'b0;
      end else if (load_take) begin
        load_taken_q <= 1'b1;
      end
    end
  end

  // contexts
  always_ff @(posedge clk_i) begin
    for (int half = 0; half < NumHalves; half++) begin
      if (dispatch && (disp_ptr_q == 1'(half))) begin
        ctx_q[half] <= disp_ctx_i;
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign half_state_o[0] = half_state_q[0];
  assign half_state_o[1] = half_state_q[1];
  assign load_ptr_o      = load_ptr_q;
  assign dec_ptr_o       = dec_ptr_q;
  assign drain_ptr_o     = drain_ptr_q;
  assign dec_ctx_o       = dec_ctx;
  assign hi_start_o      = hi_start;
  assign hi_end_o        = hi_end;
  assign hi_last_o       = hi_last;
  assign hi_dec2_o       = hi_dec2;
  assign half_iter_o     = half_iter_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_one_decoding,
              !((half_state_q[0] == ALC_HALF_DECODING) && (half_state_q[1] == ALC_HALF_DECODING)))
  `ALC_ASSERT(a_one_draining,
              !((half_state_q[0] == ALC_HALF_DRAINING) && (half_state_q[1] == ALC_HALF_DRAINING)))
  `ALC_ASSERT_IMPLY(a_engine_owner, engine_q != EngIdle,
                    half_state_q[dec_ptr_q] == ALC_HALF_DECODING)
  `ALC_ASSERT_IMPLY(a_siso_done_run, siso_done_i, engine_q == EngRun)
  `ALC_ASSERT_IMPLY(a_load_we_taken, load_we_i, load_taken_q)
  `ALC_ASSERT_IMPLY(a_load_done_taken, load_done_i, load_taken_q)
  `ALC_ASSERT_IMPLY(a_drain_done_owner, drain_done_i,
                    half_state_q[drain_ptr_q] == ALC_HALF_DRAINING)
  `ALC_ASSERT_KNOWN(a_known_control, {disp_ready_o, load_valid_o, drain_valid_o, hi_start, hi_end})
  `ALC_ASSERT_HANDSHAKE(a_disp_hold, disp_valid_i, disp_ready_o, disp_ctx_i)
  `ALC_ASSERT_HANDSHAKE(a_load_hold, load_valid_o, load_ready_i, load_ctx_o)
  `ALC_ASSERT_HANDSHAKE(a_drain_hold, drain_valid_o, drain_ready_i, drain_ctx_o)

endmodule
