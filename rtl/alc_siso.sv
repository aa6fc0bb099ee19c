// ============================================================================
// alc_siso.sv : windowed max-log-MAP decoder with prologues
// ============================================================================

`include "alc_assert.svh"

module alc_siso
  import alc_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  // Only the taps are read here, at hi_start_i. The window and prologue come
  // with hi_cfg_i.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_code_t      code_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic           hi_start_i,
  input  alc_hi_cfg_t    hi_cfg_i,
  input  logic           hi_hold_i,
  input  logic           hi_cancel_i,
  output logic           hi_done_o,
  output logic           idle_o,
  input  logic           in_valid_i,
  output logic           in_ready_o,
  input  alc_step_in_t   in_step_i,
  input  alc_step_meta_t in_meta_i,
  output logic           out_valid_o,
  input  logic           out_ready_i,
  output alc_step_out_t  out_o
);

  localparam int unsigned OffsetWidth = $clog2(ALC_MAX_WINDOW);
  localparam int unsigned WindowWidth = $clog2(ALC_MAX_WINDOWS) + 1;
  localparam int unsigned HeadWidth = $clog2(ALC_MAX_PROLOGUE);
  localparam int unsigned BoundDepth = 2 * ALC_MAX_WINDOWS;
  // A credit is held from the backward issue until the FIFO pops the
  // result, ten cycles when out_ready_i stays high, so eleven entries keep
  // the backward pass at one step per clock.
  localparam int unsigned FifoDepth = 11;
  localparam int unsigned FifoCountW = $clog2(FifoDepth + 1);
  localparam int unsigned CreditWidth = FifoCountW + 1;
  localparam int unsigned FlushCycles = 7;
  localparam int unsigned FlushWidth = $clog2(FlushCycles + 1);

  typedef struct packed {
    alc_metrics_t   alpha;
    alc_step_in_t   step;
    alc_step_meta_t meta;
  } win_word_t;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [WindowWidth-1:0] window_t;
  typedef logic [WindowWidth-2:0] bound_index_t;

  localparam offset_t FullOffset64 = offset_t'(ALC_MAX_WINDOW - 1);
  localparam offset_t FullOffset32 = offset_t'(ALC_MAX_WINDOW / 2 - 1);

  // ==========================================================================
  // Half-iteration set-up
  // ==========================================================================

  logic                           active_q;
  logic                           dec2_q;
  logic                           first_q;
  logic         [ALC_COUNT_W-1:0] n_q;
  logic                           w64_q;
  logic         [ALC_SCALE_W-1:0] scale_q;
  window_t                        last_win_q;
  offset_t                        last_off_q;
  offset_t                        full_off;
  logic                           hi_done_q;
  alc_trellis_t                   trellis_q;

  logic         [ALC_COUNT_W-1:0] n_minus_one;
  window_t                        last_win_d;
  offset_t                        last_off_d;
  offset_t                        full_off_d;
  logic         [  HeadWidth-1:0] acq_pos_d;
  logic         [ALC_COUNT_W-1:0] pro_pos_d;
  logic                           acq_needed;
  logic                           flush_q;
  logic                           flushing;

  // A cancelled half-iteration leaves results in flight, so they are
  // discarded before the next start.
  assign flushing = flush_q || hi_cancel_i;

  assign n_minus_one = hi_cfg_i.n_couples - 1'b1;
  assign full_off_d = hi_cfg_i.window64 ? FullOffset64 : FullOffset32;
  assign last_off_d = offset_t'(n_minus_one) & full_off_d;
  assign full_off = w64_q ? FullOffset64 : FullOffset32;
  assign acq_needed = hi_cfg_i.first && (hi_cfg_i.prologue != '0);

  assign last_win_d = hi_cfg_i.window64 ? window_t'(n_minus_one >> OffsetWidth) :
                                          window_t'(n_minus_one >> (OffsetWidth - 1));

  // first acquisition position (Lp - 1) mod N, where Lp <= 64 < 2N
  always_comb begin
    logic [ALC_COUNT_W-1:0] top;
    top = ALC_COUNT_W'(hi_cfg_i.prologue) - 1'b1;
    if (top >= hi_cfg_i.n_couples) begin
      top = top - hi_cfg_i.n_couples;
    end
    acq_pos_d = HeadWidth'(top);
  end

  // first forward prologue position (N - Lp) mod N
  always_comb begin
    logic [ALC_COUNT_W-1:0] lead;
    lead = hi_cfg_i.n_couples - ALC_COUNT_W'(hi_cfg_i.prologue);
    if (ALC_COUNT_W'(hi_cfg_i.prologue) > hi_cfg_i.n_couples) begin
      lead = lead + hi_cfg_i.n_couples;
    end
    pro_pos_d = lead;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dec2_q     <= 1'b0;
      first_q    <= 1'b0;
      n_q        <= '0;
      w64_q      <= 1'b0;
      scale_q    <= '0;
      last_win_q <= '0;
      last_off_q <= '0;
      trellis_q  <= '0;
    end else if (hi_start_i) begin
      dec2_q     <= hi_cfg_i.dec2;
      first_q    <= hi_cfg_i.first;
      n_q        <= hi_cfg_i.n_couples;
      w64_q      <= hi_cfg_i.window64;
      scale_q    <= hi_cfg_i.scale;
      last_win_q <= last_win_d;
      last_off_q <= last_off_d;
      trellis_q  <= alc_trellis_table(code_i.fb_taps, code_i.y_taps, code_i.w_taps);
    end
  end

  // ==========================================================================
  // Forward pass
  // ==========================================================================

  logic    [            6:0] fwd_pro_q;
  logic    [ALC_COUNT_W-1:0] fwd_pos_q;
  logic    [ALC_COUNT_W-1:0] pro_pos_q;
  logic    [ALC_COUNT_W-1:0] head_pos;
  window_t                   fwd_win_q;
  offset_t                   fwd_off_q;
  window_t                   fwd_done_win_q;
  window_t                   bwd_win_q;
  offset_t                   bwd_off_q;
  logic                      fwd_main;
  logic                      fwd_last_held;
  logic                      fwd_at_last;
  logic                      bank_free;
  logic                      accept;
  logic                      main_accept;
  logic                      fwd_win_end;

  assign fwd_main = (fwd_pro_q == '0) && (fwd_pos_q != n_q);
  assign fwd_at_last = (fwd_pos_q == (n_q - 1'b1));
  assign fwd_last_held = hi_hold_i && fwd_at_last;
  assign in_ready_o = active_q && !hi_cancel_i &&
                      ((fwd_pro_q != '0) || (fwd_main && bank_free && !fwd_last_held));
  assign accept = in_valid_i && in_ready_o;
  assign main_accept = accept && (fwd_pro_q == '0);
  assign fwd_win_end = (fwd_off_q == ((fwd_win_q == last_win_q) ? last_off_q : full_off));

  // A bank is refilled while its previous window is still being read. The
  // refill walks the addresses in the order the backward pass reads them and
  // stays behind it, so only entries already read are overwritten.
  assign bank_free = (fwd_win_q < (bwd_win_q + window_t'(2))) ||
                     ((fwd_win_q == (bwd_win_q + window_t'(2))) &&
                      (({1'b0, bwd_off_q} + {1'b0, fwd_off_q}) < {1'b0, full_off}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_pro_q <= '0;
      pro_pos_q <= '0;
      fwd_pos_q <= '0;
      fwd_win_q <= '0;
      fwd_off_q <= '0;
    end else if (hi_start_i) begin
      fwd_pro_q <= hi_cfg_i.first ? hi_cfg_i.prologue : '0;
      pro_pos_q <= pro_pos_d;
      fwd_pos_q <= '0;
      fwd_win_q <= '0;
      fwd_off_q <= '0;
    end else if (accept) begin
      if (fwd_pro_q != '0) begin
        fwd_pro_q <= fwd_pro_q - 1'b1;
        pro_pos_q <= (pro_pos_q == (n_q - 1'b1)) ? '0 : pro_pos_q + 1'b1;
      end else begin
        fwd_pos_q <= fwd_pos_q + 1'b1;
        if (fwd_win_end) begin
          fwd_off_q <= '0;
          fwd_win_q <= fwd_win_q + 1'b1;
        end else begin
          fwd_off_q <= fwd_off_q + 1'b1;
        end
      end
    end
  end

  // Prologue steps fill the head buffer as well as main-pass steps, so the
  // backward acquisition can start before the main pass reaches Lp - 1. Both
  // carry the same inputs for a position, so a rewrite does not change it.
  assign head_pos = (fwd_pro_q != '0) ? pro_pos_q : fwd_pos_q;

  // forward step pipeline
  logic                           fa_valid_q;
  logic                           fa_head_q;
  logic                           fa_bank_q;
  logic                           fa_win_end_q;
  logic                           fa_last_q;
  offset_t                        fa_addr_q;
  logic           [HeadWidth-1:0] fa_head_addr_q;
  alc_step_in_t                   fa_step_q;
  alc_step_meta_t                 fa_meta_q;
  logic                           fb_valid_q;
  logic                           fb_bank_q;
  logic                           fb_win_end_q;
  logic                           fb_last_q;
  offset_t                        fb_addr_q;
  alc_step_in_t                   fb_step_q;
  alc_step_meta_t                 fb_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fa_valid_q   <= 1'b0;
      fa_head_q    <= 1'b0;
      fa_win_end_q <= 1'b0;
      fa_last_q    <= 1'b0;
      fb_valid_q   <= 1'b0;
      fb_win_end_q <= 1'b0;
      fb_last_q    <= 1'b0;
    end else begin
      fa_valid_q   <= main_accept;
      fa_head_q    <= accept && (head_pos < ALC_COUNT_W'(ALC_MAX_PROLOGUE));
      fa_win_end_q <= main_accept && fwd_win_end;
      fa_last_q    <= main_accept && fwd_at_last;
      fb_valid_q   <= fa_valid_q;
      fb_win_end_q <= fa_win_end_q;
      fb_last_q    <= fa_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    fa_bank_q      <= fwd_win_q[0];
    fa_addr_q      <= fwd_win_q[1] ? (fwd_off_q ^ full_off) : fwd_off_q;
    fa_head_addr_q <= HeadWidth'(head_pos);
    fa_step_q      <= in_step_i;
    fa_meta_q      <= in_meta_i;
    fb_bank_q      <= fa_bank_q;
    fb_addr_q      <= fa_addr_q;
    fb_step_q      <= fa_step_q;
    fb_meta_q      <= fa_meta_q;
  end

  // windows written so far
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwd_done_win_q <= '0;
    end else if (hi_start_i) begin
      fwd_done_win_q <= '0;
    end else if (fb_win_end_q) begin
      fwd_done_win_q <= fwd_done_win_q + 1'b1;
    end
  end

  // ==========================================================================
  // Carry registers
  // ==========================================================================

  alc_metrics_t alpha_carry_q[2];
  alc_metrics_t beta_start_q;
  alc_metrics_t fwd_metrics;
  alc_metrics_t fwd_result;
  alc_metrics_t bwd_metrics;
  alc_metrics_t bwd_result;
  logic         bnd_we;
  bound_index_t b3_win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_carry_q[0] <= '0;
      alpha_carry_q[1] <= '0;
    end else if (fb_last_q && !flushing) begin
      alpha_carry_q[dec2_q] <= fwd_result;
    end
  end

  // ==========================================================================
  // Forward recursion
  // ==========================================================================

  logic fwd_apply;

  alc_acs #(
    .BACKWARD(1'b0)
  ) u_fwd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trellis_i     (trellis_q),
    .step_valid_i  (accept),
    .step_i        (in_step_i),
    .load_i        (hi_start_i),
    .load_metrics_i(hi_cfg_i.first ? '0 : alpha_carry_q[hi_cfg_i.dec2]),
    .apply_o       (fwd_apply),
    .metrics_o     (fwd_metrics),
    .result_o      (fwd_result),
    // only the backward recursion shares its branch terms
    // verilator lint_off PINCONNECTEMPTY
    .prior_o       (),
    .par_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Window RAM banks
  // ==========================================================================

  logic      bwd_issue;
  offset_t   bwd_addr;
  logic      bank_re    [2];
  logic      bank_we    [2];
  win_word_t bank_rdata [2];
  win_word_t bank_wdata;

  // Every second window of a bank is stored in reverse address order.
  assign bwd_addr   = bwd_win_q[1] ? (bwd_off_q ^ full_off) : bwd_off_q;
  assign bank_wdata = '{alpha: fwd_metrics, step: fb_step_q, meta: fb_meta_q};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b] = fb_valid_q && !flushing && (fb_bank_q == 1'(b));
    assign bank_re[b] = bwd_issue && (bwd_win_q[0] == 1'(b));

    alc_ram_1r1w #(
      .DEPTH(ALC_MAX_WINDOW),
      .WIDTH($bits(win_word_t))
    ) u_bank (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .re_i   (bank_re[b]),
      .raddr_i(bwd_addr),
      .rdata_o(bank_rdata[b]),
      .we_i   (bank_we[b]),
      .waddr_i(fb_addr_q),
      .wdata_i(bank_wdata)
    );
  end

  // ==========================================================================
  // Head buffer and backward acquisition
  // ==========================================================================

  logic         [ALC_MAX_PROLOGUE-1:0] head_stored_q;
  logic                                acq_run_q;
  logic                                acq_done_q;
  logic         [                 6:0] acq_left_q;
  logic         [       HeadWidth-1:0] acq_pos_q;
  logic                                acq_issue;
  logic         [                 2:0] acq_valid_q;
  logic         [                 2:0] acq_last_q;
  alc_step_in_t                        head_rdata;
  alc_metrics_t                        acq_metrics;
  logic                                acq_apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_stored_q <= '0;
    end else if (hi_start_i) begin
      head_stored_q <= '0;
    end else if (fa_head_q) begin
      head_stored_q[fa_head_addr_q] <= 1'b1;
    end
  end

  alc_ram_1r1w #(
    .DEPTH(ALC_MAX_PROLOGUE),
    .WIDTH($bits(alc_step_in_t))
  ) u_head (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (acq_issue),
    .raddr_i(acq_pos_q),
    .rdata_o(head_rdata),
    .we_i   (fa_head_q),
    .waddr_i(fa_head_addr_q),
    .wdata_i(fa_step_q)
  );

  // each position is read once a prologue or main-pass step has stored it
  assign acq_issue = acq_run_q && (acq_left_q != '0) && head_stored_q[acq_pos_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acq_run_q   <= 1'b0;
      acq_done_q  <= 1'b0;
      acq_left_q  <= '0;
      acq_pos_q   <= '0;
      acq_valid_q <= '0;
      acq_last_q  <= '0;
    end else begin
      acq_valid_q <= {acq_valid_q[1:0], acq_issue};
      acq_last_q  <= {acq_last_q[1:0], acq_issue && (acq_left_q == 7'd1)};
      if (hi_cancel_i) begin
        acq_run_q <= 1'b0;
      end else if (hi_start_i) begin
        acq_run_q  <= acq_needed;
        acq_done_q <= !acq_needed;
        acq_left_q <= hi_cfg_i.prologue;
        acq_pos_q  <= acq_pos_d;
      end else begin
        if (acq_issue) begin
          acq_left_q <= acq_left_q - 1'b1;
          acq_pos_q  <= (acq_pos_q == '0) ? HeadWidth'(n_q - 1'b1) : acq_pos_q - 1'b1;
        end
        if (acq_last_q[2]) begin
          acq_run_q  <= 1'b0;
          acq_done_q <= 1'b1;
        end
      end
    end
  end

  alc_acs #(
    .BACKWARD(1'b1)
  ) u_acq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trellis_i     (trellis_q),
    .step_valid_i  (acq_valid_q[0]),
    .step_i        (head_rdata),
    .load_i        (hi_start_i),
    .load_metrics_i('0),
    .apply_o       (acq_apply),
    .metrics_o     (acq_metrics),
    // the finished vector is read from metrics_o
    // verilator lint_off PINCONNECTEMPTY
    .result_o      (),
    .prior_o       (),
    .par_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Boundary RAM and start prefetch
  // ==========================================================================

  logic                                  bnd_req;
  logic         [$clog2(BoundDepth)-1:0] bnd_addr;
  alc_metrics_t                          bnd_rdata;
  window_t                               pf_win_q;
  logic                                  pf_issue;
  logic                                  pf_pend_q;
  logic                                  pf_take;
  logic                                  bstart_valid_q;
  alc_metrics_t                          bstart_q;
  logic                                  carry_rd_q;
  logic                                  carry_pend_q;

  // The beta carry of a decoder is the boundary word of its window 0, so it
  // is read back once at the start. It is copied because window 0 rewrites
  // the word before the last window of the same half-iteration reads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_rd_q   <= 1'b0;
      carry_pend_q <= 1'b0;
    end else begin
      carry_rd_q   <= hi_start_i && !hi_cfg_i.first;
      carry_pend_q <= carry_rd_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (carry_pend_q) begin
      beta_start_q <= bnd_rdata;
    end
  end

  // Writes come from the backward pipeline and cannot wait, so a prefetch
  // that meets one retries in the next cycle.
  assign pf_issue = active_q && !first_q && !bstart_valid_q && !pf_pend_q &&
                    (pf_win_q < last_win_q) && !bnd_we && !carry_rd_q;
  assign bnd_req = bnd_we || pf_issue || carry_rd_q;

  always_comb begin
    if (bnd_we) begin
      bnd_addr = {dec2_q, b3_win_q};
    end else if (carry_rd_q) begin
      bnd_addr = {dec2_q, {(WindowWidth - 1) {1'b0}}};
    end else begin
      bnd_addr = {dec2_q, pf_win_q[WindowWidth-2:0] + 1'b1};
    end
  end

  alc_ram_1rw #(
    .DEPTH(BoundDepth),
    .WIDTH($bits(alc_metrics_t))
  ) u_bound (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (bnd_req),
    .we_i   (bnd_we),
    .addr_i (bnd_addr),
    .wdata_i(bwd_result),
    .rdata_o(bnd_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pf_win_q       <= '0;
      pf_pend_q      <= 1'b0;
      bstart_valid_q <= 1'b0;
    end else if (hi_start_i) begin
      pf_win_q       <= '0;
      pf_pend_q      <= 1'b0;
      bstart_valid_q <= 1'b0;
    end else begin
      pf_pend_q <= pf_issue;
      if (pf_pend_q) begin
        bstart_valid_q <= 1'b1;
      end else if (pf_take) begin
        bstart_valid_q <= 1'b0;
      end
      if (pf_take) begin
        pf_win_q <= pf_win_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_pend_q) begin
      bstart_q <= bnd_rdata;
    end
  end

  // ==========================================================================
  // Backward pass
  // ==========================================================================

  logic                            bwd_fresh_q;
  logic                            bwd_last;
  logic                            bwd_start_ok;
  logic                            credit_ok;
  logic          [CreditWidth-1:0] inflight_q;
  logic          [ FifoCountW-1:0] fifo_count;
  alc_metrics_t                    bload_q;
  logic                            ext_valid;
  alc_step_out_t                   ext_out;
  logic                            fifo_ready;
  logic                            fifo_valid;

  assign bwd_last = (bwd_win_q == last_win_q);
  assign bwd_start_ok = !bwd_fresh_q ||
                        (bwd_last ? (!first_q || acq_done_q) : (first_q || bstart_valid_q));
  assign credit_ok = (inflight_q + CreditWidth'(fifo_count)) < CreditWidth'(FifoDepth);
  assign bwd_issue = active_q && !hi_hold_i && !hi_cancel_i && (bwd_win_q <= last_win_q) &&
                     (bwd_win_q < fwd_done_win_q) && credit_ok && bwd_start_ok;
  assign pf_take = bwd_issue && bwd_fresh_q && !bwd_last && !first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bwd_win_q   <= '0;
      bwd_off_q   <= '0;
      bwd_fresh_q <= 1'b0;
    end else if (hi_start_i) begin
      bwd_win_q   <= '0;
      bwd_off_q   <= (last_win_d == '0) ? last_off_d : full_off_d;
      bwd_fresh_q <= 1'b1;
    end else if (bwd_issue) begin
      if (bwd_off_q == '0) begin
        bwd_win_q   <= bwd_win_q + 1'b1;
        bwd_off_q   <= ((bwd_win_q + 1'b1) == last_win_q) ? last_off_q : full_off;
        bwd_fresh_q <= 1'b1;
      end else begin
        bwd_off_q   <= bwd_off_q - 1'b1;
        bwd_fresh_q <= 1'b0;
      end
    end
  end

  // window start vector
  always_ff @(posedge clk_i) begin
    if (bwd_issue && bwd_fresh_q) begin
      if (bwd_last) begin
        bload_q <= first_q ? acq_metrics : beta_start_q;
      end else begin
        bload_q <= first_q ? '0 : bstart_q;
      end
    end
  end

  // read, load and apply stages
  logic           b1_valid_q;
  logic           b1_fresh_q;
  logic           b1_end_q;
  logic           b1_bank_q;
  bound_index_t   b1_win_q;
  logic           b2_valid_q;
  logic           b2_fresh_q;
  logic           b2_end_q;
  bound_index_t   b2_win_q;
  logic           b3_valid_q;
  logic           b3_end_q;
  win_word_t      b1_word;
  alc_metrics_t   b2_alpha_q;
  alc_step_meta_t b2_meta_q;
  alc_metrics_t   b3_alpha_q;
  alc_step_meta_t b3_meta_q;
  alc_apr_vec_t   bwd_prior;
  alc_par_vec_t   bwd_par;
  logic           bwd_apply;

  assign b1_word = bank_rdata[b1_bank_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b1_valid_q <= 1'b0;
      b1_fresh_q <= 1'b0;
      b1_end_q   <= 1'b0;
      b2_valid_q <= 1'b0;
      b2_fresh_q <= 1'b0;
      b2_end_q   <= 1'b0;
      b3_valid_q <= 1'b0;
      b3_end_q   <= 1'b0;
    end else begin
      b1_valid_q <= bwd_issue;
      b1_fresh_q <= bwd_issue && bwd_fresh_q;
      b1_end_q   <= bwd_issue && (bwd_off_q == '0);
      b2_valid_q <= b1_valid_q;
      b2_fresh_q <= b1_fresh_q;
      b2_end_q   <= b1_end_q;
      b3_valid_q <= b2_valid_q;
      b3_end_q   <= b2_end_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b1_bank_q <= bwd_win_q[0];
    b1_win_q  <= bound_index_t'(bwd_win_q);
    b2_win_q  <= b1_win_q;
    b3_win_q  <= b2_win_q;
    if (b1_valid_q) begin
      b2_alpha_q <= b1_word.alpha;
      b2_meta_q  <= b1_word.meta;
    end
    if (b2_valid_q) begin
      b3_alpha_q <= b2_alpha_q;
      b3_meta_q  <= b2_meta_q;
    end
  end

  assign bnd_we = b3_valid_q && b3_end_q && !flushing;

  alc_acs #(
    .BACKWARD   (1'b1),
    .SHARE_TERMS(1'b1)
  ) u_bwd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trellis_i     (trellis_q),
    .step_valid_i  (b1_valid_q),
    .step_i        (b1_word.step),
    .load_i        (b2_fresh_q),
    .load_metrics_i(bload_q),
    .apply_o       (bwd_apply),
    .metrics_o     (bwd_metrics),
    .result_o      (bwd_result),
    .prior_o       (bwd_prior),
    .par_o         (bwd_par)
  );

  // ==========================================================================
  // Extrinsics and output
  // ==========================================================================

  alc_ext u_ext (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .trellis_i(trellis_q),
    .scale_i  (scale_q),
    .valid_i  (b3_valid_q),
    .alpha_i  (b3_alpha_q),
    .beta_i   (bwd_metrics),
    .prior_i  (bwd_prior),
    .par_i    (bwd_par),
    .meta_i   (b3_meta_q),
    .valid_o  (ext_valid),
    .out_o    (ext_out)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + CreditWidth'(bwd_issue) - CreditWidth'(ext_valid);
    end
  end

  alc_fifo #(
    .WIDTH($bits(alc_step_out_t)),
    .DEPTH(FifoDepth)
  ) u_out_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (ext_valid && !flushing),
    .in_ready_o (fifo_ready),
    .in_data_i  (ext_out),
    .out_valid_o(fifo_valid),
    .out_ready_i(out_ready_i || flushing),
    .out_data_o (out_o),
    .count_o    (fifo_count)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic [ALC_COUNT_W-1:0] out_count_q;
  logic                   out_fire;

  assign out_valid_o = fifo_valid && !flushing;
  assign out_fire = out_valid_o && out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      out_count_q <= '0;
      hi_done_q   <= 1'b0;
    end else begin
      hi_done_q <= 1'b0;
      if (hi_cancel_i) begin
        active_q <= 1'b0;
      end else if (hi_start_i) begin
        active_q    <= 1'b1;
        out_count_q <= '0;
      end else if (out_fire) begin
        out_count_q <= out_count_q + 1'b1;
        if (out_count_q == (n_q - 1'b1)) begin
          active_q  <= 1'b0;
          hi_done_q <= 1'b1;
        end
      end
    end
  end

  assign hi_done_o = hi_done_q;

  // ==========================================================================
  // Cancel
  // ==========================================================================

  // The flush outlasts the recursion pipelines, and the credit count covers
  // every step between the backward issue and the output FIFO.
  logic [FlushWidth-1:0] flush_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q       <= 1'b0;
      flush_count_q <= '0;
    end else if (hi_cancel_i) begin
      flush_q       <= 1'b1;
      flush_count_q <= FlushWidth'(FlushCycles);
    end else if (flush_q) begin
      if (flush_count_q != '0) begin
        flush_count_q <= flush_count_q - 1'b1;
      end else if ((inflight_q == '0) && (fifo_count == '0)) begin
        flush_q <= 1'b0;
      end
    end
  end

  assign idle_o = !active_q && !flush_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // entries written and not yet read back, per bank
  logic [1:0][ALC_MAX_WINDOW-1:0] unread_q;
  logic                           overwrite;
  logic                           read_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unread_q <= '0;
    end else if (flushing) begin
      unread_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_re[b]) begin
          unread_q[b][bwd_addr] <= 1'b0;
        end
        if (bank_we[b]) begin
          unread_q[b][fb_addr_q] <= 1'b1;
        end
      end
    end
  end

  assign overwrite  = fb_valid_q && unread_q[fb_bank_q][fb_addr_q];
  assign read_empty = bwd_issue && !unread_q[bwd_win_q[0]][bwd_addr];

  `ALC_ASSERT(a_siso_bank_overwrite, !overwrite)
  `ALC_ASSERT(a_siso_bank_read_written, !read_empty)
  `ALC_ASSERT_IMPLY(a_siso_banks_read_out, hi_done_q, unread_q == '0)
`endif

  `ALC_ASSERT_NEXT(a_siso_in_hold, in_valid_i && !in_ready_o, flushing || (in_valid_i && $stable
                   ({in_step_i, in_meta_i})))
  `ALC_ASSERT_NEXT(a_siso_out_hold, out_valid_o && !out_ready_i,
                   flushing || (out_valid_o && $stable(out_o)))
  `ALC_ASSERT_IMPLY(a_siso_start_idle, hi_start_i, !active_q && !flush_q)
  `ALC_ASSERT(a_siso_start_cancel, !(hi_start_i && hi_cancel_i))
  `ALC_ASSERT_IMPLY(a_siso_hold_issue, hi_hold_i, !bwd_issue && !(main_accept && fwd_at_last))
  `ALC_ASSERT_IMPLY(a_siso_flush_quiet, flush_q, !out_valid_o && !bwd_issue && !accept)
  `ALC_ASSERT_IMPLY(a_siso_out_active, out_fire, active_q)
  `ALC_ASSERT_IMPLY(a_siso_fifo_room, ext_valid, fifo_ready)
  `ALC_ASSERT_IMPLY(a_siso_fwd_apply, fb_valid_q, fwd_apply)
  `ALC_ASSERT_IMPLY(a_siso_acq_apply, acq_valid_q[2], acq_apply)
  `ALC_ASSERT_IMPLY(a_siso_bwd_apply, b3_valid_q, bwd_apply)
  `ALC_ASSERT_IMPLY(a_siso_prefetch_take, pf_take, bstart_valid_q && (pf_win_q == bwd_win_q))
  `ALC_ASSERT_IMPLY(a_siso_load_gap, b1_fresh_q, !(bwd_issue && bwd_fresh_q))
  `ALC_ASSERT_IMPLY(a_siso_acq_head, acq_issue, ALC_COUNT_W'(acq_pos_q) < n_q)
  `ALC_ASSERT_IMPLY(a_siso_carry_port, carry_rd_q, !bnd_we)
  `ALC_ASSERT_IMPLY(a_siso_carry_ready, bwd_issue && bwd_fresh_q && bwd_last && !first_q,
                    !carry_rd_q && !carry_pend_q)
  `ALC_ASSERT_KNOWN(a_siso_ready_known, in_ready_o)
  `ALC_ASSERT_KNOWN(a_siso_out_valid_known, out_valid_o)

endmodule
