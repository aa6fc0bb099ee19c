// ============================================================================
// alc_acs.sv : one modulo state-metric recursion
// ============================================================================

`include "alc_assert.svh"

module alc_acs
  import alc_pkg::*;
#(
  parameter bit BACKWARD    = 1'b0,
  parameter bit SHARE_TERMS = 1'b0
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  alc_trellis_t trellis_i,
  input  logic         step_valid_i,
  input  alc_step_in_t step_i,
  input  logic         load_i,
  input  alc_metrics_t load_metrics_i,
  output logic         apply_o,
  output alc_metrics_t metrics_o,
  output alc_metrics_t result_o,
  output alc_apr_vec_t prior_o,
  output alc_par_vec_t par_o
);

  localparam int unsigned NumInputs = 4;
  localparam int unsigned SysWidth = ALC_CHAN_W + 2;
  localparam int unsigned ParWidth = ALC_CHAN_W + 1;
  localparam int unsigned ModHalf = 1 << (ALC_METRIC_W - 1);

  typedef logic signed [ALC_APR_W-1:0] apr_t;
  typedef logic signed [SysWidth-1:0] sys_t;
  typedef logic signed [ParWidth-1:0] par_t;
  typedef logic [ALC_METRIC_W-1:0] metric_t;

  // ==========================================================================
  // Branch metric stage 1: a-priori vector, systematic and parity terms
  // ==========================================================================

  logic                                stage1_valid_q;
  logic [NumInputs-1:0][ALC_APR_W-1:0] apr_q;
  logic [NumInputs-1:0][ SysWidth-1:0] sys_q;
  logic [NumInputs-1:0][ ParWidth-1:0] par_d;
  logic [NumInputs-1:0][ ParWidth-1:0] par_q;

  // parity index p = 2Y + W
  always_comb begin
    for (int p = 0; p < NumInputs; p++) begin
      par_d[p] = '0;
      if (p[1]) begin
        par_d[p] = par_d[p] - par_t'(step_i.y);
      end
      if (p[0]) begin
        par_d[p] = par_d[p] - par_t'(step_i.w);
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

  // The data registers of both stages load every cycle to save an enable
  // mux per flop. Every reader qualifies them with the valid beside them.
  always_ff @(posedge clk_i) begin
    apr_q <= alc_apr_vector(step_i.la, step_i.lb, step_i.lc);
    sys_q <= alc_sys_terms(step_i.a, step_i.b);
    par_q <= par_d;
  end

  // ==========================================================================
  // Branch metric stage 2: one gamma per candidate of each state
  // ==========================================================================

  // Candidate c = 2B + x of state s uses a fixed neighbour whatever the taps.
  // Forward: predecessor (u ^ B, v ^ B, x) of s = (t, u, v).
  // Backward: successor (x, s1 ^ B, s2 ^ B) of s = (s1, s2, s3).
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

  // The two transitions that leave a source state with the same input B
  // differ in A whatever the taps. Each such pair picks one of the four
  // branch metrics with A = 0 and one with A = 1, and a per-job swap hands
  // them to the transitions with t = 0 and t = 1. This keeps every pick at
  // 4:1 and also covers codes whose feedback skips s3.
  logic                                                                   stage2_valid_q;
  logic [     NumInputs-1:0][ALC_APR_W-1:0]                               prior;
  logic [     NumInputs-1:0][NumInputs-1:0][ALC_APR_W-1:0]                distinct;
  logic [ALC_NUM_STATES-1:0][          1:0][          1:0][ALC_APR_W-1:0] leave;
  logic [ALC_NUM_STATES-1:0][NumInputs-1:0][ALC_APR_W-1:0]                gamma_d;
  logic [ALC_NUM_STATES-1:0][NumInputs-1:0][ALC_APR_W-1:0]                gamma_q;

  // per-job pair control
  logic [ALC_NUM_STATES-1:0][          1:0]                               swap;
  logic [ALC_NUM_STATES-1:0][          1:0][          1:0][          1:0] pick;

  always_comb begin
    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int b = 0; b < 2; b++) begin
        swap[s][b] = trellis_i[s][b][0].a;
        for (int a = 0; a < 2; a++) begin
          pick[s][b][a] = (swap[s][b] ^ 1'(a)) ?
              {trellis_i[s][b][1].y, trellis_i[s][b][1].w} :
              {trellis_i[s][b][0].y, trellis_i[s][b][0].w};
        end
      end
    end
  end

  // distinct metrics and pair selects
  always_comb begin
    logic [            1:0][ALC_APR_W-1:0] half;
    logic [            1:0]                select_p;
    logic [ALC_STATE_W-1:0]                source;
    logic                                  bit_b;
    logic                                  bit_t;

    for (int z = 0; z < NumInputs; z++) begin
      prior[z] = apr_t'(apr_q[z]) + apr_t'(sys_t'(sys_q[z]));
      for (int p = 0; p < NumInputs; p++) begin
        distinct[z][p] = apr_t'(prior[z]) + apr_t'(par_t'(par_q[p]));
      end
    end

    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int b = 0; b < 2; b++) begin
        for (int a = 0; a < 2; a++) begin
          select_p = pick[s][b][a];
          half[0] = select_p[0] ? distinct[2*a+b][1] : distinct[2*a+b][0];
          half[1] = select_p[0] ? distinct[2*a+b][3] : distinct[2*a+b][2];
          leave[s][b][a] = select_p[1] ? half[1] : half[0];
        end
      end
    end

    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int c = 0; c < NumInputs; c++) begin
        bit_b = c[1];
        if (BACKWARD) begin
          source = ALC_STATE_W'(s);
          bit_t  = c[0];
        end else begin
          source = neighbour(ALC_STATE_W'(s), 2'(c));
          bit_t  = s[2];
        end
        gamma_d[s][c] = (swap[source][bit_b] ^ bit_t) ? leave[source][bit_b][1] :
            leave[source][bit_b][0];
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
    gamma_q <= gamma_d;
  end

  // The backward recursion hands its couple and parity terms to alc_ext,
  // which needs them in the cycle the step is applied here.
  if (SHARE_TERMS) begin : g_share
    logic [NumInputs-1:0][ALC_APR_W-1:0] prior_q;
    logic [NumInputs-1:0][ ParWidth-1:0] par2_q;

    always_ff @(posedge clk_i) begin
      prior_q <= prior;
      par2_q  <= par_q;
    end

    assign prior_o = prior_q;
    assign par_o   = par2_q;
  end else begin : g_no_share
    assign prior_o = '0;
    assign par_o   = '0;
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
          metric_t'(apr_t'(gamma_q[s][c]));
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
