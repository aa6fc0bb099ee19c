// ============================================================================
// tb_axi_if.sv : AXI4 memory port signals
// ============================================================================

interface tb_axi_if #(
  parameter int unsigned ADDR_WIDTH = 40
) (
  input logic clk_i
);

  logic                  awvalid;
  logic                  awready;
  logic [4:0]            awid;
  logic [ADDR_WIDTH-1:0] awaddr;
  logic [7:0]            awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  wvalid;
  logic                  wready;
  logic [127:0]          wdata;
  logic [15:0]           wstrb;
  logic                  wlast;
  logic                  bvalid;
  logic                  bready;
  logic [4:0]            bid;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [4:0]            arid;
  logic [ADDR_WIDTH-1:0] araddr;
  logic [7:0]            arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  rvalid;
  logic                  rready;
  logic [4:0]            rid;
  logic [127:0]          rdata;
  logic [1:0]            rresp;
  logic                  rlast;

endinterface
