// ============================================================================
// alc_rr_arb.sv : round-robin arbiter with registered priority
// ============================================================================

`include "alc_assert.svh"

module alc_rr_arb #(
  parameter int unsigned NUM = 2,
  localparam int unsigned IdxWidth = (NUM > 1) ? $clog2(NUM) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  logic [     NUM-1:0] req_i,
  input  logic                advance_i,
  output logic [     NUM-1:0] grant_o,
  output logic [IdxWidth-1:0] grant_idx_o,
  output logic                grant_valid_o
);

  logic [IdxWidth-1:0] next_q;

  // first requester at or after the pointer
  always_comb begin
    logic                found;
    logic [  IdxWidth:0] sum;
    logic [IdxWidth-1:0] cand;
    found       = 1'b0;
    grant_o     = '0;
    grant_idx_o = '0;
    for (int unsigned offset = 0; offset < NUM; offset++) begin
      sum = {1'b0, next_q} + (IdxWidth + 1)'(offset);
      cand = (sum >= (IdxWidth + 1)'(NUM)) ? IdxWidth'(sum - (IdxWidth + 1)'(NUM)) : IdxWidth'(sum);
      if (!found && req_i[cand]) begin
        found         = 1'b1;
        grant_o[cand] = 1'b1;
        grant_idx_o   = IdxWidth'(cand);
      end
    end
    grant_valid_o = found;
  end

  // pointer moves past the winner when the grant is taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else if (advance_i && grant_valid_o) begin
      next_q <= (grant_idx_o == IdxWidth'(NUM - 1)) ? '0 : grant_idx_o + 1'b1;
    end
  end

  `ALC_ASSERT(a_arb_onehot, $onehot0(grant_o))
  `ALC_ASSERT(a_arb_grant_req, (grant_o & ~req_i) == '0)

endmodule
