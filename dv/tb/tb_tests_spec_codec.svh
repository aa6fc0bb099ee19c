// ============================================================================
// tb_tests_spec_codec.svh : decoder features at their corner values
// ============================================================================

typedef enum int {
  TB_RX_KEEP,
  TB_RX_SATURATED,
  TB_RX_MOST_NEGATIVE,
  TB_RX_FULL_RANGE,
  TB_RX_OPPOSED_EXTREMES
} tb_rx_kind_e;

class tb_tests_spec_codec extends tb_tests_spec_race;

  int codec_jobs;
  int clip_steps;
  int saturated_llrs;
  int chan_errors;
  int longest_n;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Profiles
  // ==========================================================================

  // Permutation with P0 and the Q values as close to N as the acceptance
  // rule allows, so that P0 j + Q reaches its largest value before the
  // reduction.
  function void set_far_perm(tb_profile prof, int n);
    prof.n_couples = n;
    if (n % 4 == 0) begin
      prof.p0 = n - 1;
      while (tb_profile::gcd(prof.p0, n / 4) != 1) prof.p0--;
      for (int r = 0; r < 4; r++) begin
        int residue;
        residue = ((3 - r) - prof.p0 * r) % 4;
        if (residue < 0) residue += 4;
        prof.q[r] = n - 1 - ((n - 1 - residue) % 4);
      end
    end else begin
      prof.p0 = n - 1;
      foreach (prof.q[r]) prof.q[r] = n - 1;
    end
  endfunction

  function tb_profile dvb_profile(int n, bit far_perm = 1'b1);
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    if (n != ALC_MIN_COUPLES || far_perm) begin
      if (far_perm) set_far_perm(prof, n);
      else prof.random_perm(n);
    end
    return prof;
  endfunction

  // Largest N of the build at or below limit whose circulation row is loaded
  function int top_valid_n(tb_profile prof, int limit);
    int n;
    n = limit;
    while (n > ALC_MIN_COUPLES && ((prof.circ_valid >> (n % prof.period)) & 1) == 0) n--;
    return n;
  endfunction

  // Largest N at or below limit with a DVB-RCS circulation row
  function int dvb_top_n(int limit);
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    return top_valid_n(prof, limit);
  endfunction

  // Largest DVB-RCS N the build accepts
  function int build_top_n();
    return dvb_top_n(env.max_couples);
  endfunction

  // DVB-RCS N one couple past a multiple of the window, below the top
  function int one_past_window(int window);
    int n;
    n = ((build_top_n() - 2) / window) * window + 1;
    while (dvb_top_n(n) != n) n -= window;
    return n;
  endfunction

  function int low_valid_n(tb_profile prof);
    int n;
    n = ALC_MIN_COUPLES;
    while (n < env.max_couples && ((prof.circ_valid >> (n % prof.period)) & 1) == 0) n++;
    return n;
  endfunction

  // ==========================================================================
  // Reference code from decoder sections 2 and 7
  // ==========================================================================

  function int ref_next(tb_profile prof, int state, int z);
    int s1;
    int s2;
    int s3;
    int a;
    int b;
    int t;
    s1 = (state >> 2) & 1;
    s2 = (state >> 1) & 1;
    s3 = state & 1;
    a  = (z >> 1) & 1;
    b  = z & 1;
    t  = a ^ b ^ (prof.fb_taps & s1) ^ ((prof.fb_taps >> 1) & s2) ^ ((prof.fb_taps >> 2) & s3 & 1);
    return (t << 2) | ((s1 ^ b) << 1) | (s2 ^ b);
  endfunction

  function int ref_parity(tb_profile prof, int state, int z, int taps);
    int t;
    t = (ref_next(prof, state, z) >> 2) & 1;
    return (taps & t & 1) ^ ((taps >> 1) & (state >> 2) & 1) ^ ((taps >> 2) & (state >> 1) & 1) ^
           ((taps >> 3) & state & 1);
  endfunction

  function int ref_pi(tb_profile prof, int n, int j);
    return int'((longint'(prof.p0) * j + prof.q[j%4]) % n);
  endfunction

  // Both re-encoder passes over the model's final decisions, with the
  // circulation state taken from the profile's table as software loaded it.
  // The code bits and the end-state flag must match the model.
  function void check_reencoder(tb_job job, string what);
    int nat[];
    int inter[];
    int state[2];
    int start[2];
    int last;
    int row;
    int bad;
    bit end_error;
    if (job.reenc_mode == ALC_REENC_OFF) return;
    last  = int'(job.exp_rec[2][5:0]);
    nat   = new[job.n_couples];
    inter = new[job.n_couples];
    foreach (nat[k]) nat[k] = alc_dpi_dec(job.h, last, k);
    foreach (inter[j]) begin
      int z;
      z = nat[ref_pi(job.prof, job.n_couples, j)];
      if (job.prof.swap_en != 0 && j % 2 == 0) z = ((z & 1) << 1) | (z >> 1);
      inter[j] = z;
    end

    // pass 1
    state = '{0, 0};
    for (int k = 0; k < job.n_couples; k++) begin
      state[0] = ref_next(job.prof, state[0], nat[k]);
      state[1] = ref_next(job.prof, state[1], inter[k]);
    end
    row = job.n_couples % job.prof.period;
    foreach (start[e]) start[e] = job.prof.circ[row][state[e]];

    // pass 2
    state = start;
    bad   = 0;
    for (int k = 0; k < job.n_couples; k++) begin
      int code[ALC_NUM_STREAMS];
      code[0] = nat[k] >> 1;
      code[1] = nat[k] & 1;
      code[2] = ref_parity(job.prof, state[0], nat[k], job.prof.y_taps);
      code[3] = ref_parity(job.prof, state[0], nat[k], job.prof.w_taps);
      code[4] = ref_parity(job.prof, state[1], inter[k], job.prof.y_taps);
      code[5] = ref_parity(job.prof, state[1], inter[k], job.prof.w_taps);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        if (alc_dpi_code(job.h, k, s) != code[s]) begin
          if (bad < 3) begin
            tb_error($sformatf("%s: model re-encoded couple %0d stream %0d is %0d, reference %0d",
                               what, k, s, alc_dpi_code(job.h, k, s), code[s]));
          end
          bad++;
        end
      end
      state[0] = ref_next(job.prof, state[0], nat[k]);
      state[1] = ref_next(job.prof, state[1], inter[k]);
    end
    end_error = (state[0] != start[0]) || (state[1] != start[1]);
    if (end_error != job.exp_rec[2][9]) begin
      tb_error($sformatf("%s: model ENC_END_ERR %0d, reference %0d (%s)", what, job.exp_rec[2][9],
                         end_error, job.describe()));
    end
  endfunction

  // ==========================================================================
  // Stimulus and per-job checks
  // ==========================================================================

  // Replaces the received values of a placed job, decodes again and writes
  // the new streams. The layout and buffer sizes do not change.
  function void restimulate(tb_job job, tb_rx_kind_e kind);
    int top;
    int bottom;
    if (kind == TB_RX_KEEP || !job.accepted()) return;
    top    = (1 << (job.llr_width - 1)) - 1;
    bottom = -top - 1;
    for (int r = 0; r < job.replicas; r++) begin
      for (int k = 0; k < job.n_couples; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int code_bit;
          int value;
          code_bit = job.codeword_ok ? alc_dpi_cw(job.h, k, s) : 0;
          case (kind)
            TB_RX_SATURATED: value = code_bit ? bottom : top;
            TB_RX_MOST_NEGATIVE: value = bottom;
            TB_RX_OPPOSED_EXTREMES: value = (r % 2 == 0) ? top : bottom;
            default: value = $urandom_range(top - bottom, 0) + bottom;
          endcase
          alc_dpi_llr_set(job.h, r, k, s, value);
        end
      end
    end
    job.decode();
    for (int r = 0; r < job.replicas; r++) begin
      for (int i = 0; i < job.stream_bytes; i++) begin
        env.mem.poke(job.llr_addr[r] + i, byte'(alc_dpi_stream_byte(job.h, r, i)));
      end
    end
  endfunction

  // Extrinsics of the model at the saturation limit, and steps whose
  // a-priori vector reaches the clip of decoder section 3.3
  function void count_extremes(tb_job job);
    int last;
    last = int'(job.exp_rec[2][5:0]);
    for (int h = 1; h < last; h++) begin
      for (int k = 0; k < job.n_couples; k++) begin
        int v[4];
        int high;
        int low;
        v[0] = 0;
        for (int l = 0; l < 3; l++) begin
          int llr;
          llr = alc_dpi_ext(job.h, h, k, l);
          if (llr == ALC_LLR_MAX || llr == -ALC_LLR_MAX) saturated_llrs++;
          v[l+1] = -llr;
        end
        high = v[0];
        low  = v[0];
        foreach (v[z]) begin
          if (v[z] > high) high = v[z];
          if (v[z] < low) low = v[z];
        end
        if (high - low > 217) clip_steps++;
      end
    end
  endfunction

  function void check_job(tb_job job, string what);
    byte unsigned image[$];
    if (!job.accepted()) begin
      tb_error($sformatf("%s: model rejects the job with %02h (%s)", what, job.exp_status,
                         job.describe()));
      return;
    end
    check_spec_record(job, what);
    check_reencoder(job, what);
    spec_dec_image(job, image);
    compare_image(job, "decisions", image, 0, null, 1'b1);
    if (job.reenc_mode != ALC_REENC_OFF) begin
      spec_code_image(job, job.reenc_mode, image);
      compare_image(job, "re-encoded output", image, 0, null, 1'b1);
    end
    if (alc_dpi_result(job.h, "bound_errors") != 0) begin
      tb_error($sformatf("%s: the model breaks the metric bound of decoder section 4.2 (%s)",
                         what, job.describe()));
    end
    count_extremes(job);
    chan_errors += int'(job.exp_rec[2][31:16]);
    if (job.n_couples > longest_n) longest_n = job.n_couples;
    if (verbose) begin
      tb_info($sformatf("%s: %s, record %h %h", what, job.describe(), job.exp_rec[2],
                        job.exp_rec[3]));
    end
  endfunction

  function tb_job codec_job(int p, int n, int mask, int iterations, int es_mode, int llr_width,
                            int lsb_scale, int replicas, int reenc_mode, tb_stim_e stim,
                            int noise = 40);
    tb_job job;
    job            = env.new_job(p, n);
    job.mask       = mask;
    job.iterations = iterations;
    job.es_mode    = es_mode;
    job.llr_width  = llr_width;
    job.lsb_scale  = lsb_scale;
    job.replicas   = replicas;
    job.reenc_mode = reenc_mode;
    job.stim       = stim;
    job.noise      = noise;
    return job;
  endfunction

  task run_job(tb_job job, string what, tb_rx_kind_e kind = TB_RX_KEEP);
    env.prepare(job);
    restimulate(job, kind);
    check_job(job, what);
    codec_jobs++;
    env.submit(job, codec_jobs % ALC_NUM_RINGS);
  endtask

  // ==========================================================================
  // N at the build limits, permutation and circulation rows
  // ==========================================================================

  // DVB-RCS taps at N = 48 and at the top of the build, with every loaded
  // circulation row reached near the top and the permutation held as far
  // from zero as the acceptance rule allows. Every other recursive tap set
  // with a loaded row then runs at its largest and smallest N.
  task test_spec_codec_lengths();
    int        sizes[ALC_NUM_PROFILES];
    int        profile_n[ALC_NUM_PROFILES];
    tb_profile prof;

    // the six largest N of the build with a row, one per row
    sizes[0]                    = ALC_MIN_COUPLES;
    sizes[ALC_NUM_PROFILES - 1] = ALC_MIN_COUPLES + 2;
    sizes[1]                    = build_top_n();
    for (int p = 2; p < ALC_NUM_PROFILES - 1; p++) sizes[p] = dvb_top_n(sizes[p-1] - 1);
    foreach (sizes[p]) begin
      prof = dvb_profile(sizes[p], p != 0);
      prof.window64 = p % 2;
      if (((prof.circ_valid >> (sizes[p] % prof.period)) & 1) == 0) begin
        tb_error($sformatf("N = %0d has no DVB-RCS circulation row", sizes[p]));
      end
      env.program_profile(p, prof);
      profile_n[p] = sizes[p];
    end
    for (int j = 0; j < 2 * ALC_NUM_PROFILES; j++) begin
      int p;
      p = j % ALC_NUM_PROFILES;
      run_job(codec_job(p, profile_n[p], (j < ALC_NUM_PROFILES) ? 0 : 1, 2, ALC_ES_OFF, 6, 8,
                        1, (j < ALC_NUM_PROFILES) ? ALC_REENC_MOTHER : ALC_REENC_PUNCTURE,
                        TB_STIM_NOISY, 72), $sformatf("DVB-RCS N = %0d", profile_n[p]));
    end
    env.wait_idle();

    // the longest jobs of the build, one per window length
    for (int p = 1; p <= 2; p++) begin
      run_job(codec_job(p, profile_n[p], 0, ALC_MAX_ITER, ALC_ES_OFF, 8, 2, ALC_MAX_REPLICAS,
                        (p == 1) ? ALC_REENC_PUNCTURE : ALC_REENC_MOTHER, TB_STIM_NOISY, 72),
              $sformatf("16 iterations at N = %0d", profile_n[p]));
    end
    env.wait_idle();

    // other tap sets, two profiles each
    tb_profile::find_tap_sets();
    foreach (tb_profile::tap_sets[i]) begin
      int taps;
      taps = tb_profile::tap_sets[i];
      if (tb_profile::tap_rows[taps] == 0 || taps == 'b101) continue;
      for (int e = 0; e < 2; e++) begin
        int n;
        int p;
        p              = (2 * i + e) % ALC_NUM_PROFILES;
        prof           = new();
        prof.set_common();
        prof.fb_taps   = taps;
        prof.period    = tb_profile::tap_period[taps];
        prof.y_taps    = 'b1011;
        prof.w_taps    = 'b0111;
        prof.swap_en   = e;
        prof.window64  = e;
        prof.prologue  = 64;
        prof.compute_circ();
        n = (e == 0) ? top_valid_n(prof, env.max_couples) : low_valid_n(prof);
        if (e == 0) set_far_perm(prof, n);
        else prof.random_perm(n);
        env.program_profile(p, prof);
        run_job(codec_job(p, n, 0, 2, ALC_ES_OFF, 7, 4, 1, ALC_REENC_MOTHER, TB_STIM_NOISY,
                          72), $sformatf("taps %03b period %0d N = %0d", taps, prof.period, n));
      end
      env.wait_idle();
    end
  endtask

  // ==========================================================================
  // Prologue and window lengths
  // ==========================================================================

  // Each N is placed against the window: shorter than one, exactly one or
  // two, and one couple past them, so that the last window holds a single
  // couple. The prologues run from zero to past N, where they wrap once or
  // more than once. The last six jobs run at the top of the build, just
  // below it, and one couple past the last whole window of 32 and of 64.
  task test_spec_codec_windows();
    int cases[24][3];
    int largest;
    int below;
    largest = build_top_n();
    below   = dvb_top_n(largest - 1);
    cases = '{
      '{48, 0, 0},   '{48, 1, 47},  '{48, 0, 48},  '{48, 1, 49},  '{48, 0, 63},  '{48, 1, 64},
      '{64, 0, 64},  '{64, 1, 49},  '{65, 0, 1},   '{65, 1, 63},  '{96, 0, 47},  '{96, 1, 0},
      '{97, 0, 49},  '{97, 1, 64},  '{127, 0, 63}, '{127, 1, 1},  '{129, 0, 0},  '{129, 1, 47},
      '{below, 0, 33}, '{below, 1, 64}, '{largest, 0, 64}, '{largest, 1, 0},
      '{one_past_window(32), 0, 64}, '{one_past_window(64), 1, 32}
    };
    foreach (cases[i]) begin
      tb_profile prof;
      int        p;
      int        n;
      p             = i % ALC_NUM_PROFILES;
      n             = cases[i][0];
      prof          = dvb_profile(n, 1'b0);
      prof.window64 = cases[i][1];
      prof.prologue = cases[i][2];
      env.program_profile(p, prof);
      run_job(codec_job(p, n, 0, 3, ALC_ES_OFF, 6, 8, 1, ALC_REENC_MOTHER, TB_STIM_NOISY, 72),
              $sformatf("N = %0d, W = %0d, prologue %0d", n, prof.window64 ? 64 : 32,
                        prof.prologue));
      if (i % ALC_NUM_PROFILES == ALC_NUM_PROFILES - 1) env.wait_idle();
    end
    env.wait_idle();
  endtask

  // ==========================================================================
  // Puncture masks
  // ==========================================================================

  // Masks of period 1 at mother rate and without parity, period 32 with one
  // parity value in 32 couples, period 31 with pattern bits set at and above
  // PERIOD, and sparse and random patterns of period 32.
  function void set_corner_masks(tb_profile prof);
    prof.set_mask(0, 1, 1, 1, 1, 1, 1, 1);
    prof.set_mask(1, 1, 1, 1, 0, 0, 0, 0);
    prof.set_mask(2, ALC_MASK_LEN, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h8000_0000, 0, 0, 0);
    prof.set_mask(3, 31, 32'hFFFF_FFFF, 32'h8000_0000 | $urandom(), 32'h8000_0000 | $urandom(),
                  32'h8000_0000 | $urandom(), 32'hC000_0001, 32'hFFFF_FFFE);
    prof.set_mask(4, ALC_MASK_LEN, 32'h0002_0000, 0, 0, 0, 0, 32'h0000_0001);
    prof.set_mask(5, ALC_MASK_LEN, $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                  $urandom());
  endfunction

  task test_spec_codec_masks();
    int sizes[2];
    sizes = '{build_top_n(), 100};
    for (int p = 0; p < 2; p++) begin
      tb_profile prof;
      prof = dvb_profile(sizes[p], p == 0);
      set_corner_masks(prof);
      env.program_profile(p, prof);
    end
    for (int j = 0; j < 2 * 2 * ALC_NUM_MASKS; j++) begin
      int p;
      int mask;
      int width;
      p     = j % 2;
      mask  = (j / 2) % ALC_NUM_MASKS;
      width = 4 + j % 5;
      run_job(codec_job(p, sizes[p], mask, 2, ALC_ES_OFF, width, 8 * 31 / ((1 << (width - 1)) - 1),
                        1 + (j / 4) % 2, (j < 2 * ALC_NUM_MASKS) ? ALC_REENC_PUNCTURE
                                                                 : ALC_REENC_MOTHER,
                        TB_STIM_NOISY, 80), $sformatf("mask %0d at N = %0d", mask, sizes[p]));
      if (j % 4 == 3) env.wait_idle();
    end
    env.wait_idle();
  endtask

  // ==========================================================================
  // CRC lengths and early stop
  // ==========================================================================

  // Draws noise until the model stops at a half-iteration inside the wanted
  // range with the wanted status. A first stable decision late in 16
  // iterations comes in about one draw of 200, and only near noise 64.
  task run_search(tb_job shape, int low_half, int high_half, int want_status, string what,
                  int attempts = 200, int noise_low = 16, int noise_span = 90);
    for (int attempt = 0; attempt < attempts; attempt++) begin
      tb_job job;
      int    half;
      job = codec_job(shape.profile, shape.n_couples, shape.mask, shape.iterations,
                      shape.es_mode, shape.llr_width, shape.lsb_scale,
                      shape.replicas, shape.reenc_mode, shape.stim,
                      noise_low + (attempt * 11) % noise_span);
      env.prepare(job);
      half = int'(job.exp_rec[2][5:0]);
      if (job.accepted() && half >= low_half && half <= high_half &&
          job.exp_status == want_status) begin
        check_job(job, what);
        codec_jobs++;
        tb_info($sformatf("%s: draw %0d, %0d half-iterations, status %02h, words %h %h", what,
                          attempt + 1, half, job.exp_status, job.exp_rec[2], job.exp_rec[3]));
        env.submit(job, codec_jobs % ALC_NUM_RINGS);
        return;
      end
      env.sb.release_job(job);
    end
    tb_error($sformatf("%s: no draw stopped in half-iterations %0d to %0d with status %02h", what,
                       low_half, high_half, want_status));
  endtask

  task test_spec_codec_crc();
    tb_profile prof;
    tb_job     shape;
    int          lengths[4];
    int unsigned polys[4];
    int unsigned inits[4];
    lengths = '{1, 1, 32, 32};
    polys   = '{32'h1, 32'h0, 32'h04C1_1DB7, 32'h8000_0001};
    inits   = '{32'h0, 32'h1, 32'h8000_0000, 32'hFFFF_FFFF};
    foreach (lengths[p]) begin
      prof          = dvb_profile((p < 2) ? ALC_MIN_COUPLES : 400 + p, p != 0);
      prof.crc_len  = lengths[p];
      prof.crc_poly = polys[p];
      prof.crc_init = inits[p];
      env.program_profile(p, prof);
    end
    prof = dvb_profile(ALC_MIN_COUPLES, 1'b0);
    env.program_profile(4, prof);

    // CRC-1 decides on one parity bit, so random decisions pass about half
    // the time and the stop moves with the shape.
    shape = codec_job(0, ALC_MIN_COUPLES, 0, ALC_MAX_ITER, ALC_ES_CRC, 6, 8, 1,
                         ALC_REENC_MOTHER, TB_STIM_RANDOM);
    run_search(shape, 1, 1, ALC_ST_OK, "CRC-1 met at half-iteration 1");
    run_search(shape, 2, 2, ALC_ST_OK, "CRC-1 met first at half-iteration 2");
    run_search(shape, 3, 2 * ALC_MAX_ITER - 1, ALC_ST_OK, "CRC-1 met inside 16 iterations");
    shape = codec_job(0, ALC_MIN_COUPLES, 1, 1, ALC_ES_CRC, 4, 12, 2, ALC_REENC_PUNCTURE,
                         TB_STIM_RANDOM);
    run_search(shape, 2, 2, ALC_ST_NOT_CONVERGED, "CRC-1 missed in one iteration");
    run_search(shape, 2, 2, ALC_ST_OK, "CRC-1 met at the last half-iteration");

    // With poly 0 the register shifts out to zero after one bit, so the
    // check passes on any decisions.
    shape = codec_job(1, ALC_MIN_COUPLES, 1, ALC_MAX_ITER, ALC_ES_CRC, 4, 12, 2,
                         ALC_REENC_PUNCTURE, TB_STIM_RANDOM);
    run_search(shape, 1, 1, ALC_ST_OK, "CRC-1 with poly 0 met at half-iteration 1");

    // CRC-32 on the far permutation, clean and random
    shape = codec_job(2, 402, 0, 1, ALC_ES_CRC, 8, 2, 1, ALC_REENC_MOTHER, TB_STIM_NOISELESS);
    run_search(shape, 1, 1, ALC_ST_OK, "CRC-32 met at half-iteration 1 of 2");
    shape = codec_job(3, 403, 2, ALC_MAX_ITER, ALC_ES_EITHER, 5, 20, 3, ALC_REENC_PUNCTURE,
                         TB_STIM_RANDOM);
    run_search(shape, 2 * ALC_MAX_ITER, 2 * ALC_MAX_ITER, ALC_ST_NOT_CONVERGED,
               "CRC-32 and stability both missed over 16 iterations");
    shape = codec_job(3, 403, 0, 2, ALC_ES_OFF, 8, 2, 1, ALC_REENC_MOTHER, TB_STIM_NOISY);
    run_search(shape, 4, 4, ALC_ST_OK, "CRC-32 reported with early stop off");

    // no CRC, stability at its first and last chance over 16 iterations
    shape = codec_job(4, ALC_MIN_COUPLES, 0, ALC_MAX_ITER, ALC_ES_STABLE, 6, 8, 1,
                         ALC_REENC_MOTHER, TB_STIM_NOISELESS);
    run_search(shape, 2, 2, ALC_ST_OK, "stable at half-iteration 2 of 32, no CRC");
    shape.stim = TB_STIM_NOISY;
    run_search(shape, 2 * ALC_MAX_ITER - 1, 2 * ALC_MAX_ITER, ALC_ST_OK,
               "stable first in iteration 16", 2000, 58, 10);
    shape.stim = TB_STIM_RANDOM;
    run_search(shape, 2 * ALC_MAX_ITER, 2 * ALC_MAX_ITER, ALC_ST_NOT_CONVERGED,
               "never stable in 16 iterations");
    env.wait_idle();
  endtask

  // ==========================================================================
  // Scaling table
  // ==========================================================================

  // Entries at 0 and 31 and a table whose entries all differ, over 16
  // iterations so that every entry is used. Clean full-scale channel values
  // drive the extrinsics to saturation, and their a-priori vectors to the
  // clip.
  task test_spec_codec_scale();
    tb_profile prof;
    int        mixed[ALC_MAX_ITER];
    int        zero_halves;
    int        largest;
    mixed   = '{31, 0, 1, 30, 2, 29, 16, 15, 17, 8, 24, 3, 28, 4, 27, 5};
    largest = build_top_n();
    for (int p = 0; p < 4; p++) begin
      prof = dvb_profile((p < 3) ? ALC_MIN_COUPLES : largest, p == 3);
      case (p)
        0: foreach (prof.scale[i]) prof.scale[i] = 31;
        1: foreach (prof.scale[i]) prof.scale[i] = 0;
        default: foreach (prof.scale[i]) prof.scale[i] = mixed[i];
      endcase
      prof.window64 = (p == 3);
      env.program_profile(p, prof);
    end

    zero_halves = 0;
    for (int j = 0; j < 12; j++) begin
      tb_job       job;
      int          p;
      tb_rx_kind_e kind;
      p    = j % 4;
      job  = codec_job(p, (p < 3) ? ALC_MIN_COUPLES : largest, (j < 8) ? 0 : 1, ALC_MAX_ITER,
                       ALC_ES_OFF, 8, (j % 3 == 0) ? 63 : 4, 1 + j % 2, ALC_REENC_MOTHER,
                       (j < 4) ? TB_STIM_NOISELESS : TB_STIM_NOISY, 64);
      kind = (j >= 4 && j < 8) ? TB_RX_SATURATED : TB_RX_KEEP;
      env.prepare(job);
      restimulate(job, kind);
      check_job(job, $sformatf("scale table %0d", p));

      // a zero entry gives zero extrinsics in both of its half-iterations
      for (int h = 1; h <= 2 * job.iterations; h++) begin
        if (job.prof.scale[(h-1)/2] != 0) continue;
        zero_halves++;
        for (int k = 0; k < job.n_couples; k++) begin
          for (int l = 0; l < 3; l++) begin
            if (alc_dpi_ext(job.h, h, k, l) != 0) begin
              tb_error($sformatf("model extrinsic %0d of couple %0d is %0d in h %0d, scale 0",
                                 l, k, alc_dpi_ext(job.h, h, k, l), h));
            end
          end
        end
      end
      codec_jobs++;
      env.submit(job, codec_jobs % ALC_NUM_RINGS);
      if (j % 4 == 3) env.wait_idle();
    end
    env.wait_idle();
    tb_info($sformatf("scale: %0d extrinsics at +-127, %0d steps at the a-priori clip, %0d %s",
                      saturated_llrs, clip_steps, zero_halves, "half-iterations at scale 0"));
    if (saturated_llrs == 0 || clip_steps == 0) begin
      tb_error("the scale corners never saturate an extrinsic or clip an a-priori vector");
    end
  endtask

  // ==========================================================================
  // LLR formats, replicas and channel errors
  // ==========================================================================

  // The received values sit at the ends of their width: the most negative
  // value on every replica, both extremes by code bit, and the two extremes
  // cancelling across replicas. Scale 1 on full-range values puts many
  // products exactly on a rounding tie, and scale 0 zeroes every channel
  // value.
  task test_spec_codec_llr();
    tb_profile prof;
    int        largest;
    largest = build_top_n();
    prof    = dvb_profile(ALC_MIN_COUPLES, 1'b0);
    env.program_profile(0, prof);
    prof = dvb_profile(largest, 1'b1);
    prof.set_mask(3, 7, 32'h7F, 32'h55, 32'h01, 32'h22, 32'h48, 32'h10);
    env.program_profile(1, prof);

    for (int width = 4; width <= 8; width += 4) begin
      for (int replicas = 1; replicas <= ALC_MAX_REPLICAS; replicas++) begin
        int top;
        top = (1 << (width - 1)) - 1;
        run_job(codec_job(0, ALC_MIN_COUPLES, 0, 2, ALC_ES_OFF, width, 63, replicas,
                          ALC_REENC_MOTHER, TB_STIM_NOISELESS),
                $sformatf("%0d-bit saturated, %0d replicas, scale 63", width, replicas),
                TB_RX_SATURATED);
        run_job(codec_job(1, largest, (replicas % 2) ? 3 : 0, 1, ALC_ES_OFF, width, 1, replicas,
                          (replicas % 2) ? ALC_REENC_PUNCTURE : ALC_REENC_MOTHER, TB_STIM_NOISY),
                $sformatf("%0d-bit most negative, %0d replicas, scale 1", width, replicas),
                TB_RX_MOST_NEGATIVE);
        run_job(codec_job(0, ALC_MIN_COUPLES, 1, 2, ALC_ES_OFF, width, 1, replicas,
                          ALC_REENC_PUNCTURE, TB_STIM_NOISY),
                $sformatf("%0d-bit full range, %0d replicas, scale 1", width, replicas),
                TB_RX_FULL_RANGE);
        run_job(codec_job(0, ALC_MIN_COUPLES, 0, 1, ALC_ES_OFF, width,
                          (replicas == 2) ? 63 : 8 * 31 / top, replicas, ALC_REENC_MOTHER,
                          TB_STIM_NOISY),
                $sformatf("%0d-bit opposed extremes, %0d replicas", width, replicas),
                TB_RX_OPPOSED_EXTREMES);
        run_job(codec_job(1, largest, 0, 1, ALC_ES_OFF, width, 0, replicas, ALC_REENC_MOTHER,
                          TB_STIM_NOISY),
                $sformatf("%0d-bit, %0d replicas, scale 0", width, replicas), TB_RX_SATURATED);
        env.wait_idle();
      end
    end
  endtask

  // ==========================================================================
  // Extreme jobs back to back
  // ==========================================================================

  // Four profiles at opposite corners, and jobs that alternate between them
  // in one burst, so that every core loads a job of one corner while it
  // decodes a job of another.
  task test_spec_codec_mix();
    tb_profile   prof;
    int          sizes[4];
    int          mixed[ALC_MAX_ITER];
    tb_rx_kind_e kinds[4];
    mixed = '{31, 0, 1, 30, 2, 29, 16, 15, 17, 8, 24, 3, 28, 4, 27, 5};
    kinds = '{TB_RX_SATURATED, TB_RX_KEEP, TB_RX_FULL_RANGE, TB_RX_MOST_NEGATIVE};

    // W 32, prologue 64, scale 31 and CRC-32 at the top of the build
    sizes[0] = build_top_n();
    prof     = dvb_profile(sizes[0]);
    foreach (prof.scale[i]) prof.scale[i] = 31;
    prof.crc_len  = 32;
    prof.crc_poly = 32'h04C1_1DB7;
    prof.crc_init = 32'hFFFF_FFFF;
    set_corner_masks(prof);
    env.program_profile(0, prof);

    // W 64 longer than N, no prologue, scale 0
    prof = dvb_profile(ALC_MIN_COUPLES, 1'b0);
    prof.window64 = 1;
    prof.prologue = 0;
    foreach (prof.scale[i]) prof.scale[i] = 0;
    set_corner_masks(prof);
    env.program_profile(1, prof);
    sizes[1] = ALC_MIN_COUPLES;

    // the other tap set with rows, a one-couple prologue and CRC-1
    prof = new();
    prof.set_common();
    prof.fb_taps  = 'b110;
    prof.period   = 7;
    prof.y_taps   = 'b1011;
    prof.w_taps   = 'b0111;
    prof.swap_en  = 1;
    prof.window64 = 1;
    prof.prologue = 1;
    prof.compute_circ();
    sizes[2] = top_valid_n(prof, env.max_couples - 3);
    set_far_perm(prof, sizes[2]);
    foreach (prof.scale[i]) prof.scale[i] = mixed[i];
    prof.crc_len  = 1;
    prof.crc_poly = 1;
    set_corner_masks(prof);
    env.program_profile(2, prof);

    // one couple past two windows of 32, with a prologue that wraps
    prof = dvb_profile(65, 1'b0);
    prof.prologue = 63;
    set_corner_masks(prof);
    env.program_profile(3, prof);
    sizes[3] = 65;

    for (int j = 0; j < 24; j++) begin
      tb_job job;
      int    p;
      int    round;
      int    width;
      p     = j % 4;
      width = (j % 3 == 0) ? 8 : 4;
      round = j / 4;
      job   = codec_job(p, sizes[p], round % ALC_NUM_MASKS,
                        (sizes[p] > 128) ? 1 + 3 * (round % 2) :
                                           ((round % 2 == 0) ? ALC_MAX_ITER : 1),
                        (env.profiles[p].crc_len == 0) ? round % 2 : round % 4, width,
                        (j % 5 == 0) ? 0 : 63, 1 + (j + round) % ALC_MAX_REPLICAS, j % 3,
                        TB_STIM_NOISY, 60);
      env.prepare(job);
      restimulate(job, kinds[round % 4]);
      check_job(job, $sformatf("mix %0d", j));
      codec_jobs++;
      env.submit(job, j % ALC_NUM_RINGS, 1'b0);
    end
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.ring_doorbell(r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    codec_jobs     = 0;
    clip_steps     = 0;
    saturated_llrs = 0;
    chan_errors    = 0;
    longest_n      = 0;
    case (name)
      "spec_codec_lengths": begin
        start();
        test_spec_codec_lengths();
        stop();
      end
      "spec_codec_windows": begin
        start();
        test_spec_codec_windows();
        stop();
      end
      "spec_codec_masks": begin
        start();
        test_spec_codec_masks();
        stop();
      end
      "spec_codec_crc": begin
        start();
        test_spec_codec_crc();
        stop();
      end
      "spec_codec_scale": begin
        start();
        test_spec_codec_scale();
        stop();
      end
      "spec_codec_llr": begin
        start();
        test_spec_codec_llr();
        stop();
      end
      "spec_codec_mix": begin
        start();
        test_spec_codec_mix();
        stop();
      end
      default: super.run(name);
    endcase
    if (name.substr(0, 10) == "spec_codec_") begin
      tb_info($sformatf("%s: %0d jobs, %0d channel errors counted", name, codec_jobs,
                        chan_errors));
      tb_info($sformatf("%s: largest N %0d, build top %0d of %0d couples", name, longest_n,
                        build_top_n(), env.max_couples));

      // spec_codec_crc stays at N = 403 and below
      if (name != "spec_codec_crc" && longest_n != build_top_n()) begin
        tb_error($sformatf("%s never reached N = %0d, the largest the build accepts", name,
                           build_top_n()));
      end
    end
  endtask

endclass
