// ============================================================================
// alc_fakeregfile_model.sv : ASAP7 one-read one-write register file models
// ============================================================================

// Both ports sample on the same clock edge. A read of the row written in the
// same cycle returns the old data, and wmask_in enables single bits. The
// output holds while ren_in is low.
module alc_fakeregfile_model #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
  input  logic                 rclk,
  input  logic                 ren_in,
  input  logic [AddrWidth-1:0] raddr_in,
  output logic [WIDTH-1:0]     rdata_out,
  input  logic                 wclk,
  input  logic                 wen_in,
  input  logic [AddrWidth-1:0] waddr_in,
  input  logic [WIDTH-1:0]     wdata_in,
  input  logic [WIDTH-1:0]     wmask_in
);

  logic [WIDTH-1:0] mem [DEPTH];

  always_ff @(posedge rclk) begin
    if (ren_in) begin
`ifndef SYNTHESIS
      if ($isunknown(raddr_in)) begin
        $error("%m: unknown read address with ren_in high");
      end
`endif
      rdata_out <= mem[raddr_in];
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
`ifndef SYNTHESIS
      if ($isunknown({waddr_in, wmask_in})) begin
        $error("%m: unknown write address or mask with wen_in high");
      end
`endif
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule

// ============================================================================
// Shells under the PDK cell names
// ============================================================================

// The shells differ only in name and shape, so one macro writes each of them.
// verilator lint_off DECLFILENAME

`define ALC_FAKEREGFILE_SHELL(NAME, ROWS, BITS) \
  module NAME ( \
    input  logic                    rclk, \
    input  logic                    ren_in, \
    input  logic [$clog2(ROWS)-1:0] raddr_in, \
    output logic [BITS-1:0]         rdata_out, \
    input  logic                    wclk, \
    input  logic                    wen_in, \
    input  logic [$clog2(ROWS)-1:0] waddr_in, \
    input  logic [BITS-1:0]         wdata_in, \
    input  logic [BITS-1:0]         wmask_in \
  ); \
    alc_fakeregfile_model #( \
      .DEPTH(ROWS), \
      .WIDTH(BITS) \
    ) u_model ( \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out), \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in) \
    ); \
  endmodule

`ALC_FAKEREGFILE_SHELL(fakeregfile_32x46,  32,  46)
`ALC_FAKEREGFILE_SHELL(fakeregfile_64x64,  64,  64)
`ALC_FAKEREGFILE_SHELL(fakeregfile_128x64, 128, 64)

`undef ALC_FAKEREGFILE_SHELL
