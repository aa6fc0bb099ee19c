// ============================================================================
// alc_fv_core_ctrl.sv : formal harness for alc_core_ctrl half ownership
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_core_ctrl
  import alc_pkg::*;
#(
  parameter int unsigned MAX_ITER = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input logic                          disp_valid_i,
  input logic         [ALC_ITER_W-1:0] disp_iterations_i,
  input alc_es_mode_e                  disp_es_mode_i,
  input logic                          load_ready_i,
  input logic                          load_we_i,
  input logic                          load_done_i,
  input logic                          load_error_i,
  input logic         [           1:0] abort_i,
  input logic                          drain_ready_i,
  input logic                          drain_done_i,
  input logic                          siso_done_i,
  input logic                          engine_idle_i,
  input logic                          pipe_busy_i,
  input logic                          pipe_tail_i,
  input logic                          changed_i,
  input logic                          crc_busy_i,
  input logic                          crc_hold_i,
  input logic                          crc_done_i,
  input logic                          crc_pass_i,

  output logic                  disp_ready_o,
  output logic                  load_valid_o,
  output logic                  drain_valid_o,
  output alc_half_state_e [1:0] half_state_o,
  output logic                  drain_ptr_o,
  output logic                  load_taken_o,
  output logic            [1:0] engine_o,
  output logic                  hi_start_o,
  output logic                  crc_begin_o,
  output logic                  crc_last_o
);

  // engine encoding of the design
  localparam logic [1:0] EngIdle = 2'd0;
  localparam logic [1:0] EngRun = 2'd2;
  localparam logic [1:0] EngCheck = 2'd3;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  alc_job_ctx_t disp_ctx;
  alc_status_e  load_status;
  logic         load_ptr;
  logic         dec_ptr;
  logic         hi_hold;

  always_comb begin
    disp_ctx            = '0;
    disp_ctx.iterations = disp_iterations_i;
    disp_ctx.es_mode    = disp_es_mode_i;
  end

  assign load_status = load_error_i ? ALC_ST_LLR_READ_ERR : ALC_ST_OK;

  alc_core_ctrl u_dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .disp_valid_i      (disp_valid_i),
    .disp_ready_o      (disp_ready_o),
    .disp_ctx_i        (disp_ctx),
    // verilator lint_off PINCONNECTEMPTY
    .idle_o            (),
    .busy_o            (),
    // verilator lint_on PINCONNECTEMPTY
    .load_valid_o      (load_valid_o),
    .load_ready_i      (load_ready_i),
    // verilator lint_off PINCONNECTEMPTY
    .load_ctx_o        (),
    // verilator lint_on PINCONNECTEMPTY
    .load_we_i         (load_we_i),
    .load_done_i       (load_done_i),
    .load_status_i     (load_status),
    .abort_i           (abort_i),
    .drain_valid_o     (drain_valid_o),
    .drain_ready_i     (drain_ready_i),
    // verilator lint_off PINCONNECTEMPTY
    .drain_ctx_o       (),
    .drain_status_o    (),
    .drain_half_iters_o(),
    .drain_last_dec2_o (),
    // verilator lint_on PINCONNECTEMPTY
    .drain_done_i      (drain_done_i),
    .half_state_o      (half_state_o),
    .load_ptr_o        (load_ptr),
    .dec_ptr_o         (dec_ptr),
    .drain_ptr_o       (drain_ptr_o),
    // verilator lint_off PINCONNECTEMPTY
    .dec_ctx_o         (),
    // verilator lint_on PINCONNECTEMPTY
    .hi_start_o        (hi_start_o),
    // verilator lint_off PINCONNECTEMPTY
    .hi_end_o          (),
    .hi_last_o         (),
    .hi_dec2_o         (),
    .half_iter_o       (),
    .hi_cancel_o       (),
    // verilator lint_on PINCONNECTEMPTY
    .hi_hold_o         (hi_hold),
    .siso_done_i       (siso_done_i),
    .engine_idle_i     (engine_idle_i),
    .pipe_busy_i       (pipe_busy_i),
    .pipe_tail_i       (pipe_tail_i),
    .changed_i         (changed_i),
    .crc_begin_o       (crc_begin_o),
    .crc_last_o        (crc_last_o),
    // verilator lint_off PINCONNECTEMPTY
    .crc_stop_o        (),
    // verilator lint_on PINCONNECTEMPTY
    .crc_busy_i        (crc_busy_i),
    .crc_hold_i        (crc_hold_i),
    .crc_done_i        (crc_done_i),
    .crc_pass_i        (crc_pass_i)
  );

  // The engine state, the load flag and the dispatch pointer are internal.
  // They are read through hierarchical references, which sby and Verilator
  // accept.
  assign engine_o     = u_dut.engine_q;
  assign load_taken_o = u_dut.load_taken_q;

  `ALC_FV_RESET

  // ==========================================================================
  // Environment
  // ==========================================================================

  // The loader, engine and CRC pass keep the contract that the design
  // checks on its own inputs. The iteration count is kept small. Once the
  // SISO is done, the pipe tail leaves an empty pipe in the next cycle.
  logic                          disp_stall_q;
  logic                          tail_q;
  logic         [ALC_ITER_W-1:0] disp_iterations_q;
  alc_es_mode_e                  disp_es_mode_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_stall_q      <= 1'b0;
      tail_q            <= 1'b0;
      disp_iterations_q <= '0;
      disp_es_mode_q    <= ALC_ES_OFF;
    end else begin
      disp_stall_q      <= disp_valid_i && !disp_ready_o;
      tail_q            <= pipe_tail_i && u_dut.done_seen_q && (engine_o == EngRun);
      disp_iterations_q <= disp_iterations_i;
      disp_es_mode_q    <= disp_es_mode_i;
    end
  end

  `ALC_ASSUME(
    m_fv_disp_hold, disp_stall_q,
    disp_valid_i && disp_iterations_i == disp_iterations_q && disp_es_mode_i == disp_es_mode_q)
  `ALC_ASSUME(m_fv_iterations, disp_valid_i,
              disp_iterations_i != '0 && int'(disp_iterations_i) <= MAX_ITER)
  `ALC_ASSUME(m_fv_load_we, load_we_i, load_taken_o)
  `ALC_ASSUME(m_fv_load_done, load_done_i, load_taken_o)
  `ALC_ASSUME(m_fv_drain_done, drain_done_i, half_state_o[drain_ptr_o] == ALC_HALF_DRAINING)
  `ALC_ASSUME(m_fv_siso_done, siso_done_i, engine_o == EngRun && !hi_hold)
  `ALC_ASSUME(m_fv_crc_done, crc_done_i,
              crc_busy_i && u_dut.crc_due_q && (engine_o == EngRun || engine_o == EngCheck))
  `ALC_ASSUME(m_fv_crc_hold, 1'b1, crc_hold_i == (u_dut.crc_due_q && !crc_done_i))
  `ALC_ASSUME(m_fv_crc_last, crc_last_o, crc_busy_i)
  `ALC_ASSUME(m_fv_pipe_tail, tail_q, !pipe_busy_i && !pipe_tail_i)
  `ALC_ASSUME(m_fv_crc_check, engine_o == EngCheck, crc_busy_i)
  `ALC_ASSUME(m_fv_start_idle, u_dut.dec_start, engine_idle_i)

  // ==========================================================================
  // Dispatch order
  // ==========================================================================

  // Every half takes the next dispatch number. Load, decode and drain must
  // each take the halves in that order.
  typedef logic [1:0] seq_t;

  seq_t [1:0] seq_q;
  seq_t       disp_seq_q;
  seq_t       load_seq_q;
  seq_t       dec_seq_q;
  seq_t       drain_seq_q;
  logic       dispatch;
  logic       dec_turn;
  logic       drain_take;
  logic       disp_ptr;

  assign dispatch   = disp_valid_i && disp_ready_o;
  assign dec_turn   = u_dut.dec_start || u_dut.dec_skip;
  assign drain_take = drain_valid_o && drain_ready_i;
  assign disp_ptr   = u_dut.disp_ptr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q       <= '0;
      disp_seq_q  <= '0;
      load_seq_q  <= '0;
      dec_seq_q   <= '0;
      drain_seq_q <= '0;
    end else begin
      if (dispatch) begin
        seq_q[disp_ptr] <= disp_seq_q;
        disp_seq_q      <= disp_seq_q + 1'b1;
      end
      if (load_done_i) begin
        load_seq_q <= load_seq_q + 1'b1;
      end
      if (dec_turn) begin
        dec_seq_q <= dec_seq_q + 1'b1;
      end
      if (drain_take) begin
        drain_seq_q <= drain_seq_q + 1'b1;
      end
    end
  end

  `ALC_ASSERT_IMPLY(a_fv_load_order, load_valid_o || load_taken_o, seq_q[load_ptr] == load_seq_q)
  `ALC_ASSERT_IMPLY(a_fv_dec_order, dec_turn, seq_q[dec_ptr] == dec_seq_q)
  `ALC_ASSERT_IMPLY(a_fv_drain_order, drain_valid_o, seq_q[drain_ptr_o] == drain_seq_q)
  `ALC_ASSERT(a_fv_seq_window, seq_t'(disp_seq_q - drain_seq_q) <= seq_t'(2))

  // ==========================================================================
  // Ownership
  // ==========================================================================

  logic load_busy;
  logic dec_busy;
  logic drain_busy;

  assign load_busy  = load_valid_o || load_taken_o;
  assign dec_busy   = engine_o != EngIdle;
  assign drain_busy = half_state_o[drain_ptr_o] == ALC_HALF_DRAINING;

  for (genvar h = 0; h < 2; h++) begin : g_half
    `ALC_ASSERT(a_fv_state_legal, int'(half_state_o[h]) <= int'(ALC_HALF_DRAINING))
  end

  `ALC_ASSERT_IMPLY(a_fv_load_owner, load_busy, half_state_o[load_ptr] == ALC_HALF_LOADING)
  `ALC_ASSERT_IMPLY(a_fv_dec_owner, dec_busy, half_state_o[dec_ptr] == ALC_HALF_DECODING)
  `ALC_ASSERT_IMPLY(
    a_fv_drain_owner, drain_valid_o || drain_busy,
    half_state_o[drain_ptr_o] == ALC_HALF_DECODED || half_state_o[drain_ptr_o] == ALC_HALF_DRAINING)
  `ALC_ASSERT_IMPLY(a_fv_load_dec_apart, load_busy && dec_busy, load_ptr != dec_ptr)
  `ALC_ASSERT_IMPLY(a_fv_load_drain_apart, load_busy && drain_busy, load_ptr != drain_ptr_o)
  `ALC_ASSERT_IMPLY(a_fv_dec_drain_apart, dec_busy && drain_busy, dec_ptr != drain_ptr_o)
  `ALC_ASSERT_IMPLY(a_fv_dispatch_free, dispatch, half_state_o[disp_ptr] == ALC_HALF_FREE)
  `ALC_ASSERT(a_fv_no_stray_draining, half_state_o[!drain_ptr_o] != ALC_HALF_DRAINING)

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_load_while_decode, load_busy && dec_busy)
  `ALC_FV_COVER(c_fv_decode_while_drain, dec_busy && drain_busy)
  `ALC_FV_COVER(c_fv_crc_check, engine_o == EngCheck)
  `ALC_FV_COVER(c_fv_third_drain, drain_take && drain_seq_q == seq_t'(2))

endmodule
