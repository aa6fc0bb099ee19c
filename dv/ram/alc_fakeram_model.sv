// ============================================================================
// alc_fakeram_model.sv : ASAP7 single-port SRAM macro models
// ============================================================================

// A read updates rd_out one cycle later. The output holds through writes and
// idle cycles, which the wrappers rely on.
module alc_fakeram_model #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
  input  logic                 clk,
  input  logic                 ce_in,
  input  logic                 we_in,
  input  logic [AddrWidth-1:0] addr_in,
  input  logic [WIDTH-1:0]     wd_in,
  output logic [WIDTH-1:0]     rd_out
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
`ifndef SYNTHESIS
      if ($isunknown({we_in, addr_in})) begin
        $error("%m: unknown control with ce_in high");
      end
`endif
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule

// ============================================================================
// Shells under the PDK cell names
// ============================================================================

// The shells differ only in name and shape, so one macro writes each of them.
// verilator lint_off DECLFILENAME

`define ALC_FAKERAM_SHELL(NAME, ROWS, BITS) \
  module NAME ( \
    input  logic                    clk, \
    input  logic                    ce_in, \
    input  logic                    we_in, \
    input  logic [$clog2(ROWS)-1:0] addr_in, \
    input  logic [BITS-1:0]         wd_in, \
    output logic [BITS-1:0]         rd_out \
  ); \
    alc_fakeram_model #( \
      .DEPTH(ROWS), \
      .WIDTH(BITS) \
    ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
    ); \
  endmodule

`ALC_FAKERAM_SHELL(fakeram7_2048x39, 2048, 39)
`ALC_FAKERAM_SHELL(fakeram_512x8,    512,  8)
`ALC_FAKERAM_SHELL(fakeram7_256x32,  256,  32)
`ALC_FAKERAM_SHELL(fakeram7_128x64,  128,  64)

`undef ALC_FAKERAM_SHELL
