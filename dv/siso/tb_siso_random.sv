// ============================================================================
// tb_siso_random.sv : alc_siso on random steps against the reference
// ============================================================================

module tb_siso_random (
  output bit done_o,
  output bit pass_o
);

  import alc_pkg::*;
  import tb_siso_ref_pkg::*;

  localparam int DvbFeedback = 5;
  localparam int DvbY = 13;
  localparam int DvbW = 9;
  localparam int DoneMargin = 24;
  localparam int WatchdogMin = 4000;

  // channel and a-priori stimulus kinds
  localparam int KindUniform = 0;
  localparam int KindCoded = 1;
  localparam int KindSaturated = 2;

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

  int unsigned seed_state = 32'h1234_5678;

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

  function automatic int clamp(int x, int limit);
    return (x > limit) ? limit : (x < -limit) ? -limit : x;
  endfunction

  // ==========================================================================
  // Job list
  // ==========================================================================

  typedef struct {
    int n;
    int window;
    int prologue;
    int halves;
    int in_gap;
    int out_stall;
    int kind;
    bit dvb;
  } job_t;

  job_t       jobs         [$];
  int         cancels;
  tb_siso_ref model;

  int         errors;
  int         checked;
  int         cycle;
  int         limit_errors;

  int         deadline;
  int         stage;
  bit         done_seen;

  always @(posedge clk) cycle <= cycle + 1;

  // a hung half-iteration fails the test
  always @(posedge clk) begin
    if (rst_n && cycle > deadline) begin
      $display("WATCHDOG: no completion by cycle %0d (job step %0d)", deadline, stage);
      $display("FAIL alc_siso random steps");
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

  function automatic job_t make_job(int n, int window, int prologue, int halves, int in_gap,
                                    int out_stall, int kind, bit dvb);
    job_t job;
    job.n         = n;
    job.window    = window;
    job.prologue  = prologue;
    job.halves    = halves;
    job.in_gap    = in_gap;
    job.out_stall = out_stall;
    job.kind      = kind;
    job.dvb       = dvb;
    return job;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  alc_step_in_t   steps[];
  alc_step_meta_t metas[];
  int             chan [2 ][][4];

  // channel values of one decoder: a, b, y, w
  task automatic make_channel(int d, job_t job);
    int state;
    int bits  [4];
    int amp;
    chan[d] = new[job.n];
    state   = rnd_range(0, 7);
    amp     = rnd_range(6, 20);
    for (int i = 0; i < job.n; i++) begin
      int z = rnd_range(0, 3);
      bits[0] = (z >> 1) & 1;
      bits[1] = z & 1;
      bits[2] = model.parity_bit(state, z, model.y_taps);
      bits[3] = model.parity_bit(state, z, model.w_taps);
      state   = model.next_state(state, z);
      for (int k = 0; k < 4; k++) begin
        case (job.kind)
          KindCoded: begin
            chan[d][i][k] = clamp(((bits[k] != 0) ? -amp : amp) + rnd_range(-18, 18), 31);
          end
          KindSaturated: chan[d][i][k] = coin() ? 31 : -31;
          default:       chan[d][i][k] = rnd_range(-31, 31);
        endcase
      end
    end
  endtask

  // a-priori values follow the previous half-iteration where it exists
  task automatic make_steps(int h, job_t job, alc_step_out_t previous[$]);
    int d = (h - 1) % 2;
    int prior           [];
    steps = new[job.n];
    metas = new[job.n];
    prior = new[job.n * 3];
    foreach (prior[k]) prior[k] = 0;
    if (h > 1) begin
      foreach (previous[k]) begin
        int i = int'(previous[k].meta.addr) % job.n;
        prior[3*i]   = int'(previous[k].la);
        prior[3*i+1] = int'(previous[k].lb);
        prior[3*i+2] = int'(previous[k].lc);
      end
    end
    for (int i = 0; i < job.n; i++) begin
      steps[i].a = alc_chan_t'(chan[d][i][0]);
      steps[i].b = alc_chan_t'(chan[d][i][1]);
      steps[i].y = alc_chan_t'(chan[d][i][2]);
      steps[i].w = alc_chan_t'(chan[d][i][3]);
      if (h == 1) begin
        steps[i].la = '0;
        steps[i].lb = '0;
        steps[i].lc = '0;
      end else if (job.kind == KindSaturated) begin
        steps[i].la = coin() ? 8'sd127 : -8'sd127;
        steps[i].lb = coin() ? 8'sd127 : -8'sd127;
        steps[i].lc = coin() ? 8'sd127 : -8'sd127;
      end else if (job.kind == KindUniform && coin()) begin
        steps[i].la = alc_llr_t'(rnd_range(-127, 127));
        steps[i].lb = alc_llr_t'(rnd_range(-127, 127));
        steps[i].lc = alc_llr_t'(rnd_range(-127, 127));
      end else begin
        steps[i].la = alc_llr_t'(prior[3*i]);
        steps[i].lb = alc_llr_t'(prior[3*i+1]);
        steps[i].lc = alc_llr_t'(prior[3*i+2]);
      end
      // the address names the position so the next half-iteration finds it
      metas[i].addr    = ALC_INDEX_W'(i + job.n * rnd_range(0, (2048 / job.n) - 1));
      metas[i].swap    = coin();
      metas[i].nat_res = ALC_RES_W'(rnd_range(0, 7));
      metas[i].ord_res = ALC_RES_W'(rnd_range(0, 7));
    end
  endtask

  // ==========================================================================
  // Drivers, sampled on the falling edge
  // ==========================================================================

  task automatic drive_inputs(job_t job, bit first);
    int total = job.n + (first ? job.prologue : 0);
    int k = 0;
    bit fire = 1'b0;
    in_valid = 1'b0;
    while (1) begin
      @(negedge clk);
      if (fire) k++;
      if (k == total) begin
        in_valid = 1'b0;
        break;
      end
      if (!in_valid || fire) begin
        if (rnd_range(0, 99) < job.in_gap) begin
          in_valid = 1'b0;
        end else begin
          int i = (first && k < job.prologue) ? model.position(
              k - job.prologue
          ) : k - (first ? job.prologue : 0);
          in_valid = 1'b1;
          in_step  = steps[i];
          in_meta  = (first && k < job.prologue) ? alc_step_meta_t'(rnd()) : metas[i];
        end
      end
      fire = in_valid && in_ready;
    end
  endtask

  task automatic check_outputs(job_t job, int h, ref alc_step_out_t got[$]);
    int            k = 0;
    bit            fire = 1'b0;
    alc_step_out_t seen;
    got.delete();
    out_ready = 1'b0;
    while (k < job.n) begin
      @(negedge clk);
      if (fire) begin
        if (seen !== model.expected[k]) begin
          errors++;
          if (errors <= 10) begin
            $display("MISMATCH h=%0d n=%0d result %0d", h, job.n, k);
            $display("  got      addr=%0d la=%0d lb=%0d lc=%0d dec=%0d", int'(seen.meta.addr),
                     int'(seen.la), int'(seen.lb), int'(seen.lc), int'(seen.decision));
            $display("  expected addr=%0d la=%0d lb=%0d lc=%0d dec=%0d",
                     int'(model.expected[k].meta.addr), int'(model.expected[k].la),
                     int'(model.expected[k].lb), int'(model.expected[k].lc),
                     int'(model.expected[k].decision));
          end
        end
        checked++;
        got.push_back(seen);
        k++;
      end
      out_ready = (rnd_range(0, 99) >= job.out_stall);
      fire      = out_valid && out_ready && (k < job.n);
      seen      = out_data;
    end
    out_ready = 1'b0;
  endtask

  // ==========================================================================
  // Cancelled attempts
  // ==========================================================================

  // Starts the half-iteration, feeds it for a while and cancels it. A held
  // attempt must leave every carry and boundary as it was, so the real run
  // that follows still matches the reference. An attempt without the hold
  // is made only before a first half-iteration, which reads no carry.
  task automatic cancelled_attempt(job_t job, bit dec2, bit first, bit held, int scale);
    int run_cycles;
    int waited;
    run_cycles = rnd_range(0, job.n + job.window + 40);
    deadline   = cycle + WatchdogMin + 30 * (job.n + job.window + job.prologue);
    @(negedge clk);
    hi_cfg.dec2      = dec2;
    hi_cfg.first     = first;
    hi_cfg.n_couples = ALC_COUNT_W'(job.n);
    hi_cfg.window64  = (job.window == 64);
    hi_cfg.prologue  = 7'(job.prologue);
    hi_cfg.scale     = ALC_SCALE_W'(scale);
    hi_start         = 1'b1;
    hi_hold          = held;
    @(negedge clk);
    hi_start = 1'b0;
    fork
      begin
        drive_inputs(job, first);
      end
      begin
        repeat (run_cycles) begin
          @(negedge clk);
          out_ready = coin();
          if (held && out_valid) begin
            $display("HOLD: output during a held attempt");
            errors++;
          end
        end
      end
    join_any
    disable fork;
    hi_cancel = 1'b1;
    @(negedge clk);
    hi_cancel = 1'b0;
    hi_hold   = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    waited    = 0;
    while (!idle) begin
      @(negedge clk);
      if (out_valid) begin
        $display("CANCEL: output after the cancel");
        errors++;
      end
      waited++;
      if (waited > 100) begin
        $display("CANCEL: not idle 100 cycles after the cancel");
        errors++;
        break;
      end
    end
    if (done_seen && hi_done) begin
      $display("CANCEL: done after the cancel");
      errors++;
    end
    cancels++;
  endtask

  // ==========================================================================
  // Half-iterations
  // ==========================================================================

  task automatic run_job(int index, job_t job);
    alc_step_out_t previous         [$];
    alc_step_out_t got              [$];
    int            fb = DvbFeedback;
    int            yt = DvbY;
    int            wt = DvbW;
    if (!job.dvb) begin
      fb = rnd_range(0, 7);
      yt = rnd_range(1, 15);
      wt = rnd_range(0, 15);
    end
    code          = '0;
    code.fb_taps  = 3'(fb);
    code.y_taps   = 4'(yt);
    code.w_taps   = 4'(wt);
    code.window64 = (job.window == 64);
    code.prologue = 7'(job.prologue);
    model.set_job(fb, yt, wt, job.n, job.window, job.prologue);
    make_channel(0, job);
    make_channel(1, job);

    for (int h = 1; h <= job.halves; h++) begin
      bit    first = (h <= 2);
      bit    dec2 = (h % 2 == 0);
      int    scale = rnd_range(0, 31);
      int    start;
      int    spent;
      int    bound;
      string note;

      make_steps(h, job, previous);
      model.run(dec2, first, scale, steps, metas);

      if (rnd_range(0, 99) < 40) begin
        cancelled_attempt(job, dec2, first, 1'b1, scale);
      end else if (first && rnd_range(0, 99) < 40) begin
        cancelled_attempt(job, dec2, first, 1'b0, scale);
      end
      if (model.bound_errors != 0) begin
        $display("REFERENCE: candidate set without a modulo maximum (job %0d h=%0d)", index, h);
        errors++;
      end

      @(negedge clk);
      hi_cfg.dec2      = dec2;
      hi_cfg.first     = first;
      hi_cfg.n_couples = ALC_COUNT_W'(job.n);
      hi_cfg.window64  = (job.window == 64);
      hi_cfg.prologue  = 7'(job.prologue);
      hi_cfg.scale     = ALC_SCALE_W'(scale);
      hi_start         = 1'b1;
      start            = cycle;
      @(negedge clk);
      hi_start = 1'b0;

      stage    = 100 * index + h;
      deadline = cycle + WatchdogMin + 30 * (job.n + job.window + job.prologue);
      fork
        drive_inputs(job, first);
        check_outputs(job, h, got);
      join
      while (!done_seen) @(negedge clk);
      spent   = cycle - start;

      bound   = job.n + job.window + DoneMargin + (first ? job.prologue : 0);
      note = (job.in_gap == 0 && job.out_stall == 0) ? "" : " (with back-pressure)";
      $display("job %0d h=%0d dec%0d n=%0d w=%0d lp=%0d first=%0d: %0d cycles, n+w+lp=%0d, d=%0d%s",
               index, h, dec2 + 1, job.n, job.window, job.prologue, first, spent,
               job.n + job.window + (first ? job.prologue : 0),
               spent - (job.n + job.window + (first ? job.prologue : 0)), note);
      if (job.in_gap == 0 && job.out_stall == 0 && spent > bound) begin
        $display("CYCLES: job %0d h=%0d took %0d cycles, bound %0d", index, h, spent, bound);
        limit_errors++;
      end
      previous = got;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    done_o       = 1'b0;
    pass_o       = 1'b0;
    rst_n        = 1'b0;
    hi_start     = 1'b0;
    hi_hold      = 1'b0;
    hi_cancel    = 1'b0;
    cancels      = 0;
    hi_cfg       = '0;
    in_valid     = 1'b0;
    in_step      = '0;
    in_meta      = '0;
    out_ready    = 1'b0;
    code         = '0;
    cycle        = 0;
    deadline     = WatchdogMin;
    stage        = 0;
    done_seen    = 1'b0;
    errors       = 0;
    checked      = 0;
    limit_errors = 0;
    model        = new();

    jobs.push_back(make_job(48, 32, 64, 6, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(48, 64, 64, 4, 20, 30, KindUniform, 1'b1));
    jobs.push_back(make_job(64, 32, 64, 4, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(65, 64, 16, 4, 10, 10, KindUniform, 1'b1));
    jobs.push_back(make_job(97, 32, 0, 4, 0, 0, KindSaturated, 1'b1));
    jobs.push_back(make_job(100, 32, 16, 4, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(100, 64, 64, 4, 25, 40, KindSaturated, 1'b0));
    jobs.push_back(make_job(752, 32, 64, 4, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(752, 64, 64, 4, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(752, 32, 16, 4, 15, 50, KindUniform, 1'b1));
    jobs.push_back(make_job(2048, 32, 64, 3, 0, 0, KindCoded, 1'b1));
    jobs.push_back(make_job(2048, 64, 1, 3, 0, 0, KindSaturated, 1'b0));
    jobs.push_back(make_job(48, 64, 0, 3, 0, 0, KindUniform, 1'b1));
    jobs.push_back(make_job(63, 32, 64, 4, 0, 0, KindCoded, 1'b0));
    jobs.push_back(make_job(49, 32, 64, 3, 10, 10, KindSaturated, 1'b1));
    for (int r = 0; r < 6; r++) begin
      automatic int lp_pick = rnd_range(0, 3);
      jobs.push_back(make_job(
                     rnd_range(
                         48, 2048
                     ),
                     coin() ? 64 : 32,
                     (lp_pick == 0) ? 0 : (lp_pick == 1) ? 16 : (lp_pick == 2) ? 64 : rnd_range(
                         0, 64
                     ),
                     rnd_range(
                         2, 5
                     ),
                     (r % 2 == 1) ? 20 : 0,
                     (r % 2 == 1) ? 30 : 0,
                     rnd_range(
                         0, 2
                     ),
                     (r % 3) == 0
                     ));
    end

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    foreach (jobs[j]) begin
      run_job(j, jobs[j]);
    end

    repeat (10) @(negedge clk);
    $display("checked %0d results, %0d mismatches, %0d cycle-bound misses, %0d cancels", checked,
             errors, limit_errors, cancels);
    if (cancels == 0) begin
      $display("no cancelled attempt was made");
      errors++;
    end
    pass_o = (errors == 0) && (limit_errors == 0);
    $display("%s alc_siso random steps", pass_o ? "PASS" : "FAIL");
    done_o = 1'b1;
  end

endmodule
