// ============================================================================
// alc_top.sv : Allalin-CTC turbo decoder subsystem
// ============================================================================

`include "alc_assert.svh"

module alc_top
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES   = 16,
  parameter int unsigned MAX_COUPLES = 2048,
  parameter int unsigned ADDR_WIDTH  = 40
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  // AXI4-Lite subordinate
  input  logic                  s_axil_awvalid_i,
  output logic                  s_axil_awready_o,
  input  logic [          15:0] s_axil_awaddr_i,
  input  logic [           2:0] s_axil_awprot_i,
  input  logic                  s_axil_wvalid_i,
  output logic                  s_axil_wready_o,
  input  logic [          31:0] s_axil_wdata_i,
  input  logic [           3:0] s_axil_wstrb_i,
  output logic                  s_axil_bvalid_o,
  input  logic                  s_axil_bready_i,
  output logic [           1:0] s_axil_bresp_o,
  input  logic                  s_axil_arvalid_i,
  output logic                  s_axil_arready_o,
  input  logic [          15:0] s_axil_araddr_i,
  input  logic [           2:0] s_axil_arprot_i,
  output logic                  s_axil_rvalid_o,
  input  logic                  s_axil_rready_i,
  output logic [          31:0] s_axil_rdata_o,
  output logic [           1:0] s_axil_rresp_o,
  // AXI4 manager
  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [           4:0] m_axi_awid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [         127:0] m_axi_wdata_o,
  output logic [          15:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [           4:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i,
  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [           4:0] m_axi_arid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [           4:0] m_axi_rid_i,
  input  logic [         127:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i,
  output logic                  irq_o
);

  // ==========================================================================
  // Shared units
  // ==========================================================================

  logic                             rst_n;
  logic         [    NUM_CORES-1:0] disp_valid;
  logic         [    NUM_CORES-1:0] disp_ready;
  alc_job_ctx_t                     disp_ctx;
  logic         [    NUM_CORES-1:0] core_idle;
  logic         [    NUM_CORES-1:0] core_busy;
  logic         [    NUM_CORES-1:0] rec_valid;
  logic         [    NUM_CORES-1:0] rec_ready;
  alc_record_t  [    NUM_CORES-1:0] rec;
  logic         [ALC_NUM_RINGS-1:0] abort_ring;
  logic         [   ALC_WDOG_W-1:0] wdog_limit;
  logic         [    NUM_CORES-1:0] rd_req_valid;
  logic         [    NUM_CORES-1:0] rd_req_ready;
  alc_mem_req_t [    NUM_CORES-1:0] rd_req;
  logic         [    NUM_CORES-1:0] rd_valid;
  logic         [    NUM_CORES-1:0] rd_ready;
  alc_rd_beat_t [    NUM_CORES-1:0] rd_beat;
  logic         [    NUM_CORES-1:0] wr_req_valid;
  logic         [    NUM_CORES-1:0] wr_req_ready;
  alc_mem_req_t [    NUM_CORES-1:0] wr_req;
  logic         [    NUM_CORES-1:0] wr_valid;
  logic         [    NUM_CORES-1:0] wr_ready;
  alc_wr_beat_t [    NUM_CORES-1:0] wr_beat;
  logic         [    NUM_CORES-1:0] wr_rsp_valid;
  logic         [    NUM_CORES-1:0] wr_rsp_err;

  alc_shared #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_shared (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rst_no          (rst_n),
    .s_axil_awvalid_i(s_axil_awvalid_i),
    .s_axil_awready_o(s_axil_awready_o),
    .s_axil_awaddr_i (s_axil_awaddr_i),
    .s_axil_awprot_i (s_axil_awprot_i),
    .s_axil_wvalid_i (s_axil_wvalid_i),
    .s_axil_wready_o (s_axil_wready_o),
    .s_axil_wdata_i  (s_axil_wdata_i),
    .s_axil_wstrb_i  (s_axil_wstrb_i),
    .s_axil_bvalid_o (s_axil_bvalid_o),
    .s_axil_bready_i (s_axil_bready_i),
    .s_axil_bresp_o  (s_axil_bresp_o),
    .s_axil_arvalid_i(s_axil_arvalid_i),
    .s_axil_arready_o(s_axil_arready_o),
    .s_axil_araddr_i (s_axil_araddr_i),
    .s_axil_arprot_i (s_axil_arprot_i),
    .s_axil_rvalid_o (s_axil_rvalid_o),
    .s_axil_rready_i (s_axil_rready_i),
    .s_axil_rdata_o  (s_axil_rdata_o),
    .s_axil_rresp_o  (s_axil_rresp_o),
    .m_axi_awvalid_o (m_axi_awvalid_o),
    .m_axi_awready_i (m_axi_awready_i),
    .m_axi_awid_o    (m_axi_awid_o),
    .m_axi_awaddr_o  (m_axi_awaddr_o),
    .m_axi_awlen_o   (m_axi_awlen_o),
    .m_axi_awsize_o  (m_axi_awsize_o),
    .m_axi_awburst_o (m_axi_awburst_o),
    .m_axi_awcache_o (m_axi_awcache_o),
    .m_axi_awprot_o  (m_axi_awprot_o),
    .m_axi_wvalid_o  (m_axi_wvalid_o),
    .m_axi_wready_i  (m_axi_wready_i),
    .m_axi_wdata_o   (m_axi_wdata_o),
    .m_axi_wstrb_o   (m_axi_wstrb_o),
    .m_axi_wlast_o   (m_axi_wlast_o),
    .m_axi_bvalid_i  (m_axi_bvalid_i),
    .m_axi_bready_o  (m_axi_bready_o),
    .m_axi_bid_i     (m_axi_bid_i),
    .m_axi_bresp_i   (m_axi_bresp_i),
    .m_axi_arvalid_o (m_axi_arvalid_o),
    .m_axi_arready_i (m_axi_arready_i),
    .m_axi_arid_o    (m_axi_arid_o),
    .m_axi_araddr_o  (m_axi_araddr_o),
    .m_axi_arlen_o   (m_axi_arlen_o),
    .m_axi_arsize_o  (m_axi_arsize_o),
    .m_axi_arburst_o (m_axi_arburst_o),
    .m_axi_arcache_o (m_axi_arcache_o),
    .m_axi_arprot_o  (m_axi_arprot_o),
    .m_axi_rvalid_i  (m_axi_rvalid_i),
    .m_axi_rready_o  (m_axi_rready_o),
    .m_axi_rid_i     (m_axi_rid_i),
    .m_axi_rdata_i   (m_axi_rdata_i),
    .m_axi_rresp_i   (m_axi_rresp_i),
    .m_axi_rlast_i   (m_axi_rlast_i),
    .irq_o           (irq_o),
    .disp_valid_o    (disp_valid),
    .disp_ready_i    (disp_ready),
    .disp_ctx_o      (disp_ctx),
    .idle_i          (core_idle),
    .busy_i          (core_busy),
    .rec_valid_i     (rec_valid),
    .rec_ready_o     (rec_ready),
    .rec_i           (rec),
    .abort_ring_o    (abort_ring),
    .wdog_limit_o    (wdog_limit),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_ready_o  (rd_req_ready),
    .rd_req_i        (rd_req),
    .rd_valid_o      (rd_valid),
    .rd_ready_i      (rd_ready),
    .rd_beat_o       (rd_beat),
    .wr_req_valid_i  (wr_req_valid),
    .wr_req_ready_o  (wr_req_ready),
    .wr_req_i        (wr_req),
    .wr_valid_i      (wr_valid),
    .wr_ready_o      (wr_ready),
    .wr_beat_i       (wr_beat),
    .wr_rsp_valid_o  (wr_rsp_valid),
    .wr_rsp_err_o    (wr_rsp_err)
  );

  // ==========================================================================
  // Decoder slices
  // ==========================================================================

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_slice
    alc_slice #(
      .MAX_COUPLES(MAX_COUPLES)
    ) u_slice (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .disp_valid_i  (disp_valid[core]),
      .disp_ready_o  (disp_ready[core]),
      .disp_ctx_i    (disp_ctx),
      .idle_o        (core_idle[core]),
      .busy_o        (core_busy[core]),
      .rec_valid_o   (rec_valid[core]),
      .rec_ready_i   (rec_ready[core]),
      .rec_o         (rec[core]),
      .abort_ring_i  (abort_ring),
      .wdog_limit_i  (wdog_limit),
      .rd_req_valid_o(rd_req_valid[core]),
      .rd_req_ready_i(rd_req_ready[core]),
      .rd_req_o      (rd_req[core]),
      .rd_valid_i    (rd_valid[core]),
      .rd_ready_o    (rd_ready[core]),
      .rd_beat_i     (rd_beat[core]),
      .wr_req_valid_o(wr_req_valid[core]),
      .wr_req_ready_i(wr_req_ready[core]),
      .wr_req_o      (wr_req[core]),
      .wr_valid_o    (wr_valid[core]),
      .wr_ready_i    (wr_ready[core]),
      .wr_beat_o     (wr_beat[core]),
      .wr_rsp_valid_i(wr_rsp_valid[core]),
      .wr_rsp_err_i  (wr_rsp_err[core])
    );
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_top_aw_hold, m_axi_awvalid_o, m_axi_awready_i, {
                        m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o})
  `ALC_ASSERT_HANDSHAKE(a_top_ar_hold, m_axi_arvalid_o, m_axi_arready_i, {
                        m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o})
  `ALC_ASSERT_HANDSHAKE(a_top_w_hold, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wlast_o
                        })
  `ALC_ASSERT_IMPLY(a_top_ar_len, m_axi_arvalid_o, m_axi_arlen_o < 8'(ALC_MAX_BEATS))
  `ALC_ASSERT_IMPLY(a_top_aw_len, m_axi_awvalid_o, m_axi_awlen_o < 8'(ALC_MAX_BEATS))
  `ALC_ASSERT_IMPLY(a_top_ar_4k, m_axi_arvalid_o,
                    9'(m_axi_araddr_o[11:4]) + 9'(m_axi_arlen_o) < 9'd256)
  `ALC_ASSERT_IMPLY(a_top_aw_4k, m_axi_awvalid_o,
                    9'(m_axi_awaddr_o[11:4]) + 9'(m_axi_awlen_o) < 9'd256)

endmodule
