// ============================================================================
// tb_fv_core_ctrl.sv : random replay of the alc_core_ctrl formal properties
// ============================================================================

module tb_fv_core_ctrl;

  import alc_pkg::*;

  localparam int unsigned MaxIter = 2;
  localparam int unsigned Cycles = 40_000;

  localparam logic [1:0] EngIdle = 2'd0;
  localparam logic [1:0] EngRun = 2'd2;
  localparam logic [1:0] EngCheck = 2'd3;

  logic                             clk_i = 1'b0;
  logic                             rst_ni = 1'b0;
  logic                             disp_valid;
  logic            [ALC_ITER_W-1:0] disp_iterations;
  alc_es_mode_e                     disp_es_mode;
  logic                             load_ready;
  logic                             load_we;
  logic                             load_done;
  logic                             load_error;
  logic            [           1:0] abort;
  logic                             drain_ready;
  logic                             drain_done;
  logic                             siso_done;
  logic                             engine_idle;
  logic                             pipe_busy;
  logic                             pipe_tail;
  logic                             changed;
  logic                             crc_busy;
  logic                             crc_hold;
  logic                             crc_done;
  logic                             crc_pass;
  logic                             disp_ready;
  logic                             load_valid;
  logic                             drain_valid;
  alc_half_state_e [           1:0] half_state;
  logic                             drain_ptr;
  logic                             load_taken;
  logic            [           1:0] engine;
  logic                             hi_start;
  logic                             crc_begin;
  logic                             crc_last;
  logic                             crc_armed = 1'b0;
  logic                             disp_taken_q;
  int unsigned                      drains = 0;
  int unsigned                      crc_left = 0;
  logic            [           1:0] pipe_phase = '0;

  always #1 clk_i = ~clk_i;

  alc_fv_core_ctrl #(
    .MAX_ITER(MaxIter)
  ) u_harness (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .disp_valid_i     (disp_valid),
    .disp_iterations_i(disp_iterations),
    .disp_es_mode_i   (disp_es_mode),
    .load_ready_i     (load_ready),
    .load_we_i        (load_we),
    .load_done_i      (load_done),
    .load_error_i     (load_error),
    .abort_i          (abort),
    .drain_ready_i    (drain_ready),
    .drain_done_i     (drain_done),
    .siso_done_i      (siso_done),
    .engine_idle_i    (engine_idle),
    .pipe_busy_i      (pipe_busy),
    .pipe_tail_i      (pipe_tail),
    .changed_i        (changed),
    .crc_busy_i       (crc_busy),
    .crc_hold_i       (crc_hold),
    .crc_done_i       (crc_done),
    .crc_pass_i       (crc_pass),
    .disp_ready_o     (disp_ready),
    .load_valid_o     (load_valid),
    .drain_valid_o    (drain_valid),
    .half_state_o     (half_state),
    .drain_ptr_o      (drain_ptr),
    .load_taken_o     (load_taken),
    .engine_o         (engine),
    .hi_start_o       (hi_start),
    .crc_begin_o      (crc_begin),
    .crc_last_o       (crc_last)
  );

  // ==========================================================================
  // Engine and CRC pass models
  // ==========================================================================

  // The pipe drains in three steps after the SISO is done, with the tail
  // flagged one cycle before it empties. The CRC pass is busy from the start
  // of its half-iteration and ends two to five cycles after the tail.
  always @(posedge clk_i) begin
    disp_taken_q <= disp_valid && disp_ready;
    if (drain_done) begin
      drains <= drains + 1;
    end
    if (hi_start) begin
      pipe_phase <= 2'd0;
    end else if (siso_done) begin
      pipe_phase <= 2'd1;
    end else if (pipe_phase == 2'd1) begin
      pipe_phase <= 2'd2;
    end else if (pipe_phase == 2'd2) begin
      pipe_phase <= 2'd3;
    end
    if (crc_begin) begin
      crc_armed <= 1'b1;
    end else if (crc_last || u_harness.u_dut.crc_stop_o) begin
      crc_armed <= 1'b0;
    end
    if (crc_last) begin
      crc_left <= 2 + $urandom_range(4);
    end else if (crc_done || u_harness.u_dut.crc_stop_o) begin
      crc_left <= 0;
    end else if (crc_left > 1) begin
      crc_left <= crc_left - 1;
    end
  end

  task automatic drive();
    logic dec_ready;
    if (!disp_valid || disp_taken_q) begin
      disp_valid      = ($urandom_range(3) == 0);
      disp_iterations = ALC_ITER_W'(1 + $urandom_range(MaxIter - 1));
      disp_es_mode    = alc_es_mode_e'($urandom_range(3));
    end
    load_ready = ($urandom_range(1) == 0);
    load_we    = load_taken && ($urandom_range(1) == 0);
    load_done  = load_taken && ($urandom_range(7) == 0);
    load_error = ($urandom_range(15) == 0);
    for (int half = 0; half < 2; half++) begin
      if ($urandom_range(255) == 0) begin
        abort[half] = !abort[half];
      end
    end
    drain_ready = ($urandom_range(1) == 0);
    drain_done  = (half_state[drain_ptr] == ALC_HALF_DRAINING) && ($urandom_range(3) == 0);
    crc_busy    = crc_armed || (crc_left != 0);
    crc_done    = (crc_left == 1) && (engine == EngRun || engine == EngCheck);
    crc_hold    = (crc_left != 0) && !crc_done;
    crc_pass    = ($urandom_range(1) == 0);
    siso_done   = (engine == EngRun) && (pipe_phase == 2'd0) && !crc_hold &&
                  ($urandom_range(3) == 0);
    pipe_busy   = (pipe_phase == 2'd1) || (pipe_phase == 2'd2);
    pipe_tail   = (pipe_phase == 2'd2);
    changed     = ($urandom_range(1) == 0);
    dec_ready   = (engine == EngIdle) && (half_state[u_harness.u_dut.dec_ptr_q] == ALC_HALF_READY);
    engine_idle = dec_ready || ($urandom_range(3) != 0);
  endtask

  initial begin
    void'($urandom(1));
    abort = '0;
    {disp_valid, disp_iterations, load_ready, load_we, load_done, load_error} = '0;
    disp_es_mode = ALC_ES_OFF;
    {drain_ready, drain_done, siso_done, engine_idle, pipe_busy, pipe_tail} = '0;
    {changed, crc_busy, crc_hold, crc_done, crc_pass} = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive();
    end
    if (drains < Cycles / 100) begin
      $display("FAIL tb_fv_core_ctrl: only %0d halves drained", drains);
      $fatal(1);
    end
    $display("PASS tb_fv_core_ctrl: %0d halves drained", drains);
    $finish;
  end

endmodule
