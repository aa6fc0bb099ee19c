// ============================================================================
// alc_asap7_seq.v : ASAP7 flop models for Verilator
// ============================================================================

// The platform models of these cells are built on UDP tables, which are not
// read by Verilator. These follow the liberty functions, with SETN taking
// priority when both asynchronous pins are low.

module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule
