// ============================================================================
// alc_siso_acq.sv : head buffer and backward prologue
// ============================================================================

`include "alc_assert.svh"

module alc_siso_acq
  import alc_pkg::*;
(
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  alc_trellis_t                                trellis_i,
  input  logic                                        hi_start_i,
  // Only N, the first flag and the prologue are read here.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_hi_cfg_t                                 hi_cfg_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                                        hi_cancel_i,
  input  logic         [             ALC_COUNT_W-1:0] n_i,
  input  logic                                        head_we_i,
  input  logic         [$clog2(ALC_MAX_PROLOGUE)-1:0] head_addr_i,
  input  alc_step_in_t                                head_step_i,
  output logic                                        done_o,
  output alc_metrics_t                                metrics_o
);

  localparam int unsigned HeadWidth = $clog2(ALC_MAX_PROLOGUE);
  localparam int unsigned ProWidth = $clog2(ALC_MAX_PROLOGUE) + 1;

  // ==========================================================================
  // Set-up
  // ==========================================================================

  logic                 needed;
  logic [HeadWidth-1:0] pos_d;

  assign needed = hi_cfg_i.first && (hi_cfg_i.prologue != '0);

  // first acquisition position (Lp - 1) mod N, where Lp <= 64 < 2N
  always_comb begin
    logic [ALC_COUNT_W-1:0] top;
    top = ALC_COUNT_W'(hi_cfg_i.prologue) - 1'b1;
    if (top >= hi_cfg_i.n_couples) begin
      top = top - hi_cfg_i.n_couples;
    end
    pos_d = HeadWidth'(top);
  end

  // ==========================================================================
  // Head buffer
  // ==========================================================================

  logic         [ALC_MAX_PROLOGUE-1:0] stored_q;
  logic                                run_q;
  logic                                done_q;
  logic         [        ProWidth-1:0] left_q;
  logic         [       HeadWidth-1:0] pos_q;
  logic                                issue;
  logic         [                 2:0] valid_q;
  logic         [                 2:0] last_q;
  alc_step_in_t                        head_rdata;
  logic                                apply;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stored_q <= '0;
    end else if (hi_start_i) begin
      stored_q <= '0;
    end else if (head_we_i) begin
      stored_q[head_addr_i] <= 1'b1;
    end
  end

  alc_ram_1r1w #(
    .DEPTH(ALC_MAX_PROLOGUE),
    .WIDTH($bits(alc_step_in_t))
  ) u_head (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (issue),
    .raddr_i(pos_q),
    .rdata_o(head_rdata),
    .we_i   (head_we_i),
    .waddr_i(head_addr_i),
    .wdata_i(head_step_i)
  );

  // ==========================================================================
  // Acquisition
  // ==========================================================================

  // each position is read once a prologue or main-pass step has stored it
  assign issue = run_q && (left_q != '0) && stored_q[pos_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q   <= 1'b0;
      done_q  <= 1'b0;
      left_q  <= '0;
      pos_q   <= '0;
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[1:0], issue};
      last_q  <= {last_q[1:0], issue && (left_q == ProWidth'(1))};
      if (hi_cancel_i) begin
        run_q <= 1'b0;
      end else if (hi_start_i) begin
        run_q  <= needed;
        done_q <= !needed;
        left_q <= hi_cfg_i.prologue;
        pos_q  <= pos_d;
      end else begin
        if (issue) begin
          left_q <= left_q - 1'b1;
          pos_q  <= (pos_q == '0) ? HeadWidth'(n_i - 1'b1) : pos_q - 1'b1;
        end
        if (last_q[2]) begin
          run_q  <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  alc_acs #(
    .BACKWARD(1'b1)
  ) u_acq (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .trellis_i     (trellis_i),
    .step_valid_i  (valid_q[0]),
    .step_i        (head_rdata),
    .load_i        (hi_start_i),
    .load_metrics_i('0),
    .apply_o       (apply),
    .metrics_o     (metrics_o),
    // the finished vector is read from metrics_o
    // verilator lint_off PINCONNECTEMPTY
    .result_o      (),
    .prior_o       (),
    .par_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign done_o = done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_siso_acq_apply, valid_q[2], apply)
  `ALC_ASSERT_IMPLY(a_siso_acq_head, issue, ALC_COUNT_W'(pos_q) < n_i)

endmodule
