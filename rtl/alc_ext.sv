// ============================================================================
// alc_ext.sv : extrinsic LLRs and decision of one step
// ============================================================================

`include "alc_assert.svh"

module alc_ext
  import alc_pkg::*;
(
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // The parity bits repeat for both values of B, so only the B = 0 copies
  // are read here.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_trellis_t                     trellis_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic           [ALC_SCALE_W-1:0] scale_i,
  input  logic                             valid_i,
  input  alc_metrics_t                     alpha_i,
  input  alc_metrics_t                     beta_i,
  input  alc_apr_vec_t                     prior_i,
  input  alc_par_vec_t                     par_i,
  input  alc_step_meta_t                   meta_i,
  output logic                             valid_o,
  output alc_step_out_t                    out_o
);

  localparam int unsigned NumInputs = 4;
  localparam int unsigned Stages = 6;
  localparam int unsigned ParWidth = ALC_CHAN_W + 1;
  localparam int unsigned ScaledWidth = ALC_EXT_RAW_W + ALC_SCALE_W;
  localparam int unsigned RoundShift = 4;
  localparam int unsigned RoundHalf = 1 << (RoundShift - 1);

  typedef logic signed [ALC_METRIC_W-1:0] rel_t;
  typedef logic signed [ALC_APR_W-1:0] apr_t;
  typedef logic signed [ParWidth-1:0] par_t;
  typedef logic signed [ALC_CMETRIC_W-1:0] cmetric_t;
  typedef logic signed [ScaledWidth-1:0] scaled_t;

  logic [Stages-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
    end
  end

  // ==========================================================================
  // Stage 1: rebase on state 0
  // ==========================================================================

  // The couple and parity terms of the step are taken from the backward
  // recursion, which holds them in the cycle of valid_i. The stage registers
  // load every cycle to save an enable mux per flop, and only the stage that
  // valid_q marks is meaningful.
  logic           [ALC_NUM_STATES-1:0][ALC_METRIC_W-1:0] alpha_rel_q;
  logic           [ALC_NUM_STATES-1:0][ALC_METRIC_W-1:0] beta_rel_q;
  logic           [     NumInputs-1:0][   ALC_APR_W-1:0] prior1_q;
  logic           [     NumInputs-1:0][    ParWidth-1:0] par_q;
  alc_step_meta_t                                        meta1_q;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      alpha_rel_q[s] <= alpha_i[s] - alpha_i[0];
      beta_rel_q[s]  <= beta_i[s] - beta_i[0];
    end
    prior1_q <= prior_i;
    par_q    <= par_i;
    meta1_q  <= meta_i;
  end

  // ==========================================================================
  // Stage 2: couple metrics of the 32 transitions
  // ==========================================================================

  logic           [NumInputs-1:0][ALC_NUM_STATES-1:0][ALC_CMETRIC_W-1:0] couple_q;
  logic           [NumInputs-1:0][     ALC_APR_W-1:0]                    prior_q;
  alc_step_meta_t                                                        meta2_q;
  logic           [NumInputs-1:0][ALC_NUM_STATES-1:0][ALC_CMETRIC_W-1:0] couple_d;

  // Sums are formed per source state s, input B and first next-state bit t,
  // where the next state is fixed and the parity depends on s and t only.
  // Each then goes to the input A = t ^ B ^ feedback(s), which is the A of
  // the t = 0 entry flipped by t.
  always_comb begin
    cmetric_t head  [ALC_NUM_STATES][2];
    cmetric_t reach [ALC_NUM_STATES][2] [2];
    logic     bit_y;
    logic     bit_w;
    logic     bit_t;

    for (int s = 0; s < ALC_NUM_STATES; s++) begin
      for (int t = 0; t < 2; t++) begin
        bit_y = trellis_i[s][0][t].y;
        bit_w = trellis_i[s][0][t].w;
        head[s][t] = cmetric_t'(rel_t'(alpha_rel_q[s])) + cmetric_t'(par_t'(par_q[{bit_y, bit_w}]));
        for (int b = 0; b < 2; b++) begin
          reach[s][b][t] = head[s][t] +
                           cmetric_t'(rel_t'(beta_rel_q[{1'(t), s[2] ^ 1'(b), s[1] ^ 1'(b)}]));
        end
      end
    end

    for (int z = 0; z < NumInputs; z++) begin
      for (int s = 0; s < ALC_NUM_STATES; s++) begin
        bit_t          = z[1] ^ trellis_i[s][z[0]][0].a;
        couple_d[z][s] = reach[s][z[0]][bit_t];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    couple_q <= couple_d;
    prior_q  <= prior1_q;
    meta2_q  <= meta1_q;
  end

  // ==========================================================================
  // Stage 3: best couple metric per input
  // ==========================================================================

  logic           [NumInputs-1:0][ALC_CMETRIC_W-1:0] best_q;
  logic           [NumInputs-1:0][    ALC_APR_W-1:0] prior3_q;
  alc_step_meta_t                                    meta3_q;
  logic           [NumInputs-1:0][ALC_CMETRIC_W-1:0] best_d;

  always_comb begin
    cmetric_t level1  [4];
    cmetric_t level2  [2];
    cmetric_t value_a;
    cmetric_t value_b;

    for (int z = 0; z < NumInputs; z++) begin
      for (int p = 0; p < 4; p++) begin
        value_a   = cmetric_t'(couple_q[z][2*p]);
        value_b   = cmetric_t'(couple_q[z][2*p+1]);
        level1[p] = (value_a > value_b) ? value_a : value_b;
      end
      for (int p = 0; p < 2; p++) begin
        level2[p] = (level1[2*p] > level1[2*p+1]) ? level1[2*p] : level1[2*p+1];
      end
      best_d[z] = (level2[0] > level2[1]) ? level2[0] : level2[1];
    end
  end

  always_ff @(posedge clk_i) begin
    best_q   <= best_d;
    prior3_q <= prior_q;
    meta3_q  <= meta2_q;
  end

  // ==========================================================================
  // Stage 4: raw extrinsics and a-posteriori metrics
  // ==========================================================================

  logic           [NumInputs-1:1][ALC_EXT_RAW_W-1:0] raw_q;
  logic           [NumInputs-1:0][ALC_CMETRIC_W-1:0] post_q;
  alc_step_meta_t                                    meta4_q;

  always_ff @(posedge clk_i) begin
    for (int z = 1; z < NumInputs; z++) begin
      raw_q[z] <= cmetric_t'(best_q[0]) - cmetric_t'(best_q[z]);
    end
    for (int z = 0; z < NumInputs; z++) begin
      post_q[z] <= cmetric_t'(best_q[z]) + cmetric_t'(apr_t'(prior3_q[z]));
    end
    meta4_q <= meta3_q;
  end

  // ==========================================================================
  // Stage 5: scaling and decision
  // ==========================================================================

  logic           [NumInputs-1:1][ScaledWidth-1:0] scaled_q;
  logic           [          1:0]                  decision5_q;
  alc_step_meta_t                                  meta5_q;
  logic           [NumInputs-1:1][ScaledWidth-1:0] scaled_d;
  logic           [          1:0]                  decision_d;

  always_comb begin
    logic wins;

    for (int z = 1; z < NumInputs; z++) begin
      scaled_d[z] = scaled_t'(signed'(raw_q[z])) * scaled_t'({1'b0, scale_i});
    end

    // lowest z wins ties
    decision_d = '0;
    for (int z = NumInputs - 1; z >= 0; z--) begin
      wins = 1'b1;
      for (int d = 0; d < NumInputs; d++) begin
        if (d < z) begin
          wins = wins & (cmetric_t'(post_q[z]) > cmetric_t'(post_q[d]));
        end else if (d > z) begin
          wins = wins & (cmetric_t'(post_q[z]) >= cmetric_t'(post_q[d]));
        end
      end
      if (wins) begin
        decision_d = 2'(z);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    scaled_q    <= scaled_d;
    decision5_q <= decision_d;
    meta5_q     <= meta4_q;
  end

  // ==========================================================================
  // Stage 6: round half away from zero and saturate
  // ==========================================================================

  alc_step_out_t                                out_q;
  logic          [NumInputs-1:1][ALC_LLR_W-1:0] llr_d;

  always_comb begin
    logic [ScaledWidth-1:0] magnitude;
    logic [ScaledWidth-1:0] rounded;
    logic                   negative;

    for (int z = 1; z < NumInputs; z++) begin
      negative  = scaled_q[z][ScaledWidth-1];
      magnitude = negative ? -scaled_q[z] : scaled_q[z];
      rounded   = (magnitude + ScaledWidth'(RoundHalf)) >> RoundShift;
      if (rounded > ScaledWidth'(ALC_LLR_MAX)) begin
        rounded = ScaledWidth'(ALC_LLR_MAX);
      end
      llr_d[z] = negative ? -ALC_LLR_W'(rounded) : ALC_LLR_W'(rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    out_q.meta     <= meta5_q;
    out_q.la       <= llr_d[1];
    out_q.lb       <= llr_d[2];
    out_q.lc       <= llr_d[3];
    out_q.decision <= decision5_q;
  end

  assign valid_o = valid_q[Stages-1];
  assign out_o   = out_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_KNOWN(a_ext_valid_known, valid_o)
  `ALC_ASSERT_IMPLY(a_ext_out_known, valid_o, !$isunknown(out_o))

endmodule
