// ============================================================================
// tb_tests_cov.svh : top-level tests added for cover points
// ============================================================================

class tb_tests_cov extends tb_tests;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Early stop by stability
  // ==========================================================================

  // Noiseless jobs stop at half-iteration 2, the first chance of the
  // stability rule. The noisy jobs sweep the noise so that some of them
  // settle only at their last half-iteration and some never do.
  task test_early_stop();
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);

    for (int j = 0; j < 48; j++) begin
      tb_job job;
      job            = env.new_job(0, 48);
      job.mask       = 0;
      job.iterations = 2 + j % 3;
      job.es_mode    = ALC_ES_STABLE;
      job.llr_width  = 6;
      job.lsb_scale  = 8;
      job.replicas   = 1;
      job.reenc_mode = ALC_REENC_OFF;
      job.stim       = (j % 8 == 0) ? TB_STIM_NOISELESS : TB_STIM_NOISY;
      job.noise      = 16 + (j * 7) % 80;
      env.prepare(job);
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_idle();
  endtask

  // ==========================================================================
  // Masks that transmit nothing
  // ==========================================================================

  // Buffers that no AXI4 request may touch, and the LLR read beats of cores
  longint unsigned quiet_lo[$];
  longint unsigned quiet_hi[$];
  string           quiet_name[$];
  int              quiet_hits;
  longint          core_read_beats;

  function void add_quiet(string name, longint unsigned lo, longint unsigned bytes);
    quiet_name.push_back(name);
    quiet_lo.push_back(lo);
    quiet_hi.push_back(lo + bytes);
  endfunction

  function void check_quiet(string kind, int id, longint unsigned addr, int beats);
    foreach (quiet_lo[i]) begin
      if (addr < quiet_hi[i] && addr + 16 * beats > quiet_lo[i]) begin
        quiet_hits++;
        tb_error($sformatf("%s id %0d at %h, %0d beats, touches %s", kind, id, addr, beats,
                           quiet_name[i]));
      end
    end
  endfunction

  // Every read and write request on the AXI4 manager port
  task quiet_watch();
    forever begin
      @(posedge cif.clk_i);
      if (!cif.rst_n) continue;
      if (env.mem.vif.arvalid && env.mem.vif.arready) begin
        check_quiet("AR", int'(env.mem.vif.arid), longint'(env.mem.vif.araddr),
                    int'(env.mem.vif.arlen) + 1);
        if (env.mem.vif.arid != 0) core_read_beats += longint'(env.mem.vif.arlen) + 1;
      end
      if (env.mem.vif.awvalid && env.mem.vif.awready) begin
        check_quiet("AW", int'(env.mem.vif.awid), longint'(env.mem.vif.awaddr),
                    int'(env.mem.vif.awlen) + 1);
      end
    end
  endtask

  // Masks 3 to 5 transmit nothing: period 1 with every pattern clear, period
  // 5 with only the pattern bits at or above PERIOD set, which no phase
  // reaches (interface section 7.1), and period 32 with every pattern clear.
  function void set_silent_masks(tb_profile prof);
    int unsigned high;
    high = 32'hFFFF_FFE0;
    prof.set_mask(3, 1, 0, 0, 0, 0, 0, 0);
    prof.set_mask(4, 5, high, high, high, high, high, high);
    prof.set_mask(5, ALC_MASK_LEN, 0, 0, 0, 0, 0, 0);
  endfunction

  // A job whose mask transmits nothing. Interface sections 7.1 and 9.1 give
  // its LLR streams zero beats, read by no request, and a punctured codeword
  // zero beats as well. Every channel value is zero (decoder section 3.1),
  // so no position can differ from its received sign (section 7.3).
  function tb_job zero_job(int p, int mask, int replicas, int reenc_mode, int es_mode);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    job.mask       = mask;
    job.iterations = $urandom_range(3, 1);
    job.es_mode    = es_mode;
    if (job.prof.crc_len == 0 && es_mode >= ALC_ES_CRC) job.es_mode = ALC_ES_STABLE;
    job.llr_width  = $urandom_range(8, 4);
    job.lsb_scale  = $urandom_range(63, 1);
    job.replicas   = replicas;
    job.reenc_mode = reenc_mode;
    job.stim       = TB_STIM_NOISY;
    if (!job.sends_nothing()) tb_error($sformatf("mask %0d of profile %0d transmits", mask, p));
    return job;
  endfunction

  function void check_zero_model(tb_job job, int expect_status = ALC_ST_OK);
    int code_expected;
    code_expected = (job.reenc_mode == ALC_REENC_MOTHER) ?
                    16 * ((ALC_NUM_STREAMS * job.n_couples + 127) / 128) : 0;
    if (expect_status != ALC_ST_OK) begin
      if (job.exp_status != expect_status) begin
        tb_error($sformatf("zero-beat %s: model status %02h, expected %02h", job.describe(),
                           job.exp_status, expect_status));
      end
      return;
    end
    if (!job.accepted() || job.stream_bytes != 0 || job.exp_rec[2][31:16] != 0 ||
        job.exp_rec[2][5:0] == 0 || job.dec_bytes != 16 * ((2 * job.n_couples + 127) / 128) ||
        job.code_bytes != code_expected) begin
      tb_error($sformatf({"zero-beat %s: model status %02h, %0d stream bytes, %0d channel",
                          " errors, %0d half-iterations, %0d decision and %0d code bytes"},
                         job.describe(), job.exp_status, job.stream_bytes,
                         job.exp_rec[2][31:16], job.exp_rec[2][5:0], job.dec_bytes,
                         job.code_bytes));
    end
  endfunction

  // Keeps the buffers of a zero-beat job quiet: each replica's allocation and
  // a punctured codeword's.
  function void watch_zero_job(tb_job job, longint unsigned bytes);
    for (int r = 0; r < job.replicas; r++) begin
      add_quiet($sformatf("LLR replica %0d of zero-beat tag %0h", r, job.tag), job.llr_addr[r],
                bytes);
    end
    if (job.reenc_mode == ALC_REENC_PUNCTURE) begin
      add_quiet($sformatf("punctured codeword of zero-beat tag %0h", job.tag), job.code_addr,
                bytes);
    end
  endfunction

  task test_zero_llr();
    tb_profile       prof;
    tb_job           zero_jobs[$];
    longint unsigned expect_beats;
    longint unsigned top;
    int              first_job;
    int              ring;
    int              seen[3][2];
    tb_job           job;

    quiet_hits      = 0;
    core_read_beats = 0;
    expect_beats    = 0;
    first_job       = env.sb.done.size();
    top             = longint'(1) << env.address_width;
    fork
      quiet_watch();
    join_none

    // DVB-RCS at N = 48, a profile with a CRC at the build's largest N, and
    // two random profiles at a small and a middle N. Masks 0 to 2 are the
    // standard masks of the ordinary jobs.
    prof = new();
    prof.set_dvb_rcs(48);
    set_silent_masks(prof);
    env.program_profile(0, prof);
    prof = new();
    do prof.set_random(env.max_couples, env.max_couples);
    while (prof.n_couples != env.max_couples || prof.crc_len == 0);
    set_silent_masks(prof);
    env.program_profile(1, prof);
    prof = new();
    prof.set_random($urandom_range(63, 49), env.max_couples);
    set_silent_masks(prof);
    env.program_profile(2, prof);
    prof = new();
    prof.set_random($urandom_range(env.max_couples / 2, 64), env.max_couples);
    set_silent_masks(prof);
    env.program_profile(3, prof);
    tb_info($sformatf("zero_llr: N of profiles 0 to 3 = %0d, %0d, %0d and %0d, largest %0d",
                      env.profiles[0].n_couples, env.profiles[1].n_couples,
                      env.profiles[2].n_couples, env.profiles[3].n_couples, env.max_couples));

    // Per profile, one and several replicas with re-encoding off, at mother
    // rate and punctured, each beside an ordinary job on the same ring.
    ring = 0;
    for (int p = 0; p < 4; p++) begin
      for (int j = 0; j < 6; j++) begin
        int stream_guess;
        int replicas;
        replicas = (j < 3) ? 1 : 2 + (j + p) % 3;
        job = zero_job(p, 3 + (j + p) % 3, replicas, j % 3, (j + p) % 4);
        env.prepare(job);
        check_zero_model(job);
        stream_guess = (6 * job.n_couples * 8 + 127) / 128 * 16;
        watch_zero_job(job, stream_guess);
        seen[job.reenc_mode][replicas > 1]++;
        zero_jobs.push_back(job);
        env.submit(job, ring);

        job = env.new_job(p, env.profiles[p].n_couples);
        env.randomize_job(job);
        job.mask       = $urandom_range(2, 0);
        job.iterations = $urandom_range(3, 1);
        env.prepare(job);
        if (job.accepted()) expect_beats += job.replicas * ((job.stream_bytes + 15) / 16);
        env.submit(job, ring);
        ring = (ring + 1) % ALC_NUM_RINGS;
      end
    end
    env.wait_idle();

    // Zero-beat streams at the top of the address space. A start one beat
    // below 2^ADDR_WIDTH is a used address inside the range, and a start at
    // 2^ADDR_WIDTH is outside it (interface section 9.1, units section 4).
    job              = zero_job(0, 3, 2, ALC_REENC_PUNCTURE, ALC_ES_OFF);
    job.llr_addr[0]  = env.alloc(16);
    job.llr_addr[1]  = top - 16;
    job.dec_addr     = env.alloc(16);
    job.code_addr    = top - 32;
    env.prepare(job, 1'b1);
    check_zero_model(job);
    watch_zero_job(job, 16);
    seen[job.reenc_mode][1]++;
    zero_jobs.push_back(job);
    env.submit(job, 1);
    job = zero_job(0, 5, 1, ALC_REENC_OFF, ALC_ES_OFF);
    job.llr_addr[0] = top;
    job.dec_addr    = env.alloc(16);
    env.prepare(job, 1'b1);
    check_zero_model(job, ALC_ST_BAD_ADDRESS);
    add_quiet("LLR stream at 2^ADDR_WIDTH", top, 16);
    env.submit(job, 2);
    job = zero_job(0, 4, 1, ALC_REENC_PUNCTURE, ALC_ES_OFF);
    job.llr_addr[0] = env.alloc(16);
    job.dec_addr    = env.alloc(16);
    job.code_addr   = top;
    env.prepare(job, 1'b1);
    check_zero_model(job, ALC_ST_BAD_ADDRESS);
    watch_zero_job(job, 16);
    env.submit(job, 3);
    env.wait_idle();

    // Every zero-beat job was taken by a core and decoded, and the cores read
    // exactly the beats of the ordinary jobs.
    foreach (zero_jobs[i]) begin
      if (zero_jobs[i].core < 0 || zero_jobs[i].first_mon < 0) begin
        tb_error($sformatf("zero-beat tag %0h was not decoded by a core", zero_jobs[i].tag));
      end
    end
    if (core_read_beats != expect_beats) begin
      tb_error($sformatf("cores read %0d LLR beats, the ordinary jobs hold %0d", core_read_beats,
                         expect_beats));
    end
    for (int m = 0; m < 3; m++) begin
      tb_info($sformatf("zero-beat jobs, re-encoding mode %0d: %0d of one replica, %0d of more",
                        m, seen[m][0], seen[m][1]));
    end
    tb_info($sformatf("zero_llr: %0d zero-beat jobs decoded, %0d LLR beats read, %0d %s",
                      zero_jobs.size(), core_read_beats, quiet_hits,
                      "requests on their buffers"));
    check_cores_used(first_job);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "early_stop": begin
        start();
        test_early_stop();
        stop();
      end
      "zero_llr": begin
        start();
        test_zero_llr();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
