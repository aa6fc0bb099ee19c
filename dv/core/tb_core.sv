// ============================================================================
// tb_core.sv : alc_core unit testbench against the bit-true model
// ============================================================================

module tb_core;
  import alc_pkg::*;
  import core_tb_pkg::*;

  parameter int unsigned MAX_COUPLES = 512;

  localparam longint unsigned Watchdog = 3_000_000;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  core_tb_if vif (.clk_i(clk));

  alc_core #(
    .MAX_COUPLES(MAX_COUPLES)
) u_dut (
    .clk_i             (clk),
    .rst_ni            (vif.rst_ni),
    .disp_valid_i      (vif.disp_valid),
    .disp_ready_o      (vif.disp_ready),
    .disp_ctx_i        (vif.disp_ctx),
    .idle_o            (vif.idle),
    .busy_o            (vif.busy),
    .load_valid_o      (vif.load_valid),
    .load_ready_i      (vif.load_ready),
    .load_ctx_o        (vif.load_ctx),
    .load_we_i         (vif.load_we),
    .load_addr_i       (vif.load_addr),
    .load_sys_i        (vif.load_sys),
    .load_par2_i       (vif.load_par2),
    .load_done_i       (vif.load_done),
    .load_status_i     (vif.load_status),
    .hi_start_o        (vif.hi_start),
    .hi_dec2_o         (vif.hi_dec2),
    .hi_end_o          (vif.hi_end),
    .hi_last_o         (vif.hi_last),
    .dw_valid_o        (vif.dw_valid),
    .dw_bits_o         (vif.dw_bits),
    .dw_swap_o         (vif.dw_swap),
    .dw_nat_res_o      (vif.dw_nat_res),
    .dw_ord_res_o      (vif.dw_ord_res),
    .dec_ctx_o         (vif.dec_ctx),
    .drain_valid_o     (vif.drain_valid),
    .drain_ready_i     (vif.drain_ready),
    .drain_ctx_o       (vif.drain_ctx),
    .drain_status_o    (vif.drain_status),
    .drain_half_iters_o(vif.drain_half_iters),
    .drain_last_dec2_o (vif.drain_last_dec2),
    .drain_rd_i        (vif.drain_rd),
    .drain_nat_addr_i  (vif.drain_nat_addr),
    .drain_int_addr_i  (vif.drain_int_addr),
    .drain_nat_dec_o   (vif.drain_nat_dec),
    .drain_int_dec_o   (vif.drain_int_dec),
    .drain_sys_o       (vif.drain_sys),
    .drain_par2_o      (vif.drain_par2),
    .drain_done_i      (vif.drain_done),
    .mon_ext_we_o      (vif.mon_ext_we),
    .mon_ext_addr_o    (vif.mon_ext_addr),
    .mon_ext_data_o    (vif.mon_ext_data),
    .mon_dec_we_o      (vif.mon_dec_we),
    .mon_dec_addr_o    (vif.mon_dec_addr),
    .mon_dec_bits_o    (vif.mon_dec_bits),
    .mon_half_iter_o   (vif.mon_half_iter),
    .mon_tag_o         (vif.mon_tag)
  );

  // ==========================================================================
  // Decision-write port checks
  // ==========================================================================

  // The residues and swap flag that alc_enc_acc relies on are checked here
  // from the testbench's own arithmetic.
  core_env env;

  always @(posedge clk) begin
    if (vif.rst_ni && vif.dw_valid && env != null && env.by_tag.exists(vif.dec_ctx.tag)) begin
      core_job job;
      int      k;
      job = env.by_tag[vif.dec_ctx.tag];
      k   = int'(vif.mon_dec_addr);
      if (int'(vif.dw_nat_res) != k % job.period) begin
        env.fail($sformatf("%s: dw_nat_res %0d at k=%0d", job.name, vif.dw_nat_res, k));
      end
      if (vif.hi_dec2) begin
        int j;
        j = -1;
        for (int i = 0; i < job.n; i++) begin
          if (job.perm_addr[i] == k) begin
            j = i;
          end
        end
        if (int'(vif.dw_ord_res) != j % job.period) begin
          env.fail($sformatf("%s: dw_ord_res %0d at j=%0d", job.name, vif.dw_ord_res, j));
        end
        if (int'(vif.dw_swap) != ((job.swap_en != 0 && j % 2 == 0) ? 1 : 0)) begin
          env.fail($sformatf("%s: dw_swap %0d at j=%0d", job.name, vif.dw_swap, j));
        end
      end
    end
  end

  // ==========================================================================
  // Job lists
  // ==========================================================================

  function automatic core_job new_job(string name, int n, int window, int prologue, int iterations);
    core_job job;
    job            = new(env.id_base + env.jobs.size() + 1, name);
    job.n          = n;
    job.window     = window;
    job.prologue   = prologue;
    job.iterations = iterations;
    return job;
  endfunction

  function automatic void add_job(core_job job);
    if (!job.prepare(env.rng, int'(MAX_COUPLES))) begin
      env.errors++;
    end
    env.add(job);
  endfunction

  function automatic void add_random(string name, int n, int iterations);
    core_job job;
    job = new_job(name, n, env.rng.chance(50) ? 64 : 32, env.rng.range(0, 64), iterations);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.random_mask(env.rng);
    job.random_scale(env.rng);
    job.amplitude = env.rng.range(6, 14);
    job.noise     = env.rng.range(2, 12);
    if (env.rng.chance(30)) begin
      job.es_mode = ALC_ES_STABLE;
    end
    add_job(job);
  endfunction

  function automatic void jobs_small();
    core_job job;

    // DVB-RCS at the shortest size, prologue wrapping more than once
    job = new_job("dvb48_w64_lp64", 48, 64, 64, 4);
    job.set_dvbrcs(24, 0, 24, 11);
    add_job(job);

    // N = 64 with W = Lp = 64
    job = new_job("n64_w64_lp64", 64, 64, 64, 3);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.random_scale(env.rng);
    add_job(job);

    // noiseless codewords decode in one iteration
    for (int i = 0; i < 3; i++) begin
      job = new_job($sformatf("noiseless_%0d", i), env.rng.range(48, int'(MAX_COUPLES)),
                    (i == 0) ? 32 : 64, env.rng.range(0, 64), 1);
      job.random_code(env.rng);
      job.random_perm(env.rng);
      job.noiseless = 1'b1;
      job.amplitude = 20;
      add_job(job);
    end

    // no prologue, and N a multiple of W
    job = new_job("lp0_w32", 32 * env.rng.range(3, int'(MAX_COUPLES) / 32) - 31, 32, 0, 2);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    add_job(job);
    job = new_job("n256_w64", 256, 64, env.rng.range(1, 64), 2);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    add_job(job);

    // random sizes, short jobs
    add_random("rand_lt_w", env.rng.range(48, 63), 2);
    add_random("rand_mult4", 28 * env.rng.range(2, int'(MAX_COUPLES) / 28) + 4, 1);
    add_random("rand_odd", 2 * env.rng.range(24, int'(MAX_COUPLES) / 2 - 1) + 1, 2);
    add_random("rand_max", int'(MAX_COUPLES), 1);
    for (int i = 0; i < 24; i++) begin
      int iterations;
      iterations = env.rng.chance(80) ? env.rng.range(1, 3) : env.rng.range(4, 8);
      add_random($sformatf("rand_%0d", i), env.rng.range(48, int'(MAX_COUPLES)), iterations);
    end
    add_random("rand_iter16", env.rng.range(48, 80), 16);

    // load error skips decoding
    job = new_job("llr_read_err", env.rng.range(48, 100), 32, 16, 2);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.load_status = ALC_ST_LLR_READ_ERR;
    add_job(job);

    // stable early stop at high signal-to-noise
    job = new_job("stable_stop", env.rng.range(100, 300), 32, 32, 8);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.es_mode   = ALC_ES_STABLE;
    job.amplitude = 12;
    job.noise     = 4;
    add_job(job);

    // no convergence by the last half-iteration
    job = new_job("stable_not_converged", env.rng.range(100, 300), 64, 40, 2);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.es_mode   = ALC_ES_STABLE;
    job.amplitude = 3;
    job.noise     = 14;
    add_job(job);
  endfunction

  function automatic void jobs_reset(int count);
    for (int i = 0; i < count; i++) begin
      add_random($sformatf("reset_%0d", env.id_base + i), env.rng.range(200, int'(MAX_COUPLES)),
                 env.rng.range(2, 3));
    end
  endfunction

  function automatic void jobs_large();
    core_job job;

    // DVB-RCS reference size, rate 1/3, cycles printed
    job = new_job("dvb752_rate13", 752, 32, 64, 2);
    job.set_dvbrcs(376, 224, 600, 19);
    job.amplitude = 8;
    job.noise     = 8;
    add_job(job);

    // rate 4/5 puncturing
    job = new_job("dvb752_rate45", 752, 32, 64, 2);
    job.set_dvbrcs(376, 224, 600, 19);
    job.mask_period  = 4;
    job.mask_bits[0] = 32'hffff_ffff;
    job.mask_bits[1] = 32'hffff_ffff;
    job.mask_bits[2] = 32'h1;
    job.mask_bits[3] = 32'h0;
    job.mask_bits[4] = 32'h1;
    job.mask_bits[5] = 32'h0;
    job.amplitude    = 12;
    job.noise        = 5;
    add_job(job);

    // noiseless at the reference size
    job = new_job("dvb752_noiseless", 752, 64, 64, 1);
    job.set_dvbrcs(376, 224, 600, 19);
    job.noiseless = 1'b1;
    job.amplitude = 20;
    add_job(job);

    add_random("rand_2048", 2048, 1);
    add_random("rand_large", env.rng.range(1000, 2047), 1);
  endfunction

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    string       test;
    int unsigned seed;

    if (!$value$plusargs("test=%s", test)) begin
      test = "small";
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end

    env = new(vif, seed);
    if (test == "small") begin
      jobs_small();
    end else if (test == "large") begin
      jobs_large();
      env.trace_cycles = 1'b1;
    end else if (test == "reset") begin
      // reset in mid-traffic, then a fresh job list on the same core
      core_env first;
      first = env;
      jobs_reset(4);
      first.run_until(64'(first.rng.range(1500, 4000)));
      env         = new(vif, seed + 1);
      env.id_base = 100;
      env.errors  = first.errors;
      jobs_reset(3);
    end else begin
      $display("FAIL tb_core: unknown test %s", test);
      $finish(1);
    end

    env.run(Watchdog);

    // one half loads while the other decodes
    if (env.overlap_cycles == 0) begin
      env.fail("no load write overlapped a decode");
    end

    if (env.errors == 0) begin
      $display("PASS tb_core %s seed %0d MAX_COUPLES %0d: %0d jobs, %0d cycles", test, seed,
               MAX_COUPLES, env.jobs.size(), env.cycle);
      $display("checked %0d extrinsic words, %0d decisions, %0d drain reads", env.ext_checked,
               env.dec_checked, env.drain_checked);
      $display("%0d load writes overlapped a decode", env.overlap_cycles);
      foreach (env.jobs[i]) begin
        $display("job %s: N %0d, %0d half-iterations, status 0x%02x", env.jobs[i].name,
                 env.jobs[i].n, env.jobs[i].half_iters, env.jobs[i].status);
      end
      $finish(0);
    end else begin
      $display("FAIL tb_core %s seed %0d MAX_COUPLES %0d: %0d errors", test, seed, MAX_COUPLES,
               env.errors);
      $fatal(1);
    end
  end

endmodule
