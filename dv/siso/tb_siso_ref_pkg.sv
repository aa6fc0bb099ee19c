// ============================================================================
// tb_siso_ref_pkg.sv : reference half-iteration for the SISO testbench
// ============================================================================

package tb_siso_ref_pkg;

  import alc_pkg::*;

  localparam int Modulus = 2048;
  localparam int HalfRange = 1024;
  localparam int NumStates = 8;
  localparam int AprClip = -217;
  localparam int LlrMax = 127;

  typedef int metrics_t[NumStates];

  // ==========================================================================
  // Reference decoder
  // ==========================================================================

  class tb_siso_ref;

    int            fb_taps;
    int            y_taps;
    int            w_taps;
    int            n;
    int            window;
    int            prologue;

    metrics_t      alpha_carry  [2];
    metrics_t      beta_carry   [2];
    metrics_t      boundary     [2] [ALC_MAX_WINDOWS];

    int            bound_errors;

    // results of the last run, in emission order
    alc_step_out_t expected     [$];

    function void set_job(int fb, int yt, int wt, int couples, int win, int lp);
      fb_taps      = fb;
      y_taps       = yt;
      w_taps       = wt;
      n            = couples;
      window       = win;
      prologue     = lp;
      bound_errors = 0;
    endfunction

    // ------------------------------------------------------------------------
    // Trellis
    // ------------------------------------------------------------------------

    function int tap(int taps, int index);
      return (taps >> index) & 1;
    endfunction

    function int feedback_bit(int state, int z);
      int s1 = (state >> 2) & 1;
      int s2 = (state >> 1) & 1;
      int s3 = state & 1;
      int a = (z >> 1) & 1;
      int b = z & 1;
      return a ^ b ^ (tap(fb_taps, 0) & s1) ^ (tap(fb_taps, 1) & s2) ^ (tap(fb_taps, 2) & s3);
    endfunction

    function int next_state(int state, int z);
      int s1 = (state >> 2) & 1;
      int s2 = (state >> 1) & 1;
      int b = z & 1;
      return 4 * feedback_bit(state, z) + 2 * (s1 ^ b) + (s2 ^ b);
    endfunction

    function int parity_bit(int state, int z, int taps);
      int t = feedback_bit(state, z);
      int s1 = (state >> 2) & 1;
      int s2 = (state >> 1) & 1;
      int s3 = state & 1;
      return (tap(taps, 0) & t) ^ (tap(taps, 1) & s1) ^ (tap(taps, 2) & s2) ^ (tap(taps, 3) & s3);
    endfunction

    // ------------------------------------------------------------------------
    // Branch metrics
    // ------------------------------------------------------------------------

    function void prior_vector(alc_step_in_t st, output int apr[4]);
      int v   [4];
      int top;
      v[0] = 0;
      v[1] = -int'(st.la);
      v[2] = -int'(st.lb);
      v[3] = -int'(st.lc);
      top  = v[0];
      for (int z = 1; z < 4; z++) begin
        if (v[z] > top) top = v[z];
      end
      for (int z = 0; z < 4; z++) begin
        apr[z] = (v[z] - top < AprClip) ? AprClip : v[z] - top;
      end
    endfunction

    function int sys_term(alc_step_in_t st, int z);
      return -(((z >> 1) & 1) * int'(st.a) + (z & 1) * int'(st.b));
    endfunction

    function int par_term(alc_step_in_t st, int state, int z);
      return
          -(parity_bit(state, z, y_taps) * int'(st.y) + parity_bit(state, z, w_taps) * int'(st.w));
    endfunction

    function int gamma(alc_step_in_t st, int state, int z);
      int apr[4];
      prior_vector(st, apr);
      return apr[z] + sys_term(st, z) + par_term(st, state, z);
    endfunction

    // ------------------------------------------------------------------------
    // Modulo recursions
    // ------------------------------------------------------------------------

    function int wrap(int x);
      return ((x % Modulus) + Modulus) % Modulus;
    endfunction

    function int signed11(int x);
      int v = wrap(x);
      return (v >= HalfRange) ? v - Modulus : v;
    endfunction

    // element of the set that is >=m every other
    function int max_mod(int values[$]);
      foreach (values[c]) begin
        bit wins = 1'b1;
        foreach (values[d]) begin
          if (wrap(values[c] - values[d]) >= HalfRange) wins = 1'b0;
        end
        if (wins) return values[c];
      end
      bound_errors++;
      return values[0];
    endfunction

    function void forward_step(metrics_t from, alc_step_in_t st, output metrics_t to);
      int cands[NumStates][$];
      for (int s = 0; s < NumStates; s++) begin
        for (int z = 0; z < 4; z++) begin
          cands[next_state(s, z)].push_back(wrap(from[s] + gamma(st, s, z)));
        end
      end
      for (int s = 0; s < NumStates; s++) begin
        to[s] = max_mod(cands[s]);
      end
    endfunction

    function void backward_step(metrics_t from, alc_step_in_t st, output metrics_t to);
      for (int s = 0; s < NumStates; s++) begin
        int cands[$];
        for (int z = 0; z < 4; z++) begin
          cands.push_back(wrap(from[next_state(s, z)] + gamma(st, s, z)));
        end
        to[s] = max_mod(cands);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Extrinsics and decision
    // ------------------------------------------------------------------------

    function alc_step_out_t extrinsic(metrics_t alpha, metrics_t beta, alc_step_in_t st,
                                      alc_step_meta_t meta, int scale);
      alc_step_out_t out;
      int            apr [4];
      int            best[4];
      int            post[4];
      int            llr [4];
      int            top;
      int            dec;

      prior_vector(st, apr);
      for (int z = 0; z < 4; z++) begin
        best[z] = -1000000;
        for (int s = 0; s < NumStates; s++) begin
          int v = signed11(
              alpha[s] - alpha[0]
          ) + par_term(
              st, s, z
          ) + signed11(
              beta[next_state(s, z)] - beta[0]
          );
          if (v > best[z]) best[z] = v;
        end
      end

      llr[0] = 0;
      for (int z = 1; z < 4; z++) begin
        int e = best[0] - best[z];
        int v = e * scale;
        int r = (v < 0) ? -((-v + 8) >>> 4) : ((v + 8) >>> 4);
        llr[z] = (r > LlrMax) ? LlrMax : (r < -LlrMax) ? -LlrMax : r;
      end

      dec = 0;
      for (int z = 0; z < 4; z++) begin
        post[z] = apr[z] + sys_term(st, z) + best[z];
      end
      top = post[0];
      for (int z = 1; z < 4; z++) begin
        if (post[z] > top) begin
          top = post[z];
          dec = z;
        end
      end

      out.meta     = meta;
      out.la       = alc_llr_t'(llr[1]);
      out.lb       = alc_llr_t'(llr[2]);
      out.lc       = alc_llr_t'(llr[3]);
      out.decision = 2'(dec);
      return out;
    endfunction

    // ------------------------------------------------------------------------
    // One half-iteration
    // ------------------------------------------------------------------------

    function int position(int x);
      return ((x % n) + n) % n;
    endfunction

    function void run(bit dec2, bit first, int scale, alc_step_in_t steps[],
                      alc_step_meta_t metas[]);
      metrics_t alpha    [];
      metrics_t zero;
      metrics_t start;
      metrics_t beta;
      metrics_t beta_end;
      metrics_t old_bound[ALC_MAX_WINDOWS];
      int       d;
      int       windows;

      d       = int'(dec2);
      windows = (n + window - 1) / window;
      alpha   = new[n + 1];
      foreach (zero[s]) zero[s] = 0;
      expected.delete();

      // forward
      if (first) begin
        alpha[0] = zero;
        for (int m = 0; m < prologue; m++) begin
          forward_step(alpha[0], steps[position(m-prologue)], alpha[0]);
        end
      end else begin
        alpha[0] = alpha_carry[d];
      end
      for (int i = 0; i < n; i++) begin
        forward_step(alpha[i], steps[i], alpha[i+1]);
      end
      alpha_carry[d] = alpha[n];

      // start of the last window
      if (first) begin
        beta_end = zero;
        for (int m = 0; m < prologue; m++) begin
          backward_step(beta_end, steps[position(prologue-1-m)], beta_end);
        end
      end else begin
        beta_end = beta_carry[d];
      end
      old_bound = boundary[d];

      // windows
      for (int w = 0; w < windows; w++) begin
        int low = w * window;
        int high = ((w + 1) * window < n) ? (w + 1) * window - 1 : n - 1;
        if (w == windows - 1) begin
          start = beta_end;
        end else if (first) begin
          start = zero;
        end else begin
          start = old_bound[w+1];
        end
        beta = start;
        for (int i = high; i >= low; i--) begin
          expected.push_back(extrinsic(alpha[i], beta, steps[i], metas[i], scale));
          backward_step(beta, steps[i], beta);
        end
        boundary[d][w] = beta;
        if (w == 0) beta_carry[d] = beta;
      end
    endfunction

  endclass

endpackage
