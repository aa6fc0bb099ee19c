// ============================================================================
// alc_dma.sv : AXI4 manager shared by the job queue and cores
// ============================================================================

`include "alc_assert.svh"

module alc_dma
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CLIENTS  = ALC_NUM_CLIENTS,
  parameter int unsigned ADDR_WIDTH   = 40,
  parameter int unsigned MAX_READS    = ALC_MAX_RD_OUT,
  parameter int unsigned MAX_WRITES   = ALC_MAX_WR_OUT,
  parameter int unsigned CLIENT_SLOTS = 16,
  parameter int unsigned HOLD_BURSTS  = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // read clients
  input  logic         [NUM_CLIENTS-1:0] rd_req_valid_i,
  output logic         [NUM_CLIENTS-1:0] rd_req_ready_o,
  input  alc_mem_req_t [NUM_CLIENTS-1:0] rd_req_i,
  output logic         [NUM_CLIENTS-1:0] rd_valid_o,
  input  logic         [NUM_CLIENTS-1:0] rd_ready_i,
  output alc_rd_beat_t [NUM_CLIENTS-1:0] rd_beat_o,

  // write clients
  input  logic         [NUM_CLIENTS-1:0] wr_req_valid_i,
  output logic         [NUM_CLIENTS-1:0] wr_req_ready_o,
  input  alc_mem_req_t [NUM_CLIENTS-1:0] wr_req_i,
  input  logic         [NUM_CLIENTS-1:0] wr_valid_i,
  output logic         [NUM_CLIENTS-1:0] wr_ready_o,
  input  alc_wr_beat_t [NUM_CLIENTS-1:0] wr_beat_i,
  output logic         [NUM_CLIENTS-1:0] wr_rsp_valid_o,
  output logic         [NUM_CLIENTS-1:0] wr_rsp_err_o,

  // AXI4 manager
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [  ALC_ID_W-1:0] m_axi_awid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [ALC_DATA_W-1:0] m_axi_wdata_o,
  output logic [ALC_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [  ALC_ID_W-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [  ALC_ID_W-1:0] m_axi_arid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [  ALC_ID_W-1:0] m_axi_rid_i,
  input  logic [ALC_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i
);

  alc_dma_rd #(
    .NUM_CLIENTS (NUM_CLIENTS),
    .ADDR_WIDTH  (ADDR_WIDTH),
    .MAX_READS   (MAX_READS),
    .CLIENT_SLOTS(CLIENT_SLOTS),
    .HOLD_BURSTS (HOLD_BURSTS)
  ) u_rd (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_valid_i (rd_req_valid_i),
    .rd_req_ready_o (rd_req_ready_o),
    .rd_req_i       (rd_req_i),
    .rd_valid_o     (rd_valid_o),
    .rd_ready_i     (rd_ready_i),
    .rd_beat_o      (rd_beat_o),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (m_axi_rready_o),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i)
  );

  alc_dma_wr #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .ADDR_WIDTH (ADDR_WIDTH),
    .MAX_WRITES (MAX_WRITES)
  ) u_wr (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_req_valid_i (wr_req_valid_i),
    .wr_req_ready_o (wr_req_ready_o),
    .wr_req_i       (wr_req_i),
    .wr_valid_i     (wr_valid_i),
    .wr_ready_o     (wr_ready_o),
    .wr_beat_i      (wr_beat_i),
    .wr_rsp_valid_o (wr_rsp_valid_o),
    .wr_rsp_err_o   (wr_rsp_err_o),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (m_axi_bready_o),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i)
  );

  `ALC_ASSERT(a_client_ids, NUM_CLIENTS <= (1 << ALC_ID_W))

endmodule
