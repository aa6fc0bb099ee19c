// ============================================================================
// tb_profile.svh : code profile contents and generators
// ============================================================================

class tb_profile;

  int          fb_taps;
  int          y_taps;
  int          w_taps;
  int          period;
  int          swap_en;
  int          window64;
  int          prologue;
  int          p0;
  int          q[4];
  int unsigned crc_poly;
  int unsigned crc_init;
  int          crc_len;
  int          circ_valid;
  int          circ[ALC_MAX_PERIOD][ALC_NUM_STATES];
  int          scale[ALC_MAX_ITER];
  int          mask_period[ALC_NUM_MASKS];
  int unsigned mask_bits[ALC_NUM_MASKS][ALC_NUM_STREAMS];
  int          n_couples;

  // ==========================================================================
  // Arithmetic helpers
  // ==========================================================================

  static function int gcd(int a, int b);
    int t;
    while (b != 0) begin
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  function int zero_step(int state, int steps);
    for (int i = 0; i < steps; i++) state = int'(alc_next_state(3'(state), 2'd0, 3'(fb_taps)));
    return state;
  endfunction

  // Rows of (I + G^r)^-1 from the model, each checked against a search over
  // the eight states
  function void compute_circ();
    circ_valid = 0;
    foreach (circ[r, s]) circ[r][s] = 0;
    for (int r = 0; r < period && r < ALC_MAX_PERIOD; r++) begin
      int packed_row;
      packed_row = alc_dpi_circ_row(fb_taps, period, r);
      if (packed_row < 0) continue;
      circ_valid |= 1 << r;
      for (int s = 0; s < ALC_NUM_STATES; s++) circ[r][s] = (packed_row >> (3 * s)) & 7;
    end
    check_circ();
  endfunction

  function void check_circ();
    for (int r = 0; r < period && r < ALC_MAX_PERIOD; r++) begin
      int hits[ALC_NUM_STATES];
      int solution[ALC_NUM_STATES];
      bit bijective;
      foreach (hits[s]) hits[s] = 0;
      for (int sc = 0; sc < ALC_NUM_STATES; sc++) begin
        int image;
        image           = sc ^ zero_step(sc, r);
        solution[image] = sc;
        hits[image]++;
      end
      bijective = 1'b1;
      foreach (hits[s]) if (hits[s] != 1) bijective = 1'b0;
      if (bijective != circ_valid[r]) begin
        tb_error($sformatf("taps %03b period %0d row %0d: model validity %0d, search %0d", fb_taps,
                           period, r, circ_valid[r], bijective));
      end else if (bijective) begin
        foreach (solution[s]) begin
          if (circ[r][s] != solution[s]) begin
            tb_error($sformatf("taps %03b row %0d entry %0d: model %0d, search %0d", fb_taps, r,
                               s, circ[r][s], solution[s]));
          end
        end
      end
    end
  endfunction

  // ==========================================================================
  // Feedback tap sets
  // ==========================================================================

  // Every recursive eight-state tap set (s3 in the feedback, so G has a
  // period), with the drawn count of each
  static int tap_sets[$];
  static int tap_period[int];
  static int tap_rows[int];
  static int tap_drawn[int];

  static function void find_tap_sets();
    if (tap_sets.size() != 0) return;
    for (int taps = 1; taps < 8; taps++) begin
      int p;
      int rows;
      p = alc_dpi_fb_period(taps);
      if (p == 0) continue;
      rows = 0;
      for (int r = 0; r < p; r++) if (alc_dpi_circ_row(taps, p, r) >= 0) rows |= 1 << r;
      tap_sets.push_back(taps);
      tap_period[taps] = p;
      tap_rows[taps]   = rows;
      tap_drawn[taps]  = 0;
    end
  endfunction

  // A tap set not drawn yet comes first. After that only tap sets with a
  // circulation row are drawn, because a job of any other is rejected.
  static function int draw_taps(bit any_rows);
    int pool[$];
    find_tap_sets();
    foreach (tap_sets[i]) begin
      if (tap_drawn[tap_sets[i]] == 0 && (any_rows || tap_rows[tap_sets[i]] != 0)) begin
        pool.push_back(tap_sets[i]);
      end
    end
    if (pool.size() == 0) begin
      foreach (tap_sets[i]) if (tap_rows[tap_sets[i]] != 0) pool.push_back(tap_sets[i]);
    end
    return pool[$urandom_range(pool.size() - 1, 0)];
  endfunction

  // ==========================================================================
  // Puncture masks
  // ==========================================================================

  function void set_mask(int m, int mask_len, int unsigned a, int unsigned b, int unsigned y1,
                         int unsigned w1, int unsigned y2, int unsigned w2);
    mask_period[m]  = mask_len;
    mask_bits[m][0] = a;
    mask_bits[m][1] = b;
    mask_bits[m][2] = y1;
    mask_bits[m][3] = w1;
    mask_bits[m][4] = y2;
    mask_bits[m][5] = w2;
  endfunction

  function void standard_masks();
    set_mask(0, 1, 1, 1, 1, 1, 1, 1);
    set_mask(1, 4, 'hF, 'hF, 1, 0, 1, 0);
    set_mask(2, 6, 'h3F, 'h3F, 1, 0, 1, 0);
    set_mask(3, 2, 3, 3, 1, 2, 2, 1);
    set_mask(4, 3, 7, 7, 7, 0, 7, 0);
    set_mask(5, 1, 1, 1, 1, 0, 1, 0);
  endfunction

  function void random_masks();
    standard_masks();
    for (int m = 3; m < ALC_NUM_MASKS; m++) begin
      mask_period[m] = $urandom_range(ALC_MASK_LEN, 1);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        mask_bits[m][s] = $urandom();
        if (mask_period[m] < ALC_MASK_LEN) mask_bits[m][s] &= (1 << mask_period[m]) - 1;
      end
    end
  endfunction

  // ==========================================================================
  // Whole profiles
  // ==========================================================================

  function void set_common();
    crc_poly = 0;
    crc_init = 0;
    crc_len  = 0;
    foreach (scale[i]) scale[i] = 12;
    standard_masks();
  endfunction

  function void set_dvb_rcs(int n);
    int p1;
    int p2;
    int p3;
    set_common();
    fb_taps   = 'b101;
    y_taps    = 'b1101;
    w_taps    = 'b1001;
    period    = 7;
    swap_en   = 1;
    window64  = 0;
    prologue  = 64;
    n_couples = n;
    case (n)
      48: begin
        p0 = 11;
        p1 = 24;
        p2 = 0;
        p3 = 24;
      end
      default: begin
        p0 = 19;
        p1 = 376;
        p2 = 224;
        p3 = 600;
      end
    endcase
    q[0] = 1 % n;
    q[1] = (1 + n / 2 + p1) % n;
    q[2] = (1 + p2) % n;
    q[3] = (1 + n / 2 + p3) % n;
    compute_circ();
  endfunction

  function void random_perm(int n);
    bit distinct;
    int residue[4];
    n_couples = n;
    if (n % 4 == 0) begin
      do p0 = $urandom_range(n - 1, 1); while (gcd(p0, n / 4) != 1);
      do begin
        foreach (q[r]) begin
          q[r]       = $urandom_range(n - 1, 0);
          residue[r] = (p0 * r + q[r]) % 4;
        end
        distinct = 1'b1;
        for (int a = 0; a < 4; a++)
          for (int b = a + 1; b < 4; b++) if (residue[a] == residue[b]) distinct = 1'b0;
      end while (!distinct);
    end else begin
      do p0 = $urandom_range(n - 1, 1); while (gcd(p0, n) != 1);
      q[0] = $urandom_range(n - 1, 0);
      q[1] = q[0];
      q[2] = q[0];
      q[3] = q[0];
    end
  endfunction

  // With any_rows set, tap sets without a circulation row are drawn too, and
  // every job of such a profile is rejected with BAD_CIRCULATION.
  function void set_random(int n, int max_n, bit any_rows = 1'b0);
    set_common();
    fb_taps = draw_taps(any_rows);
    period  = tap_period[fb_taps];
    tap_drawn[fb_taps]++;
    compute_circ();

    // move N to a loaded circulation row, staying inside the build
    if (circ_valid != 0 && ((circ_valid >> (n % period)) & 1) == 0) begin
      int step;
      step = (n + period <= max_n) ? 1 : -1;
      while (((circ_valid >> (n % period)) & 1) == 0) n += step;
    end

    y_taps   = $urandom_range(15, 1);
    w_taps   = $urandom_range(15, 1);
    swap_en  = $urandom_range(1, 0);
    window64 = $urandom_range(1, 0);
    prologue = ($urandom_range(3, 0) == 0) ? 64 : $urandom_range(64, 0);
    random_perm(n);
    foreach (scale[i]) scale[i] = $urandom_range(16, 8);
    random_masks();
    if ($urandom_range(1, 0) == 1) begin
      crc_len  = $urandom_range(32, 4);
      crc_poly = $urandom() | 1;
      crc_init = $urandom();
    end
    compute_circ();
  endfunction

  // ==========================================================================
  // Model and register images
  // ==========================================================================

  function void apply(chandle h, bit enabled);
    alc_dpi_prof_set(h, "fb_taps", 0, fb_taps);
    alc_dpi_prof_set(h, "y_taps", 0, y_taps);
    alc_dpi_prof_set(h, "w_taps", 0, w_taps);
    alc_dpi_prof_set(h, "period", 0, period);
    alc_dpi_prof_set(h, "swap_en", 0, swap_en);
    alc_dpi_prof_set(h, "window", 0, window64 ? 64 : 32);
    alc_dpi_prof_set(h, "prologue", 0, prologue);
    alc_dpi_prof_set(h, "p0", 0, p0);
    foreach (q[r]) alc_dpi_prof_set(h, "q", r, q[r]);
    foreach (scale[i]) alc_dpi_prof_set(h, "scale", i, scale[i]);
    for (int m = 0; m < ALC_NUM_MASKS; m++) begin
      alc_dpi_prof_set(h, "mask_period", m, mask_period[m]);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        alc_dpi_prof_set(h, "mask_bits", m * ALC_NUM_STREAMS + s, int'(mask_bits[m][s]));
      end
    end
    foreach (circ[r, s]) alc_dpi_prof_set(h, "circ", r * 8 + s, circ[r][s]);
    alc_dpi_prof_set(h, "circ_valid", 0, circ_valid);
    alc_dpi_prof_set(h, "crc_poly", 0, int'(crc_poly));
    alc_dpi_prof_set(h, "crc_init", 0, int'(crc_init));
    alc_dpi_prof_set(h, "crc_len", 0, crc_len);
    alc_dpi_prof_set(h, "enabled", 0, int'(enabled));
  endfunction

  function logic [31:0] code_word();
    logic [31:0] word;
    word        = '0;
    word[2:0]   = 3'(fb_taps);
    word[7:4]   = 4'(y_taps);
    word[11:8]  = 4'(w_taps);
    word[14:12] = 3'(period);
    word[16]    = 1'(swap_en);
    word[17]    = 1'(window64);
    word[30:24] = 7'(prologue);
    return word;
  endfunction

  // register offset and value of every table word, in offset order
  function void table_words(ref logic [15:0] offsets[$], ref logic [31:0] values[$]);
    logic [31:0] word;
    offsets.delete();
    values.delete();
    offsets.push_back(ALC_PROF_CODE);
    values.push_back(code_word());
    offsets.push_back(ALC_PROF_P0);
    values.push_back(32'(p0));
    for (int r = 0; r < 4; r++) begin
      offsets.push_back(ALC_PROF_Q0 + 16'(4 * r));
      values.push_back(32'(q[r]));
    end
    offsets.push_back(ALC_PROF_CRC_POLY);
    values.push_back(crc_poly);
    offsets.push_back(ALC_PROF_CRC_INIT);
    values.push_back(crc_init);
    offsets.push_back(ALC_PROF_CRC_LEN);
    values.push_back(32'(crc_len));
    offsets.push_back(ALC_PROF_CIRC_VALID);
    values.push_back(32'(circ_valid));
    for (int r = 0; r < ALC_MAX_PERIOD; r++) begin
      word = '0;
      for (int s = 0; s < ALC_NUM_STATES; s++) word[3*s+:3] = 3'(circ[r][s]);
      offsets.push_back(ALC_PROF_CIRC_ROW0 + 16'(4 * r));
      values.push_back(word);
    end
    for (int i = 0; i < 4; i++) begin
      word = '0;
      for (int e = 0; e < 4; e++) word[8*e+:5] = 5'(scale[4*i+e]);
      offsets.push_back(ALC_PROF_SCALE0 + 16'(4 * i));
      values.push_back(word);
    end
    for (int m = 0; m < ALC_NUM_MASKS; m++) begin
      offsets.push_back(ALC_PROF_MASK0 + 16'(32 * m));
      values.push_back(32'(mask_period[m]));
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        offsets.push_back(ALC_PROF_MASK0 + 16'(32 * m + 4 + 4 * s));
        values.push_back(mask_bits[m][s]);
      end
    end
  endfunction

  function int transmitted(int m, int k, int s);
    return int'(mask_bits[m][s][k%mask_period[m]]);
  endfunction

endclass
