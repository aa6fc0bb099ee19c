// ============================================================================
// core_tb_pkg.sv : alc_core testbench jobs, driver and scoreboard
// ============================================================================

package core_tb_pkg;
  import alc_pkg::*;
  import alc_dpi_pkg::*;

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // A local xorshift generator keeps every job identical across simulators.
  class core_rng;
    int unsigned state;

    function new(int unsigned seed);
      state = (seed == 0) ? 32'h1234_5678 : seed;
    endfunction

    function int unsigned next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    // uniform in lo .. hi
    function int range(int lo, int hi);
      return lo + int'(next() % $unsigned(hi - lo + 1));
    endfunction

    function bit chance(int percent);
      return range(0, 99) < percent;
    endfunction
  endclass

  // ==========================================================================
  // Code helpers
  // ==========================================================================

  function automatic int gcd(int a, int b);
    while (b != 0) begin
      int t;
      t = a % b;
      a = b;
      b = t;
    end
    return a;
  endfunction

  // zero-input state map G applied r times
  function automatic int state_map(int fb, int state, int r);
    for (int i = 0; i < r; i++) begin
      int s1;
      int s2;
      int s3;
      int t;
      s1    = (state >> 2) & 1;
      s2    = (state >> 1) & 1;
      s3    = state & 1;
      t     = ((fb & 1) & s1) ^ (((fb >> 1) & 1) & s2) ^ (((fb >> 2) & 1) & s3);
      state = (t << 2) | (s1 << 1) | s2;
    end
    return state;
  endfunction

  // order of G, 0 when G is singular
  function automatic int map_period(int fb);
    if (((fb >> 2) & 1) == 0) begin
      return 0;
    end
    for (int p = 1; p <= 7; p++) begin
      bit same;
      same = 1'b1;
      for (int s = 0; s < 8; s++) begin
        if (state_map(fb, s, p) != s) begin
          same = 1'b0;
        end
      end
      if (same) begin
        return p;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Job
  // ==========================================================================

  class core_job;
    int unsigned id;
    chandle      model;
    string       name;

    // profile
    int          fb_taps;
    int          y_taps;
    int          w_taps;
    int          period;
    int          swap_en;
    int          window;
    int          prologue;
    int          p0;
    int          q           [              4];
    int          scale       [   ALC_MAX_ITER];
    int          mask_period;
    int unsigned mask_bits   [ALC_NUM_STREAMS];
    int          circ        [              8] [8];
    int          circ_valid;
    int          crc_len;
    int unsigned crc_poly;
    int unsigned crc_init;
    bit          crc_fill;

    // descriptor and stimulus
    int          n;
    int          iterations;
    int          es_mode;
    bit          noiseless;
    int          amplitude;
    int          noise;
    alc_status_e load_status;
    int          load_pace;
    int          chan        [             ];
    int          info        [             ];
    int          perm_addr   [             ];

    // abort plan, a half state or FREE for none
    alc_half_state_e abort_plan;
    int              abort_half_iter;
    int              abort_delay;
    bit              abort_in_check;

    // expected outcome
    int          status;
    int          half_iters;
    int          last_dec2;
    int          expect_cancel;

    // observed
    int          ext_writes  [             ];
    int          dec_writes  [             ];
    int          hi_cycles   [             ];
    bit          drained;
    int          hi_ends;
    int          cancelled;
    int          abort_seen;
    bit          aborted;

    function new(int unsigned id, string name);
      this.id   = id;
      this.name = name;
      model     = alc_dpi_new();
      for (int i = 0; i < ALC_MAX_ITER; i++) begin
        scale[i] = 12;
      end
      mask_period = 1;
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        mask_bits[s] = 32'hffff_ffff;
      end
      es_mode     = 0;
      iterations  = 1;
      amplitude   = 10;
      noise       = 10;
      noiseless   = 1'b0;
      load_status = ALC_ST_OK;
      load_pace   = 0;
      crc_len     = 0;
      crc_poly    = 0;
      crc_init    = 0;
      crc_fill    = 1'b0;
      abort_plan  = ALC_HALF_FREE;
      abort_seen  = -1;
    endfunction

    function void random_crc(core_rng rng, int len);
      crc_len  = len;
      crc_poly = rng.next() | 1;
      crc_init = rng.next();
      crc_fill = 1'b1;
    endfunction

    function bit crc_mode();
      return es_mode == ALC_ES_CRC || es_mode == ALC_ES_EITHER;
    endfunction

    // The last crc_len couple bits carry the register of the bits before
    // them, most significant bit first, so a correct decision passes.
    function void fill_crc();
      longint unsigned mask;
      longint unsigned c;
      int              total;
      bit              bits[];
      total = 2 * n;
      bits  = new[total];
      mask  = (64'd1 << crc_len) - 1;
      for (int k = 0; k < n; k++) begin
        bits[2*k]   = (info[k] >> 1) & 1;
        bits[2*k+1] = info[k] & 1;
      end
      c = longint'(crc_init) & mask;
      for (int i = 0; i < total - crc_len; i++) begin
        bit f;
        f = bits[i] ^ ((c >> (crc_len - 1)) & 1);
        c = (c << 1) & mask;
        if (f) c = c ^ (longint'(crc_poly) & mask);
      end
      for (int i = 0; i < crc_len; i++) begin
        bits[total-crc_len+i] = (c >> (crc_len - 1 - i)) & 1;
      end
      for (int k = 0; k < n; k++) begin
        info[k] = 2 * bits[2*k] + bits[2*k+1];
      end
    endfunction

    // every decision of h equals the one of h - 1
    function bit model_stable(int h);
      if (h < 2) return 1'b0;
      for (int k = 0; k < n; k++) begin
        if (alc_dpi_dec(model, h, k) != alc_dpi_dec(model, h - 1, k)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // ------------------------------------------------------------------------
    // Profiles
    // ------------------------------------------------------------------------

    // circulation rows from (I + G^r)^-1, row r valid where that inverse exists
    function void make_circ();
      circ_valid = 0;
      for (int r = 0; r < 8; r++) begin
        for (int s = 0; s < 8; s++) begin
          circ[r][s] = 0;
        end
      end
      for (int r = 1; r < period; r++) begin
        int image     [8];
        bit bijective;
        bijective = 1'b1;
        for (int s = 0; s < 8; s++) begin
          image[s] = -1;
        end
        for (int sc = 0; sc < 8; sc++) begin
          int s0n;
          s0n = state_map(fb_taps, sc, r) ^ sc;
          if (image[s0n] >= 0) begin
            bijective = 1'b0;
          end
          image[s0n] = sc;
        end
        if (bijective) begin
          circ_valid |= (1 << r);
          for (int s = 0; s < 8; s++) begin
            circ[r][s] = image[s];
          end
        end
      end
    endfunction

    function void set_dvbrcs(int p1, int p2, int p3, int p0_value);
      fb_taps = 3'b101;
      y_taps  = 4'b1101;
      w_taps  = 4'b1001;
      period  = 7;
      swap_en = 1;
      p0      = p0_value;
      q[0]    = 1 % n;
      q[1]    = (1 + n / 2 + p1) % n;
      q[2]    = (1 + p2) % n;
      q[3]    = (1 + n / 2 + p3) % n;
      make_circ();
    endfunction

    // random taps with a valid circulation row for N
    function void random_code(core_rng rng);
      int tries;
      tries = 0;
      do begin
        fb_taps = rng.range(0, 7);
        y_taps  = rng.range(0, 15);
        w_taps  = rng.range(0, 15);
        period  = map_period(fb_taps);
        if (period != 0) begin
          make_circ();
        end
        tries++;
        if (tries > 200) begin
          n     = n + 1;
          tries = 0;
        end
      end while (period == 0 || ((circ_valid >> (n % period)) & 1) == 0);
      swap_en = rng.range(0, 1);
    endfunction

    // random ARP that passes the bijection rule of the validation
    function void random_perm(core_rng rng);
      if (n % 4 == 0) begin
        int order[4];
        order = '{0, 1, 2, 3};
        for (int i = 3; i > 0; i--) begin
          int k;
          int t;
          k        = rng.range(0, i);
          t        = order[i];
          order[i] = order[k];
          order[k] = t;
        end
        do begin
          p0 = rng.range(1, n - 1);
        end while (gcd(p0, n / 4) != 1);
        for (int r = 0; r < 4; r++) begin
          int lane;
          lane = ((order[r] - p0 * r) % 4 + 4) % 4;
          q[r] = 4 * rng.range(0, n / 4 - 1) + lane;
        end
      end else begin
        do begin
          p0 = rng.range(1, n - 1);
        end while (gcd(p0, n) != 1);
        q[0] = rng.range(0, n - 1);
        for (int r = 1; r < 4; r++) begin
          q[r] = q[0];
        end
      end
    endfunction

    function void random_mask(core_rng rng);
      mask_period = rng.range(1, 32);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        mask_bits[s] = rng.next();
        if (rng.chance(30)) begin
          mask_bits[s] = 32'hffff_ffff;
        end
      end
    endfunction

    function void random_scale(core_rng rng);
      for (int i = 0; i < ALC_MAX_ITER; i++) begin
        scale[i] = rng.range(0, 31);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Stimulus and model
    // ------------------------------------------------------------------------

    function bit transmitted(int k, int stream);
      return ((mask_bits[stream] >> (k % mask_period)) & 1) != 0;
    endfunction

    // Builds the permutation, the channel values and runs the model.
    // Returns 0 when the model rejects the job.
    function bit prepare(core_rng rng, int max_couples);
      int rc;
      bit seen[];

      perm_addr = new[n];
      seen      = new[n];
      for (int j = 0; j < n; j++) begin
        perm_addr[j] = int'((longint'(p0) * j + q[j%4]) % n);
        if (seen[perm_addr[j]]) begin
          $display("FAIL %s: permutation is not a bijection", name);
          return 1'b0;
        end
        seen[perm_addr[j]] = 1'b1;
      end

      alc_dpi_prof_set(model, "enabled", 0, 1);
      alc_dpi_prof_set(model, "fb_taps", 0, fb_taps);
      alc_dpi_prof_set(model, "y_taps", 0, y_taps);
      alc_dpi_prof_set(model, "w_taps", 0, w_taps);
      alc_dpi_prof_set(model, "period", 0, period);
      alc_dpi_prof_set(model, "swap_en", 0, swap_en);
      alc_dpi_prof_set(model, "window", 0, window);
      alc_dpi_prof_set(model, "prologue", 0, prologue);
      alc_dpi_prof_set(model, "p0", 0, p0);
      for (int r = 0; r < 4; r++) begin
        alc_dpi_prof_set(model, "q", r, q[r]);
      end
      for (int i = 0; i < ALC_MAX_ITER; i++) begin
        alc_dpi_prof_set(model, "scale", i, scale[i]);
      end
      alc_dpi_prof_set(model, "mask_period", 0, mask_period);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        alc_dpi_prof_set(model, "mask_bits", s, int'(mask_bits[s]));
      end
      for (int r = 0; r < 8; r++) begin
        for (int s = 0; s < 8; s++) begin
          alc_dpi_prof_set(model, "circ", r * 8 + s, circ[r][s]);
        end
      end
      alc_dpi_prof_set(model, "circ_valid", 0, circ_valid);
      alc_dpi_prof_set(model, "crc_len", 0, crc_len);
      alc_dpi_prof_set(model, "crc_poly", 0, int'(crc_poly));
      alc_dpi_prof_set(model, "crc_init", 0, int'(crc_init));

      alc_dpi_desc_set(model, "n", n);
      alc_dpi_desc_set(model, "profile", 0);
      alc_dpi_desc_set(model, "mask", 0);
      alc_dpi_desc_set(model, "iterations", iterations);
      alc_dpi_desc_set(model, "es_mode", es_mode);
      alc_dpi_desc_set(model, "llr_width", 6);
      alc_dpi_desc_set(model, "lsb_scale", 8);
      alc_dpi_desc_set(model, "replicas", 1);
      alc_dpi_desc_set(model, "reenc_mode", 0);
      alc_dpi_desc_set(model, "tag", int'(id));

      rc = alc_dpi_validate(model, max_couples);
      if (rc != 0) begin
        $display("FAIL %s: model rejects the job with status 0x%02x", name, rc);
        return 1'b0;
      end

      // codeword, then channel values with punctured positions at zero
      info = new[n];
      for (int k = 0; k < n; k++) begin
        info[k] = rng.range(0, 3);
      end
      if (crc_fill && crc_len > 0) begin
        fill_crc();
      end
      for (int k = 0; k < n; k++) begin
        alc_dpi_info_set(model, k, info[k]);
      end
      rc = alc_dpi_encode(model);
      if (rc != 0) begin
        $display("FAIL %s: model cannot encode", name);
        return 1'b0;
      end
      chan = new[n * ALC_NUM_STREAMS];
      for (int k = 0; k < n; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int value;
          value = (alc_dpi_cw(model, k, s) != 0) ? -amplitude : amplitude;
          if (!noiseless) begin
            for (int i = 0; i < 4; i++) begin
              value += rng.range(-noise, noise);
            end
          end
          if (value > ALC_CHAN_MAX) value = ALC_CHAN_MAX;
          if (value < -ALC_CHAN_MAX) value = -ALC_CHAN_MAX;
          if (!transmitted(k, s)) value = 0;
          chan[k*ALC_NUM_STREAMS+s] = value;
          alc_dpi_chan_set(model, k, s, value);
        end
      end

      if (load_status == ALC_ST_OK) begin
        status     = alc_dpi_decode(model);
        half_iters = alc_dpi_result(model, "half_iters");
        last_dec2  = (half_iters % 2 == 0) ? 1 : 0;
        if (status != ALC_ST_OK && status != ALC_ST_NOT_CONVERGED) begin
          $display("FAIL %s: model decode status 0x%02x", name, status);
          return 1'b0;
        end
        if (alc_dpi_result(model, "status") != status) begin
          $display("FAIL %s: model status field disagrees", name);
          return 1'b0;
        end
        // a CRC stop before the last half-iteration cancels the next one
        expect_cancel = (crc_mode() && status == ALC_ST_OK && half_iters < 2 * iterations &&
                         !(es_mode == ALC_ES_EITHER && model_stable(half_iters))) ? 1 : 0;
      end else begin
        status        = load_status;
        half_iters    = 0;
        last_dec2     = 0;
        expect_cancel = 0;
      end

      ext_writes = new[2 * ALC_MAX_ITER + 1];
      dec_writes = new[2 * ALC_MAX_ITER + 1];
      hi_cycles  = new[2 * ALC_MAX_ITER + 1];
      return 1'b1;
    endfunction

    function int final_dec(int k);
      return alc_dpi_dec(model, half_iters, k);
    endfunction

    function int chan_at(int k, int stream);
      return chan[k*ALC_NUM_STREAMS+stream];
    endfunction

    // context as the job queue hands it over
    function alc_job_ctx_t job_context();
      alc_job_ctx_t ctx;
      ctx               = '0;
      ctx.tag           = id;
      ctx.slot          = 16'(id);
      ctx.n_couples     = ALC_COUNT_W'(n);
      ctx.iterations    = ALC_ITER_W'(iterations);
      ctx.es_mode       = alc_es_mode_e'(es_mode);
      ctx.llr_width     = 4'd6;
      ctx.lsb_scale     = 6'd8;
      ctx.replicas      = 3'd1;
      ctx.code.fb_taps  = 3'(fb_taps);
      ctx.code.y_taps   = 4'(y_taps);
      ctx.code.w_taps   = 4'(w_taps);
      ctx.code.period   = 3'(period);
      ctx.code.swap_en  = swap_en[0];
      ctx.code.window64 = (window == 64);
      ctx.code.prologue = 7'(prologue);
      ctx.perm.p0       = ALC_INDEX_W'(p0);
      ctx.perm.p0_mod_p = ALC_RES_W'(p0 % period);
      ctx.perm.n_mod_p  = ALC_RES_W'(n % period);
      for (int r = 0; r < 4; r++) begin
        ctx.perm.q[r]       = ALC_INDEX_W'(q[r]);
        ctx.perm.q_mod_p[r] = ALC_RES_W'(q[r] % period);
      end
      for (int i = 0; i < ALC_MAX_ITER; i++) begin
        ctx.scale[i] = ALC_SCALE_W'(scale[i]);
      end
      ctx.mask.period = ALC_PERIOD_W'(mask_period);
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        ctx.mask.pattern[s] = mask_bits[s];
      end
      for (int s = 0; s < 8; s++) begin
        ctx.circ_row[s] = ALC_STATE_W'(circ[n%period][s]);
      end
      ctx.crc.len  = ALC_CRC_LEN_W'(crc_len);
      ctx.crc.poly = crc_poly;
      ctx.crc.init = crc_init;
      return ctx;
    endfunction
  endclass

  // ==========================================================================
  // Environment
  // ==========================================================================

  class core_env;
    virtual core_tb_if vif;
    core_rng           rng;
    core_job           jobs                 [$];
    core_job           by_tag[int unsigned];
    int                errors;
    int                drained;
    int                ext_checked;
    int                dec_checked;
    int                drain_checked;
    int                overlap_cycles;
    bit                in_job;
    int                gap_percent;
    int unsigned       id_base;
    bit                trace_cycles;
    longint unsigned   cycle;
    longint unsigned   hi_start_cycle;
    int                hi_writes;
    core_job           abort_owner          [2];
    int                abort_hits           [8];
    int                cancels;
    int                abort_in_hold;
    int                abort_in_check;
    int                stable_stops;
    int                drain_done_wait;

    function new(virtual core_tb_if vif, int unsigned seed);
      this.vif       = vif;
      rng            = new(seed);
      errors         = 0;
      drained        = 0;
      ext_checked    = 0;
      dec_checked    = 0;
      drain_checked  = 0;
      overlap_cycles = 0;
      in_job         = 1'b0;
      gap_percent    = 10;
      id_base        = 0;
      trace_cycles   = 1'b0;
      drain_done_wait = -1;
    endfunction

    function void fail(string text);
      errors++;
      if (errors <= 20) begin
        $display("ERROR @%0d: %s", cycle, text);
      end
    endfunction

    function void add(core_job job);
      jobs.push_back(job);
      by_tag[job.id] = job;
    endfunction

    // frees the models of every job, once the run is over
    function void release_models();
      foreach (jobs[i]) begin
        if (jobs[i].model != null) begin
          alc_dpi_free(jobs[i].model);
          jobs[i].model = null;
        end
      end
    endfunction

    // called by the monitor at every clock edge out of reset, after the
    // cycle count has been advanced
    virtual function void observe();
    endfunction

    // ------------------------------------------------------------------------
    // Drivers
    // ------------------------------------------------------------------------

    task automatic reset();
      vif.rst_ni         <= 1'b0;
      vif.disp_valid     <= 1'b0;
      vif.disp_ctx       <= '0;
      vif.load_ready     <= 1'b0;
      vif.load_we        <= 1'b0;
      vif.load_addr      <= '0;
      vif.load_sys       <= '0;
      vif.load_par2      <= '0;
      vif.load_done      <= 1'b0;
      vif.load_status    <= ALC_ST_OK;
      vif.abort          <= '0;
      vif.drain_ready    <= 1'b0;
      vif.drain_rd       <= 1'b0;
      vif.drain_nat_addr <= '0;
      vif.drain_int_addr <= '0;
      vif.drain_done     <= 1'b0;
      repeat (5) begin
        @(posedge vif.clk_i);
        if (vif.disp_ready || vif.load_valid || vif.drain_valid || vif.hi_start ||
            vif.dw_valid || vif.mon_ext_we || !vif.idle) begin
          fail("core active or ready in reset");
        end
      end

      // the dispatcher drives its first job in the first cycle out of reset
      @(negedge vif.clk_i);
      vif.rst_ni <= 1'b1;
    endtask

    task automatic dispatcher();
      foreach (jobs[i]) begin
        if (i > 0) begin
          @(negedge vif.clk_i);
          while (rng.chance(gap_percent)) begin
            @(negedge vif.clk_i);
          end
        end
        vif.disp_valid <= 1'b1;
        vif.disp_ctx   <= jobs[i].job_context();
        do begin
          @(posedge vif.clk_i);
        end while (!vif.disp_ready);
        @(negedge vif.clk_i);
        vif.disp_valid <= 1'b0;
      end
    endtask

    virtual task automatic loader();
      forever begin
        core_job job;
        take_load(job);
        if (job == null) begin
          continue;
        end
        if (job.abort_plan == ALC_HALF_LOADING) begin
          load_aborted(job);
          continue;
        end
        for (int k = 0; k < job.n; k += 2) begin
          while (rng.chance(gap_percent)) begin
            @(negedge vif.clk_i);
          end
          load_pair(job, k);
        end
        end_load(job.load_status);
      end
    endtask

    // load context handshake, null for an unknown tag
    task automatic take_load(output core_job job);
      int unsigned tag;
      do begin
        @(posedge vif.clk_i);
      end while (!vif.load_valid);
      tag = vif.load_ctx.tag;
      @(negedge vif.clk_i);
      vif.load_ready <= 1'b1;
      @(negedge vif.clk_i);
      vif.load_ready <= 1'b0;
      job = null;
      if (!by_tag.exists(tag)) begin
        fail($sformatf("load context with unknown tag %0d", tag));
      end else begin
        job = by_tag[tag];
      end
    endtask

    // couples k and k + 1 written in one cycle, k even, the odd one as zero
    // past the end of an odd N
    task automatic load_pair(core_job job, int k);
      alc_sys_word_t  [1:0] sys;
      alc_par2_word_t [1:0] par2;
      sys  = '0;
      par2 = '0;
      for (int p = 0; p < 2 && k + p < job.n; p++) begin
        sys[p]  = {
          6'(job.chan_at(k + p, 3)),
          6'(job.chan_at(k + p, 2)),
          6'(job.chan_at(k + p, 1)),
          6'(job.chan_at(k + p, 0))
        };
        par2[p] = {6'(job.chan_at(k + p, 5)), 6'(job.chan_at(k + p, 4))};
      end
      vif.load_we   <= 1'b1;
      vif.load_addr <= ALC_INDEX_W'(k);
      vif.load_sys  <= sys;
      vif.load_par2 <= par2;
      @(negedge vif.clk_i);
      vif.load_we <= 1'b0;
    endtask

    task automatic end_load(alc_status_e status);
      vif.load_done   <= 1'b1;
      vif.load_status <= status;
      @(negedge vif.clk_i);
      vif.load_done <= 1'b0;
    endtask

    // derm stops a load on an abort and reports ABORTED
    task automatic load_aborted(core_job job);
      int stop;
      int half;
      stop = rng.range(0, job.n - 1);
      for (int k = 0; k < stop; k += 2) begin
        vif.load_we   <= 1'b1;
        vif.load_addr <= ALC_INDEX_W'(k);
        vif.load_sys  <= '0;
        vif.load_par2 <= '0;
        @(negedge vif.clk_i);
        vif.load_we <= 1'b0;
      end
      half = find_half(job);
      if (half < 0) begin
        fail($sformatf("%s: loading half not found", job.name));
      end else begin
        raise_abort(half, job);
      end
      @(negedge vif.clk_i);
      end_load(ALC_ST_ABORTED);
    endtask

    function int find_half(core_job job);
      for (int half = 0; half < 2; half++) begin
        if (vif.half_state[half] != ALC_HALF_FREE && vif.half_tag[half] == job.id) begin
          return half;
        end
      end
      return -1;
    endfunction

    function void raise_abort(int half, core_job job);
      if (abort_owner[half] != null) begin
        fail($sformatf("%s: abort line %0d already raised", job.name, half));
      end
      abort_owner[half] = job;
      vif.abort[half] <= 1'b1;
    endfunction

    // A state that the job can pass through without being seen counts
    // together with the ones after it.
    function bit abort_reached(core_job job, alc_half_state_e state);
      unique case (job.abort_plan)
        ALC_HALF_READY: return int'(state) >= int'(ALC_HALF_READY);
        ALC_HALF_DECODING: begin
          if (state == ALC_HALF_DECODING && job.abort_in_check) begin
            return vif.dec_ctx.tag == job.id && vif.crc_check;
          end
          if (state == ALC_HALF_DECODING) begin
            return vif.dec_ctx.tag == job.id && int'(vif.mon_half_iter) >= job.abort_half_iter;
          end
          return int'(state) > int'(ALC_HALF_DECODING);
        end
        ALC_HALF_DECODED: return int'(state) >= int'(ALC_HALF_DECODED);
        default: return state == job.abort_plan;
      endcase
    endfunction

    // The abort is a level held until the job has been drained, as a ring
    // abort would hold it.
    virtual task automatic aborter();
      foreach (jobs[i]) begin
        core_job job;
        int      half;
        job = jobs[i];
        if (job.abort_plan == ALC_HALF_FREE || job.abort_plan == ALC_HALF_LOADING) begin
          continue;
        end
        half = -1;
        while (half < 0) begin
          @(posedge vif.clk_i);
          half = find_half(job);
          if (half >= 0 && !abort_reached(job, alc_half_state_e'(vif.half_state[half]))) begin
            half = -1;
          end
          if (job.drained) begin
            break;
          end
        end
        if (half < 0) begin
          continue;
        end
        // the delay ends early when the half changes state
        begin
          int state;
          state = int'(vif.half_state[half]);
          repeat (rng.range(0, job.abort_delay)) begin
            @(posedge vif.clk_i);
            if (find_half(job) != half || int'(vif.half_state[half]) != state) begin
              break;
            end
          end
        end
        @(negedge vif.clk_i);
        if (!job.drained && find_half(job) == half) begin
          raise_abort(half, job);
        end
      end
    endtask

    task automatic drainer();
      forever begin
        core_job     job;
        int unsigned tag;
        int          n;
        do begin
          @(posedge vif.clk_i);
        end while (!vif.drain_valid);
        tag = vif.drain_ctx.tag;
        @(negedge vif.clk_i);
        while (rng.chance(gap_percent)) begin
          @(negedge vif.clk_i);
        end
        vif.drain_ready <= 1'b1;
        @(negedge vif.clk_i);
        vif.drain_ready <= 1'b0;
        if (!by_tag.exists(tag)) begin
          fail($sformatf("drain context with unknown tag %0d", tag));
          continue;
        end
        job = by_tag[tag];
        n   = job.n;
        if (job.aborted) begin
          if (vif.drain_status != ALC_ST_ABORTED) begin
            fail($sformatf("%s: drain status 0x%02x, expected ABORTED", job.name,
                           vif.drain_status));
          end
          if (vif.drain_half_iters != '0 || vif.drain_last_dec2) begin
            fail($sformatf("%s: aborted job reports %0d half-iterations", job.name,
                           vif.drain_half_iters));
          end
          finish_drain(job);
          continue;
        end
        if (int'(vif.drain_status) != job.status) begin
          fail($sformatf("%s: drain status 0x%02x, expected 0x%02x",
                         job.name, vif.drain_status, job.status));
        end
        if (job.status == ALC_ST_OK || job.status == ALC_ST_NOT_CONVERGED) begin
          if (int'(vif.drain_half_iters) != job.half_iters) begin
            fail($sformatf("%s: %0d half-iterations, expected %0d",
                           job.name, vif.drain_half_iters, job.half_iters));
          end
          if (int'(vif.drain_last_dec2) != job.last_dec2) begin
            fail($sformatf("%s: last_dec2 %0d", job.name, vif.drain_last_dec2));
          end
        end

        // read pipeline, data two cycles after the request
        for (int m = 0; m < n + 2; m++) begin
          if (m < n) begin
            vif.drain_rd       <= 1'b1;
            vif.drain_nat_addr <= ALC_INDEX_W'(m);
            vif.drain_int_addr <= ALC_INDEX_W'(job.perm_addr[m]);
          end else begin
            vif.drain_rd <= 1'b0;
          end
          @(posedge vif.clk_i);
          if (m >= 2) begin
            check_drain(job, m - 2);
          end
          @(negedge vif.clk_i);
        end
        vif.drain_rd <= 1'b0;
        finish_drain(job);
      end
    endtask

    task automatic finish_drain(core_job job);
      if (drain_done_wait >= 0) begin
        repeat (drain_done_wait) @(negedge vif.clk_i);
      end else begin
        repeat (rng.range(0, 3)) @(negedge vif.clk_i);
      end
      vif.drain_done <= 1'b1;
      @(negedge vif.clk_i);
      vif.drain_done <= 1'b0;
      for (int half = 0; half < 2; half++) begin
        if (abort_owner[half] == job) begin
          abort_owner[half] = null;
          vif.abort[half] <= 1'b0;
        end
      end
      job.drained = 1'b1;
      drained++;
      check_job(job);
    endtask

    function void check_drain(core_job job, int k);
      int          nat_expect;
      int          int_expect;
      logic [23:0] sys_expect;
      logic [11:0] par2_expect;
      sys_expect = {
        6'(job.chan_at(k, 3)), 6'(job.chan_at(k, 2)), 6'(job.chan_at(k, 1)), 6'(job.chan_at(k, 0))
      };
      par2_expect = {6'(job.chan_at(k, 5)), 6'(job.chan_at(k, 4))};
      if (vif.drain_sys != sys_expect || vif.drain_par2 != par2_expect) begin
        fail($sformatf("%s: drain input words at %0d", job.name, k));
      end
      if (job.half_iters == 0) begin
        return;
      end
      drain_checked++;
      nat_expect = job.final_dec(k);
      int_expect = job.final_dec(job.perm_addr[k]);
      if (int'(vif.drain_nat_dec) != nat_expect) begin
        fail($sformatf("%s: drain natural decision %0d is %0d, expected %0d",
                       job.name, k, vif.drain_nat_dec, nat_expect));
      end
      if (int'(vif.drain_int_dec) != int_expect) begin
        fail($sformatf("%s: drain interleaved decision j=%0d k=%0d is %0d, expected %0d",
                       job.name, k, job.perm_addr[k], vif.drain_int_dec, int_expect));
      end
      if (job.noiseless && nat_expect != job.info[k]) begin
        fail($sformatf("%s: noiseless couple %0d decoded %0d, sent %0d",
                       job.name, k, nat_expect, job.info[k]));
      end
    endfunction

    function void check_job(core_job job);
      if (job.aborted) begin
        for (int h = 1; h <= 2 * ALC_MAX_ITER; h++) begin
          int most;
          most = (h <= job.hi_ends + 1) ? job.n : 0;
          if (job.ext_writes[h] > most || job.dec_writes[h] != job.ext_writes[h] ||
              (h <= job.hi_ends && job.ext_writes[h] != job.n)) begin
            fail($sformatf("%s: aborted half-iteration %0d wrote %0d extrinsics and %0d decisions",
                           job.name, h, job.ext_writes[h], job.dec_writes[h]));
          end
        end
        if (job.cancelled != 0) begin
          fail($sformatf("%s: aborted job with a cancelled half-iteration", job.name));
        end
        return;
      end
      if (job.abort_plan != ALC_HALF_FREE && job.abort_seen < 0) begin
        fail($sformatf("%s: the planned abort was never raised", job.name));
      end
      if (job.hi_ends != job.half_iters) begin
        fail($sformatf("%s: %0d half-iterations ended, expected %0d", job.name, job.hi_ends,
                       job.half_iters));
      end
      if (job.cancelled != job.expect_cancel) begin
        fail($sformatf("%s: %0d cancelled half-iterations, expected %0d", job.name,
                       job.cancelled, job.expect_cancel));
      end
      for (int h = 1; h <= 2 * ALC_MAX_ITER; h++) begin
        int expect_writes;
        expect_writes = (h <= job.half_iters) ? job.n : 0;
        if (job.ext_writes[h] != expect_writes || job.dec_writes[h] != expect_writes) begin
          fail($sformatf("%s: half-iteration %0d wrote %0d extrinsics and %0d decisions",
                         job.name, h, job.ext_writes[h], job.dec_writes[h]));
        end
      end
      if (trace_cycles) begin
        for (int h = 1; h <= job.half_iters; h++) begin
          $display("%s: half-iteration %0d took %0d cycles", job.name, h, job.hi_cycles[h]);
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Monitor
    // ------------------------------------------------------------------------

    task automatic monitor();
      forever begin
        @(posedge vif.clk_i);
        cycle++;
        if (!vif.rst_ni) begin
          continue;
        end
        sample_abort();
        observe();
        if (vif.hi_start) begin
          hi_start_cycle = cycle;
          in_job         = 1'b1;
          hi_writes      = 0;
        end
        if (vif.dw_valid) begin
          hi_writes++;
        end
        if (vif.hi_end && by_tag.exists(vif.dec_ctx.tag)) begin
          core_job job;
          job = by_tag[vif.dec_ctx.tag];
          if (hi_writes == 0) begin
            job.cancelled++;
            cancels++;
            if (!vif.hi_last) begin
              fail($sformatf("%s: cancelled half-iteration without hi_last", job.name));
            end
          end else begin
            job.hi_ends++;
            if (vif.hi_last && job.es_mode != ALC_ES_OFF && job.model_stable(job.hi_ends) &&
                job.hi_ends < 2 * job.iterations) begin
              stable_stops++;
            end
          end
        end
        if (in_job && vif.load_we) begin
          overlap_cycles++;
        end
        if (vif.hi_end && vif.hi_last) begin
          in_job = 1'b0;
        end
        if (vif.hi_end && by_tag.exists(vif.dec_ctx.tag)) begin
          core_job job;
          int      h;
          job = by_tag[vif.dec_ctx.tag];
          h   = int'(vif.mon_half_iter);
          if (h >= 1 && h <= 2 * ALC_MAX_ITER) begin
            job.hi_cycles[h] = int'(cycle - hi_start_cycle);
          end
        end
        if (vif.mon_ext_we || vif.mon_dec_we) begin
          check_write();
        end
      end
    endtask

    // the state of a half when the core first samples its abort
    function void sample_abort();
      for (int half = 0; half < 2; half++) begin
        if (vif.abort[half] && vif.half_state[half] != ALC_HALF_FREE &&
            by_tag.exists(vif.half_tag[half])) begin
          core_job job;
          job = by_tag[vif.half_tag[half]];
          if (job.abort_seen < 0) begin
            job.abort_seen = int'(vif.half_state[half]);
            job.aborted    = vif.half_state[half] inside {ALC_HALF_LOADING, ALC_HALF_READY,
                                                          ALC_HALF_DECODING};
            abort_hits[job.abort_seen]++;
            if (vif.half_state[half] == ALC_HALF_DECODING && vif.crc_hold) begin
              abort_in_hold++;
            end
            if (vif.half_state[half] == ALC_HALF_DECODING && vif.crc_check) begin
              abort_in_check++;
            end
          end
        end
      end
    endfunction

    function void check_write();
      core_job job;
      int      h;
      int      addr;
      if (!by_tag.exists(vif.mon_tag)) begin
        fail($sformatf("write with unknown tag %0d", vif.mon_tag));
        return;
      end
      job  = by_tag[vif.mon_tag];
      h    = int'(vif.mon_half_iter);
      addr = int'(vif.mon_ext_addr);
      if (job.drained || h < 1 || h > job.half_iters || addr >= job.n) begin
        fail($sformatf("%s: write outside the job, half-iteration %0d address %0d",
                       job.name, h, addr));
        return;
      end
      if (vif.mon_ext_we) begin
        job.ext_writes[h]++;
        ext_checked++;
        for (int llr = 0; llr < 3; llr++) begin
          int expect_llr;
          int got;
          expect_llr = alc_dpi_ext(job.model, h, addr, llr);
          got        = int'(signed'(vif.mon_ext_data[8*llr+:8]));
          if (got != expect_llr) begin
            fail($sformatf("%s: half-iteration %0d address %0d LLR %0d is %0d, expected %0d",
                           job.name, h, addr, llr, got, expect_llr));
          end
        end
      end
      if (vif.mon_dec_we) begin
        int expect_dec;
        job.dec_writes[h]++;
        dec_checked++;
        expect_dec = alc_dpi_dec(job.model, h, int'(vif.mon_dec_addr));
        if (int'(vif.mon_dec_bits) != expect_dec) begin
          fail($sformatf("%s: half-iteration %0d decision %0d is %0d, expected %0d",
                         job.name, h, vif.mon_dec_addr, vif.mon_dec_bits, expect_dec));
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Run
    // ------------------------------------------------------------------------

    task automatic run(longint unsigned watchdog);
      reset();
      fork
        dispatcher();
        loader();
        drainer();
        monitor();
        aborter();
      join_none
      while (drained < jobs.size() && cycle < watchdog) begin
        @(posedge vif.clk_i);
      end
      repeat (4) @(posedge vif.clk_i);
      disable fork;
      if (drained < jobs.size()) begin
        fail($sformatf("watchdog: %0d of %0d jobs drained after %0d cycles", drained, jobs.size(),
                       cycle));
      end
      if (!vif.idle) begin
        fail("core not idle at the end");
      end
    endtask

    // runs until a cycle count and leaves the core busy for a reset
    task automatic run_until(longint unsigned stop_cycle);
      reset();
      fork
        dispatcher();
        loader();
        drainer();
        monitor();
      join_none
      while (cycle < stop_cycle) begin
        @(posedge vif.clk_i);
      end
      disable fork;
      if (vif.idle) begin
        fail("core idle when the reset arrives");
      end
    endtask
  endclass

  // ==========================================================================
  // Abort window environment
  // ==========================================================================

  // An event of one job as the ports of alc_core show it.
  typedef enum int {
    WIN_EXT_END,     // last extrinsic write (mon_ext_we_o) of half-iteration h
    WIN_DEC2_START,  // hi_start_o with hi_dec2_o of half-iteration h (even)
    WIN_FETCH_END,   // Lp (h = 1) + N cycles after the hi_start_o of the decoder-1
                     // half-iteration h (odd), when its last step has been fed
                     // if the steps are never stalled (doc/units.rst section 6)
    WIN_FREE         // first cycle in which the job's half is FREE after drain_done_i
  } win_event_e;

  class win_point;
    core_job    job;
    win_event_e ev;
    int         h;
    longint     cycle;  // clock edge of the event, -1 until seen
    int         count;

    function new(core_job job, win_event_e ev, int h);
      this.job = job;
      this.ev  = ev;
      this.h   = h;
      cycle    = -1;
      count    = 0;
    endfunction

    function string name();
      unique case (ev)
        WIN_EXT_END:    return $sformatf("ext_end_h%0d", h);
        WIN_DEC2_START: return $sformatf("dec2_start_h%0d", h);
        WIN_FETCH_END:  return $sformatf("fetch_end_h%0d", h);
        default:        return "free";
      endcase
    endfunction
  endclass

  // The environment of one run of an abort window test. Dispatch, load and
  // drain run without gaps and the record of a drained half is handed over
  // in the cycle after the take, so two runs of the same jobs take the same
  // cycles until the first abort. The loader stops at its next couple once
  // the abort of the loading half is high and reports ABORTED, as alc_derm
  // does. Every abort is raised on the half that the job took at dispatch,
  // seen on half_state_o, at a given clock edge counted from the reset.
  class core_window_env extends core_env;
    win_point    points     [$];
    core_job     plan_job   [$];
    win_point    plan_point [$];
    int          plan_offset[$];
    bit          plan_done  [$];
    bit          plan_raised[$];

    int          half_of    [int unsigned];
    longint      disp_edge  [int unsigned];
    bit          gone       [int unsigned];
    core_job     disp_pending;
    int          disp_free  [2];
    core_job     draining;

    function new(virtual core_tb_if vif, int unsigned seed);
      super.new(vif, seed);
      gap_percent     = 0;
      drain_done_wait = 0;
    endfunction

    // an event to find in this run
    function win_point watch(core_job job, win_event_e ev, int h);
      win_point point;
      point = new(job, ev, h);
      points.push_back(point);
      return point;
    endfunction

    // abort_i of the job's half first high at the clock edge point + offset
    function void plan(core_job job, win_point point, int offset);
      plan_job.push_back(job);
      plan_point.push_back(point);
      plan_offset.push_back(offset);
      plan_done.push_back(1'b0);
      plan_raised.push_back(1'b0);
    endfunction

    // the job holds a half: dispatched, and its record not yet handed over
    function bit present(core_job job);
      return half_of.exists(job.id) && !gone.exists(job.id);
    endfunction

    virtual function void observe();
      // the half that a dispatched job takes is the one that was FREE
      if (disp_pending != null) begin
        int taken;
        taken = -1;
        for (int half = 0; half < 2; half++) begin
          if (disp_free[half] != 0 && vif.port_half_state[half] != ALC_HALF_FREE) begin
            taken = half;
          end
        end
        if (taken >= 0) begin
          half_of[disp_pending.id] = taken;
          disp_pending = null;
        end
      end
      if (vif.disp_valid && vif.disp_ready) begin
        int free_count;
        int last_free;
        free_count = 0;
        last_free  = -1;
        for (int half = 0; half < 2; half++) begin
          disp_free[half] = (vif.port_half_state[half] == ALC_HALF_FREE) ? 1 : 0;
          if (disp_free[half] != 0) begin
            free_count++;
            last_free = half;
          end
        end
        disp_edge[vif.disp_ctx.tag] = longint'(cycle);
        if (!by_tag.exists(vif.disp_ctx.tag)) begin
          fail($sformatf("dispatch of unknown tag %0d", vif.disp_ctx.tag));
        end else if (free_count == 0) begin
          fail("dispatch taken while no half is FREE");
        end else if (free_count == 1) begin
          half_of[vif.disp_ctx.tag] = last_free;
        end else if (disp_pending != null) begin
          fail("two dispatches before the first showed its half");
        end else begin
          disp_pending = by_tag[vif.disp_ctx.tag];
        end
      end
      if (vif.drain_valid && vif.drain_ready && by_tag.exists(vif.drain_ctx.tag)) begin
        draining = by_tag[vif.drain_ctx.tag];
      end
      if (vif.drain_done && draining != null) begin
        gone[draining.id] = 1'b1;
        draining = null;
      end
      foreach (points[i]) begin
        win_point point;
        point = points[i];
        if (point.cycle >= 0) begin
          continue;
        end
        unique case (point.ev)
          WIN_EXT_END: begin
            if (vif.mon_ext_we && vif.mon_tag == point.job.id &&
                int'(vif.mon_half_iter) == point.h) begin
              point.count++;
              if (point.count == point.job.n) begin
                point.cycle = longint'(cycle);
              end
            end
          end
          WIN_DEC2_START: begin
            if (vif.hi_start && vif.hi_dec2 && vif.dec_ctx.tag == point.job.id) begin
              point.count++;
              if (2 * point.count == point.h) begin
                point.cycle = longint'(cycle);
              end
            end
          end
          WIN_FETCH_END: begin
            if (vif.hi_start && !vif.hi_dec2 && vif.dec_ctx.tag == point.job.id) begin
              point.count++;
              if (2 * point.count - 1 == point.h) begin
                point.cycle = longint'(cycle) + longint'(point.job.n) +
                    ((point.h == 1) ? longint'(point.job.prologue) : 0);
              end
            end
          end
          default: begin
            if (gone.exists(point.job.id) && half_of.exists(point.job.id) &&
                vif.port_half_state[half_of[point.job.id]] == ALC_HALF_FREE) begin
              point.cycle = longint'(cycle);
            end
          end
        endcase
      end
    endfunction

    // The line is raised at the falling edge before the planned rising edge
    // and held until the job's record has been handed over.
    virtual task automatic aborter();
      forever begin
        @(negedge vif.clk_i);
        foreach (plan_job[i]) begin
          longint  target;
          core_job job;
          if (plan_done[i] || plan_point[i].cycle < 0) begin
            continue;
          end
          target = plan_point[i].cycle + longint'(plan_offset[i]);
          if (target > longint'(cycle) + 1) begin
            continue;
          end
          plan_done[i] = 1'b1;
          job          = plan_job[i];
          if (target < longint'(cycle) + 1) begin
            fail($sformatf("%s: abort planned at %0d, reached only at %0d", job.name, target,
                           cycle + 1));
          end else if (present(job) && abort_owner[half_of[job.id]] == null) begin
            raise_abort(half_of[job.id], job);
            plan_raised[i] = 1'b1;
          end
        end
      end
    endtask

    // load_pace cycles per couple pair, and a stop at the abort of the half
    virtual task automatic loader();
      forever begin
        core_job job;
        int      half;
        bit      stopped;
        take_load(job);
        if (job == null) begin
          continue;
        end
        half = half_of.exists(job.id) ? half_of[job.id] : -1;
        if (half < 0) begin
          fail($sformatf("%s: loaded before its half was seen", job.name));
        end
        stopped = 1'b0;
        for (int k = 0; k < job.n; k += 2) begin
          for (int w = 1; w < job.load_pace; w++) begin
            if (half >= 0 && vif.abort[half]) begin
              break;
            end
            @(negedge vif.clk_i);
          end
          if (half >= 0 && vif.abort[half]) begin
            stopped = 1'b1;
            break;
          end
          load_pair(job, k);
        end
        end_load(stopped ? ALC_ST_ABORTED : job.load_status);
      end
    endtask
  endclass

endpackage
