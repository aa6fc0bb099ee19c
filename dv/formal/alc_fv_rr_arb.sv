// ============================================================================
// alc_fv_rr_arb.sv : formal harness for alc_rr_arb grants and progress
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_rr_arb #(
  parameter int unsigned NUM = 3,
  localparam int unsigned IdxWidth = (NUM > 1) ? $clog2(NUM) : 1,
  localparam int unsigned WaitWidth = $clog2(NUM + 1)
) (
  input  logic           clk_i,
  input  logic           rst_ni,
  input  logic [NUM-1:0] req_i,
  input  logic           advance_i,
  output logic           grant_valid_o
);

  logic [     NUM-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;

  alc_rr_arb #(
    .NUM(NUM)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_i),
    .advance_i    (advance_i),
    .grant_o      (grant),
    .grant_idx_o  (grant_idx),
    .grant_valid_o(grant_valid_o)
  );

  `ALC_FV_RESET

  // ==========================================================================
  // Grant shape
  // ==========================================================================

  `ALC_ASSERT(a_fv_onehot, (grant & (grant - 1'b1)) == '0)
  `ALC_ASSERT(a_fv_only_requesters, (grant & ~req_i) == '0)
  `ALC_ASSERT(a_fv_valid, grant_valid_o == (req_i != '0))
  `ALC_ASSERT_IMPLY(a_fv_index, grant_valid_o, grant == (NUM'(1) << grant_idx))

  // ==========================================================================
  // Progress
  // ==========================================================================

  // Count the grants taken by others while a requester stays high. Round
  // robin lets at most NUM - 1 of them pass before it wins.
  logic [NUM-1:0][WaitWidth-1:0] wait_q;

  for (genvar i = 0; i < NUM; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[i] <= '0;
      end else if (!req_i[i] || (advance_i && grant[i])) begin
        wait_q[i] <= '0;
      end else if (advance_i && grant_valid_o) begin
        wait_q[i] <= wait_q[i] + 1'b1;
      end
    end

    `ALC_ASSERT(a_fv_wait_bound, wait_q[i] < WaitWidth'(NUM))
  end

  `ALC_FV_COVER(c_fv_wait_bound, wait_q[0] == WaitWidth'(NUM - 1))

endmodule
