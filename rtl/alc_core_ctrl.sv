// ============================================================================
// alc_core_ctrl.sv : half ownership and half-iteration sequencing
// ============================================================================

`include "alc_assert.svh"

module alc_core_ctrl
  import alc_pkg::*;
#(
  parameter int unsigned MAX_COUPLES = 2048
) (
  input logic clk_i,
  input logic rst_ni,

  // dispatch
  input  logic         disp_valid_i,
  output logic         disp_ready_o,
  input  alc_job_ctx_t disp_ctx_i,
  output logic         idle_o,
  output logic         busy_o,

  // loading
  output logic          load_valid_o,
  input  logic          load_ready_i,
  output alc_load_ctx_t load_ctx_o,
  input  logic          load_we_i,
  input  logic          load_done_i,
  input  alc_status_e   load_status_i,

  // abort, one level per half
  input logic [1:0] abort_i,

  // draining
  output logic                            drain_valid_o,
  input  logic                            drain_ready_i,
  output alc_drain_ctx_t                  drain_ctx_o,
  output alc_status_e                     drain_status_o,
  output logic           [ALC_HALF_W-1:0] drain_half_iters_o,
  output logic                            drain_last_dec2_o,
  input  logic                            drain_done_i,

  // half owners
  output alc_half_state_e [1:0] half_state_o,
  output logic                  load_ptr_o,
  output logic                  dec_ptr_o,
  output logic                  drain_ptr_o,

  // half-iterations
  output alc_dec_ctx_t                  dec_ctx_o,
  output logic                          hi_start_o,
  output logic                          hi_end_o,
  output logic                          hi_last_o,
  output logic                          hi_dec2_o,
  output logic         [ALC_HALF_W-1:0] half_iter_o,
  output logic                          hi_cancel_o,
  output logic                          hi_hold_o,
  input  logic                          siso_done_i,
  input  logic                          engine_idle_i,
  input  logic                          pipe_busy_i,
  input  logic                          pipe_tail_i,
  input  logic                          changed_i,

  // CRC pass
  output logic crc_begin_o,
  output logic crc_last_o,
  output logic crc_stop_o,
  input  logic crc_busy_i,
  input  logic crc_hold_i,
  input  logic crc_done_i,
  input  logic crc_pass_i
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NumHalves = 2;

  typedef logic [ALC_HALF_W-1:0] half_iter_t;

  typedef enum logic [1:0] {
    EngIdle,
    EngStart,
    EngRun,
    EngCheck
  } engine_state_e;

  // ==========================================================================
  // Half ownership
  // ==========================================================================

  // Halves pass through dispatch, load, decode and drain in strict
  // alternation, so each stage keeps a one-bit pointer to its next half.
  alc_half_state_e half_state_q      [NumHalves];
  alc_half_state_e half_state_d      [NumHalves];
  alc_job_ctx_t    ctx_q             [NumHalves];
  alc_job_ctx_t    disp_kept;
  alc_status_e     status_q          [NumHalves];
  alc_status_e     status_d          [NumHalves];
  half_iter_t      half_iters_q      [NumHalves];
  half_iter_t      half_iters_d      [NumHalves];
  logic            last_dec2_q       [NumHalves];
  logic            last_dec2_d       [NumHalves];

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

  alc_dec_ctx_t    dec_ctx;
  alc_dec_ctx_t    dec_ctx_q;
  alc_job_ctx_t    dec_next;
  alc_job_ctx_t    dec_held;
  alc_drain_ctx_t  drain_ctx_q;
  alc_job_ctx_t    drain_next;
  alc_job_ctx_t    drain_held;
  logic            drain_ptr_next;
  logic            dec_ptr_next;
  logic            dec_ready;
  logic            dec_skip;
  logic            dec_start;
  logic            dec_advance;
  logic            dec_pending_q;
  logic            engine_quiet;
  logic            hi_start;
  logic            hi_end;
  logic            hi_last;
  logic            hi_dec2;
  logic            stable_mode;
  logic            stable_stop;
  logic            crc_mode;
  logic            early_stop;
  logic            es_enabled;
  half_iter_t      half_iter_total;
  logic            normal_end;
  logic            crc_begin;
  logic            crc_last;
  logic            check_needed;
  logic            crc_cancel;
  logic            check_done;
  logic            abort_dec;
  logic            abort_stop;
  logic            finish;
  alc_status_e     finish_status;
  half_iter_t      finish_half_iters;
  logic            finish_dec2;

  assign dec_ctx = dec_ctx_q;
  assign dispatch = disp_valid_i && disp_ready_o;
  assign load_take = load_valid_o && load_ready_i;
  assign drain_take = drain_valid_o && drain_ready_i;

  // Dispatch waits one cycle after reset, so nothing is accepted in reset.
  // An aborted half can be drained and freed while the engine still
  // flushes, so its context is not replaced before the decode pointer
  // leaves it.
  assign disp_ready_o = running_q && (half_state_q[disp_ptr_q] == ALC_HALF_FREE) &&
                        !(dec_pending_q && (dec_ptr_q == disp_ptr_q));
  assign idle_o = (half_state_q[0] == ALC_HALF_FREE) && (half_state_q[1] == ALC_HALF_FREE);
  assign busy_o = !idle_o;

  assign load_valid_o = (half_state_q[load_ptr_q] == ALC_HALF_LOADING) && !load_taken_q;
  assign load_ctx_o = alc_load_view(ctx_q[load_ptr_q]);

  assign drain_valid_o = (half_state_q[drain_ptr_q] == ALC_HALF_DECODED);
  assign drain_ctx_o = drain_ctx_q;
  assign drain_status_o = status_q[drain_ptr_q];
  assign drain_half_iters_o = half_iters_q[drain_ptr_q];
  assign drain_last_dec2_o = last_dec2_q[drain_ptr_q];

  // The decode pointer, and with it the context that the SISO and the fetch
  // read, moves on only when both are idle, which after a cancel or an
  // abort takes a few cycles. Both raise their flush flags in the cycle
  // after the cancel, so their idle flags are not trusted in the cancel
  // cycle itself.
  assign engine_quiet = engine_idle_i && !hi_cancel_o;
  assign dec_advance = dec_skip || ((finish || dec_pending_q) && engine_quiet);
  assign dec_ready = (engine_q == EngIdle) && !dec_pending_q &&
                     (half_state_q[dec_ptr_q] == ALC_HALF_READY);
  assign dec_skip = dec_ready && ((status_q[dec_ptr_q] != ALC_ST_OK) || abort_i[dec_ptr_q]);
  assign dec_start = dec_ready && !dec_skip;

  // ==========================================================================
  // Abort
  // ==========================================================================

  // LOADING     derm ends the load with ABORTED
  // READY       DECODED with ABORTED, without decoding
  // DECODING    SISO cancelled, DECODED with ABORTED
  // DECODED     unchanged
  // DRAINING    unchanged
  assign abort_dec = abort_i[dec_ptr_q] && (half_state_q[dec_ptr_q] == ALC_HALF_DECODING);
  assign abort_stop = abort_dec && (engine_q != EngIdle);

  // ==========================================================================
  // Half-iteration loop
  // ==========================================================================

  // The stable rule is known when a half-iteration ends. The CRC pass over
  // its decisions ends after the next half-iteration has started, so that
  // one starts with its writes held until the result and is cancelled on a
  // pass.
  assign half_iter_total = {dec_ctx.iterations, 1'b0};
  assign es_enabled = (dec_ctx.es_mode != ALC_ES_OFF);
  assign stable_mode = (dec_ctx.es_mode == ALC_ES_STABLE) || (dec_ctx.es_mode == ALC_ES_EITHER);
  assign crc_mode = (dec_ctx.es_mode == ALC_ES_CRC) || (dec_ctx.es_mode == ALC_ES_EITHER);
  assign stable_stop = stable_mode && (half_iter_q >= half_iter_t'(2)) && !changed_i;
  assign early_stop = stable_stop;

  assign hi_dec2 = !half_iter_q[0];
  assign hi_start = (engine_q == EngStart) && !abort_dec;
  assign normal_end = (engine_q == EngRun) && done_seen_q && !pipe_busy_i && !abort_dec;
  assign check_needed = crc_mode && !early_stop;
  assign crc_cancel = (engine_q == EngRun) && crc_done_i && crc_pass_i && !abort_dec;
  assign check_done = (engine_q == EngCheck) && crc_done_i && !abort_dec;

  // The pass is armed when a half-iteration starts. It is told one cycle
  // before the end that the last decision has been written and only its
  // change check is in flight. A stable stop found at the end makes the pass
  // useless, and a cancelled half-iteration needs none, so both stop it.
  assign crc_begin = hi_start && crc_mode;
  assign crc_last = (engine_q == EngRun) && done_seen_q && pipe_tail_i && crc_mode && !abort_dec;

  assign hi_end = normal_end || crc_cancel;
  assign hi_last = crc_cancel || early_stop || (half_iter_q == half_iter_total);
  assign hi_cancel_o = crc_cancel || (abort_stop && (engine_q == EngRun));
  assign hi_hold_o = crc_hold_i;
  assign crc_begin_o = crc_begin;
  assign crc_last_o = crc_last;
  assign crc_stop_o = abort_stop || crc_cancel || (normal_end && crc_mode && early_stop);

  always_comb begin
    engine_d    = engine_q;
    half_iter_d = half_iter_q;
    unique case (engine_q)
      EngIdle: begin
        if (dec_start) begin
          engine_d    = EngStart;
          half_iter_d = half_iter_t'(1);
        end
      end
      EngStart: begin
        engine_d = abort_dec ? EngIdle : EngRun;
      end
      EngRun: begin
        if (abort_dec || crc_cancel) begin
          engine_d = EngIdle;
        end else if (normal_end) begin
          if (!hi_last) begin
            engine_d    = EngStart;
            half_iter_d = half_iter_q + 1'b1;
          end else if (check_needed) begin
            engine_d = EngCheck;
          end else begin
            engine_d = EngIdle;
          end
        end
      end
      EngCheck: begin
        if (abort_dec || check_done) begin
          engine_d = EngIdle;
        end
      end
      default: begin
        engine_d = EngIdle;
      end
    endcase
  end

  // ==========================================================================
  // Job result
  // ==========================================================================

  // A cancelled half-iteration does not count. An aborted job reports no
  // half-iterations, as its record carries none.
  always_comb begin
    finish            = 1'b0;
    finish_status     = ALC_ST_OK;
    finish_half_iters = half_iter_q;
    finish_dec2       = hi_dec2;
    if (abort_stop) begin
      finish            = 1'b1;
      finish_status     = ALC_ST_ABORTED;
      finish_half_iters = '0;
      finish_dec2       = 1'b0;
    end else if (crc_cancel) begin
      finish            = 1'b1;
      finish_half_iters = half_iter_q - 1'b1;
      finish_dec2       = !hi_dec2;
    end else if (check_done) begin
      finish        = 1'b1;
      finish_status = crc_pass_i ? ALC_ST_OK : ALC_ST_NOT_CONVERGED;
    end else if (normal_end && hi_last && !check_needed) begin
      finish        = 1'b1;
      finish_status = (es_enabled && !early_stop) ? ALC_ST_NOT_CONVERGED : ALC_ST_OK;
    end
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

    // A READY half without an error takes ABORTED and is skipped in its
    // decode turn.
    for (int half = 0; half < NumHalves; half++) begin
      if (abort_i[half] && (half_state_q[half] == ALC_HALF_READY) &&
          (status_q[half] == ALC_ST_OK)) begin
        status_d[half] = ALC_ST_ABORTED;
      end
    end

    if (dec_skip) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODED;
      if (abort_i[dec_ptr_q] && (status_q[dec_ptr_q] == ALC_ST_OK)) begin
        status_d[dec_ptr_q] = ALC_ST_ABORTED;
      end
    end else if (dec_start) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODING;
    end

    if (finish) begin
      half_state_d[dec_ptr_q] = ALC_HALF_DECODED;
      status_d[dec_ptr_q]     = finish_status;
      half_iters_d[dec_ptr_q] = finish_half_iters;
      last_dec2_d[dec_ptr_q]  = finish_dec2;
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
      dec_pending_q <= 1'b0;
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
      if (dec_advance) begin
        dec_ptr_q <= !dec_ptr_q;
      end
      dec_pending_q <= (finish || dec_pending_q) && !engine_quiet;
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

  // Contexts are stored without the address bits below the 16-byte
  // alignment and without the size bits above MAX_COUPLES. Both are zero in
  // every job that passes validation.
  assign disp_kept = alc_job_kept_sizes(alc_job_kept_addrs(disp_ctx_i, ALC_ADDR_W), MAX_COUPLES);

  always_ff @(posedge clk_i) begin
    for (int half = 0; half < NumHalves; half++) begin
      if (dispatch && (disp_ptr_q == 1'(half))) begin
        ctx_q[half] <= disp_kept;
      end
    end
  end

  // The decode and drain views have registers of their own, loaded with the
  // context that their pointer selects in the next cycle, a dispatch into
  // that half included. Each equals the view of ctx_q at its pointer, and
  // the permutation start values behind them leave the pointer's select out
  // of their path.
  assign dec_ptr_next = dec_ptr_q ^ dec_advance;
  assign dec_next = (dispatch && (disp_ptr_q == dec_ptr_next)) ? disp_kept : ctx_q[dec_ptr_next];
  assign drain_ptr_next = drain_ptr_q ^ drain_done_i;
  assign drain_next     = (dispatch && (disp_ptr_q == drain_ptr_next)) ? disp_kept :
                                                                          ctx_q[drain_ptr_next];

  always_ff @(posedge clk_i) begin
    dec_ctx_q   <= alc_dec_view(dec_next);
    drain_ctx_q <= alc_drain_view(drain_next);
  end

  assign dec_held        = ctx_q[dec_ptr_q];
  assign drain_held      = ctx_q[drain_ptr_q];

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
  `ALC_ASSERT_IMPLY(a_crc_done_owner, crc_done_i, (engine_q == EngRun) || (engine_q == EngCheck))
  `ALC_ASSERT_IMPLY(a_crc_last_busy, crc_last, crc_busy_i)
  `ALC_ASSERT_IMPLY(a_crc_held_done, hi_hold_o, !siso_done_i)
  `ALC_ASSERT_NEXT(a_crc_last_end, crc_last, normal_end || abort_dec)
  `ALC_ASSERT_IMPLY(a_crc_begin_start, crc_begin, engine_q == EngStart)
  `ALC_ASSERT_IMPLY(a_crc_check_busy, engine_q == EngCheck, crc_busy_i)
  `ALC_ASSERT_IMPLY(a_finish_decoding, finish, half_state_q[dec_ptr_q] == ALC_HALF_DECODING)
  `ALC_ASSERT_IMPLY(a_start_engine_idle, dec_start, engine_idle_i)
  `ALC_ASSERT_IMPLY(a_pending_idle, dec_pending_q, engine_q == EngIdle)
  `ALC_ASSERT_IMPLY(a_dec_ctx_view, half_state_q[dec_ptr_q] != ALC_HALF_FREE,
                    dec_ctx_q == alc_dec_view(dec_held))
  `ALC_ASSERT_IMPLY(a_drain_ctx_view, half_state_q[drain_ptr_q] != ALC_HALF_FREE,
                    drain_ctx_q == alc_drain_view(drain_held))
  `ALC_ASSERT_IMPLY(a_pending_ctx_held, dispatch && dec_pending_q, disp_ptr_q != dec_ptr_q)
  `ALC_ASSERT_IMPLY(a_load_we_taken, load_we_i, load_taken_q)
  `ALC_ASSERT_IMPLY(a_load_done_taken, load_done_i, load_taken_q)
  `ALC_ASSERT_IMPLY(a_drain_done_owner, drain_done_i,
                    half_state_q[drain_ptr_q] == ALC_HALF_DRAINING)
  `ALC_ASSERT_KNOWN(a_known_control, {disp_ready_o, load_valid_o, drain_valid_o, hi_start, hi_end})
  `ALC_ASSERT_HANDSHAKE(a_disp_hold, disp_valid_i, disp_ready_o, disp_ctx_i)
  `ALC_ASSERT_IMPLY(a_disp_sizes, dispatch, alc_job_kept_sizes(disp_ctx_i, MAX_COUPLES
                    ) == disp_ctx_i)
  `ALC_ASSERT_IMPLY(
    a_disp_aligned, dispatch,
    (disp_ctx_i.dec_addr[3:0] == '0) && ((disp_ctx_i.reenc_mode == ALC_REENC_OFF) || (disp_ctx_i.code_addr[3:0] == '0)) && (disp_ctx_i.llr_addr[0][3:0] == '0) && ((disp_ctx_i.replicas < 3'd2) || (disp_ctx_i.llr_addr[1][3:0] == '0)) && ((disp_ctx_i.replicas < 3'd3) || (disp_ctx_i.llr_addr[2][3:0] == '0)) && ((disp_ctx_i.replicas < 3'd4) || (disp_ctx_i.llr_addr[3][3:0] == '0)))
  `ALC_ASSERT_HANDSHAKE(a_load_hold, load_valid_o, load_ready_i, load_ctx_o)
  `ALC_ASSERT_HANDSHAKE(a_drain_hold, drain_valid_o, drain_ready_i, drain_ctx_o)

`ifndef SYNTHESIS
  // A pass result and the hold belong to a half-iteration that has ended.
  logic crc_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_due_q <= 1'b0;
    end else if (crc_last) begin
      crc_due_q <= 1'b1;
    end else if (crc_done_i || crc_stop_o) begin
      crc_due_q <= 1'b0;
    end
  end

  `ALC_ASSERT_IMPLY(a_crc_done_due, crc_done_i, crc_due_q)
  `ALC_ASSERT(a_crc_hold_due, hi_hold_o == (crc_due_q && !crc_done_i))
  `ALC_ASSERT_IMPLY(a_crc_last_free, crc_last, !crc_due_q)
`endif

endmodule
