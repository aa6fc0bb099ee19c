// ============================================================================
// tb_clk_if.sv : clock, reset and interrupt of the testbench
// ============================================================================

interface tb_clk_if (
  input logic clk_i
);

  logic        rst_n;
  logic        irq;
  longint      cycle;

endinterface
