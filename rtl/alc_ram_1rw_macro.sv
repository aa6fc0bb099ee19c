// ============================================================================
// alc_ram_1rw_macro.sv : one ASAP7 single-port SRAM macro
// ============================================================================

`include "alc_assert.svh"

module alc_ram_1rw_macro #(
  parameter  int unsigned MACRO_DEPTH = 256,
  parameter  int unsigned MACRO_WIDTH = 32,
  localparam int unsigned AddrWidth   = $clog2(MACRO_DEPTH)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  input  logic                   ce_i,
  input  logic                   we_i,
  input  logic [  AddrWidth-1:0] addr_i,
  input  logic [MACRO_WIDTH-1:0] wdata_i,
  output logic [MACRO_WIDTH-1:0] rdata_o
);

  if (MACRO_DEPTH == 2048 && MACRO_WIDTH == 39) begin : g_2048x39
    fakeram7_2048x39 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_WIDTH == 8) begin : g_512x8
    fakeram_512x8 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_WIDTH == 32) begin : g_256x32
    fakeram7_256x32 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else if (MACRO_DEPTH == 128 && MACRO_WIDTH == 64) begin : g_128x64
    fakeram7_128x64 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i),
      .rd_out (rdata_o)
    );
  end else begin : g_unknown
    $error("alc_ram_1rw_macro: no ASAP7 macro of this shape");
  end

  `ALC_ASSERT_KNOWN(a_macro_ce_known, ce_i)
  `ALC_ASSERT_IMPLY(a_macro_ctrl_known, ce_i, !$isunknown({we_i, addr_i}))

endmodule
