// ============================================================================
// alc_skid.sv : two-entry skid buffer with registered ready
// ============================================================================

`include "alc_assert.svh"

module alc_skid #(
  parameter int unsigned WIDTH = 8
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  output logic             in_ready_o,
  input  logic [WIDTH-1:0] in_data_i,
  output logic             out_valid_o,
  input  logic             out_ready_i,
  output logic [WIDTH-1:0] out_data_o
);

  logic             out_valid_q;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_valid_d;
  logic [WIDTH-1:0] skid_data_q;
  logic             in_ready_q;
  logic             in_take;
  logic             out_load;

  assign in_ready_o  = in_ready_q;
  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;
  assign in_take     = in_valid_i && in_ready_q;

  // The output register loads whenever it is empty or being taken, from the
  // skid entry first. Otherwise a transfer taken at the input waits in the
  // skid entry, and ready falls in the next cycle.
  assign out_load    = !out_valid_q || out_ready_i;

  always_comb begin
    skid_valid_d = skid_valid_q;
    if (out_load) begin
      skid_valid_d = 1'b0;
    end else if (in_take) begin
      skid_valid_d = 1'b1;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b0;
    end else begin
      if (out_load) begin
        out_valid_q <= skid_valid_q || in_take;
      end
      skid_valid_q <= skid_valid_d;
      in_ready_q   <= !skid_valid_d;
    end
  end

  // payload, qualified by the valid flags
  always_ff @(posedge clk_i) begin
    if (out_load) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    end
    if (!out_load && in_take) begin
      skid_data_q <= in_data_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_skid_out_hold, out_valid_o, out_ready_i, out_data_o)
  `ALC_ASSERT_IMPLY(a_skid_full_order, skid_valid_q, out_valid_q && !in_ready_q)
  `ALC_ASSERT(a_skid_no_drop, !(in_take && skid_valid_q))

endmodule
