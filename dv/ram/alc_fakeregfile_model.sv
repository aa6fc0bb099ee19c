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

// The shells keep the PDK cell names and share one file per family.
// verilator lint_off DECLFILENAME

module fakeregfile_32x46 (
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [4:0]   raddr_in,
  output logic [45:0]  rdata_out,
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [4:0]   waddr_in,
  input  logic [45:0]  wdata_in,
  input  logic [45:0]  wmask_in
);

  alc_fakeregfile_model #(
    .DEPTH(32),
    .WIDTH(46)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_64x64 (
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [5:0]   raddr_in,
  output logic [63:0]  rdata_out,
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [5:0]   waddr_in,
  input  logic [63:0]  wdata_in,
  input  logic [63:0]  wmask_in
);

  alc_fakeregfile_model #(
    .DEPTH(64),
    .WIDTH(64)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_128x64 (
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [6:0]   raddr_in,
  output logic [63:0]  rdata_out,
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [6:0]   waddr_in,
  input  logic [63:0]  wdata_in,
  input  logic [63:0]  wmask_in
);

  alc_fakeregfile_model #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .rclk     (rclk),
    .ren_in   (ren_in),
    .raddr_in (raddr_in),
    .rdata_out(rdata_out),
    .wclk     (wclk),
    .wen_in   (wen_in),
    .waddr_in (waddr_in),
    .wdata_in (wdata_in),
    .wmask_in (wmask_in)
  );

endmodule
