// ============================================================================
// alc_ram_1r1w_macro.sv : one ASAP7 one-read one-write register file
// ============================================================================

`include "alc_assert.svh"

module alc_ram_1r1w_macro #(
  parameter  int unsigned MACRO_DEPTH = 64,
  parameter  int unsigned MACRO_WIDTH = 64,
  localparam int unsigned AddrWidth   = $clog2(MACRO_DEPTH)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   re_i,
  input  logic [  AddrWidth-1:0] raddr_i,
  output logic [MACRO_WIDTH-1:0] rdata_o,
  input  logic                   we_i,
  input  logic [  AddrWidth-1:0] waddr_i,
  input  logic [MACRO_WIDTH-1:0] wdata_i,
  input  logic [MACRO_WIDTH-1:0] wmask_i
);

  if (MACRO_DEPTH == 32 && MACRO_WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o),
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask_i)
    );
  end else if (MACRO_DEPTH == 64 && MACRO_WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o),
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask_i)
    );
  end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
      .rclk     (clk_i),
      .ren_in   (re_i),
      .raddr_in (raddr_i),
      .rdata_out(rdata_o),
      .wclk     (clk_i),
      .wen_in   (we_i),
      .waddr_in (waddr_i),
      .wdata_in (wdata_i),
      .wmask_in (wmask_i)
    );
  end else begin : g_unknown
    $error("alc_ram_1r1w_macro: no ASAP7 register file of this shape");
  end

  `ALC_ASSERT_KNOWN(a_macro_enable_known, {re_i, we_i})
  `ALC_ASSERT_IMPLY(a_macro_raddr_known, re_i, !$isunknown(raddr_i))
  `ALC_ASSERT_IMPLY(a_macro_waddr_known, we_i, !$isunknown(waddr_i))

endmodule
