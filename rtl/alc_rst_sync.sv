// ============================================================================
// alc_rst_sync.sv : reset synchronizer wrapper
// ============================================================================

`include "alc_assert.svh"

module alc_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  // asynchronous assertion, synchronous release
  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // low at the first edge out of reset, then held
  `ALC_ASSERT_IMPLY(a_rst_sync_release, !$past(rst_ni), !rst_no)
  `ALC_ASSERT_NEXT(a_rst_sync_hold, rst_no, rst_no)

endmodule
