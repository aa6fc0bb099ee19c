// ============================================================================
// alc_rem.sv : sequential remainder by subtract and shift
// ============================================================================

`include "alc_assert.svh"

module alc_rem #(
    parameter  int unsigned VALUE_WIDTH   = 12,
    parameter  int unsigned DIVISOR_WIDTH = 3,
    localparam int unsigned StepWidth     = $clog2(VALUE_WIDTH + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic [  VALUE_WIDTH-1:0] value_i,
    input  logic [DIVISOR_WIDTH-1:0] divisor_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic [DIVISOR_WIDTH-1:0] rem_o
);

  logic [  VALUE_WIDTH-1:0] value_q;
  logic [DIVISOR_WIDTH-1:0] divisor_q;
  logic [  DIVISOR_WIDTH:0] partial_q;
  logic [  DIVISOR_WIDTH:0] shifted;
  logic [  DIVISOR_WIDTH:0] reduced;
  logic [    StepWidth-1:0] steps_q;
  logic                     busy_q;
  logic                     done_q;

  // one quotient bit per cycle, most significant first
  assign shifted = {partial_q[DIVISOR_WIDTH-1:0], value_q[VALUE_WIDTH-1]};
  assign reduced = (shifted >= {1'b0, divisor_q}) ? shifted - {1'b0, divisor_q} : shifted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_q   <= '0;
      divisor_q <= '0;
      partial_q <= '0;
      steps_q   <= '0;
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
    end else if (start_i) begin
      value_q   <= value_i;
      divisor_q <= divisor_i;
      partial_q <= '0;
      steps_q   <= StepWidth'(VALUE_WIDTH);
      busy_q    <= 1'b1;
      done_q    <= 1'b0;
    end else if (busy_q) begin
      value_q   <= value_q << 1;
      partial_q <= reduced;
      steps_q   <= steps_q - 1'b1;
      if (steps_q == StepWidth'(1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign rem_o  = partial_q[DIVISOR_WIDTH-1:0];

  `ALC_ASSERT(a_rem_below_divisor, !done_q || (divisor_q == '0) || (partial_q < {1'b0, divisor_q}))
  `ALC_ASSERT(a_rem_exclusive, !(busy_q && done_q))

endmodule
