// ============================================================================
// alc_acs.sv : one modulo state-metric recursion
// ============================================================================

`include "alc_assert.svh"

module alc_acs
  import alc_pkg::*;
#(
  parameter bit BACKWARD = 1'b0
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic         [2:0] fb_taps_i,
  input  logic         [3:0] y_taps_i,
  input  logic         [3:0] w_taps_i,
  input  logic               step_valid_i,
  input  alc_step_in_t       step_i,
  input  logic               load_i,
  input  alc_metrics_t       load_metrics_i,
  output logic               apply_o,
  output alc_metrics_t       metrics_o,
  output alc_metrics_t       result_o
);

  localparam int unsigned NumInputs = 4;
  localparam int unsigned SumWidth = ALC_CHAN_W + 2;
  localparam int unsigned ModHalf = 1 << (ALC_METRIC_W - 1);

  typedef logic signed [ALC_APR_W-1:0] gamma_t;
  typedef logic signed [SumWidth-1:0] sum_t;

  // ==========================================================================
  // Branch metric stage 1: a-priori vector, systematic and parity terms
  // ==========================================================================

  logic                                              stage1_valid_q;
  logic [NumInputs-1:0][ALC_APR_W-1:0]               apr_d;
  logic [NumInputs-1:0][ALC_APR_W-1:0]               apr_q;
  logic [NumInputs-1:0][NumInputs-1:0][SumWidth-1:0] chan_d;
  logic [NumInputs-1:0][NumInputs-1:0][SumWidth-1:0] chan_q;

  always_comb begin
    alc_sys_vec_t sys;
    sum_t         par;

    apr_d = alc_apr_vector(step_i.la, step_i.lb, step_i.lc);
    sys   = alc_sys_terms(step_i.a, step_i.b);

    // index z = 2A + B, parity index 2Y + W
    for (int z = 0; z < NumInputs; z++) begin
      for (int p = 0; p < NumInputs; p++) begin
        par = '0;
        if (p[1]) begin
          par = par - sum_t'(step_i.y);
        end
        if (p[0]) begin
          par = par - sum_t'(step_i.w);
        end
        chan_d[z][p] = sum_t'(sys[z]) + par;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid_q <= 1'b0;
    end else begin
      stage1_valid_q <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      apr_q  <= apr_d;
      chan_q <= chan_d;
    end
  end

  // ==========================================================================
  // Branch metric stage 2: one gamma per candidate of each state
  // ==========================================================================

  // Candidate c = 2B + x of state s uses a fixed neighbour whatever the taps.
  // Forward: predecessor (u ^ B, v ^ B, x) of s = (t, u, v).
  // Backward: successor (x, s1 ^ B, s2 ^ B) of s = (s1, s2, s3).
  // Only the input A of each candidate depends on the feedback taps.
  function automatic logic [ALC_STATE_W-1:0] neighbour(input logic [ALC_STATE_W-1:0] s,
                                                       input logic [1:0] slot);
    logic bit_b;
    logic bit_x;
    bit_b = slot[1];
    bit_x = slot[0];
    if (BACKWARD) begin
      return {bit_x, s[2] ^ bit_b, s[1] ^ bit_b};
    end
    return {s[1] ^ bit_b, s[0] ^ bit_b, bit_x};
  endfunction

  logic                                                    stage2_valid_q;
  logic [ALC_NUM_STATES-1:0][NumInputs-1:0][ALC_APR_W-1:0] gamma_d;
  logic [ALC_NUM_STATES-1:0][NumInputs-1:0][ALC_APR_W-1:0] gamma_q;

  always_comb begin
    logic [ALC_STATE_W-1:0] from;
    logic                   to_first;
    logic [            1:0] couple;
    logic                   bit_b;
    logic                   bit_y;
    logic                   bit_w;
    logic                   feedback;

    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int c = 0; c < NumInputs; c++) begin
        bit_b = c[1];
        if (BACKWARD) begin
          from     = ALC_STATE_W'(s);
          to_first = c[0];
        end else begin
          from     = neighbour(ALC_STATE_W'(s), 2'(c));
          to_first = s[2];
        end
        feedback = (fb_taps_i[0] & from[2]) ^ (fb_taps_i[1] & from[1]) ^ (fb_taps_i[2] & from[0]);
        couple = {to_first ^ bit_b ^ feedback, bit_b};
        bit_y = alc_parity(from, couple, fb_taps_i, y_taps_i);
        bit_w = alc_parity(from, couple, fb_taps_i, w_taps_i);
        gamma_d[s][c] = gamma_t'(apr_q[couple]) + gamma_t'(sum_t'(chan_q[couple][{bit_y, bit_w}]));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid_q <= 1'b0;
    end else begin
      stage2_valid_q <= stage1_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage1_valid_q) begin
      gamma_q <= gamma_d;
    end
  end

  // ==========================================================================
  // Recursion loop: add, compare, select
  // ==========================================================================

  alc_metrics_t                                                       metrics_q;
  alc_metrics_t                                                       result;
  logic         [ALC_NUM_STATES-1:0][NumInputs-1:0][ALC_METRIC_W-1:0] cand;
  logic         [ALC_NUM_STATES-1:0][NumInputs-1:0]                   select;

  always_comb begin
    logic [ALC_METRIC_W-1:0] diff;
    logic                    geq  [NumInputs][NumInputs];

    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int c = 0; c < NumInputs; c++) begin
        cand[s][c] = metrics_q[neighbour(ALC_STATE_W'(s), 2'(c))] +
            ALC_METRIC_W'(signed'(gamma_q[s][c]));
      end

      for (int c = 0; c < NumInputs; c++) begin
        for (int d = 0; d < NumInputs; d++) begin
          geq[c][d] = 1'b1;
        end
      end
      for (int c = 0; c < NumInputs; c++) begin
        for (int d = c + 1; d < NumInputs; d++) begin
          diff      = cand[s][c] - cand[s][d];
          geq[c][d] = !diff[ALC_METRIC_W-1];
        end
      end

      // lowest candidate wins ties, which keeps the select one-hot
      for (int c = 0; c < NumInputs; c++) begin
        select[s][c] = 1'b1;
        for (int d = 0; d < NumInputs; d++) begin
          if (d < c) begin
            select[s][c] = select[s][c] & !geq[d][c];
          end else if (d > c) begin
            select[s][c] = select[s][c] & geq[c][d];
          end
        end
      end

      result[s] = '0;
      for (int c = 0; c < NumInputs; c++) begin
        result[s] = result[s] | ({ALC_METRIC_W{select[s][c]}} & cand[s][c]);
      end
    end
  end

  // A step is applied two cycles after it is presented. A load wins over a
  // step applied in the same cycle, whose result stays visible on result_o
  // for the caller to keep.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      metrics_q <= '0;
    end else if (load_i) begin
      metrics_q <= load_metrics_i;
    end else if (stage2_valid_q) begin
      metrics_q <= result;
    end
  end

  assign apply_o   = stage2_valid_q;
  assign metrics_o = metrics_q;
  assign result_o  = result;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Span of each candidate set, measured from candidate 0. A set that spans
  // 1,024 or more either shows a larger span here or leaves no winner.
  logic spread_ok;

  always_comb begin
    logic signed [ALC_METRIC_W-1:0] offset;
    int                             low;
    int                             high;

    spread_ok = 1'b1;
    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      low  = 0;
      high = 0;
      for (int c = 1; c < NumInputs; c++) begin
        offset = signed'(cand[s][c] - cand[s][0]);
        low    = (int'(offset) < low) ? int'(offset) : low;
        high   = (int'(offset) > high) ? int'(offset) : high;
      end
      if ((high - low) >= int'(ModHalf) || !$onehot(select[s])) begin
        spread_ok = 1'b0;
      end
    end
  end

  `ALC_ASSERT_IMPLY(a_acs_spread, stage2_valid_q, spread_ok)
  `ALC_ASSERT_KNOWN(a_acs_apply_known, stage2_valid_q)
  `ALC_ASSERT_IMPLY(a_acs_gamma_known, stage2_valid_q, !$isunknown(gamma_q))
`endif

endmodule
