// ============================================================================
// tb_siso_model.sv : alc_siso in the core's loop against the C model
// ============================================================================

module tb_siso_model (
  output bit done_o,
  output bit pass_o
);

  import alc_pkg::*;
  import alc_dpi_pkg::*;
  import tb_siso_ref_pkg::*;

  localparam int Amplitude = 10;
  localparam int Noise = 20;

  // DVB-RCS circulation rows 1 to 6 (decoder specification, section 8)
  localparam int Circ[7][8] = '{
      '{0, 0, 0, 0, 0, 0, 0, 0},
      '{0, 6, 4, 2, 7, 1, 3, 5},
      '{0, 3, 7, 4, 5, 6, 2, 1},
      '{0, 5, 3, 6, 2, 7, 1, 4},
      '{0, 4, 1, 5, 6, 2, 7, 3},
      '{0, 2, 5, 7, 1, 3, 4, 6},
      '{0, 7, 6, 1, 3, 4, 5, 2}
  };

  tb_siso_bench #(
    .SEED(32'h0BAD_5EED),
    .NAME("alc_siso against the C model")
  ) u_bench ();

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // ==========================================================================
  // Job state, as the core keeps it
  // ==========================================================================

  typedef struct {
    int n;
    int p0;
    int p1;
    int p2;
    int p3;
    int window;
    int prologue;
    int iterations;
    int in_gap;
    int out_stall;
  } job_t;

  chandle         model_job;
  tb_siso_ref     reference;
  int             chan       []   [6];
  int             q          [4 ];
  int             perm       [];
  int             scales     [16];
  int             ext1       []   [3];
  int             ext2       []   [3];
  alc_step_in_t   steps      [];
  alc_step_meta_t metas      [];

  int             errors;
  int             ref_errors;
  int             checked;
  int             nonzero;

  function automatic job_t make_job(int n, int p0, int p1, int p2, int p3, int window, int prologue,
                                    int iterations, int in_gap, int out_stall);
    job_t job;
    job.n          = n;
    job.p0         = p0;
    job.p1         = p1;
    job.p2         = p2;
    job.p3         = p3;
    job.window     = window;
    job.prologue   = prologue;
    job.iterations = iterations;
    job.in_gap     = in_gap;
    job.out_stall  = out_stall;
    return job;
  endfunction

  // DVB-RCS permutation with random parameters that validation accepts. The
  // circulation table has no row for N a multiple of the period 7.
  function automatic job_t random_job();
    int n;
    int p0;
    do begin
      n = 4 * u_bench.rnd_range(12, 512);
    end while (n % 7 == 0);
    do begin
      p0 = u_bench.rnd_range(1, n - 1) | 1;
    end while (gcd(p0, n / 4) != 1);
    return make_job(n, p0, 4 * u_bench.rnd_range(0, 63), 4 * u_bench.rnd_range(0, 63),
                    4 * u_bench.rnd_range(0, 63), u_bench.coin() ? 64 : 32,
                    u_bench.rnd_range(0, 64), u_bench.rnd_range(1, 3), u_bench.coin() ? 20 : 0,
                    u_bench.coin() ? 30 : 0);
  endfunction

  // ==========================================================================
  // Model set-up and channel values
  // ==========================================================================

  task automatic setup_model(job_t job);
    int status;
    int n = job.n;
    model_job = alc_dpi_new();
    q[0]      = 1 % n;
    q[1]      = (1 + n / 2 + job.p1) % n;
    q[2]      = (1 + job.p2) % n;
    q[3]      = (1 + n / 2 + job.p3) % n;

    alc_dpi_prof_set(model_job, "enabled", 0, 1);
    alc_dpi_prof_set(model_job, "fb_taps", 0, 'h5);
    alc_dpi_prof_set(model_job, "y_taps", 0, 'hD);
    alc_dpi_prof_set(model_job, "w_taps", 0, 'h9);
    alc_dpi_prof_set(model_job, "period", 0, 7);
    alc_dpi_prof_set(model_job, "swap_en", 0, 1);
    alc_dpi_prof_set(model_job, "window", 0, job.window);
    alc_dpi_prof_set(model_job, "prologue", 0, job.prologue);
    alc_dpi_prof_set(model_job, "p0", 0, job.p0 % n);
    for (int r = 0; r < 4; r++) alc_dpi_prof_set(model_job, "q", r, q[r]);
    for (int i = 0; i < 16; i++) begin
      scales[i] = u_bench.rnd_range(8, 16);
      alc_dpi_prof_set(model_job, "scale", i, scales[i]);
    end
    alc_dpi_prof_set(model_job, "mask_period", 0, 1);
    for (int s = 0; s < 6; s++) alc_dpi_prof_set(model_job, "mask_bits", s, 1);
    for (int row = 1; row < 7; row++) begin
      for (int s = 0; s < 8; s++) alc_dpi_prof_set(model_job, "circ", row * 8 + s, Circ[row][s]);
    end
    alc_dpi_prof_set(model_job, "circ_valid", 0, 'h7E);
    alc_dpi_prof_set(model_job, "crc_len", 0, 0);

    alc_dpi_desc_set(model_job, "n", n);
    alc_dpi_desc_set(model_job, "profile", 0);
    alc_dpi_desc_set(model_job, "mask", 0);
    alc_dpi_desc_set(model_job, "iterations", job.iterations);
    alc_dpi_desc_set(model_job, "es_mode", 0);
    alc_dpi_desc_set(model_job, "llr_width", 6);
    alc_dpi_desc_set(model_job, "lsb_scale", 8);
    alc_dpi_desc_set(model_job, "replicas", 1);
    alc_dpi_desc_set(model_job, "reenc_mode", 0);

    // noisy codeword of random information
    for (int k = 0; k < n; k++) alc_dpi_info_set(model_job, k, u_bench.rnd_range(0, 3));
    status = alc_dpi_encode(model_job);
    chan   = new[n];
    for (int k = 0; k < n; k++) begin
      for (int s = 0; s < 6; s++) begin
        int v = (alc_dpi_cw(model_job, k, s) != 0) ? -Amplitude : Amplitude;
        v          = v + u_bench.rnd_range(-Noise, Noise);
        v          = (v > 31) ? 31 : (v < -31) ? -31 : v;
        chan[k][s] = v;
        alc_dpi_chan_set(model_job, k, s, v);
      end
    end

    status = status | alc_dpi_validate(model_job, 2048);
    if (status != 0) begin
      $display("SETUP: model rejected the job (status %0d, n=%0d)", status, n);
      errors++;
    end
    void'(alc_dpi_decode(model_job));

    perm = new[n];
    for (int j = 0; j < n; j++) perm[j] = (job.p0 * j + q[j%4]) % n;
    ext1 = new[n];
    ext2 = new[n];
  endtask

  // step inputs in the decoder's orientation
  task automatic make_steps(job_t job, int h);
    bit dec2 = (h % 2 == 0);
    steps = new[job.n];
    metas = new[job.n];
    for (int i = 0; i < job.n; i++) begin
      int k = dec2 ? perm[i] : i;
      bit swap = dec2 && (i % 2 == 0);
      int llr                         [3];
      if (h == 1) begin
        llr = '{0, 0, 0};
      end else if (dec2 && swap) begin
        llr = '{ext1[k][1], ext1[k][0], ext1[k][2]};
      end else if (dec2) begin
        llr = ext1[k];
      end else begin
        llr = ext2[k];
      end
      steps[i].a       = alc_chan_t'(swap ? chan[k][1] : chan[k][0]);
      steps[i].b       = alc_chan_t'(swap ? chan[k][0] : chan[k][1]);
      steps[i].y       = alc_chan_t'(dec2 ? chan[i][4] : chan[k][2]);
      steps[i].w       = alc_chan_t'(dec2 ? chan[i][5] : chan[k][3]);
      steps[i].la      = alc_llr_t'(llr[0]);
      steps[i].lb      = alc_llr_t'(llr[1]);
      steps[i].lc      = alc_llr_t'(llr[2]);
      metas[i].addr    = ALC_INDEX_W'(k);
      metas[i].swap    = swap;
      metas[i].nat_res = '0;
      metas[i].ord_res = '0;
    end
  endtask

  // write-back as the core does it, then compare with the model
  function automatic void check_results(job_t job, int h);
    bit dec2 = (h % 2 == 0);
    foreach (u_bench.results[k]) begin
      alc_step_out_t seen = u_bench.results[k];
      int            addr = int'(seen.meta.addr);
      int            word                        [3];
      int            dec;
      if (seen !== reference.expected[k]) ref_errors++;
      if (dec2 && seen.meta.swap) begin
        word = '{int'(seen.lb), int'(seen.la), int'(seen.lc)};
        dec  = 2 * int'(seen.decision[0]) + int'(seen.decision[1]);
      end else begin
        word = '{int'(seen.la), int'(seen.lb), int'(seen.lc)};
        dec  = int'(seen.decision);
      end
      if (word[0] != 0 || word[1] != 0 || word[2] != 0) nonzero++;
      if (dec2) ext2[addr] = word;
      else ext1[addr] = word;
      for (int l = 0; l < 3; l++) begin
        int expect_llr = alc_dpi_ext(model_job, h, addr, l);
        if (word[l] != expect_llr) begin
          errors++;
          if (errors <= 10) begin
            $display("MISMATCH n=%0d h=%0d addr=%0d llr %0d: got %0d, model %0d", job.n, h, addr,
                     l, word[l], expect_llr);
          end
        end
      end
      if (dec != alc_dpi_dec(model_job, h, addr)) begin
        errors++;
        if (errors <= 10) begin
          $display("MISMATCH n=%0d h=%0d addr=%0d decision: got %0d, model %0d", job.n, h, addr,
                   dec, alc_dpi_dec(model_job, h, addr));
        end
      end
      checked++;
    end
  endfunction

  task automatic run_job(int index, job_t job);
    setup_model(job);
    u_bench.code          = '0;
    u_bench.code.fb_taps  = 3'b101;
    u_bench.code.y_taps   = 4'b1101;
    u_bench.code.w_taps   = 4'b1001;
    u_bench.code.period   = 3'd7;
    u_bench.code.swap_en  = 1'b1;
    u_bench.code.window64 = (job.window == 64);
    u_bench.code.prologue = 7'(job.prologue);
    reference.set_job(5, 13, 9, job.n, job.window, job.prologue);

    for (int h = 1; h <= 2 * job.iterations; h++) begin
      bit first = (h <= 2);
      bit dec2 = (h % 2 == 0);
      int scale = scales[(h-1)/2];

      make_steps(job, h);
      reference.run(dec2, first, scale, steps, metas);

      u_bench.stage = 100 * index + h;
      u_bench.start_half(dec2, first, job.n, job.window, job.prologue, scale);
      fork
        u_bench.drive_inputs(reference, steps, metas, job.n, job.prologue, first, job.in_gap);
        u_bench.collect_outputs(job.n, job.out_stall);
      join
      u_bench.wait_done();
      check_results(job, h);
    end
    $display("job %0d n=%0d p0=%0d w=%0d lp=%0d iterations=%0d: %0d mismatches so far", index,
             job.n, job.p0, job.window, job.prologue, job.iterations, errors);
    alc_dpi_free(model_job);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  job_t jobs[$];

  initial begin
    done_o     = 1'b0;
    pass_o     = 1'b0;
    errors     = 0;
    ref_errors = 0;
    checked    = 0;
    nonzero    = 0;
    reference  = new();

    jobs.push_back(make_job(48, 11, 24, 0, 24, 32, 64, 3, 0, 0));
    jobs.push_back(make_job(48, 11, 24, 0, 24, 64, 16, 2, 20, 30));
    jobs.push_back(make_job(752, 19, 376, 224, 600, 32, 64, 3, 0, 0));
    jobs.push_back(make_job(752, 19, 376, 224, 600, 64, 0, 2, 0, 0));
    for (int r = 0; r < 4; r++) jobs.push_back(random_job());

    u_bench.reset();

    foreach (jobs[j]) run_job(j, jobs[j]);

    repeat (10) @(negedge u_bench.clk);
    $display("checked %0d results against the model, %0d with a nonzero LLR", checked, nonzero);
    $display("%0d mismatches with the model, %0d with the reference", errors, ref_errors);
    pass_o = (errors == 0) && (ref_errors == 0) && (2 * nonzero > checked);
    $display("%s alc_siso against the C model", pass_o ? "PASS" : "FAIL");
    u_bench.finished = 1'b1;
    done_o = 1'b1;
  end

endmodule
