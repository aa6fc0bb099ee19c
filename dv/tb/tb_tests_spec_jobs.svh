// ============================================================================
// tb_tests_spec_jobs.svh : descriptor, layout, record and watchdog rules
// ============================================================================

class tb_tests_spec_jobs extends tb_tests_rules;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Expected values from the specification
  // ==========================================================================

  // CRC register over the decisions of half-iteration h, A before B
  function int unsigned spec_crc(tb_job job, int h);
    int unsigned c;
    int unsigned poly;
    int unsigned top;
    int          len;
    len  = job.prof.crc_len;
    top  = (len == 32) ? 32'hFFFF_FFFF : (32'h1 << len) - 1;
    c    = job.prof.crc_init & top;
    poly = job.prof.crc_poly & top;
    for (int k = 0; k < job.n_couples; k++) begin
      int z;
      z = alc_dpi_dec(job.h, h, k);
      for (int b = 1; b >= 0; b--) begin
        int unsigned x;
        int unsigned f;
        x = (z >> b) & 1;
        f = x ^ ((c >> (len - 1)) & 1);
        c = (c << 1) & top;
        if (f != 0) c ^= poly;
      end
    end
    return c;
  endfunction

  function bit spec_stable(tb_job job, int h);
    if (h < 2) return 1'b0;
    for (int k = 0; k < job.n_couples; k++) begin
      if (alc_dpi_dec(job.h, h, k) != alc_dpi_dec(job.h, h - 1, k)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function bit spec_stop(tb_job job, int h);
    bit crc_met;
    crc_met = job.prof.crc_len != 0 && spec_crc(job, h) == 0;
    case (job.es_mode)
      ALC_ES_STABLE: return spec_stable(job, h);
      ALC_ES_CRC: return crc_met;
      ALC_ES_EITHER: return crc_met || spec_stable(job, h);
      default: return 1'b0;
    endcase
  endfunction

  function int spec_transmitted_count(tb_job job);
    int count;
    count = 0;
    for (int k = 0; k < job.n_couples; k++) begin
      for (int s = 0; s < ALC_NUM_STREAMS; s++) count += job.prof.transmitted(job.mask, k, s);
    end
    return count;
  endfunction

  // Received value of stream s of couple k, unpacked from memory as the block
  // reads it, and the internal channel value that the replicas give.
  function int spec_channel(tb_job job, int k, int s, ref int position);
    int acc;
    int v;
    int c;
    acc = 0;
    for (int r = 0; r < job.replicas; r++) begin
      int unsigned raw;
      int          x;
      raw = 0;
      for (int i = 0; i < job.llr_width; i++) begin
        longint unsigned bit_pos;
        bit_pos = longint'(position + i);
        raw |= ((env.mem.peek(job.llr_addr[r] + bit_pos / 8) >> (bit_pos % 8)) & 1) << i;
      end
      x = int'(raw);
      if (raw[job.llr_width-1]) x -= 1 << job.llr_width;
      acc += x;
    end
    position += job.llr_width;
    v = acc * job.lsb_scale;
    c = (v < 0) ? -((-v + 4) >>> 3) : ((v + 4) >>> 3);
    if (c > ALC_CHAN_MAX) c = ALC_CHAN_MAX;
    if (c < -ALC_CHAN_MAX) c = -ALC_CHAN_MAX;
    return c;
  endfunction

  function int spec_chan_errors(tb_job job);
    int errors;
    int position;
    errors   = 0;
    position = 0;
    for (int k = 0; k < job.n_couples; k++) begin
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        if (job.prof.transmitted(job.mask, k, s) != 0) begin
          int received;
          received = (spec_channel(job, k, s, position) < 0) ? 1 : 0;
          if (received != alc_dpi_code(job.h, k, s)) errors++;
        end
      end
    end
    return errors;
  endfunction

  // Status and record words 2 and 3 of an accepted job, from the stop rule,
  // the CRC and the channel error count of the specification. The model's
  // decisions of each half-iteration are taken as given, because the core
  // monitor holds the core to them. ENC_END_ERR comes from the model.
  function void spec_record(tb_job job, output int status, output logic [31:0] words[4]);
    int half_iters;
    int last;
    int model_half;
    last       = 2 * job.iterations;
    model_half = alc_dpi_result(job.h, "half_iters");
    half_iters = 0;
    status     = ALC_ST_OK;
    if (job.es_mode != ALC_ES_OFF) begin
      for (int h = 1; h <= last && h <= model_half; h++) begin
        if (spec_stop(job, h)) begin
          half_iters = h;
          break;
        end
      end
    end
    foreach (words[i]) words[i] = '0;
    words[0] = job.tag;

    // The model stopped where the rule does not hold, so the half-iterations
    // that the specification runs next were never computed.
    if (half_iters == 0 && model_half < last) begin
      words[1][7:0] = 8'hFF;
      words[2][5:0] = 6'(last);
      return;
    end
    if (half_iters == 0) begin
      half_iters = last;
      if (job.es_mode != ALC_ES_OFF) status = ALC_ST_NOT_CONVERGED;
    end
    words[1][7:0] = 8'(status);
    words[2][5:0] = 6'(half_iters);
    if (job.prof.crc_len != 0) begin
      words[3]     = spec_crc(job, half_iters);
      words[2][10] = 1'b1;
      words[2][8]  = (words[3] == 0);
    end
    if (job.reenc_mode != ALC_REENC_OFF) begin
      words[2][9]     = job.exp_rec[2][9];
      words[2][31:16] = 16'(spec_chan_errors(job));
    end
  endfunction

  // The model's record must be the one the specification gives.
  function void check_spec_record(tb_job job, string what);
    int          status;
    logic [31:0] words[4];
    spec_record(job, status, words);
    words[1][31:8] = job.exp_rec[1][31:8];
    for (int i = 1; i < 4; i++) begin
      if (words[i] !== job.exp_rec[i]) begin
        tb_error($sformatf("%s: model record word %0d is %h, specification %h (%s)", what, i,
                           job.exp_rec[i], words[i], job.describe()));
      end
    end
  endfunction

  // Decision and re-encoded images of section 7, from the final decisions
  // and the re-encoded bits
  function void spec_dec_image(tb_job job, ref byte unsigned image[$]);
    int last;
    last = int'(job.exp_rec[2][5:0]);
    image.delete();
    repeat (16 * ((2 * job.n_couples + 127) / 128)) image.push_back(8'h00);
    for (int k = 0; k < job.n_couples; k++) begin
      int z;
      z = alc_dpi_dec(job.h, last, k);
      image[(2 * k) / 8] |= 8'(((z >> 1) & 1) << ((2 * k) % 8));
      image[(2 * k + 1) / 8] |= 8'((z & 1) << ((2 * k + 1) % 8));
    end
  endfunction

  function void spec_code_image(tb_job job, int mode, ref byte unsigned image[$]);
    int bits;
    int position;
    bits     = (mode == ALC_REENC_MOTHER) ? ALC_NUM_STREAMS * job.n_couples
                                          : spec_transmitted_count(job);
    position = 0;
    image.delete();
    repeat (16 * ((bits + 127) / 128)) image.push_back(8'h00);
    for (int k = 0; k < job.n_couples; k++) begin
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        if (mode == ALC_REENC_MOTHER || job.prof.transmitted(job.mask, k, s) != 0) begin
          image[position / 8] |= 8'(alc_dpi_code(job.h, k, s) << (position % 8));
          position++;
        end
      end
    end
  endfunction

  function void compare_image(tb_job job, string what, byte unsigned image[$],
                              longint unsigned addr, tb_region region, bit model_side);
    int bad;
    bad = 0;
    foreach (image[i]) begin
      byte unsigned seen;
      seen = model_side ? byte'(alc_dpi_out_byte(job.h, (what == "decisions") ? 0 : 1, i))
                        : env.mem.peek(addr + i);
      if (seen != image[i]) begin
        if (bad < 3) begin
          tb_error($sformatf("tag %0h N %0d %s byte %0d: %s %02h, specification %02h", job.tag,
                             job.n_couples, what, i, model_side ? "model" : "memory", seen,
                             image[i]));
        end
        bad++;
      end
    end
    if (model_side) begin
      if (alc_dpi_out_bytes(job.h, (what == "decisions") ? 0 : 1) != image.size()) begin
        tb_error($sformatf("tag %0h %s: model length %0d bytes, specification %0d", job.tag,
                           what, alc_dpi_out_bytes(job.h, (what == "decisions") ? 0 : 1),
                           image.size()));
      end
    end else if (region.write_bytes != image.size()) begin
      tb_error($sformatf("tag %0h %s: %0d bytes written, specification %0d", job.tag, what,
                         region.write_bytes, image.size()));
    end
  endfunction

  // ==========================================================================
  // Validation order, every pair of causes
  // ==========================================================================

  // descriptor faults that the placement applies
  int    fault_n;
  int    fault_addr;
  bit    fault_disable;

  // Applies validation cause c (0 for BAD_LENGTH to 10 for BAD_ADDRESS) in
  // its variant v, to the profile or to the descriptor fields.
  function void fault_profile(int c, int v, tb_profile prof);
    case (c)
      1: fault_disable = 1'b1;
      2: if (v % 4 == 2) prof.mask_period[2] = 0;
         else if (v % 4 == 3) prof.mask_period[2] = 33 + 30 * ((v / 4) % 2);
      6: if (v % 3 == 2) begin
        prof.crc_len  = 33 + 30 * ((v / 3) % 2);
        prof.crc_poly = 32'h04C1_1DB7;
      end
      7: if (v % 2 == 0) prof.period = 0;
         else prof.prologue = (v % 4 == 1) ? 65 : 127;
      8: case (v % 4)
        0: prof.p0 = 48;
        1: prof.q[2] = 48 + v;
        2: prof.p0 = 12;
        default: prof.q[1] = (prof.q[0] + 48 - prof.p0 % 48) % 48;
      endcase
      9: prof.circ_valid &= ~(1 << (48 % 7));
      default: ;
    endcase
  endfunction

  function void fault_job(int c, int v, tb_job job);
    case (c)
      0: case (v % 4)
        0: fault_n = 47;
        1: fault_n = env.max_couples + 1;
        2: fault_n = 0;
        default: fault_n = 4095;
      endcase
      2: if (v % 4 < 2) job.mask = 6 + v % 2;
      3: job.iterations = (v % 3 == 0) ? 0 : ((v % 3 == 1) ? 17 : 31);
      4: job.replicas = (v % 3 == 0) ? 0 : ((v % 3 == 1) ? 5 : 7);
      5: job.llr_width = (v % 4 == 0) ? 0 : ((v % 4 == 1) ? 3 : ((v % 4 == 2) ? 9 : 15));
      6: if (v % 3 == 0) job.reenc_mode = 3;
         else if (v % 3 == 1) job.es_mode = ALC_ES_CRC + v % 2;
      10: fault_addr = 1 + v % 4;
      default: ;
    endcase
  endfunction

  // Places the buffers, with the address fault of cause 10 applied.
  function void place_faulty(tb_job job);
    int stream_guess;
    stream_guess = (6 * ALC_MIN_COUPLES * 8 + 127) / 128 * 16;
    foreach (job.llr_addr[r]) job.llr_addr[r] = env.alloc(stream_guess);
    job.dec_addr  = env.alloc(16 * 16);
    job.code_addr = env.alloc(stream_guess);
    case (fault_addr)
      1: job.dec_addr += 4;
      2: job.llr_addr[0] += 8;
      3: job.code_addr += 12;
      4: job.llr_addr[0] = (64'd1 << env.address_width) + 64'h40;
      default: ;
    endcase
  endfunction

  task submit_faulty(int p, int causes[$], int v, ref int seen[int]);
    tb_profile prof;
    tb_job     job;
    int        expect_status;
    string     names;
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    fault_n       = ALC_MIN_COUPLES;
    fault_addr    = 0;
    fault_disable = 1'b0;
    foreach (causes[i]) fault_profile(causes[i], v + i, prof);
    env.program_profile(p, prof, !fault_disable);

    job            = env.new_job(p, ALC_MIN_COUPLES);
    job.mask       = 2;
    job.iterations = 2;
    job.es_mode    = ALC_ES_OFF;
    job.llr_width  = 6;
    job.lsb_scale  = 8;
    job.replicas   = 1;
    job.reenc_mode = ALC_REENC_MOTHER;
    foreach (causes[i]) fault_job(causes[i], v + i, job);
    job.n_couples = fault_n;
    place_faulty(job);
    env.prepare(job, 1'b1);

    expect_status = 32'h10 + 11;
    foreach (causes[i]) if (32'h10 + causes[i] < expect_status) expect_status = 32'h10 + causes[i];
    names         = "";
    foreach (causes[i]) names = {names, $sformatf(" %02h", 32'h10 + causes[i])};
    if (job.exp_status != expect_status) begin
      tb_error($sformatf("causes%s, variant %0d: model status %02h, specification %02h", names,
                         v, job.exp_status, expect_status));
      job.exp_status      = expect_status;
      job.exp_rec[1][7:0] = 8'(expect_status);
      job.exp_rec[2]      = '0;
      job.exp_rec[3]      = '0;
    end
    if (verbose) tb_info($sformatf("causes%s variant %0d: status %02h", names, v, expect_status));
    if (!seen.exists(expect_status)) seen[expect_status] = 0;
    seen[expect_status]++;
    env.submit(job, p % ALC_NUM_RINGS);
  endtask

  // Descriptors with every field at the ends of its legal range
  task submit_accepted_edges();
    tb_profile prof;
    tb_job     job;

    // DVB-RCS at N = 48 with W = 64, mask 5 of period 32 and a 32-bit CRC
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    prof.window64 = 1;
    prof.set_mask(5, ALC_MASK_LEN, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h8000_0001, 32'h0000_0100,
                  32'h0001_0000, 32'h7FFF_FFFE);
    prof.crc_len  = 32;
    prof.crc_poly = 32'h04C1_1DB7;
    prof.crc_init = 32'hFFFF_FFFF;
    env.program_profile(0, prof);

    // the largest N of the build
    prof = new();
    do prof.set_random(env.max_couples, env.max_couples);
    while (prof.n_couples != env.max_couples);
    env.program_profile(1, prof);

    for (int e = 0; e < 8; e++) begin
      job            = env.new_job((e == 7) ? 1 : 0, (e == 7) ? env.max_couples : ALC_MIN_COUPLES);
      job.mask       = (e % 2 == 0) ? 5 : 0;
      job.iterations = (e == 0) ? ALC_MAX_ITER : 1 + e % 3;
      job.es_mode    = (e == 0 || e == 7) ? ALC_ES_OFF : e % 4;
      job.llr_width  = (e % 2 == 0) ? 4 : 8;
      job.lsb_scale  = (e % 3 == 0) ? 0 : 63;
      job.replicas   = (e % 4 == 1) ? ALC_MAX_REPLICAS : 1 + e % 3;
      job.reenc_mode = e % 3;
      job.stim       = (e == 5) ? TB_STIM_OPPOSED : TB_STIM_NOISY;
      env.prepare(job);
      if (!job.accepted()) begin
        tb_error($sformatf("legal descriptor rejected by the model with %02h (%s)",
                           job.exp_status, job.describe()));
      end else begin
        check_spec_record(job, "legal edge");
      end
      env.submit(job, e % ALC_NUM_RINGS);
    end
  endtask

  task test_spec_valid_pairs();
    int causes[$];
    int seen[int];
    int count;
    int profile_faults[6] = '{1, 2, 6, 7, 8, 9};

    // every pair of causes, with the variant turning over
    count = 0;
    for (int a = 0; a < 11; a++) begin
      for (int b = a + 1; b < 11; b++) begin
        causes = '{b, a};
        submit_faulty(count % ALC_NUM_PROFILES, causes, count, seen);
        count++;
        if (count % ALC_NUM_PROFILES == 0) env.wait_idle();
      end
    end

    // three profile faults at once
    for (int a = 0; a < 6; a++) begin
      for (int b = a + 1; b < 6; b++) begin
        for (int c = b + 1; c < 6; c++) begin
          causes = '{profile_faults[c], profile_faults[a], profile_faults[b]};
          submit_faulty(count % ALC_NUM_PROFILES, causes, count, seen);
          count++;
          if (count % ALC_NUM_PROFILES == 0) env.wait_idle();
        end
      end
    end
    env.wait_idle();
    foreach (seen[status]) tb_info($sformatf("status %02h: %0d descriptors", status, seen[status]));
    if (seen.size() != 10) tb_error($sformatf("%0d of 10 first causes reached", seen.size()));

    submit_accepted_edges();
    env.wait_idle();
    tb_info($sformatf("spec_valid_pairs: %0d rejected descriptors", count));
  endtask

  // ==========================================================================
  // Record fields and early stop
  // ==========================================================================

  // Draws jobs until the model reaches the wanted half-iteration count and
  // status, then returns the job with its buffers placed.
  function tb_job search_job(int p, int iterations, int es_mode, int reenc_mode, tb_stim_e stim,
                             int want_half, int want_status, string what);
    tb_job job;
    for (int attempt = 0; attempt < 400; attempt++) begin
      job            = env.new_job(p, env.profiles[p].n_couples);
      job.mask       = (attempt % 3 == 0) ? 0 : 1;
      job.iterations = iterations;
      job.es_mode    = es_mode;
      job.llr_width  = 6;
      job.lsb_scale  = 8 + attempt % 8;
      job.replicas   = 1 + attempt % 2;
      job.reenc_mode = reenc_mode;
      job.stim       = stim;
      job.noise      = 20 + (attempt * 13) % 100;
      env.prepare(job);
      if (job.accepted() && int'(job.exp_rec[2][5:0]) == want_half &&
          job.exp_status == want_status) begin
        if (verbose) tb_info($sformatf("%s found after %0d draws", what, attempt + 1));
        return job;
      end
      env.sb.release_job(job);
    end
    tb_error($sformatf("%s: no draw reached %0d half-iterations with status %02h", what,
                       want_half, want_status));
    return null;
  endfunction

  task record_case(tb_job job, string what, int ring);
    if (job == null) return;
    check_spec_record(job, what);
    tb_info($sformatf("%s: status %02h, record words 2 and 3 %h %h", what, job.exp_status,
                      job.exp_rec[2], job.exp_rec[3]));
    env.submit(job, ring);
  endtask

  task test_spec_record_stop();
    tb_profile prof;
    tb_job     job;

    // DVB-RCS at N = 48 with CRC-16, with CRC-32, without CRC, and with a
    // circulation row whose entries are rotated
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    prof.crc_len  = 16;
    prof.crc_poly = 32'h0000_1021;
    prof.crc_init = 32'h0000_FFFF;
    env.program_profile(0, prof);
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    prof.crc_len  = 32;
    prof.crc_poly = 32'h04C1_1DB7;
    prof.crc_init = 32'hFFFF_FFFF;
    env.program_profile(1, prof);
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    env.program_profile(2, prof);
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    for (int s = 1; s < ALC_NUM_STATES; s++) prof.circ[48 % 7][s] = 1 + s % 7;
    env.program_profile(3, prof);

    // CRC met at the first half-iteration, by CRC alone and by either rule
    job = search_job(0, 4, ALC_ES_CRC, ALC_REENC_MOTHER, TB_STIM_NOISELESS, 1, ALC_ST_OK,
                     "CRC stop at half-iteration 1");
    record_case(job, "CRC stop at half-iteration 1", 0);
    job = search_job(1, 3, ALC_ES_EITHER, ALC_REENC_PUNCTURE, TB_STIM_NOISELESS, 1, ALC_ST_OK,
                     "either rule, CRC-32 stop at half-iteration 1");
    record_case(job, "either rule, CRC-32 stop at half-iteration 1", 1);

    // CRC met first at the last half-iteration, and never
    job = search_job(0, 2, ALC_ES_CRC, ALC_REENC_MOTHER, TB_STIM_NOISY, 4, ALC_ST_OK,
                     "CRC stop at the last half-iteration");
    record_case(job, "CRC stop at the last half-iteration", 2);
    job = search_job(1, 2, ALC_ES_CRC, ALC_REENC_MOTHER, TB_STIM_RANDOM, 4, ALC_ST_NOT_CONVERGED,
                     "CRC-32 never met");
    record_case(job, "CRC-32 never met", 3);

    // stability with one iteration: its first chance is its last
    job = search_job(2, 1, ALC_ES_STABLE, ALC_REENC_MOTHER, TB_STIM_NOISELESS, 2, ALC_ST_OK,
                     "stable at half-iteration 2 of 2");
    record_case(job, "stable at half-iteration 2 of 2", 0);
    job = search_job(2, 1, ALC_ES_STABLE, ALC_REENC_PUNCTURE, TB_STIM_RANDOM, 2,
                     ALC_ST_NOT_CONVERGED, "not stable at half-iteration 2 of 2");
    record_case(job, "not stable at half-iteration 2 of 2", 1);
    job = search_job(0, 3, ALC_ES_STABLE, ALC_REENC_OFF, TB_STIM_NOISY, 6, ALC_ST_OK,
                     "stable first at the last half-iteration, CRC reported");
    record_case(job, "stable first at the last half-iteration, CRC reported", 2);

    // early stop off: every half-iteration runs, the CRC is still reported
    job = search_job(0, 2, ALC_ES_OFF, ALC_REENC_OFF, TB_STIM_NOISELESS, 4, ALC_ST_OK,
                     "early stop off, CRC passes");
    record_case(job, "early stop off, CRC passes", 3);
    job = search_job(2, ALC_MAX_ITER, ALC_ES_OFF, ALC_REENC_PUNCTURE, TB_STIM_NOISY,
                     2 * ALC_MAX_ITER, ALC_ST_OK, "sixteen iterations");
    record_case(job, "sixteen iterations", 0);

    // The rotated row is still marked valid, so the re-encoder starts
    // from a wrong state and must report the end-state error.
    job = search_job(3, 1, ALC_ES_OFF, ALC_REENC_MOTHER, TB_STIM_RANDOM, 2, ALC_ST_OK,
                     "wrong circulation entries");
    for (int attempt = 0; attempt < 20 && job != null && !job.exp_rec[2][9]; attempt++) begin
      env.sb.release_job(job);
      job = search_job(3, 1, ALC_ES_OFF, ALC_REENC_MOTHER, TB_STIM_RANDOM, 2, ALC_ST_OK,
                       "wrong circulation entries");
    end
    if (job != null && !job.exp_rec[2][9]) begin
      tb_error("no draw set ENC_END_ERR with a wrong circulation row");
    end
    record_case(job, "wrong circulation entries", 1);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Output layouts at odd sizes
  // ==========================================================================

  // Masks 3 to 5 are drawn so that the punctured stream ends on a beat, one
  // value past it and one value short of it, where the draw allows.
  function void layout_masks(tb_profile prof, int n);
    int want[3] = '{0, 1, 127};
    for (int m = 3; m < ALC_NUM_MASKS; m++) begin
      for (int attempt = 0; attempt < 4000; attempt++) begin
        int count;
        prof.mask_period[m] = $urandom_range(ALC_MASK_LEN, 1);
        for (int s = 0; s < ALC_NUM_STREAMS; s++) prof.mask_bits[m][s] = $urandom();
        count = 0;
        for (int k = 0; k < n; k++) begin
          for (int s = 0; s < ALC_NUM_STREAMS; s++) count += prof.transmitted(m, k, s);
        end
        if (count > 0 && count % 128 == want[m-3]) break;
      end
    end
  endfunction

  function void report_mask_ends(int p);
    string line;
    int    want[3] = '{0, 1, 127};
    line = "";
    for (int m = 0; m < ALC_NUM_MASKS; m++) begin
      int count;
      count = 0;
      for (int k = 0; k < env.profiles[p].n_couples; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) count += env.profiles[p].transmitted(m, k, s);
      end
      line = {line, $sformatf(" %0d", count % 128)};
      if (m >= 3 && (count == 0 || count % 128 != want[m-3])) begin
        tb_error($sformatf("N %0d mask %0d: no draw gave %0d values past a beat",
                           env.profiles[p].n_couples, m, want[m-3]));
      end
    end
    tb_info($sformatf("N %0d: decisions %0d, mother rate %0d and masks 0 to 5%s bits past a beat",
                      env.profiles[p].n_couples, (2 * env.profiles[p].n_couples) % 128,
                      (6 * env.profiles[p].n_couples) % 128, line));
  endfunction

  task test_spec_out_layout();
    int        sizes[6] = '{ALC_MIN_COUPLES, 62, 64, 65, 127, 128};
    tb_job     jobs[$];
    byte unsigned dec_image[$][$];
    byte unsigned code_image[$][$];
    int        ends[int];

    for (int p = 0; p < 7; p++) begin
      tb_profile prof;
      int        n;
      prof = new();
      prof.set_dvb_rcs(ALC_MIN_COUPLES);
      n    = (p < 6) ? sizes[p] : env.max_couples - 1;

      // N of a multiple of the trellis period has no circulation state
      if (n % prof.period == 0) n -= 2;
      if (n != ALC_MIN_COUPLES) prof.random_perm(n);
      layout_masks(prof, n);
      env.program_profile(p, prof);
      report_mask_ends(p);
    end

    // Each stimulus is decoded twice, at mother rate and punctured, from
    // the same draws.
    for (int p = 0; p < 7; p++) begin
      for (int m = 0; m < ALC_NUM_MASKS; m += (p < 6) ? 1 : 2) begin
        int unsigned seed;
        tb_job       pair[2];
        seed = $urandom();
        for (int i = 0; i < 2; i++) begin
          byte unsigned image[$];
          std::process::self().srandom(seed);
          pair[i]            = env.new_job(p, env.profiles[p].n_couples);
          pair[i].mask       = m;
          pair[i].iterations = 1 + m % 2;
          pair[i].es_mode    = ALC_ES_OFF;
          pair[i].llr_width  = 4 + m % 5;
          pair[i].lsb_scale  = 12;
          pair[i].replicas   = 1 + p % 2;
          pair[i].reenc_mode = (i == 0) ? ALC_REENC_MOTHER : ALC_REENC_PUNCTURE;
          pair[i].stim       = (m == 2) ? TB_STIM_RANDOM : TB_STIM_NOISY;
          env.prepare(pair[i]);
          if (!pair[i].accepted()) begin
            tb_error($sformatf("layout job rejected with %02h (%s)", pair[i].exp_status,
                               pair[i].describe()));
            continue;
          end
          spec_dec_image(pair[i], image);
          compare_image(pair[i], "decisions", image, 0, null, 1'b1);
          dec_image.push_back(image);
          spec_code_image(pair[i], pair[i].reenc_mode, image);
          compare_image(pair[i], "re-encoded output", image, 0, null, 1'b1);
          code_image.push_back(image);
          jobs.push_back(pair[i]);
          if (i == 1) ends[(8 * image.size() - spec_transmitted_count(pair[i])) % 128] = 1;
          check_spec_record(pair[i], "layout");
        end
        std::process::self().srandom(seed ^ 32'h5A5A_0F0F);
        if (pair[0].accepted() && pair[1].accepted() &&
            (pair[0].exp_rec[2] != pair[1].exp_rec[2] || pair[0].exp_rec[3] != pair[1].exp_rec[3])) begin
          tb_error($sformatf("N %0d mask %0d: model records differ between the two modes",
                             pair[0].n_couples, m));
        end
        for (int i = 0; i < 2; i++) if (pair[i].accepted()) env.submit(pair[i], (p + i) % 4);
      end
      env.wait_idle();
    end

    // memory against the images, which the model has already matched
    foreach (jobs[j]) begin
      compare_image(jobs[j], "decisions", dec_image[j], jobs[j].dec_addr, jobs[j].dec_region,
                    1'b0);
      compare_image(jobs[j], "re-encoded output", code_image[j], jobs[j].code_addr,
                    jobs[j].code_region, 1'b0);
    end

    // the punctured image is the mother-rate image without the untransmitted
    // positions
    for (int j = 0; j + 1 < jobs.size(); j += 2) begin
      int position;
      int bad;
      position = 0;
      bad      = 0;
      for (int k = 0; k < jobs[j].n_couples; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int mother_bit;
          int mother_pos;
          mother_pos = ALC_NUM_STREAMS * k + s;
          mother_bit = (env.mem.peek(jobs[j].code_addr + mother_pos / 8) >> (mother_pos % 8)) & 1;
          if (jobs[j].prof.transmitted(jobs[j].mask, k, s) != 0) begin
            if (((env.mem.peek(jobs[j+1].code_addr + position / 8) >> (position % 8)) & 1) !=
                mother_bit) bad++;
            position++;
          end
        end
      end
      if (bad != 0) begin
        tb_error($sformatf("N %0d mask %0d: %0d punctured bits differ from the mother-rate bits",
                           jobs[j].n_couples, jobs[j].mask, bad));
      end
    end
    tb_info($sformatf("spec_out_layout: %0d jobs, %0d punctured padding lengths modulo 128",
                      jobs.size(), ends.size()));
  endtask

  // ==========================================================================
  // Watchdog waits and limit changes
  // ==========================================================================

  // Cycles from the first LLR read to the record write of one job
  function longint job_span(tb_job job);
    return env.cring_region.last_write - job.llr_region[0].first_read;
  endfunction

  function tb_job wdog_job(int p, int iterations);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    job.mask       = 0;
    job.iterations = iterations;
    job.es_mode    = ALC_ES_OFF;
    job.llr_width  = 8;
    job.lsb_scale  = 2;
    job.replicas   = 1;
    job.reenc_mode = ALC_REENC_MOTHER;
    env.prepare(job);
    return job;
  endfunction

  task wdog_run(tb_job job, int limit, int expect_status, string what);
    string outcome;
    outcome = "own status";
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    if (expect_status == ALC_ST_TIMEOUT) begin
      job.inject = ALC_ST_TIMEOUT;
      outcome    = "TIMEOUT";
    end
    env.submit(job, 0);
    env.wait_idle();
    tb_info($sformatf("%s: limit %0d, %0d cycles from first LLR beat to record, %s", what, limit,
                      job_span(job), outcome));
  endtask

  task test_spec_wdog_waits();
    tb_job  job;
    longint fast;
    longint decode;
    longint drain;
    longint slow;
    int     limit;
    program_dvb(0);
    program_large(1);
    env.mem.set_fixed(40);
    env.axil.delay_pct = 0;

    // time of a short job with a fast memory, watchdog off
    job = wdog_job(0, 1);
    wdog_run(job, 0, ALC_ST_OK, "calibration");
    fast = job_span(job);
    slow = 2 * fast + 2000;
    limit = int'(fast) + 800;

    // LOADING counts the wait for LLR data
    env.mem.fixed_lat = int'(slow);
    env.mem.b_lat_min = 40;
    env.mem.b_lat_max = 40;
    wdog_run(wdog_job(0, 1), limit, ALC_ST_TIMEOUT, "LLR reads slow");
    wdog_run(wdog_job(0, 1), int'(slow + fast) + 800, ALC_ST_OK, "LLR reads slow, limit above");

    // DRAINING counts up to the last write response
    env.mem.fixed_lat = 40;
    env.mem.b_lat_min = int'(slow);
    env.mem.b_lat_max = int'(slow);
    wdog_run(wdog_job(0, 1), limit, ALC_ST_TIMEOUT, "write responses slow");
    wdog_run(wdog_job(0, 1), int'(slow + fast) + 800, ALC_ST_OK,
             "write responses slow, limit above");
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;

    // a long job, to time the limit writes against its decode
    job = wdog_job(1, 4);
    wdog_run(job, 0, ALC_ST_OK, "long job");
    decode = job.last_mon - job.first_mon;
    drain  = env.cring_region.last_write - job.last_mon;
    tb_info($sformatf("long job: %0d cycles of decode, %0d from the last decision to the record",
                      decode, drain));

    // Limit 0 holds the count, so a limit written late counts from there.
    job = wdog_job(1, 4);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    env.submit(job, 1);
    while (job.first_mon < 0) env.wait_cycles(1);
    env.wait_cycles(int'(decode / 2));
    limit = int'(decode / 2 + drain) + 1500;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    env.wait_idle();
    tb_info($sformatf("limit %0d written at half the decode of a job held at 0: %0d cycles in all",
                      limit, job_span(job)));
    if (job_span(job) <= limit) tb_error("the held job finished inside the limit, no evidence");

    // A limit below the count kept so far ends the job at once.
    job = wdog_job(1, 4);
    job.inject = ALC_ST_TIMEOUT;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd1_000_000);
    env.submit(job, 2);
    while (job.first_mon < 0) env.wait_cycles(1);
    env.wait_cycles(int'(decode / 2));
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(decode / 4));
    env.wait_idle();
    tb_info($sformatf("limit %0d written at half the decode, %0d cycles from first LLR beat to %s",
                      decode / 4, job_span(job), "record"));
    if (job.dec_writes.exists(8)) tb_error("the job decoded to its end after the limit fell");

    // Limit 0 written mid-decode holds the count below a limit the job
    // would otherwise pass.
    job   = wdog_job(1, 4);
    limit = int'(decode / 2);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    env.submit(job, 3);
    while (job.first_mon < 0) env.wait_cycles(1);
    env.wait_cycles(int'(decode / 4));
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    env.wait_idle();
    tb_info($sformatf("limit %0d, then 0 at a quarter of the decode: %0d cycles in all", limit,
                      job_span(job)));
    if (job_span(job) <= limit) tb_error("the job finished inside the limit, no evidence");
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    env.axil.delay_pct = 30;
  endtask

  // ==========================================================================
  // Abort against completion and against watchdog expiry
  // ==========================================================================

  longint abort_anchor;

  // One round: the job is submitted on ring 1 and the abort is written
  // offset cycles after the calibrated event. Returns 1 when the record
  // has ABORTED. With own_allowed set, a watchdog limit may end the job
  // with TIMEOUT or leave it its own status.
  task abort_round(tb_job job, int limit, longint event_delay, int offset, bit do_abort,
                   output bit aborted, output longint event_at, input bit own_allowed = 1'b0);
    logic [15:0] block;
    logic [31:0] data;
    longint      start;
    block = ALC_REG_RING_BASE + ALC_REG_RING_STRIDE;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    job.may_abort = do_abort;
    if (limit != 0 && own_allowed) job.may_timeout = 1'b1;
    else if (limit != 0) job.inject = ALC_ST_TIMEOUT;
    env.drain_lock.get();
    env.axil.write(ALC_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    env.submit(job, 1);
    start = cif.cycle;
    if (do_abort) begin
      while (cif.cycle < start + event_delay + offset) @(posedge cif.clk_i);
      env.axil.write(block + ALC_RING_CTRL, 32'h3);
      poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 4000, data);
      env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h20, 32'h20);
      env.axil.read_check(block + ALC_RING_STATUS, 32'h0, 32'h3);
    end
    env.drain_lock.put();
    env.wait_idle();
    event_at = env.cring_region.last_write - start;
    aborted  = (job.inject == ALC_ST_ABORTED);
    if (do_abort) begin
      env.axil.read(block + ALC_RING_CONS, data);
      if (int'(data[15:0]) != env.ring_prod[1]) begin
        tb_error($sformatf("ring 1 CONS %0d after the abort, PROD %0d", data[15:0],
                           env.ring_prod[1]));
      end
      env.axil.write(block + ALC_RING_CTRL, 32'h1);
    end
  endtask

  // A coarse pass finds the step where the outcome turns, and a fine pass
  // covers every cycle of that step.
  task abort_sweep(string what, int p, int iterations, int limit, int first, int last);
    longint event_delay;
    longint event_at;
    bit     aborted;
    bit     previous;
    int     turn;
    int     counts[2];
    int     offsets[$];
    bit     outcome[int];
    tb_job  job;
    job = wdog_job(p, iterations);
    abort_round(job, limit, 0, 0, 1'b0, aborted, event_delay);
    tb_info($sformatf("%s: record written %0d cycles after the doorbell", what, event_delay));
    counts = '{0, 0};
    turn   = last;
    for (int offset = first; offset <= last; offset += 10) begin
      job = wdog_job(p, iterations);
      abort_round(job, limit, event_delay, offset, 1'b1, aborted, event_at);
      outcome[offset] = aborted;
      counts[aborted]++;
      if (!aborted && turn == last) turn = offset;
    end
    for (int offset = turn - 9; offset < turn; offset++) begin
      if (offset < first) continue;
      job = wdog_job(p, iterations);
      abort_round(job, limit, event_delay, offset, 1'b1, aborted, event_at);
      outcome[offset] = aborted;
      counts[aborted]++;
    end

    // ABORTED up to one cycle, the job's own status after it. The offsets
    // are walked in order, because Verilator walks negative keys last.
    previous = 1'b1;
    for (int offset = first; offset <= last; offset++) begin
      if (!outcome.exists(offset)) continue;
      if (outcome[offset] && !previous) begin
        tb_error($sformatf("%s: ABORTED at offset %0d after the job's own status earlier", what,
                           offset));
      end
      if (!outcome[offset] && previous) begin
        tb_info($sformatf("%s: own status from offset %0d", what, offset));
      end
      previous = outcome[offset];
    end
    tb_info($sformatf("%s: %0d rounds ABORTED, %0d with the job's own status", what, counts[1],
                      counts[0]));
    if (counts[0] == 0 || counts[1] == 0) begin
      tb_error($sformatf("%s: the sweep did not reach both outcomes", what));
    end
  endtask

  task test_spec_abort_race();
    program_dvb(0);
    env.mem.set_fixed(30);
    env.axil.delay_pct = 0;
    stop_consumer();
    fork
      env.consumer();
    join_none

    // abort while the job completes: the record keeps its status once it
    // has been handed over
    abort_sweep("abort against completion", 0, 1, 0, -200, 20);

    // abort against the watchdog expiry, which comes during decode
    abort_sweep("abort against watchdog expiry", 0, 4, 400, -300, 20);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    env.axil.delay_pct = 30;
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_valid_pairs": begin
        start();
        test_spec_valid_pairs();
        stop();
      end
      "spec_record_stop": begin
        start();
        test_spec_record_stop();
        stop();
      end
      "spec_out_layout": begin
        start();
        test_spec_out_layout();
        stop();
      end
      "spec_wdog_waits": begin
        start();
        test_spec_wdog_waits();
        stop();
      end
      "spec_abort_race": begin
        start();
        test_spec_abort_race();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
