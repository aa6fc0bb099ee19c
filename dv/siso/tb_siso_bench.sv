// ============================================================================
// tb_siso_bench.sv : alc_siso instance, clock and step handshakes
// ============================================================================

module tb_siso_bench #(
  parameter int unsigned SEED = 32'h1234_5678,
  parameter string       NAME = "alc_siso"
);

  import alc_pkg::*;
  import tb_siso_ref_pkg::*;

  localparam int WatchdogMin = 4000;

  logic           clk;
  logic           rst_n;
  alc_code_t      code;
  logic           hi_start;
  alc_hi_cfg_t    hi_cfg;
  logic           hi_done;
  logic           hi_hold;
  logic           hi_cancel;
  logic           idle;
  logic           in_valid;
  logic           in_ready;
  alc_step_in_t   in_step;
  alc_step_meta_t in_meta;
  logic           out_valid;
  logic           out_ready;
  alc_step_out_t  out_data;

  alc_siso dut (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .code_i     (code),
    .hi_start_i (hi_start),
    .hi_cfg_i   (hi_cfg),
    .hi_hold_i  (hi_hold),
    .hi_cancel_i(hi_cancel),
    .hi_done_o  (hi_done),
    .idle_o     (idle),
    .in_valid_i (in_valid),
    .in_ready_o (in_ready),
    .in_step_i  (in_step),
    .in_meta_i  (in_meta),
    .out_valid_o(out_valid),
    .out_ready_i(out_ready),
    .out_o      (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // A +seed=N plusarg is mixed into SEED so that the two benches of one
  // build still draw different streams. A zero state would stall xorshift.
  function automatic int unsigned first_state();
    int unsigned seed;
    int unsigned state;
    if (!$value$plusargs("seed=%d", seed)) return SEED;
    state = SEED ^ (seed * 32'h9E37_79B9);
    return (state == 0) ? SEED : state;
  endfunction

  int unsigned seed_state = first_state();

  function automatic int unsigned rnd();
    seed_state ^= seed_state << 13;
    seed_state ^= seed_state >> 17;
    seed_state ^= seed_state << 5;
    return seed_state;
  endfunction

  function automatic bit coin();
    return rnd() % 2 == 1;
  endfunction

  function automatic int rnd_range(int low, int high);
    return low + int'(rnd() % int'(high - low + 1));
  endfunction

  // ==========================================================================
  // Cycle count, watchdog and completion
  // ==========================================================================

  int cycle = 0;
  int deadline = WatchdogMin;
  int stage = 0;
  int started = 0;
  bit done_seen = 1'b0;
  bit finished = 1'b0;

  always @(posedge clk) cycle <= cycle + 1;

  // The two benches run side by side, so a bench that has finished stops
  // its watchdog while the other one is still running.
  always @(posedge clk) begin
    if (rst_n && !finished && cycle > deadline) begin
      $display("WATCHDOG: no completion by cycle %0d (job step %0d)", deadline, stage);
      $display("FAIL %s", NAME);
      $fatal(1);
    end
  end

  always @(posedge clk) begin
    if (hi_start) begin
      done_seen <= 1'b0;
    end else if (hi_done) begin
      done_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Reset and half-iteration start
  // ==========================================================================

  task automatic reset();
    rst_n     = 1'b0;
    code      = '0;
    hi_start  = 1'b0;
    hi_cfg    = '0;
    hi_hold   = 1'b0;
    hi_cancel = 1'b0;
    in_valid  = 1'b0;
    in_step   = '0;
    in_meta   = '0;
    out_ready = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic start_half(bit dec2, bit first, int n, int window, int prologue, int scale,
                            bit held = 1'b0);
    @(negedge clk);
    hi_cfg.dec2      = dec2;
    hi_cfg.first     = first;
    hi_cfg.n_couples = ALC_COUNT_W'(n);
    hi_cfg.window64  = (window == 64);
    hi_cfg.prologue  = 7'(prologue);
    hi_cfg.scale     = ALC_SCALE_W'(scale);
    hi_start         = 1'b1;
    hi_hold          = held;
    started          = cycle;
    @(negedge clk);
    hi_start = 1'b0;
    deadline = cycle + WatchdogMin + 30 * (n + window + prologue);
  endtask

  task automatic wait_done();
    while (!done_seen) @(negedge clk);
  endtask

  // ==========================================================================
  // Step handshakes, driven and sampled on the falling edge
  // ==========================================================================

  // The prologue steps carry random metadata because alc_siso must not
  // write back any result of the prologue.
  task automatic drive_inputs(tb_siso_ref model, alc_step_in_t steps[], alc_step_meta_t metas[],
                              int n, int prologue, bit first, int in_gap);
    int lead = first ? prologue : 0;
    int k = 0;
    bit fire = 1'b0;
    in_valid = 1'b0;
    while (1) begin
      @(negedge clk);
      if (fire) k++;
      if (k == n + lead) begin
        in_valid = 1'b0;
        break;
      end
      if (!in_valid || fire) begin
        if (rnd_range(0, 99) < in_gap) begin
          in_valid = 1'b0;
        end else if (k < lead) begin
          in_valid = 1'b1;
          in_step  = steps[model.position(k - lead)];
          in_meta  = alc_step_meta_t'(rnd());
        end else begin
          in_valid = 1'b1;
          in_step  = steps[k-lead];
          in_meta  = metas[k-lead];
        end
      end
      fire = in_valid && in_ready;
    end
  endtask

  alc_step_out_t results[$];

  task automatic collect_outputs(int n, int out_stall);
    int            k = 0;
    bit            fire = 1'b0;
    alc_step_out_t seen;
    results.delete();
    out_ready = 1'b0;
    while (k < n) begin
      @(negedge clk);
      if (fire) begin
        results.push_back(seen);
        k++;
      end
      out_ready = (rnd_range(0, 99) >= out_stall);
      fire      = out_valid && out_ready && (k < n);
      seen      = out_data;
    end
    out_ready = 1'b0;
  endtask

endmodule
