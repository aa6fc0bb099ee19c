// ============================================================================
// tb_tests_spec_drain.svh : CRC stop, drain stress and end-of-job races
// ============================================================================

class tb_tests_spec_drain extends tb_tests_spec_trace;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // CRC stop at a chosen half-iteration
  // ==========================================================================

  // The CRC register is linear in its start value, so the start that clears
  // it after the decisions of half-iteration h is the register of those
  // decisions from zero, shifted back 2N times with no input. Each step
  // back needs bit 0 of the polynomial set.
  function int unsigned crc_start_for(tb_job job, int h);
    int unsigned keep;
    int unsigned c;
    int unsigned top;
    int          len;
    len  = job.prof.crc_len;
    top  = (len == 32) ? 32'hFFFF_FFFF : (32'h1 << len) - 1;
    keep = job.prof.crc_init;
    job.prof.crc_init = 0;
    c = spec_crc(job, h);
    job.prof.crc_init = keep;
    repeat (2 * job.n_couples) begin
      int unsigned f;
      f = c & 1;
      if (f != 0) c ^= job.prof.crc_poly & top;
      c = (c >> 1) | (f << (len - 1));
    end
    return c;
  endfunction

  function int first_stop(tb_job job);
    for (int h = 1; h <= 2 * job.iterations; h++) if (spec_stop(job, h)) return h;
    return 0;
  endfunction

  // Draws received values for one job shape, decoded with early stop off,
  // until a CRC start value gives the first stop of the specification at
  // half-iteration target (0 for none). A stop before the last
  // half-iteration also needs the next one to change a decision, so that
  // results kept from the cancelled half-iteration would show. Random
  // received values settle within a few iterations, so a late stop draws
  // noisy values near the edge of convergence instead.
  function tb_job crc_stop_job(tb_job shape, int target, string what);
    bit late;
    late = target > 8;
    for (int attempt = 0; attempt < (late ? 200 : 60); attempt++) begin
      tb_job job;
      int    last;
      job = codec_job(shape.profile, shape.n_couples, shape.mask, shape.iterations, ALC_ES_OFF,
                      shape.llr_width, shape.lsb_scale, shape.replicas, shape.reenc_mode,
                      (late || attempt % 3 == 0) ? TB_STIM_NOISY : TB_STIM_RANDOM,
                      late ? 40 + attempt % 60 : 48 + (attempt * 13) % 60);
      job.prof            = shape.prof;
      job.profile_enabled = 1'b1;
      env.prepare(job);
      if (!job.accepted()) begin
        tb_error($sformatf("%s: model rejects the job with %02h (%s)", what, job.exp_status,
                           job.describe()));
        return null;
      end

      last              = 2 * job.iterations;
      job.es_mode       = shape.es_mode;
      job.prof.crc_init = (target == 0) ? $urandom() : crc_start_for(job, target);
      if (first_stop(job) == target &&
          (target == 0 || target == last || !spec_stable(job, target + 1))) begin

        // the job's own mode
        job.prof.apply(job.h, 1'b1);
        alc_dpi_desc_set(job.h, "es_mode", job.es_mode);
        job.decode();
        if (int'(job.exp_rec[2][5:0]) != ((target == 0) ? last : target) ||
            job.exp_status != ((target == 0) ? ALC_ST_NOT_CONVERGED : ALC_ST_OK)) begin
          tb_error($sformatf("%s: model stops after %0d half-iterations with %02h", what,
                             job.exp_rec[2][5:0], job.exp_status));
        end
        check_job(job, what);
        if (verbose) tb_info($sformatf("%s found at draw %0d", what, attempt + 1));
        return job;
      end
      env.sb.release_job(job);
    end
    tb_error($sformatf("%s: no draw stops first at half-iteration %0d", what, target));
    return null;
  endfunction

  // Job shape j of the sweep, with a profile of its own in slot p
  function tb_job crc_shape(int j, int p, int iterations, int es_mode);
    int          lengths[4] = '{8, 16, 24, 32};
    int          n;
    int          top;
    tb_profile   prof;
    tb_job       shape;
    top = build_top_n();
    case (j % 6)
      0: n = ALC_MIN_COUPLES;
      1: n = top;
      2: n = 65;
      3: n = $urandom_range(top - 1, ALC_MIN_COUPLES + 1) | 1;
      4: n = $urandom_range(top - 1, ALC_MIN_COUPLES + 1) & ~1;
      default: n = top - 2;
    endcase

    // Long jobs stay short in N, but a stop at half-iteration 31 needs
    // enough couples for a decision to change after it.
    if (iterations > 4) n = (j % 2 == 0) ? ALC_MIN_COUPLES : top / 2;

    if (j % 3 == 2) begin
      prof = new();
      prof.set_random(n, top);
      prof.standard_masks();
      n = prof.n_couples;
    end else begin
      n    = dvb_top_n(n);
      prof = dvb_profile(n, j % 2 == 1);
    end

    // every iteration scaled apart, so late decisions keep moving
    if (iterations > 4) prof.scale = '{31, 0, 1, 30, 2, 29, 16, 15, 17, 8, 24, 3, 28, 4, 27, 5};
    prof.window64 = j % 2;
    prof.crc_len  = lengths[j%4];
    prof.crc_poly = $urandom() | 1;
    prof.crc_init = 0;

    shape = codec_job(p, n, j % 5, iterations, es_mode, (j % 4 < 2) ? 4 : 8,
                      (j % 4 < 2) ? 35 : 2, (j % 3 == 1) ? 2 : 1,
                      (j % 5 == 4) ? int'(ALC_REENC_OFF) : 1 + j % 2, TB_STIM_NOISY);
    shape.prof = prof;
    return shape;
  endfunction

  // Every first stop from half-iteration 1 to 6 of three iterations, and
  // none, under the CRC rule and under either rule, then both stops of one
  // iteration and the last two of sixteen. Received values settle long
  // before half-iteration 31, where the either rule would stop them by
  // stability, so the long jobs use the CRC rule. Each job has a profile of
  // its own, so a batch holds at most eight.
  task test_spec_crc_stop_each();
    int    iterations[$];
    int    modes[$];
    int    targets[$];
    int    reached[int];
    tb_job batch[$];
    for (int mode = ALC_ES_CRC; mode <= ALC_ES_EITHER; mode++) begin
      for (int target = 0; target <= 6; target++) begin
        iterations.push_back(3);
        modes.push_back(mode);
        targets.push_back(target);
      end
    end
    iterations.push_back(1);
    modes.push_back(ALC_ES_CRC);
    targets.push_back(1);
    iterations.push_back(1);
    modes.push_back(ALC_ES_EITHER);
    targets.push_back(2);
    iterations.push_back(ALC_MAX_ITER);
    modes.push_back(ALC_ES_CRC);
    targets.push_back(2 * ALC_MAX_ITER);
    iterations.push_back(ALC_MAX_ITER);
    modes.push_back(ALC_ES_CRC);
    targets.push_back(2 * ALC_MAX_ITER - 1);

    env.mem.set_random(60, 30, 200);
    env.mem.b_lat_min = 10;
    env.mem.b_lat_max = 400;

    foreach (targets[j]) begin
      tb_job shape;
      tb_job job;
      string what;
      int    p;
      p     = batch.size();
      shape = crc_shape(j, p, iterations[j], modes[j]);
      what  = $sformatf("%s stop %0d of %0d, N %0d, W %0d, %0d-bit, mask %0d",
                        (modes[j] == ALC_ES_CRC) ? "CRC" : "either", targets[j],
                        2 * iterations[j], shape.n_couples, shape.prof.window64 ? 64 : 32,
                        shape.llr_width, shape.mask);
      job = crc_stop_job(shape, targets[j], what);
      if (job != null) begin
        batch.push_back(job);
        reached[j] = 1;
        tb_info($sformatf("%s: CRC-%0d poly %h init %h, record %h %h", what, job.prof.crc_len,
                          job.prof.crc_poly, job.prof.crc_init, job.exp_rec[2], job.exp_rec[3]));
      end

      // a batch takes the profiles after the one before has finished
      if (batch.size() == ALC_NUM_PROFILES || j == targets.size() - 1) begin
        env.wait_idle();
        foreach (batch[b]) env.program_profile(b, batch[b].prof);
        foreach (batch[b]) env.submit(batch[b], $urandom_range(ALC_NUM_RINGS - 1, 0));
        batch.delete();
      end
    end
    env.wait_idle();
    tb_info($sformatf("spec_crc_stop_each: %0d of %0d stop cases decoded", reached.size(),
                      targets.size()));
  endtask

  // ==========================================================================
  // Drain under write backpressure
  // ==========================================================================

  string pattern_names[6] = '{
    "AW slow, W beats ahead of their address",
    "W slow",
    "write responses held to eight outstanding",
    "long stalls on every channel",
    "slow write responses, data seen only with them",
    "one-cycle memory"
  };

  // Pattern -1 restores the default memory.
  function void write_pattern(int pattern);
    env.mem.set_random(70, 20, 120);
    env.mem.b_lat_min    = 0;
    env.mem.b_lat_max    = 0;
    env.mem.b_hold       = 0;
    env.mem.b_hold_max   = 0;
    env.mem.stall_max    = 0;
    env.mem.stall_permil = 0;
    env.mem.commit_at_b  = 1'b0;
    case (pattern)
      0: begin
        env.mem.aw_ready_pct = 6;
        env.mem.w_ready_pct  = 100;
      end
      1: begin
        env.mem.aw_ready_pct = 100;
        env.mem.w_ready_pct  = 6;
      end
      2: begin
        env.mem.b_hold     = ALC_MAX_WR_OUT;
        env.mem.b_hold_max = 300;
        env.mem.b_gap_pct  = 60;
      end
      3: begin
        env.mem.stall_max    = 150;
        env.mem.stall_permil = 15;
      end
      4: begin
        env.mem.commit_at_b = 1'b1;
        env.mem.b_lat_min   = 100;
        env.mem.b_lat_max   = 600;
      end
      5: env.mem.set_fixed(1);
      default: ;
    endcase
  endfunction

  // A DVB-RCS profile whose permutation holds for every N that is not a
  // multiple of 4 and shares no factor with P0, because its four Q values
  // are equal.
  function tb_profile drain_profile(int p0, int q, bit window64);
    tb_profile prof;
    prof = dvb_profile(ALC_MIN_COUPLES, 1'b0);
    prof.p0       = p0;
    prof.q        = '{q, q, q, q};
    prof.window64 = window64;
    prof.crc_len  = 16;
    prof.crc_poly = 32'h0000_1021;
    prof.crc_init = 32'h0000_FFFF;
    return prof;
  endfunction

  // Largest N at or below n that profile p accepts
  function int drain_n(int p, int n);
    tb_profile prof;
    prof = env.profiles[p];
    while (n % 4 == 0 || tb_profile::gcd(prof.p0, n) != 1 ||
           ((prof.circ_valid >> (n % prof.period)) & 1) == 0) begin
      n--;
    end
    return n;
  endfunction

  // Per write pattern, a short job lands on each core and a job of four
  // 8-bit replicas at the top of the build follows it into the core's other
  // half, so that the short job drains while the long one loads. More short
  // jobs follow into the halves as they free.
  task test_spec_drain_stress();
    tb_profile prof;
    int        short_n[$] = '{50, 51, 55, 62, 69, 75, 86, 93, 101, 118, 127, 131, 150, 163, 190,
                         255};
    int        jobs;
    int        chan_total;
    prof = drain_profile(11, 5, 1'b0);
    env.program_profile(0, prof);
    prof = drain_profile(17, 2, 1'b1);
    prof.prologue = 20;
    prof.random_masks();
    env.program_profile(1, prof);
    jobs       = 0;
    chan_total = 0;

    foreach (pattern_names[pattern]) begin
      tb_job batch[$];
      write_pattern(pattern);
      for (int wave = 0; wave < 3; wave++) begin
        for (int c = 0; c < env.num_cores; c++) begin
          tb_job job;
          int    p;
          int    n;
          p = (pattern + c + wave) % 2;
          if (wave == 1) begin
            n   = drain_n(p, build_top_n() - 3 * c);
            job = codec_job(p, n, (c == 0) ? 0 : 5, 1, ALC_ES_OFF, 8, 2, ALC_MAX_REPLICAS,
                            1 + (pattern + c) % 2, TB_STIM_NOISY, 70);
          end else begin
            n   = drain_n(p, short_n[(jobs * 5) % short_n.size()]);
            job = codec_job(p, n, jobs % ALC_NUM_MASKS, 1 + jobs % 2, jobs % 3,
                            4 + jobs % 5, 0, 1 + jobs % 2, (jobs + wave) % 3, TB_STIM_NOISY,
                            40 + (jobs * 17) % 60);
            job.lsb_scale = (8 * 31) / ((1 << (job.llr_width - 1)) - 1);
          end
          env.prepare(job);
          check_job(job, $sformatf("%s, job %0d", pattern_names[pattern], jobs));
          chan_total += int'(job.exp_rec[2][31:16]);
          batch.push_back(job);
          jobs++;
        end
      end
      foreach (batch[i]) env.submit(batch[i], 0, 1'b0);
      env.ring_doorbell(0);
      env.wait_idle();
      tb_info($sformatf("%s: %0d jobs drained, %0d write beats ahead of their address so far",
                        pattern_names[pattern], batch.size(), env.mem.w_early));
    end
    write_pattern(-1);

    tb_info($sformatf("spec_drain_stress: %0d jobs, %0d channel errors counted", jobs,
                      chan_total));
    if (chan_total == 0) tb_error("no job had a channel error to count");
    if (env.mem.w_early == 0) tb_error("no write beat came ahead of its address");
    for (int c = 0; c < env.num_cores; c++) begin
      int cycles;
      cycles = env.sb.drain_load_cycles.exists(c) ? env.sb.drain_load_cycles[c] : 0;
      tb_info($sformatf("%s drained beside a loading half in %0d cycles", core_names[c],
                        cycles));
      if (cycles == 0) tb_error($sformatf("core %0d never drained beside a loading half", c));
    end
  endtask

  // ==========================================================================
  // Abort and watchdog around the end of the last half-iteration
  // ==========================================================================

  // N = 48 with a CRC of one bit and polynomial 0, which passes on any
  // decisions (decoder section 7.1), so in CRC mode every job stops after
  // half-iteration 1 and cancels half-iteration 2 in the same cycles. With
  // early stop off the job runs its two half-iterations.
  function tb_job end_job(int p, int es_mode);
    tb_job job;
    job = codec_job(p, ALC_MIN_COUPLES, 0, (es_mode == ALC_ES_OFF) ? 1 : 2, es_mode, 8, 2, 1,
                    ALC_REENC_MOTHER, TB_STIM_NOISY, 60);
    env.prepare(job);
    return job;
  endfunction

  // Writes the abort, or sets WDOG_LIMIT, at every cycle from first to last.
  // The outcome must turn once, from ABORTED or TIMEOUT to the job's own
  // status, and must reach both.
  task end_sweep(string what, int p, int es_mode, bit watchdog, longint first, longint last,
                 longint event_delay);
    bit     ended[longint];
    bit     previous;
    int     counts[2];
    longint turn;
    counts = '{0, 0};
    turn   = last + 1;
    for (longint offset = first; offset <= last; offset++) begin
      tb_job  job;
      bit     aborted;
      longint event_at;
      job = end_job(p, es_mode);
      if (watchdog) begin
        abort_round(job, int'(offset), 0, 0, 1'b0, aborted, event_at, 1'b1);
        ended[offset] = (job.inject == ALC_ST_TIMEOUT);
      end else begin
        abort_round(job, 0, event_delay, offset, 1'b1, aborted, event_at);
        ended[offset] = aborted;
      end
      counts[ended[offset]]++;
    end

    previous = 1'b1;
    for (longint offset = first; offset <= last; offset++) begin
      if (ended[offset] && !previous) begin
        tb_error($sformatf("%s: ended at offset %0d after the job's own status earlier", what,
                           offset));
      end
      if (!ended[offset] && previous) turn = offset;
      previous = ended[offset];
    end
    tb_info($sformatf("%s: offsets %0d to %0d, %0d ended, %0d with their own status, turn at %0d",
                      what, first, last, counts[1], counts[0], turn));
    if (counts[0] == 0 || counts[1] == 0) begin
      tb_error($sformatf("%s: the sweep did not reach both outcomes", what));
    end
  endtask

  // A calibration round gives the cycles of the dispatch, the last decision
  // write and the record write. The abort sweep counts from the record
  // write, the watchdog sweep from the dispatch.
  task end_window(string what, int p, int es_mode);
    tb_job  job;
    bit     aborted;
    longint record_delay;
    longint dispatch_at;
    longint last_decision;
    longint record_at;
    job = end_job(p, es_mode);
    abort_round(job, 0, 0, 0, 1'b0, aborted, record_delay);
    dispatch_at   = job.start_cycle;
    last_decision = job.last_mon;
    record_at     = env.cring_region.last_write;
    tb_info($sformatf({"%s: last decision write %0d cycles after the dispatch, record write",
                       " %0d after the last decision"}, what, last_decision - dispatch_at,
                      record_at - last_decision));
    end_sweep({what, ", abort"}, p, es_mode, 1'b0, last_decision - record_at - 12, 4,
              record_delay);
    end_sweep({what, ", watchdog"}, p, es_mode, 1'b1, last_decision - dispatch_at - 12,
              record_at - dispatch_at + 4, 0);
  endtask

  task test_spec_end_window();
    tb_profile prof;
    prof = dvb_profile(ALC_MIN_COUPLES, 1'b0);
    prof.crc_len  = 1;
    prof.crc_poly = 0;
    env.program_profile(0, prof);
    env.mem.set_fixed(10);
    env.axil.delay_pct = 0;
    end_window("CRC stop after half-iteration 1", 0, ALC_ES_CRC);
    end_window("early stop off", 0, ALC_ES_OFF);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    env.axil.delay_pct = 30;
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_crc_stop_each": begin
        start();
        test_spec_crc_stop_each();
        stop();
      end
      "spec_drain_stress": begin
        start();
        test_spec_drain_stress();
        stop();
      end
      "spec_end_window": begin
        start();
        test_spec_end_window();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
