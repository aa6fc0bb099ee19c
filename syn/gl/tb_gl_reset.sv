// ============================================================================
// tb_gl_reset.sv : netlist reset check from unknown state
// ============================================================================

`timescale 1ns / 10ps

module tb_gl_reset;

  localparam int unsigned AddrWidth    = 40;
  localparam int unsigned ResetCycles  = 16;
  localparam int unsigned CheckCycles  = 200;
  localparam int unsigned SettleCycles = 4;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  logic                 s_axil_awready;
  logic                 s_axil_wready;
  logic                 s_axil_bvalid;
  logic [          1:0] s_axil_bresp;
  logic                 s_axil_arready;
  logic                 s_axil_rvalid;
  logic [         31:0] s_axil_rdata;
  logic [          1:0] s_axil_rresp;
  logic                 m_axi_awvalid;
  logic [          4:0] m_axi_awid;
  logic [AddrWidth-1:0] m_axi_awaddr;
  logic [          7:0] m_axi_awlen;
  logic [          2:0] m_axi_awsize;
  logic [          1:0] m_axi_awburst;
  logic [          3:0] m_axi_awcache;
  logic [          2:0] m_axi_awprot;
  logic                 m_axi_wvalid;
  logic [        127:0] m_axi_wdata;
  logic [         15:0] m_axi_wstrb;
  logic                 m_axi_wlast;
  logic                 m_axi_bready;
  logic                 m_axi_arvalid;
  logic [          4:0] m_axi_arid;
  logic [AddrWidth-1:0] m_axi_araddr;
  logic [          7:0] m_axi_arlen;
  logic [          2:0] m_axi_arsize;
  logic [          1:0] m_axi_arburst;
  logic [          3:0] m_axi_arcache;
  logic [          2:0] m_axi_arprot;
  logic                 m_axi_rready;
  logic                 irq;

  // Every input is held idle, so nothing but reset can move the design.
  alc_top u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .s_axil_awvalid_i(1'b0),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i (16'h0),
    .s_axil_awprot_i (3'h0),
    .s_axil_wvalid_i (1'b0),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  (32'h0),
    .s_axil_wstrb_i  (4'h0),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (1'b1),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(1'b0),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i (16'h0),
    .s_axil_arprot_i (3'h0),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (1'b1),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (1'b0),
    .m_axi_awid_o    (m_axi_awid),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (1'b0),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (1'b0),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bid_i     (5'h0),
    .m_axi_bresp_i   (2'h0),
    .m_axi_arvalid_o (m_axi_arvalid),
    .m_axi_arready_i (1'b0),
    .m_axi_arid_o    (m_axi_arid),
    .m_axi_araddr_o  (m_axi_araddr),
    .m_axi_arlen_o   (m_axi_arlen),
    .m_axi_arsize_o  (m_axi_arsize),
    .m_axi_arburst_o (m_axi_arburst),
    .m_axi_arcache_o (m_axi_arcache),
    .m_axi_arprot_o  (m_axi_arprot),
    .m_axi_rvalid_i  (1'b0),
    .m_axi_rready_o  (m_axi_rready),
    .m_axi_rid_i     (5'h0),
    .m_axi_rdata_i   (128'h0),
    .m_axi_rresp_i   (2'h0),
    .m_axi_rlast_i   (1'b0),
    .irq_o           (irq)
  );

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  wire [10:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // --------------------------------------------------------------------------
  // Clock, reset and checks
  // --------------------------------------------------------------------------

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Reset is asserted before the first edge and held, then released. From a
  // few cycles into reset onwards, every control output must be 0 or 1.
  always @(negedge clk) begin
    if (cycle >= SettleCycles && $isunknown(control)) begin
      if (errors < 20) begin
        $display("ERROR: cycle %0d, control outputs %b", cycle, control);
      end
      errors++;
    end
  end

  initial begin
    cycle  = 0;
    errors = 0;
    rst_n  = 1'b0;
    repeat (ResetCycles) begin
      @(posedge clk);
      cycle++;
    end
    rst_n = 1'b1;
    repeat (CheckCycles) begin
      @(posedge clk);
      cycle++;
    end
    if (errors == 0) begin
      $display("PASS: gl_reset, control outputs known from cycle %0d to %0d", SettleCycles,
               cycle);
    end else begin
      $display("FAIL: gl_reset, %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
