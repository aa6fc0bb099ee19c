// ============================================================================
// tb_job.svh : one decoder job, its stimulus and expected results
// ============================================================================

typedef enum int {
  TB_STIM_RANDOM,
  TB_STIM_NOISY,
  TB_STIM_NOISELESS,
  TB_STIM_OPPOSED
} tb_stim_e;

class tb_job;

  // descriptor fields
  tb_profile       prof;
  int              profile;
  int              n_couples;
  int              mask;
  int              iterations;
  int              es_mode;
  int              llr_width;
  int              lsb_scale;
  int              replicas;
  int              reenc_mode;
  int unsigned     tag;
  longint unsigned llr_addr[ALC_MAX_REPLICAS];
  longint unsigned dec_addr;
  longint unsigned code_addr;
  bit              profile_enabled;
  int              dec_offset;
  longint unsigned llr_offset;
  int              inject;
  bit              may_abort;
  bit              may_timeout;
  bit              may_disable;

  // stimulus
  tb_stim_e        stim;
  int              noise;
  int              info[];
  bit              codeword_ok;

  // placement and results
  int              ring;
  int              slot;
  chandle          h;
  int              exp_status;
  logic [31:0]     exp_rec[4];
  int              stream_bytes;
  int              dec_bytes;
  int              code_bytes;
  tb_region        llr_region[ALC_MAX_REPLICAS];
  tb_region        dec_region;
  tb_region        code_region;
  tb_region        err_region;
  int              core;
  longint          submit_cycle;
  longint          start_cycle;
  longint          ready_cycle;
  longint          decode_cycle;
  longint          done_cycle;
  longint          first_mon;
  longint          last_mon;
  int              ext_writes[int];
  int              dec_writes[int];
  bit              ext_seen[int];
  bit              dec_seen[int];

  function new();
    profile         = 0;
    mask            = 0;
    iterations      = 4;
    es_mode         = ALC_ES_OFF;
    llr_width       = 8;
    lsb_scale       = 8;
    replicas        = 1;
    reenc_mode      = ALC_REENC_MOTHER;
    stim            = TB_STIM_NOISY;
    noise           = 40;
    profile_enabled = 1'b1;
    dec_offset      = 0;
    llr_offset      = 0;
    inject          = ALC_ST_OK;
    may_abort       = 1'b0;
    may_timeout     = 1'b0;
    may_disable     = 1'b0;
    core            = -1;
    start_cycle     = -1;
    ready_cycle     = -1;
    decode_cycle    = -1;
    first_mon       = -1;
    last_mon        = -1;
    h               = null;
  endfunction

  function bit accepted();
    return exp_status == ALC_ST_OK || exp_status == ALC_ST_NOT_CONVERGED;
  endfunction

  // The job's mask transmits no value (interface section 7.1), so its LLR
  // streams and a punctured codeword have zero beats. Known before prepare.
  function bit sends_nothing();
    if (mask < 0 || mask >= ALC_NUM_MASKS || prof.mask_period[mask] < 1 ||
        prof.mask_period[mask] > ALC_MASK_LEN) begin
      return 1'b0;
    end
    for (int k = 0; k < n_couples; k++) begin
      for (int s = 0; s < ALC_NUM_STREAMS; s++) if (prof.transmitted(mask, k, s) != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ==========================================================================
  // Descriptor image
  // ==========================================================================

  function void descriptor(ref logic [31:0] words[16]);
    foreach (words[i]) words[i] = '0;
    words[0][11:0]  = 12'(n_couples);
    words[0][14:12] = 3'(profile);
    words[0][18:16] = 3'(mask);
    words[0][24:20] = 5'(iterations);
    words[0][26:25] = 2'(es_mode);
    words[1][3:0]   = 4'(llr_width);
    words[1][9:4]   = 6'(lsb_scale);
    words[1][12:10] = 3'(replicas);
    words[1][14:13] = 2'(reenc_mode);
    words[2]        = tag;
    for (int r = 0; r < ALC_MAX_REPLICAS; r++) begin
      words[4+2*r] = llr_addr[r][31:0];
      words[5+2*r] = llr_addr[r][63:32];
    end
    words[12] = dec_addr[31:0];
    words[13] = dec_addr[63:32];
    words[14] = code_addr[31:0];
    words[15] = code_addr[63:32];
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Appends the CRC register of the message, most significant bit first, as
  // the last bits of the block so that a clean decode passes the check.
  function void append_crc();
    int unsigned c;
    int          bits;
    int          x;
    int          f;
    int          len;
    len  = prof.crc_len;
    bits = 2 * n_couples - len;
    c    = (len == 32) ? prof.crc_init : prof.crc_init & ((1 << len) - 1);
    for (int i = 0; i < bits; i++) begin
      x = (info[i/2] >> (1 - i % 2)) & 1;
      f = x ^ ((c >> (len - 1)) & 1);
      c = c << 1;
      if (len < 32) c &= (1 << len) - 1;
      if (f != 0) c ^= (len == 32) ? prof.crc_poly : prof.crc_poly & ((1 << len) - 1);
    end
    for (int i = 0; i < len; i++) begin
      int pos;
      int bit_value;
      pos       = bits + i;
      bit_value = (c >> (len - 1 - i)) & 1;
      if (pos % 2 == 0) info[pos/2] = (info[pos/2] & 1) | (bit_value << 1);
      else info[pos/2] = (info[pos/2] & 2) | bit_value;
    end
  endfunction

  function int clamp_llr(int value);
    int top;
    top = (1 << (llr_width - 1)) - 1;
    if (value > top) return top;
    if (value < -top - 1) return -top - 1;
    return value;
  endfunction

  function int received(int code_bit, int replica);
    int amplitude;
    int value;
    amplitude = (1 << (llr_width - 1)) - 1;
    case (stim)
      TB_STIM_NOISELESS: value = code_bit ? -amplitude : amplitude;
      TB_STIM_OPPOSED: value = (replica % 2 == 0) ? amplitude : -amplitude - 1;
      TB_STIM_RANDOM: value = $urandom_range(2 * amplitude + 1, 0) - amplitude - 1;
      default: begin
        value = code_bit ? -amplitude / 2 : amplitude / 2;
        value += (int'($urandom_range(2 * noise, 0)) - noise) * amplitude / 64;
      end
    endcase
    return clamp_llr(value);
  endfunction

  function void make_stimulus();
    info = new[n_couples];
    foreach (info[k]) begin
      info[k] = $urandom_range(3, 0);
      alc_dpi_info_set(h, k, info[k]);
    end
    if (prof.crc_len != 0) begin
      append_crc();
      foreach (info[k]) alc_dpi_info_set(h, k, info[k]);
    end
    codeword_ok = (alc_dpi_encode(h) == 0);
    for (int r = 0; r < replicas; r++) begin
      for (int k = 0; k < n_couples; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int code_bit;
          code_bit = codeword_ok ? alc_dpi_cw(h, k, s) : 0;
          alc_dpi_llr_set(h, r, k, s, received(code_bit, r));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Model run
  // ==========================================================================

  function void set_model_addr(string field, longint unsigned addr);
    alc_dpi_desc_set(h, field, int'(addr[31:0]));
    alc_dpi_desc_set(h, {field, "_hi"}, int'(addr[63:32]));
  endfunction

  function void build(int max_couples, int address_width);
    h = alc_dpi_new();
    prof.apply(h, profile_enabled);
    alc_dpi_desc_set(h, "n", n_couples);
    alc_dpi_desc_set(h, "profile", profile);
    alc_dpi_desc_set(h, "mask", mask);
    alc_dpi_desc_set(h, "iterations", iterations);
    alc_dpi_desc_set(h, "es_mode", es_mode);
    alc_dpi_desc_set(h, "llr_width", llr_width);
    alc_dpi_desc_set(h, "lsb_scale", lsb_scale);
    alc_dpi_desc_set(h, "replicas", replicas);
    alc_dpi_desc_set(h, "reenc_mode", reenc_mode);
    alc_dpi_desc_set(h, "tag", int'(tag));
    alc_dpi_desc_set(h, "addr_width", address_width);
    foreach (llr_addr[r]) set_model_addr($sformatf("llr_addr%0d", r), llr_addr[r]);
    set_model_addr("dec_addr", dec_addr);
    set_model_addr("code_addr", code_addr);

    exp_status = alc_dpi_validate(h, max_couples);

    foreach (exp_rec[i]) exp_rec[i] = '0;
    exp_rec[0] = tag;
    if (exp_status != ALC_ST_OK) begin
      exp_rec[1][7:0] = 8'(exp_status);
      return;
    end

    make_stimulus();
    stream_bytes = alc_dpi_stream_bytes(h);
    decode();
  endfunction

  // Decodes the received values held in the model and takes the record and
  // output lengths. A test that changes the values, the profile or the
  // descriptor in the model calls it again.
  function void decode();
    alc_dpi_derm(h);
    exp_status      = alc_dpi_decode(h);
    exp_rec[1][7:0] = 8'(exp_status);
    if (alc_dpi_result(h, "status") != exp_status) begin
      tb_error($sformatf("model status %0d and result status %0d differ", exp_status,
                         alc_dpi_result(h, "status")));
    end
    exp_rec[2]        = '0;
    exp_rec[2][5:0]   = 6'(alc_dpi_result(h, "half_iters"));
    exp_rec[2][8]     = 1'(alc_dpi_result(h, "crc_pass"));
    exp_rec[2][9]     = 1'(alc_dpi_result(h, "enc_end_err"));
    exp_rec[2][10]    = 1'(alc_dpi_result(h, "crc_checked"));
    exp_rec[2][31:16] = 16'(alc_dpi_result(h, "chan_errors"));
    exp_rec[3]        = alc_dpi_result(h, "crc_value");
    dec_bytes         = alc_dpi_out_bytes(h, 0);
    code_bytes        = (reenc_mode == ALC_REENC_OFF) ? 0 : alc_dpi_out_bytes(h, 1);
  endfunction

  function void set_place(int ring, int slot);
    this.ring        = ring;
    this.slot        = slot;
    exp_rec[1][9:8]  = 2'(ring);
    exp_rec[1][31:16] = 16'(slot);
  endfunction

  function string describe();
    return $sformatf({"tag %0h N %0d profile %0d mask %0d iter %0d es %0d width %0d scale %0d",
                      " replicas %0d reenc %0d stim %0d"}, tag, n_couples, profile, mask,
                     iterations, es_mode, llr_width, lsb_scale, replicas, reenc_mode, stim);
  endfunction

  function void release_model();
    if (h != null) alc_dpi_free(h);
    h = null;
  endfunction

endclass
