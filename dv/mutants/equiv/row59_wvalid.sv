// ============================================================================
// row59_wvalid.sv : reset gate of m_axi_wvalid_o in alc_shared
// ============================================================================

// Row 59 drives m_axi_wvalid_o from axi_wvalid alone, so the original and the
// mutated alc_shared agree exactly when the gate never changes the valid.
// The proof holds from any state, so it assumes no reset.
module row59_wvalid (
  input logic clk_i,
  input logic rst_ni,
  input logic axi_wvalid,
  input logic m_axi_wvalid_o
);

  always_comb assert (m_axi_wvalid_o == axi_wvalid);

`ifdef ROW59_COVER
  // a W beat waiting when the reset is asserted again
  logic first_q = 1'b1;
  logic waiting_q = 1'b0;

  always_ff @(posedge clk_i) begin
    first_q   <= 1'b0;
    waiting_q <= axi_wvalid;
  end

  always_comb if (first_q) assume (!rst_ni);
  always_comb if (!first_q) cover (waiting_q && !rst_ni);
`endif

endmodule

bind alc_shared row59_wvalid u_row59_wvalid (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .axi_wvalid    (axi_wvalid),
  .m_axi_wvalid_o(m_axi_wvalid_o)
);
