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

  // channel and a-priori stimulus kinds
  localparam int KindUniform = 0;
  localparam int KindCoded = 1;
  localparam int KindSaturated = 2;

  tb_siso_bench #(
    .SEED(32'h1234_5678),
    .NAME("alc_siso random steps")
  ) u_bench ();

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

  job_t       jobs[$];
  int         cancels;
  tb_siso_ref model;

  int         errors;
  int         checked;
  int         limit_errors;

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
    state   = u_bench.rnd_range(0, 7);
    amp     = u_bench.rnd_range(6, 20);
    for (int i = 0; i < job.n; i++) begin
      int z = u_bench.rnd_range(0, 3);
      bits[0] = (z >> 1) & 1;
      bits[1] = z & 1;
      bits[2] = model.parity_bit(state, z, model.y_taps);
      bits[3] = model.parity_bit(state, z, model.w_taps);
      state   = model.next_state(state, z);
      for (int k = 0; k < 4; k++) begin
        case (job.kind)
          KindCoded: begin
            chan[d][i][k] = clamp(((bits[k] != 0) ? -amp : amp) + u_bench.rnd_range(-18, 18), 31);
          end
          KindSaturated: chan[d][i][k] = u_bench.coin() ? 31 : -31;
          default:       chan[d][i][k] = u_bench.rnd_range(-31, 31);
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
        steps[i].la = u_bench.coin() ? 8'sd127 : -8'sd127;
        steps[i].lb = u_bench.coin() ? 8'sd127 : -8'sd127;
        steps[i].lc = u_bench.coin() ? 8'sd127 : -8'sd127;
      end else if (job.kind == KindUniform && u_bench.coin()) begin
        steps[i].la = alc_llr_t'(u_bench.rnd_range(-127, 127));
        steps[i].lb = alc_llr_t'(u_bench.rnd_range(-127, 127));
        steps[i].lc = alc_llr_t'(u_bench.rnd_range(-127, 127));
      end else begin
        steps[i].la = alc_llr_t'(prior[3*i]);
        steps[i].lb = alc_llr_t'(prior[3*i+1]);
        steps[i].lc = alc_llr_t'(prior[3*i+2]);
      end
      // the address names the position so the next half-iteration finds it
      metas[i].addr    = ALC_INDEX_W'(i + job.n * u_bench.rnd_range(0, (2048 / job.n) - 1));
      metas[i].swap    = u_bench.coin();
      metas[i].nat_res = ALC_RES_W'(u_bench.rnd_range(0, 7));
      metas[i].ord_res = ALC_RES_W'(u_bench.rnd_range(0, 7));
    end
  endtask

  function automatic void check_results(job_t job, int h);
    foreach (u_bench.results[k]) begin
      alc_step_out_t seen = u_bench.results[k];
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
    end
  endfunction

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
    run_cycles = u_bench.rnd_range(0, job.n + job.window + 40);
    u_bench.start_half(dec2, first, job.n, job.window, job.prologue, scale, held);
    fork
      begin
        u_bench.drive_inputs(model, steps, metas, job.n, job.prologue, first, job.in_gap);
      end
      begin
        repeat (run_cycles) begin
          @(negedge u_bench.clk);
          u_bench.out_ready = u_bench.coin();
          if (held && u_bench.out_valid) begin
            $display("HOLD: output during a held attempt");
            errors++;
          end
        end
      end
    join_any
    disable fork;
    u_bench.hi_cancel = 1'b1;
    @(negedge u_bench.clk);
    u_bench.hi_cancel = 1'b0;
    u_bench.hi_hold   = 1'b0;
    u_bench.in_valid  = 1'b0;
    u_bench.out_ready = 1'b0;
    waited            = 0;
    while (!u_bench.idle) begin
      @(negedge u_bench.clk);
      if (u_bench.out_valid) begin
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
    if (u_bench.done_seen && u_bench.hi_done) begin
      $display("CANCEL: done after the cancel");
      errors++;
    end
    cancels++;
  endtask

  // ==========================================================================
  // Half-iterations
  // ==========================================================================

  task automatic run_job(int index, job_t job);
    alc_step_out_t previous[$];
    int            fb = DvbFeedback;
    int            yt = DvbY;
    int            wt = DvbW;
    if (!job.dvb) begin
      fb = u_bench.rnd_range(0, 7);
      yt = u_bench.rnd_range(1, 15);
      wt = u_bench.rnd_range(0, 15);
    end
    u_bench.code          = '0;
    u_bench.code.fb_taps  = 3'(fb);
    u_bench.code.y_taps   = 4'(yt);
    u_bench.code.w_taps   = 4'(wt);
    u_bench.code.window64 = (job.window == 64);
    u_bench.code.prologue = 7'(job.prologue);
    model.set_job(fb, yt, wt, job.n, job.window, job.prologue);
    make_channel(0, job);
    make_channel(1, job);

    for (int h = 1; h <= job.halves; h++) begin
      bit    first = (h <= 2);
      bit    dec2 = (h % 2 == 0);
      int    scale = u_bench.rnd_range(0, 31);
      int    lead = first ? job.prologue : 0;
      int    spent;
      int    bound;
      string note;

      make_steps(h, job, previous);
      model.run(dec2, first, scale, steps, metas);

      if (u_bench.rnd_range(0, 99) < 40) begin
        cancelled_attempt(job, dec2, first, 1'b1, scale);
      end else if (first && u_bench.rnd_range(0, 99) < 40) begin
        cancelled_attempt(job, dec2, first, 1'b0, scale);
      end
      if (model.bound_errors != 0) begin
        $display("REFERENCE: candidate set without a modulo maximum (job %0d h=%0d)", index, h);
        errors++;
      end

      u_bench.stage = 100 * index + h;
      u_bench.start_half(dec2, first, job.n, job.window, job.prologue, scale);
      fork
        u_bench.drive_inputs(model, steps, metas, job.n, job.prologue, first, job.in_gap);
        u_bench.collect_outputs(job.n, job.out_stall);
      join
      u_bench.wait_done();
      spent = u_bench.cycle - u_bench.started;
      check_results(job, h);

      bound = job.n + job.window + DoneMargin + lead;
      note  = (job.in_gap == 0 && job.out_stall == 0) ? "" : " (with back-pressure)";
      $display("job %0d h=%0d dec%0d n=%0d w=%0d lp=%0d first=%0d: %0d cycles, n+w+lp=%0d, d=%0d%s",
               index, h, dec2 + 1, job.n, job.window, job.prologue, first, spent,
               job.n + job.window + lead, spent - (job.n + job.window + lead), note);
      if (job.in_gap == 0 && job.out_stall == 0 && spent > bound) begin
        $display("CYCLES: job %0d h=%0d took %0d cycles, bound %0d", index, h, spent, bound);
        limit_errors++;
      end
      previous = u_bench.results;
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    done_o       = 1'b0;
    pass_o       = 1'b0;
    cancels      = 0;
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
      automatic int lp_pick = u_bench.rnd_range(0, 3);
      automatic int n = u_bench.rnd_range(48, 2048);
      automatic int window = u_bench.coin() ? 64 : 32;
      automatic int prologue = (lp_pick == 0) ? 0 : (lp_pick == 1) ? 16 :
                               (lp_pick == 2) ? 64 : u_bench.rnd_range(0, 64);
      automatic int halves = u_bench.rnd_range(2, 5);
      automatic int kind = u_bench.rnd_range(0, 2);
      jobs.push_back(make_job(n, window, prologue, halves, (r % 2 == 1) ? 20 : 0,
                              (r % 2 == 1) ? 30 : 0, kind, (r % 3) == 0));
    end

    u_bench.reset();

    foreach (jobs[j]) begin
      run_job(j, jobs[j]);
    end

    repeat (10) @(negedge u_bench.clk);
    $display("checked %0d results, %0d mismatches, %0d cycle-bound misses, %0d cancels", checked,
             errors, limit_errors, cancels);
    if (cancels == 0) begin
      $display("no cancelled attempt was made");
      errors++;
    end
    pass_o = (errors == 0) && (limit_errors == 0);
    $display("%s alc_siso random steps", pass_o ? "PASS" : "FAIL");
    u_bench.finished = 1'b1;
    done_o = 1'b1;
  end

endmodule
