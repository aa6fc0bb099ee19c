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

// The shells keep the PDK cell names and share one file per family.
// verilator lint_off DECLFILENAME

module fakeram7_2048x39 (
  input  logic          clk,
  input  logic          ce_in,
  input  logic          we_in,
  input  logic [10:0]   addr_in,
  input  logic [38:0]  wd_in,
  output logic [38:0]  rd_out
);

  alc_fakeram_model #(
    .DEPTH(2048),
    .WIDTH(39)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule

module fakeram_512x8 (
  input  logic          clk,
  input  logic          ce_in,
  input  logic          we_in,
  input  logic [8:0]   addr_in,
  input  logic [7:0]  wd_in,
  output logic [7:0]  rd_out
);

  alc_fakeram_model #(
    .DEPTH(512),
    .WIDTH(8)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule

module fakeram7_256x32 (
  input  logic          clk,
  input  logic          ce_in,
  input  logic          we_in,
  input  logic [7:0]   addr_in,
  input  logic [31:0]  wd_in,
  output logic [31:0]  rd_out
);

  alc_fakeram_model #(
    .DEPTH(256),
    .WIDTH(32)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule

module fakeram7_128x64 (
  input  logic          clk,
  input  logic          ce_in,
  input  logic          we_in,
  input  logic [6:0]   addr_in,
  input  logic [63:0]  wd_in,
  output logic [63:0]  rd_out
);

  alc_fakeram_model #(
    .DEPTH(128),
    .WIDTH(64)
  ) u_model (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in),
    .wd_in  (wd_in),
    .rd_out (rd_out)
  );

endmodule
