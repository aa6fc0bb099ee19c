// ============================================================================
// alc_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "alc_assert.svh"

// Read data registered (one cycle latency). A read of the address written in
// the same cycle returns the old data.
module alc_ram_1r1w #(
  parameter int unsigned DEPTH = 64,
  parameter int unsigned WIDTH = 8,
  localparam int unsigned AddrWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 re_i,
  input  logic [AddrWidth-1:0] raddr_i,
  output logic [WIDTH-1:0]     rdata_o,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] waddr_i,
  input  logic [WIDTH-1:0]     wdata_i
);

  logic [WIDTH-1:0] mem_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end
  end

  assign rdata_o = rdata_q;

  `ALC_ASSERT_IMPLY(a_ram_raddr_range, re_i, int'(raddr_i) < DEPTH)
  `ALC_ASSERT_IMPLY(a_ram_waddr_range, we_i, int'(waddr_i) < DEPTH)

endmodule
