// ============================================================================
// alc_siso_fwd.sv : forward pass and window RAM writes
// ============================================================================

`include "alc_assert.svh"

module alc_siso_fwd
  import alc_pkg::*;
(
  input  logic                                          clk_i,
  input  logic                                          rst_ni,
  input  alc_trellis_t                                  trellis_i,
  input  logic                                          hi_start_i,
  // The window and scale fields are set up by the parent.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_hi_cfg_t                                   hi_cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                          hi_hold_i,
  input  logic                                          hi_cancel_i,
  input  logic                                          active_i,
  input  logic                                          flushing_i,
  input  logic                                          dec2_i,
  input  logic           [             ALC_COUNT_W-1:0] n_i,
  input  logic           [   $clog2(ALC_MAX_WINDOWS):0] last_win_i,
  input  logic           [  $clog2(ALC_MAX_WINDOW)-1:0] last_off_i,
  input  logic           [  $clog2(ALC_MAX_WINDOW)-1:0] full_off_i,
  input  logic           [   $clog2(ALC_MAX_WINDOWS):0] bwd_win_i,
  input  logic           [  $clog2(ALC_MAX_WINDOW)-1:0] bwd_off_i,
  input  logic                                          in_valid_i,
  output logic                                          in_ready_o,
  input  alc_step_in_t                                  in_step_i,
  input  alc_step_meta_t                                in_meta_i,
  output logic                                          head_we_o,
  output logic           [$clog2(ALC_MAX_PROLOGUE)-1:0] head_addr_o,
  output alc_step_in_t                                  head_step_o,
  output logic                                          wr_valid_o,
  output logic                                          wr_bank_o,
  output logic           [  $clog2(ALC_MAX_WINDOW)-1:0] wr_addr_o,
  output alc_metrics_t                                  wr_alpha_o,
  output alc_step_in_t                                  wr_step_o,
  output alc_step_meta_t                                wr_meta_o,
  output logic           [   $clog2(ALC_MAX_WINDOWS):0] done_win_o
);

  localparam int unsigned OffsetWidth = $clog2(ALC_MAX_WINDOW);
  localparam int unsigned WindowWidth = $clog2(ALC_MAX_WINDOWS) + 1;
  localparam int unsigned HeadWidth = $clog2(ALC_MAX_PROLOGUE);
  localparam int unsigned ProWidth = $clog2(ALC_MAX_PROLOGUE) + 1;

  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [WindowWidth-1:0] window_t;

  // ==========================================================================
  // Step counters
  // ==========================================================================

  logic    [   ProWidth-1:0] pro_left_q;
  logic    [ALC_COUNT_W-1:0] pro_pos_q;
  logic    [ALC_COUNT_W-1:0] pro_pos_d;
  logic    [ALC_COUNT_W-1:0] pos_q;
  logic    [ALC_COUNT_W-1:0] head_pos;
  window_t                   win_q;
  offset_t                   off_q;
  logic                      main_step;
  logic                      at_last;
  logic                      last_held;
  logic                      bank_free;
  logic                      accept;
  logic                      main_accept;
  logic                      win_end;

  // first forward prologue position (N - Lp) mod N
  always_comb begin
    logic [ALC_COUNT_W-1:0] lead;
    lead = hi_cfg_i.n_couples - ALC_COUNT_W'(hi_cfg_i.prologue);
    if (ALC_COUNT_W'(hi_cfg_i.prologue) > hi_cfg_i.n_couples) begin
      lead = lead + hi_cfg_i.n_couples;
    end
    pro_pos_d = lead;
  end

  assign main_step = (pro_left_q == '0) && (pos_q != n_i);
  assign at_last = (pos_q == (n_i - 1'b1));
  assign last_held = hi_hold_i && at_last;
  assign in_ready_o = active_i && !hi_cancel_i &&
                      ((pro_left_q != '0) || (main_step && bank_free && !last_held));
  assign accept = in_valid_i && in_ready_o;
  assign main_accept = accept && (pro_left_q == '0);
  assign win_end = (off_q == ((win_q == last_win_i) ? last_off_i : full_off_i));

  // A bank is refilled while its previous window is still being read. The
  // refill walks the addresses in the order the backward pass reads them and
  // stays behind it, so only entries already read are overwritten.
  assign bank_free = (win_q < (bwd_win_i + window_t'(2))) ||
                     ((win_q == (bwd_win_i + window_t'(2))) &&
                      (({1'b0, bwd_off_i} + {1'b0, off_q}) < {1'b0, full_off_i}));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pro_left_q <= '0;
      pro_pos_q  <= '0;
      pos_q      <= '0;
      win_q      <= '0;
      off_q      <= '0;
    end else if (hi_start_i) begin
      pro_left_q <= hi_cfg_i.first ? hi_cfg_i.prologue : '0;
      pro_pos_q  <= pro_pos_d;
      pos_q      <= '0;
      win_q      <= '0;
      off_q      <= '0;
    end else if (accept) begin
      if (pro_left_q != '0) begin
        pro_left_q <= pro_left_q - 1'b1;
        pro_pos_q  <= (pro_pos_q == (n_i - 1'b1)) ? '0 : pro_pos_q + 1'b1;
      end else begin
        pos_q <= pos_q + 1'b1;
        if (win_end) begin
          off_q <= '0;
          win_q <= win_q + 1'b1;
        end else begin
          off_q <= off_q + 1'b1;
        end
      end
    end
  end

  // Prologue steps fill the head buffer as well as main-pass steps, so the
  // backward acquisition can start before the main pass reaches Lp - 1. Both
  // carry the same inputs for a position, so a rewrite does not change it.
  assign head_pos = (pro_left_q != '0) ? pro_pos_q : pos_q;

  // ==========================================================================
  // Step pipeline
  // ==========================================================================

  // The step is registered before the recursion takes it, because it comes
  // from the fetch queue of alc_core across the block boundary. Stage a
  // holds the registered step, and the window word is written from stage c,
  // where the recursion shows the metrics the step starts from.
  logic                           sa_accept_q;
  logic                           sa_valid_q;
  logic                           sa_head_q;
  logic                           sa_bank_q;
  logic                           sa_win_end_q;
  logic                           sa_last_q;
  offset_t                        sa_addr_q;
  logic           [HeadWidth-1:0] sa_head_addr_q;
  alc_step_in_t                   sa_in_q;
  alc_step_meta_t                 sa_meta_q;
  logic                           sb_valid_q;
  logic                           sb_bank_q;
  logic                           sb_win_end_q;
  logic                           sb_last_q;
  offset_t                        sb_addr_q;
  alc_step_in_t                   sb_in_q;
  alc_step_meta_t                 sb_meta_q;
  logic                           sc_valid_q;
  logic                           sc_bank_q;
  logic                           sc_win_end_q;
  logic                           sc_last_q;
  offset_t                        sc_addr_q;
  alc_step_in_t                   sc_in_q;
  alc_step_meta_t                 sc_meta_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sa_accept_q    <= 1'b0;
      sa_valid_q   <= 1'b0;
      sa_head_q    <= 1'b0;
      sa_win_end_q <= 1'b0;
      sa_last_q    <= 1'b0;
      sb_valid_q   <= 1'b0;
      sb_win_end_q <= 1'b0;
      sb_last_q    <= 1'b0;
      sc_valid_q   <= 1'b0;
      sc_win_end_q <= 1'b0;
      sc_last_q    <= 1'b0;
    end else begin
      sa_accept_q    <= accept;
      sa_valid_q   <= main_accept;
      sa_head_q    <= accept && (head_pos < ALC_COUNT_W'(ALC_MAX_PROLOGUE));
      sa_win_end_q <= main_accept && win_end;
      sa_last_q    <= main_accept && at_last;
      sb_valid_q   <= sa_valid_q;
      sb_win_end_q <= sa_win_end_q;
      sb_last_q    <= sa_last_q;
      sc_valid_q   <= sb_valid_q;
      sc_win_end_q <= sb_win_end_q;
      sc_last_q    <= sb_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    sa_bank_q      <= win_q[0];
    sa_addr_q      <= win_q[1] ? (off_q ^ full_off_i) : off_q;
    sa_head_addr_q <= HeadWidth'(head_pos);
    sa_in_q        <= in_step_i;
    sa_meta_q      <= in_meta_i;
    sb_bank_q      <= sa_bank_q;
    sb_addr_q      <= sa_addr_q;
    sb_in_q        <= sa_in_q;
    sb_meta_q      <= sa_meta_q;
    sc_bank_q      <= sb_bank_q;
    sc_addr_q      <= sb_addr_q;
    sc_in_q        <= sb_in_q;
    sc_meta_q      <= sb_meta_q;
  end

  // windows written so far
  window_t done_win_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_win_q <= '0;
    end else if (hi_start_i) begin
      done_win_q <= '0;
    end else if (sc_win_end_q) begin
      done_win_q <= done_win_q + 1'b1;
    end
  end

  assign head_we_o   = sa_head_q;
  assign head_addr_o = sa_head_addr_q;
  assign head_step_o = sa_in_q;
  assign wr_valid_o  = sc_valid_q;
  assign wr_bank_o   = sc_bank_q;
  assign wr_addr_o   = sc_addr_q;
  assign wr_step_o   = sc_in_q;
  assign wr_meta_o   = sc_meta_q;
  assign done_win_o  = done_win_q;

  // ==========================================================================
  // Recursion and carry
  // ==========================================================================

  alc_metrics_t alpha_carry_q[2];
  alc_metrics_t result;
  logic         apply;

  alc_acs #(
    .BACKWARD(1'b0)
  ) u_fwd (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trellis_i     (trellis_i),
    .step_valid_i  (sa_accept_q),
    .step_i        (sa_in_q),
    .load_i        (hi_start_i),
    .load_metrics_i(hi_cfg_i.first ? '0 : alpha_carry_q[hi_cfg_i.dec2]),
    .apply_o       (apply),
    .metrics_o     (wr_alpha_o),
    .result_o      (result),
    // only the backward recursion shares its branch terms
    // verilator lint_off PINCONNECTEMPTY
    .prior_o       (),
    .par_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alpha_carry_q[0] <= '0;
      alpha_carry_q[1] <= '0;
    end else if (sc_last_q && !flushing_i) begin
      alpha_carry_q[dec2_i] <= result;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_siso_fwd_apply, sc_valid_q, apply)
  `ALC_ASSERT_IMPLY(a_siso_fwd_hold, hi_hold_i, !(main_accept && at_last))
  `ALC_ASSERT_IMPLY(a_siso_fwd_quiet, flushing_i, !accept)
  `ALC_ASSERT_KNOWN(a_siso_ready_known, in_ready_o)

endmodule
