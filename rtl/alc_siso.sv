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
  logic                           flush_q;
  logic                           flushing;

  // A cancelled half-iteration leaves results in flight, so they are
  // discarded before the next start.
  assign flushing = flush_q || hi_cancel_i;

  assign n_minus_one = hi_cfg_i.n_couples - 1'b1;
  assign full_off_d = hi_cfg_i.window64 ? FullOffset64 : FullOffset32;
  assign last_off_d = offset_t'(n_minus_one) & full_off_d;
  assign full_off = w64_q ? FullOffset64 : FullOffset32;

  assign last_win_d = hi_cfg_i.window64 ? window_t'(n_minus_one >> OffsetWidth) :
                                          window_t'(n_minus_one >> (OffsetWidth - 1));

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

  window_t                        bwd_win_q;
  offset_t                        bwd_off_q;
  window_t                        fwd_done_win;
  logic                           head_we;
  logic           [HeadWidth-1:0] head_addr;
  alc_step_in_t                   head_step;
  logic                           wr_valid;
  logic                           wr_bank;
  offset_t                        wr_addr;
  alc_metrics_t                   wr_alpha;
  alc_step_in_t                   wr_step;
  alc_step_meta_t                 wr_meta;

  alc_siso_fwd u_fwd (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .trellis_i  (trellis_q),
    .hi_start_i (hi_start_i),
    .hi_cfg_i   (hi_cfg_i),
    .hi_hold_i  (hi_hold_i),
    .hi_cancel_i(hi_cancel_i),
    .active_i   (active_q),
    .flushing_i (flushing),
    .dec2_i     (dec2_q),
    .n_i        (n_q),
    .last_win_i (last_win_q),
    .last_off_i (last_off_q),
    .full_off_i (full_off),
    .bwd_win_i  (bwd_win_q),
    .bwd_off_i  (bwd_off_q),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_step_i  (in_step_i),
    .in_meta_i  (in_meta_i),
    .head_we_o  (head_we),
    .head_addr_o(head_addr),
    .head_step_o(head_step),
    .wr_valid_o (wr_valid),
    .wr_bank_o  (wr_bank),
    .wr_addr_o  (wr_addr),
    .wr_alpha_o (wr_alpha),
    .wr_step_o  (wr_step),
    .wr_meta_o  (wr_meta),
    .done_win_o (fwd_done_win)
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
  assign bank_wdata = '{alpha: wr_alpha, step: wr_step, meta: wr_meta};

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b] = wr_valid && !flushing && (wr_bank == 1'(b));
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
      .waddr_i(wr_addr),
      .wdata_i(bank_wdata)
    );
  end

  // ==========================================================================
  // Backward prologue
  // ==========================================================================

  logic         acq_done;
  alc_metrics_t acq_metrics;

  alc_siso_acq u_acq (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .trellis_i  (trellis_q),
    .hi_start_i (hi_start_i),
    .hi_cfg_i   (hi_cfg_i),
    .hi_cancel_i(hi_cancel_i),
    .n_i        (n_q),
    .head_we_i  (head_we),
    .head_addr_i(head_addr),
    .head_step_i(head_step),
    .done_o     (acq_done),
    .metrics_o  (acq_metrics)
  );

  // ==========================================================================
  // Boundary RAM
  // ==========================================================================

  logic         bnd_we;
  bound_index_t b3_win_q;
  alc_metrics_t bwd_metrics;
  alc_metrics_t bwd_result;
  logic         pf_take;
  logic         bstart_valid;
  alc_metrics_t bstart;
  window_t      bstart_win;
  alc_metrics_t beta_start;
  logic         carry_busy;

  alc_siso_bound u_bound (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .hi_start_i   (hi_start_i),
    .hi_first_i   (hi_cfg_i.first),
    .active_i     (active_q),
    .first_i      (first_q),
    .dec2_i       (dec2_q),
    .last_win_i   (last_win_q),
    .wr_i         (bnd_we),
    .wr_win_i     (b3_win_q),
    .wr_metrics_i (bwd_result),
    .take_i       (pf_take),
    .start_valid_o(bstart_valid),
    .start_o      (bstart),
    .start_win_o  (bstart_win),
    .carry_o      (beta_start),
    .carry_busy_o (carry_busy)
  );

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
                        (bwd_last ? (!first_q || acq_done) : (first_q || bstart_valid));
  assign credit_ok = (inflight_q + CreditWidth'(fifo_count)) < CreditWidth'(FifoDepth);
  assign bwd_issue = active_q && !hi_hold_i && !hi_cancel_i && (bwd_win_q <= last_win_q) &&
                     (bwd_win_q < fwd_done_win) && credit_ok && bwd_start_ok;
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
        bload_q <= first_q ? acq_metrics : beta_start;
      end else begin
        bload_q <= first_q ? '0 : bstart;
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
          unread_q[b][wr_addr] <= 1'b1;
        end
      end
    end
  end

  assign overwrite  = wr_valid && unread_q[wr_bank][wr_addr];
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
  `ALC_ASSERT_IMPLY(a_siso_hold_issue, hi_hold_i, !bwd_issue)
  `ALC_ASSERT_IMPLY(a_siso_flush_quiet, flush_q, !out_valid_o && !bwd_issue)
  `ALC_ASSERT_IMPLY(a_siso_out_active, out_fire, active_q)
  `ALC_ASSERT_IMPLY(a_siso_fifo_room, ext_valid, fifo_ready)
  `ALC_ASSERT_IMPLY(a_siso_bwd_apply, b3_valid_q, bwd_apply)
  `ALC_ASSERT_IMPLY(a_siso_prefetch_win, pf_take, bstart_win == bwd_win_q)
  `ALC_ASSERT_IMPLY(a_siso_load_gap, b1_fresh_q, !(bwd_issue && bwd_fresh_q))
  `ALC_ASSERT_IMPLY(a_siso_carry_ready, bwd_issue && bwd_fresh_q && bwd_last && !first_q,
                    !carry_busy)
  `ALC_ASSERT_KNOWN(a_siso_out_valid_known, out_valid_o)

endmodule
