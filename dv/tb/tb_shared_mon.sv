// ============================================================================
// tb_shared_mon.sv : alc_shared bus handshakes during reset
// ============================================================================

module tb_shared_mon (
  input logic       clk_i,
  input logic       rst_ni,
  input logic [9:0] handshake_i
);

  // alc_shared gates every valid and ready at its bus ports with its
  // synchronized reset. The port register stage of the top hides those
  // outputs from the pins during reset, so they are checked here. The check
  // holds from the first edge, because the gates follow the reset level.
  always @(posedge clk_i) begin
    if (!rst_ni && handshake_i != '0) begin
      tb_pkg::tb_error($sformatf("alc_shared bus valid or ready %b high in reset", handshake_i));
    end
  end

endmodule
