// ============================================================================
// alc_gcd.sv : sequential binary gcd coprimality test
// ============================================================================

`include "alc_assert.svh"

module alc_gcd #(
  parameter int unsigned WIDTH = 12
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             start_i,
  input  logic [WIDTH-1:0] a_i,
  input  logic [WIDTH-1:0] b_i,
  output logic             busy_o,
  output logic             done_o,
  output logic             coprime_o
);

  logic [WIDTH-1:0] a_q;
  logic [WIDTH-1:0] b_q;
  logic             busy_q;
  logic             done_q;
  logic             coprime_q;
  logic             finished;

  // Two even operands share a factor of two and fail at once. Otherwise the
  // operands are coprime exactly when the loop ends on 1 and 0.
  assign finished = (a_q == '0) || (b_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b0;
      coprime_q <= 1'b0;
    end else if (start_i) begin
      done_q    <= 1'b0;
      coprime_q <= 1'b0;
      if (!a_i[0] && !b_i[0]) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end else begin
        busy_q <= 1'b1;
      end
    end else if (busy_q && finished) begin
      busy_q    <= 1'b0;
      done_q    <= 1'b1;
      coprime_q <= ((a_q | b_q) == WIDTH'(1));
    end
  end

  // the operands are payload behind busy_q and carry no reset
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end else if (busy_q && !finished) begin
      if (!a_q[0]) begin
        a_q <= a_q >> 1;
      end else if (!b_q[0]) begin
        b_q <= b_q >> 1;
      end else if (a_q >= b_q) begin
        a_q <= a_q - b_q;
      end else begin
        b_q <= b_q - a_q;
      end
    end
  end

  assign busy_o    = busy_q;
  assign done_o    = done_q;
  assign coprime_o = coprime_q;

  `ALC_ASSERT(a_gcd_exclusive, !(busy_q && done_q))

endmodule
