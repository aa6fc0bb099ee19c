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
    .abort_i           (vif.abort),
    .half_state_o      (vif.port_half_state),
    .load_ptr_o        (vif.load_ptr),
    .dec_ptr_o         (vif.dec_ptr),
    .drain_ptr_o       (vif.drain_ptr),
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

  assign vif.half_state[0] = u_dut.half_state[0];
  assign vif.half_state[1] = u_dut.half_state[1];
  assign vif.half_tag[0]   = u_dut.u_ctrl.ctx_q[0].tag;
  assign vif.half_tag[1]   = u_dut.u_ctrl.ctx_q[1].tag;
  assign vif.crc_hold      = u_dut.hi_hold;
  assign vif.crc_check     = u_dut.u_ctrl.engine_q == 2'd3;  // EngCheck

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

  function automatic void add_seeded(core_job job, int unsigned seed);
    core_rng rng;
    rng = new(seed);
    if (!job.prepare(rng, int'(MAX_COUPLES))) begin
      env.errors++;
    end
    env.add(job);
  endfunction

  function automatic core_job crc_job(string name, int n, int iterations, int mode, int len);
    core_job job;
    job = new_job(name, n, env.rng.chance(50) ? 64 : 32, env.rng.range(0, 64), iterations);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.random_scale(env.rng);
    for (int i = 0; i < ALC_MAX_ITER; i++) begin
      job.scale[i] = env.rng.range(10, 16);
    end
    job.es_mode = mode;
    job.random_crc(env.rng, len);
    return job;
  endfunction

  // the same job with early stop off and with a CRC that never passes
  core_job budget_off[$];
  core_job budget_crc[$];

  function automatic void add_budget(int n, int iterations);
    core_job off;
    core_job crc;
    off = crc_job($sformatf("budget_off_%0d", n), n, iterations, ALC_ES_OFF, 32);
    off.window   = 32;
    off.prologue = 32;
    off.crc_fill = 1'b0;
    add_seeded(off, 99);
    crc = new_job($sformatf("budget_crc_%0d", n), off.n, 32, 32, iterations);
    crc.fb_taps    = off.fb_taps;
    crc.y_taps     = off.y_taps;
    crc.w_taps     = off.w_taps;
    crc.period     = off.period;
    crc.swap_en    = off.swap_en;
    crc.p0         = off.p0;
    crc.q          = off.q;
    crc.scale      = off.scale;
    crc.circ       = off.circ;
    crc.circ_valid = off.circ_valid;
    crc.crc_len    = 32;
    crc.crc_poly   = off.crc_poly;
    crc.crc_init   = off.crc_init;
    crc.es_mode    = ALC_ES_CRC;
    add_seeded(crc, 99);
    if (crc.half_iters != 2 * iterations) begin
      env.fail($sformatf("%s: the CRC passes, the test needs all half-iterations", crc.name));
    end
    budget_off.push_back(off);
    budget_crc.push_back(crc);
  endfunction

  function automatic void jobs_crc();
    core_job job;
    int      lengths[4] = '{8, 16, 24, 32};

    // noiseless frames stop after the first half-iteration
    foreach (lengths[i]) begin
      job = crc_job($sformatf("crc%0d_first", lengths[i]), env.rng.range(48, int'(MAX_COUPLES)),
                    4, (i % 2 == 0) ? ALC_ES_CRC : ALC_ES_EITHER, lengths[i]);
      job.noiseless = 1'b1;
      job.amplitude = 20;
      add_job(job);
      if (job.half_iters != 1) begin
        env.fail($sformatf("%s: model stops after %0d half-iterations, the test needs 1",
                           job.name, job.half_iters));
      end
    end

    // no convergence by the last half-iteration
    for (int i = 0; i < 2; i++) begin
      job = crc_job($sformatf("crc_not_converged_%0d", i), env.rng.range(100, 300), 2,
                    (i == 0) ? ALC_ES_CRC : ALC_ES_EITHER, 32);
      job.amplitude = 3;
      job.noise     = 14;
      add_job(job);
      if (job.status != ALC_ST_NOT_CONVERGED || job.half_iters != 4) begin
        env.fail($sformatf("%s: model status 0x%02x after %0d half-iterations, not the corner",
                           job.name, job.status, job.half_iters));
      end
    end

    // mildly noisy frames in every mode, CRC profile present
    for (int i = 0; i < 16; i++) begin
      int mode;
      mode = (i % 4 == 0) ? ALC_ES_STABLE : (i % 4 == 1) ? ALC_ES_OFF :
             (i % 2 == 0) ? ALC_ES_CRC : ALC_ES_EITHER;
      job = crc_job($sformatf("crc_mode%0d_%0d", mode, i), env.rng.range(48, int'(MAX_COUPLES)),
                    env.rng.range(2, 6), mode, lengths[i%4]);
      job.amplitude = env.rng.range(7, 12);
      job.noise     = env.rng.range(6, 11);
      add_job(job);
    end

    // cycle cost of the hold, same stimulus twice
    if (MAX_COUPLES >= 752) begin
      add_budget(752, 6);
    end
    add_budget(int'(MAX_COUPLES), 3);
  endfunction

  // The hold after a decoder-1 half-iteration is zero. After a decoder-2
  // half-iteration it is at most ceil(N/16) - W cycles.
  function automatic void check_budget();
    foreach (budget_off[i]) begin
      core_job off;
      core_job crc;
      int      allowed;
      int      total;
      off     = budget_off[i];
      crc     = budget_crc[i];
      allowed = (off.n + 15) / 16 - off.window;
      allowed = (allowed > 0) ? allowed : 0;
      total   = 0;
      for (int h = 1; h <= 2 * off.iterations; h++) begin
        int extra;
        int limit;
        extra = crc.hi_cycles[h] - off.hi_cycles[h];
        limit = (h % 2 == 1 && h > 1) ? allowed : 0;
        total += extra;
        $display("budget: N %0d W %0d half-iteration %0d, %0d cycles off, %0d with CRC, %0d allowed",
                 off.n, off.window, h, off.hi_cycles[h], crc.hi_cycles[h], limit);
        if (extra > limit) begin
          env.fail($sformatf("budget: N %0d half-iteration %0d costs %0d cycles more", off.n, h,
                             extra));
        end
      end
      $display("budget: N %0d W %0d, %0d half-iterations, %0d cycles of hold in all", off.n,
               off.window, 2 * off.iterations, total);
    end
  endfunction

  function automatic void jobs_abort();
    core_job         job;
    alc_half_state_e plans[$];

    plans = '{ALC_HALF_DECODING, ALC_HALF_READY, ALC_HALF_LOADING, ALC_HALF_DECODED,
              ALC_HALF_DRAINING, ALC_HALF_DECODING, ALC_HALF_READY, ALC_HALF_DECODING,
              ALC_HALF_LOADING, ALC_HALF_DECODING, ALC_HALF_DRAINING, ALC_HALF_DECODING};
    foreach (plans[i]) begin
      int mode;
      mode = (i % 3 == 0) ? ALC_ES_CRC : (i % 3 == 1) ? ALC_ES_OFF : ALC_ES_EITHER;
      // a long job in front lets the next one wait in READY
      job = crc_job($sformatf("before_%0d", i), env.rng.range(200, int'(MAX_COUPLES)), 3, mode, 16);
      job.amplitude = 10;
      job.noise     = (i % 2 == 0) ? 6 : 10;
      add_job(job);
      job = crc_job($sformatf("abort_%s_%0d", plans[i].name(), i),
                    env.rng.range(48, 200), 3, mode, 16);
      job.amplitude  = 10;
      job.noise      = (i % 2 == 0) ? 10 : 6;
      job.abort_plan = plans[i];
      // an abort right after a start meets the CRC hold
      job.abort_delay = (plans[i] == ALC_HALF_DECODING && i % 2 == 1) ? 300 : 0;
      add_job(job);
      job.abort_half_iter = env.rng.range(1, (job.half_iters > 0) ? job.half_iters : 1);
    end
    // abort during the CRC check that follows the last half-iteration
    job = crc_job("abort_in_check", env.rng.range(200, int'(MAX_COUPLES)), 1, ALC_ES_CRC, 24);
    job.amplitude      = 3;
    job.noise          = 14;
    job.abort_plan     = ALC_HALF_DECODING;
    job.abort_in_check = 1'b1;
    add_job(job);
    add_random("after_aborts", env.rng.range(48, int'(MAX_COUPLES)), 2);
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
  // Half-iteration cycle bound
  // ==========================================================================

  localparam int unsigned CycleMargin = 24;

  function automatic void jobs_cycles();
    core_job job;

    job = new_job("cycles_n48", 48, 32, 64, 2);
    job.set_dvbrcs(24, 0, 24, 11);
    add_job(job);

    job = new_job("cycles_n64", 64, 32, 64, 2);
    job.random_code(env.rng);
    job.random_perm(env.rng);
    job.random_scale(env.rng);
    add_job(job);

    job = new_job("cycles_n752", 752, 32, 64, 2);
    job.set_dvbrcs(376, 224, 600, 19);
    add_job(job);
  endfunction

  // The first half-iteration of each decoder also runs both prologues.
  function automatic void check_cycles();
    foreach (env.jobs[i]) begin
      core_job job;
      job = env.jobs[i];
      for (int h = 1; h <= job.half_iters; h++) begin
        int allowed;
        allowed = job.n + job.window + ((h <= 2) ? job.prologue : 0) + int'(CycleMargin);
        $display("cycles: %s N %0d W %0d Lp %0d half-iteration %0d, %0d cycles, %0d allowed",
                 job.name, job.n, job.window, job.prologue, h, job.hi_cycles[h], allowed);
        if (job.hi_cycles[h] <= 0 || job.hi_cycles[h] > allowed) begin
          env.fail($sformatf("%s: half-iteration %0d took %0d cycles, bound %0d", job.name, h,
                             job.hi_cycles[h], allowed));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Abort windows
  // ==========================================================================

  // Each case sweeps the clock edge at which abort_i of one half first rises
  // over WinFirst to WinLast cycles around an event of job X, seen on the
  // ports: the last extrinsic write of a half-iteration, the hi_start_o of a
  // decoder-2 pass, the edge Lp + N cycles after the hi_start_o of a
  // decoder-1 pass (its last step fed, the set-up of the permutation for
  // decoder 2 about to start), or the first cycle in which X's half is FREE
  // again after X was aborted and drained. A calibration run without that
  // abort gives the edge of the event, and every run starts from reset with
  // the same jobs and no random gaps, so it meets the event at the same edge.
  // The victim is X itself (dec), Y loaded and waiting in the other half
  // (ready), Y still loading there (load), or Z, dispatched into the half
  // that X's abort freed (new). Every job must end as the scoreboard and the
  // model expect: ABORTED when the abort met it LOADING, READY or DECODING,
  // and bit-exact otherwise.
  localparam int WinFirst = -4;
  localparam int WinLast = 12;
  localparam longint unsigned WinWatchdog = 60_000;

  core_job win_x;
  core_job win_y;
  core_job win_z;

  // results of the last run
  longint  wr_anchor;
  int      wr_state;
  bit      wr_raised;
  bit      wr_follow;
  bit      wr_aborted;
  bit      wr_pre_aborted;
  longint  wr_z_disp;

  // totals
  int      win_errors;
  int      win_runs;
  int      win_states[8];
  int      win_absent;
  int      win_in_hold;
  int      win_in_check;
  int      win_follow;

  // X decodes two iterations; Y waits in the other half, loaded or still
  // loading one couple in four cycles; Z is dispatched as soon as a half is
  // free. In CRC mode the CRC of X never passes, so all four half-iterations
  // run, each followed by a CRC pass.
  function automatic core_window_env window_env(int unsigned seed, bit crc, bit slow_y);
    core_window_env w;
    w     = new(vif, seed);
    env   = w;
    win_x = new_job("x", env.rng.range(80, 128), env.rng.chance(50) ? 64 : 32,
                    env.rng.range(16, 64), 2);
    win_x.random_code(env.rng);
    win_x.random_perm(env.rng);
    win_x.random_scale(env.rng);
    win_x.amplitude = 9;
    win_x.noise     = 8;
    if (crc) begin
      win_x.es_mode = ALC_ES_CRC;
      win_x.random_crc(env.rng, 16);
      win_x.crc_fill = 1'b0;
    end
    add_job(win_x);
    if (win_x.half_iters != 4) begin
      w.fail($sformatf("x: the model runs %0d half-iterations, the test needs 4",
                       win_x.half_iters));
    end
    if (slow_y) begin
      win_y = new_job("y_slow", env.rng.range(400, 500), 32, env.rng.range(0, 64), 1);
      win_y.load_pace = 8;
    end else begin
      win_y = new_job("y", env.rng.range(48, 64), 32, env.rng.range(0, 64), 1);
    end
    win_y.random_code(env.rng);
    win_y.random_perm(env.rng);
    add_job(win_y);
    win_z = new_job("z", env.rng.range(48, 96), env.rng.chance(50) ? 64 : 32,
                    env.rng.range(0, 64), 1);
    win_z.random_code(env.rng);
    win_z.random_perm(env.rng);
    add_job(win_z);
    return w;
  endfunction

  // One run. The victim is X (dec), Y (ready or load) or Z (new). With pre,
  // X is first aborted one cycle after its event pre_ev of half-iteration
  // pre_h. Without calibrate, the victim's abort is planned at anchor +
  // offset.
  task automatic window_run(int unsigned seed, bit crc, win_event_e ev, int h, bit pre,
                            win_event_e pre_ev, int pre_h, string victim, bit calibrate,
                            longint anchor, int offset);
    core_window_env w;
    win_point       seen;
    win_point       fixed;
    win_point       pre_point;
    core_job        target;
    w = window_env(seed, crc, victim == "load");
    if (pre) begin
      pre_point = w.watch(win_x, pre_ev, pre_h);
      w.plan(win_x, pre_point, 1);
    end
    seen   = w.watch(win_x, ev, h);
    target = (victim == "dec") ? win_x : (victim == "new") ? win_z : win_y;
    if (!calibrate) begin
      fixed       = new(win_x, ev, h);
      fixed.cycle = anchor;
      w.plan(target, fixed, offset);
    end
    w.run(WinWatchdog);
    wr_anchor = seen.cycle;
    // Z in the half of X after the first abort, or in the half of the victim
    begin
      core_job first;
      first     = (pre || calibrate) ? win_x : target;
      wr_follow = first != win_z && w.half_of.exists(first.id) && w.half_of.exists(win_z.id) &&
          w.half_of[first.id] == w.half_of[win_z.id];
    end
    wr_pre_aborted = win_x.aborted;
    wr_z_disp = w.disp_edge.exists(win_z.id) ? w.disp_edge[win_z.id] : -1;
    if (!calibrate) begin
      wr_raised  = w.plan_raised[w.plan_raised.size()-1];
      wr_state   = target.abort_seen;
      wr_aborted = target.aborted;
      // the event comes before an abort after it, so it must not move
      if (offset >= 1 && seen.cycle != anchor) begin
        w.fail($sformatf("%s of x at edge %0d, calibrated at %0d", seen.name(), seen.cycle,
                         anchor));
      end
      win_runs++;
      win_in_hold += w.abort_in_hold;
      win_in_check += w.abort_in_check;
    end
    win_errors += w.errors;
    w.release_models();
  endtask

  task automatic window_case(int unsigned seed, bit crc, win_event_e ev, int h, bit pre,
                             win_event_e pre_ev, int pre_h, string victim);
    win_point point;
    win_point pre_point;
    string    name;
    longint   anchor;
    int       states[8];
    int       absent;
    int       aborted;
    int       follow;
    int       pre_missed;
    int       first;
    int       last;
    point = new(null, ev, h);
    name  = point.name();
    if (pre) begin
      pre_point = new(null, pre_ev, pre_h);
      name      = {name, " after abort at ", pre_point.name(), "+1"};
    end
    name = {crc ? "crc " : "", name, " ", victim};

    $display("window %s: calibration", name);
    window_run(seed, crc, ev, h, pre, pre_ev, pre_h, victim, 1'b1, 0, 0);
    anchor = wr_anchor;
    if (pre) begin
      $display("window %s: X's half FREE at edge %0d, Z dispatched at edge %0d", name, anchor,
               wr_z_disp);
    end
    if (anchor < 0) begin
      win_errors++;
      $display("ERROR window %s: the event was not seen in the calibration run", name);
      return;
    end

    foreach (states[i]) states[i] = 0;
    absent     = 0;
    aborted    = 0;
    follow     = 0;
    pre_missed = 0;
    first      = WinFirst;
    last       = WinLast;
    // Z holds the freed half only from its dispatch on, so its aborts start
    // one cycle after it
    if (victim == "new") begin
      if (wr_z_disp < 0) begin
        win_errors++;
        $display("ERROR window %s: Z was not dispatched in the calibration run", name);
        return;
      end
      first = int'(wr_z_disp - anchor) + 1;
      last  = first + WinLast - 1;
    end
    for (int k = first; k <= last; k++) begin
      $display("window %s: offset %0d, edge %0d", name, k, anchor + k);
      window_run(seed, crc, ev, h, pre, pre_ev, pre_h, victim, 1'b0, anchor, k);
      if (!wr_raised || wr_state < 0) begin
        absent++;
      end else begin
        states[wr_state]++;
        win_states[wr_state]++;
      end
      aborted += wr_aborted ? 1 : 0;
      if (pre) begin
        if (!wr_pre_aborted) pre_missed++;
        if (wr_follow) follow++;
      end else if (wr_aborted && wr_follow) begin
        follow++;
      end
    end
    win_absent += absent;
    win_follow += follow;
    $display("window %s: event at edge %0d, %0d offsets, %0d aborted, %0d not held", name, anchor,
             last - first + 1, aborted, absent);
    $display("window %s: victim seen LOADING %0d READY %0d DECODING %0d DECODED %0d DRAINING %0d",
             name, states[ALC_HALF_LOADING], states[ALC_HALF_READY], states[ALC_HALF_DECODING],
             states[ALC_HALF_DECODED], states[ALC_HALF_DRAINING]);
    $display("window %s: Z in the aborted half in %0d runs", name, follow);

    // the sweep must reach the state that the victim names
    begin
      alc_half_state_e need;
      need = (victim == "dec") ? ALC_HALF_DECODING :
             (victim == "ready") ? ALC_HALF_READY : ALC_HALF_LOADING;
      if (states[need] == 0) begin
        win_errors++;
        $display("ERROR window %s: no abort met the victim in %s", name, need.name());
      end
    end
    if (victim == "dec" && follow == 0) begin
      win_errors++;
      $display("ERROR window %s: Z never took the aborted half", name);
    end
    if (pre && (pre_missed != 0 || follow != last - first + 1)) begin
      win_errors++;
      $display("ERROR window %s: X not aborted in %0d runs, Z in its half in %0d of %0d", name,
               pre_missed, follow, last - first + 1);
    end
  endtask

  task automatic run_windows(bit crc, int unsigned seed);
    string       victims     [3] = '{"dec", "ready", "load"};
    string       victims_free[3] = '{"ready", "load", "new"};
    int unsigned s;
    s = seed * 1000;
    foreach (victims[v]) begin
      window_case(s + 1, crc, WIN_EXT_END, 1, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 2, crc, WIN_EXT_END, 2, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 3, crc, WIN_EXT_END, 4, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 4, crc, WIN_DEC2_START, 2, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 5, crc, WIN_DEC2_START, 4, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 6, crc, WIN_FETCH_END, 1, 1'b0, WIN_EXT_END, 0, victims[v]);
      window_case(s + 7, crc, WIN_FETCH_END, 3, 1'b0, WIN_EXT_END, 0, victims[v]);
      s += 10;
    end
    foreach (victims_free[v]) begin
      window_case(s + 1, crc, WIN_FREE, 0, 1'b1, WIN_EXT_END, 1, victims_free[v]);
      window_case(s + 2, crc, WIN_FREE, 0, 1'b1, WIN_DEC2_START, 2, victims_free[v]);
      window_case(s + 3, crc, WIN_FREE, 0, 1'b1, WIN_FETCH_END, 1, victims_free[v]);
      window_case(s + 4, crc, WIN_FREE, 0, 1'b1, WIN_FETCH_END, 3, victims_free[v]);
      s += 10;
    end
    $display("windows: %0d runs, aborts first seen in LOADING %0d, READY %0d, DECODING %0d,",
             win_runs, win_states[ALC_HALF_LOADING], win_states[ALC_HALF_READY],
             win_states[ALC_HALF_DECODING]);
    $display("windows: DECODED %0d, DRAINING %0d, on no half %0d, in a CRC hold %0d,",
             win_states[ALC_HALF_DECODED], win_states[ALC_HALF_DRAINING], win_absent, win_in_hold);
    $display("windows: %0d in the final CRC check", win_in_check);
    $display("windows: %0d runs with Z in the aborted half", win_follow);
  endtask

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

    if (test == "abort_window" || test == "abort_window_crc") begin
      run_windows(test == "abort_window_crc", seed);
      if (win_errors == 0) begin
        $display("PASS tb_core %s seed %0d MAX_COUPLES %0d: %0d runs", test, seed, MAX_COUPLES,
                 win_runs);
        $finish(0);
      end else begin
        $display("FAIL tb_core %s seed %0d MAX_COUPLES %0d: %0d errors", test, seed, MAX_COUPLES,
                 win_errors);
        $fatal(1);
      end
      // $finish takes effect once this process waits
      @(posedge clk);
    end

    env = new(vif, seed);
    if (test == "small") begin
      jobs_small();
    end else if (test == "crc") begin
      jobs_crc();
    end else if (test == "abort") begin
      jobs_abort();
    end else if (test == "large") begin
      jobs_large();
      env.trace_cycles = 1'b1;
    end else if (test == "cycles") begin
      jobs_cycles();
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

    if (test == "crc") begin
      int last_pass;
      last_pass = 0;
      foreach (env.jobs[i]) begin
        if (env.jobs[i].crc_mode() && env.jobs[i].status == ALC_ST_OK &&
            env.jobs[i].half_iters == 2 * env.jobs[i].iterations &&
            !(env.jobs[i].es_mode == ALC_ES_EITHER &&
              env.jobs[i].model_stable(env.jobs[i].half_iters))) begin
          last_pass++;
        end
      end
      $display("%0d jobs passed the CRC check after the last half-iteration", last_pass);
      check_budget();
      if (env.cancels == 0) begin
        env.fail("no half-iteration was cancelled");
      end
    end
    if (test == "cycles") begin
      check_cycles();
    end
    if (test == "abort") begin
      alc_half_state_e states[5] = '{ALC_HALF_LOADING, ALC_HALF_READY, ALC_HALF_DECODING,
                                     ALC_HALF_DECODED, ALC_HALF_DRAINING};
      $display("aborts in a CRC hold: %0d, in the final CRC check: %0d", env.abort_in_hold,
               env.abort_in_check);
      if (env.abort_in_hold == 0 || env.abort_in_check == 0) begin
        env.fail("no abort met a CRC hold or the final CRC check");
      end
      foreach (states[i]) begin
        $display("aborts seen in %s: %0d", states[i].name(), env.abort_hits[states[i]]);
        if (env.abort_hits[states[i]] == 0) begin
          env.fail($sformatf("no abort hit a half in %s", states[i].name()));
        end
      end
    end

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
      $display("%0d cancelled half-iterations, %0d stable stops", env.cancels, env.stable_stops);
      foreach (env.jobs[i]) begin
        $display("job %s: N %0d, mode %0d, %0d half-iterations, status 0x%02x%s",
                 env.jobs[i].name, env.jobs[i].n, env.jobs[i].es_mode, env.jobs[i].half_iters,
                 env.jobs[i].status, env.jobs[i].aborted ? ", aborted" : "");
      end
      $finish(0);
    end else begin
      $display("FAIL tb_core %s seed %0d MAX_COUPLES %0d: %0d errors", test, seed, MAX_COUPLES,
               env.errors);
      $fatal(1);
    end
  end

endmodule
