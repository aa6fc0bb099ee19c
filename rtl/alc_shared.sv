// ============================================================================
// alc_shared.sv : registers, job queue and memory port of the slices
// ============================================================================

`include "alc_assert.svh"

module alc_shared
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES   = 16,
  parameter int unsigned MAX_COUPLES = 2048,
  parameter int unsigned ADDR_WIDTH  = 40
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  output logic                             rst_no,
  // AXI4-Lite subordinate
  input  logic                             s_axil_awvalid_i,
  output logic                             s_axil_awready_o,
  input  logic         [             15:0] s_axil_awaddr_i,
  input  logic         [              2:0] s_axil_awprot_i,
  input  logic                             s_axil_wvalid_i,
  output logic                             s_axil_wready_o,
  input  logic         [             31:0] s_axil_wdata_i,
  input  logic         [              3:0] s_axil_wstrb_i,
  output logic                             s_axil_bvalid_o,
  input  logic                             s_axil_bready_i,
  output logic         [              1:0] s_axil_bresp_o,
  input  logic                             s_axil_arvalid_i,
  output logic                             s_axil_arready_o,
  input  logic         [             15:0] s_axil_araddr_i,
  input  logic         [              2:0] s_axil_arprot_i,
  output logic                             s_axil_rvalid_o,
  input  logic                             s_axil_rready_i,
  output logic         [             31:0] s_axil_rdata_o,
  output logic         [              1:0] s_axil_rresp_o,
  // AXI4 manager
  output logic                             m_axi_awvalid_o,
  input  logic                             m_axi_awready_i,
  output logic         [              4:0] m_axi_awid_o,
  output logic         [   ADDR_WIDTH-1:0] m_axi_awaddr_o,
  output logic         [              7:0] m_axi_awlen_o,
  output logic         [              2:0] m_axi_awsize_o,
  output logic         [              1:0] m_axi_awburst_o,
  output logic         [              3:0] m_axi_awcache_o,
  output logic         [              2:0] m_axi_awprot_o,
  output logic                             m_axi_wvalid_o,
  input  logic                             m_axi_wready_i,
  output logic         [            127:0] m_axi_wdata_o,
  output logic         [             15:0] m_axi_wstrb_o,
  output logic                             m_axi_wlast_o,
  input  logic                             m_axi_bvalid_i,
  output logic                             m_axi_bready_o,
  input  logic         [              4:0] m_axi_bid_i,
  input  logic         [              1:0] m_axi_bresp_i,
  output logic                             m_axi_arvalid_o,
  input  logic                             m_axi_arready_i,
  output logic         [              4:0] m_axi_arid_o,
  output logic         [   ADDR_WIDTH-1:0] m_axi_araddr_o,
  output logic         [              7:0] m_axi_arlen_o,
  output logic         [              2:0] m_axi_arsize_o,
  output logic         [              1:0] m_axi_arburst_o,
  output logic         [              3:0] m_axi_arcache_o,
  output logic         [              2:0] m_axi_arprot_o,
  input  logic                             m_axi_rvalid_i,
  output logic                             m_axi_rready_o,
  input  logic         [              4:0] m_axi_rid_i,
  input  logic         [            127:0] m_axi_rdata_i,
  input  logic         [              1:0] m_axi_rresp_i,
  input  logic                             m_axi_rlast_i,
  output logic                             irq_o,
  // slices: dispatch, status and records
  output logic         [    NUM_CORES-1:0] disp_valid_o,
  input  logic         [    NUM_CORES-1:0] disp_ready_i,
  output alc_job_ctx_t                     disp_ctx_o,
  input  logic         [    NUM_CORES-1:0] idle_i,
  input  logic         [    NUM_CORES-1:0] busy_i,
  input  logic         [    NUM_CORES-1:0] rec_valid_i,
  output logic         [    NUM_CORES-1:0] rec_ready_o,
  input  alc_record_t  [    NUM_CORES-1:0] rec_i,
  output logic         [ALC_NUM_RINGS-1:0] abort_ring_o,
  output logic         [   ALC_WDOG_W-1:0] wdog_limit_o,
  // slices: read clients
  input  logic         [    NUM_CORES-1:0] rd_req_valid_i,
  output logic         [    NUM_CORES-1:0] rd_req_ready_o,
  input  alc_mem_req_t [    NUM_CORES-1:0] rd_req_i,
  output logic         [    NUM_CORES-1:0] rd_valid_o,
  input  logic         [    NUM_CORES-1:0] rd_ready_i,
  output alc_rd_beat_t [    NUM_CORES-1:0] rd_beat_o,
  // slices: write clients
  input  logic         [    NUM_CORES-1:0] wr_req_valid_i,
  output logic         [    NUM_CORES-1:0] wr_req_ready_o,
  input  alc_mem_req_t [    NUM_CORES-1:0] wr_req_i,
  input  logic         [    NUM_CORES-1:0] wr_valid_i,
  output logic         [    NUM_CORES-1:0] wr_ready_o,
  input  alc_wr_beat_t [    NUM_CORES-1:0] wr_beat_i,
  output logic         [    NUM_CORES-1:0] wr_rsp_valid_o,
  output logic         [    NUM_CORES-1:0] wr_rsp_err_o
);

  localparam int unsigned NumClients = NUM_CORES + 1;
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic rst_n;

  alc_rst_sync #(
    .STAGES(2)
  ) u_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  assign rst_no = rst_n;

  // ==========================================================================
  // Bus handshakes held off during reset
  // ==========================================================================

  // Every valid and ready crossing the boundary is gated with the
  // synchronized reset, so no transfer completes while any unit is in reset
  // or in the two cycles after rst_ni rises.
  logic axil_awvalid;
  logic axil_awready;
  logic axil_wvalid;
  logic axil_wready;
  logic axil_bvalid;
  logic axil_bready;
  logic axil_arvalid;
  logic axil_arready;
  logic axil_rvalid;
  logic axil_rready;
  logic axi_awvalid;
  logic axi_awready;
  logic axi_wvalid;
  logic axi_wready;
  logic axi_bvalid;
  logic axi_bready;
  logic axi_arvalid;
  logic axi_arready;
  logic axi_rvalid;
  logic axi_rready;

  assign axil_awvalid     = s_axil_awvalid_i && rst_n;
  assign s_axil_awready_o = axil_awready && rst_n;
  assign axil_wvalid      = s_axil_wvalid_i && rst_n;
  assign s_axil_wready_o  = axil_wready && rst_n;
  assign s_axil_bvalid_o  = axil_bvalid && rst_n;
  assign axil_bready      = s_axil_bready_i && rst_n;
  assign axil_arvalid     = s_axil_arvalid_i && rst_n;
  assign s_axil_arready_o = axil_arready && rst_n;
  assign s_axil_rvalid_o  = axil_rvalid && rst_n;
  assign axil_rready      = s_axil_rready_i && rst_n;
  assign m_axi_awvalid_o  = axi_awvalid && rst_n;
  assign axi_awready      = m_axi_awready_i && rst_n;
  assign m_axi_wvalid_o   = axi_wvalid && rst_n;
  assign axi_wready       = m_axi_wready_i && rst_n;
  assign axi_bvalid       = m_axi_bvalid_i && rst_n;
  assign m_axi_bready_o   = axi_bready && rst_n;
  assign m_axi_arvalid_o  = axi_arvalid && rst_n;
  assign axi_arready      = m_axi_arready_i && rst_n;
  assign axi_rvalid       = m_axi_rvalid_i && rst_n;
  assign m_axi_rready_o   = axi_rready && rst_n;

  // ==========================================================================
  // Registers and job queue
  // ==========================================================================

  alc_ring_cfg_t  [   ALC_NUM_RINGS-1:0] ring_cfg;
  alc_ring_stat_t [   ALC_NUM_RINGS-1:0] ring_stat;
  logic           [   ALC_NUM_RINGS-1:0] ring_reads_pending;
  logic           [   ALC_NUM_RINGS-1:0] ring_clear;
  alc_cring_cfg_t                        cring_cfg;
  logic           [      ALC_SLOT_W-1:0] cring_prod;
  logic                                  cring_clear;
  logic                                  cring_writing;
  logic                                  dispatch_hold;
  logic                                  prof_rd_valid;
  logic                                  prof_rd_ready;
  logic           [   ProfAddrWidth-1:0] prof_rd_addr;
  logic                                  prof_rd_data_valid;
  logic           [ ALC_LITE_DATA_W-1:0] prof_rd_data;
  logic           [ALC_NUM_PROFILES-1:0] prof_enabled;
  logic                                  prof_take;
  logic           [   ALC_PROFILE_W-1:0] prof_take_idx;
  logic                                  prof_drop;
  logic           [   ALC_PROFILE_W-1:0] prof_drop_idx;
  alc_irq_event_t                        irq_event;
  alc_err_event_t                        err_event;
  logic                                  cwerr_clear;
  logic           [       NUM_CORES-1:0] core_busy;

  alc_csr #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_csr (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .s_axil_awvalid_i    (axil_awvalid),
    .s_axil_awready_o    (axil_awready),
    .s_axil_awaddr_i     (s_axil_awaddr_i),
    .s_axil_awprot_i     (s_axil_awprot_i),
    .s_axil_wvalid_i     (axil_wvalid),
    .s_axil_wready_o     (axil_wready),
    .s_axil_wdata_i      (s_axil_wdata_i),
    .s_axil_wstrb_i      (s_axil_wstrb_i),
    .s_axil_bvalid_o     (axil_bvalid),
    .s_axil_bready_i     (axil_bready),
    .s_axil_bresp_o      (s_axil_bresp_o),
    .s_axil_arvalid_i    (axil_arvalid),
    .s_axil_arready_o    (axil_arready),
    .s_axil_araddr_i     (s_axil_araddr_i),
    .s_axil_arprot_i     (s_axil_arprot_i),
    .s_axil_rvalid_o     (axil_rvalid),
    .s_axil_rready_i     (axil_rready),
    .s_axil_rdata_o      (s_axil_rdata_o),
    .s_axil_rresp_o      (s_axil_rresp_o),
    .ring_cfg_o          (ring_cfg),
    .ring_stat_i         (ring_stat),
    .ring_reads_pending_i(ring_reads_pending),
    .ring_clear_o        (ring_clear),
    .cring_cfg_o         (cring_cfg),
    .cring_prod_i        (cring_prod),
    .cring_writing_i     (cring_writing),
    .cring_clear_o       (cring_clear),
    .dispatch_hold_o     (dispatch_hold),
    .prof_rd_valid_i     (prof_rd_valid),
    .prof_rd_ready_o     (prof_rd_ready),
    .prof_rd_addr_i      (prof_rd_addr),
    .prof_rd_data_valid_o(prof_rd_data_valid),
    .prof_rd_data_o      (prof_rd_data),
    .prof_enabled_o      (prof_enabled),
    .prof_take_i         (prof_take),
    .prof_take_idx_i     (prof_take_idx),
    .prof_drop_i         (prof_drop),
    .prof_drop_idx_i     (prof_drop_idx),
    .wdog_limit_o        (wdog_limit_o),
    .irq_event_i         (irq_event),
    .err_event_i         (err_event),
    .cwerr_clear_o       (cwerr_clear),
    .core_busy_i         (core_busy),
    .irq_o               (irq_o)
  );

  logic         [   NumClients-1:0] rd_req_valid;
  logic         [   NumClients-1:0] rd_req_ready;
  alc_mem_req_t [   NumClients-1:0] rd_req;
  logic         [   NumClients-1:0] rd_valid;
  logic         [   NumClients-1:0] rd_ready;
  alc_rd_beat_t [   NumClients-1:0] rd_beat;
  logic         [   NumClients-1:0] wr_req_valid;
  logic         [   NumClients-1:0] wr_req_ready;
  alc_mem_req_t [   NumClients-1:0] wr_req;
  logic         [   NumClients-1:0] wr_valid;
  logic         [   NumClients-1:0] wr_ready;
  alc_wr_beat_t [   NumClients-1:0] wr_beat;
  logic         [   NumClients-1:0] wr_rsp_valid;
  logic         [   NumClients-1:0] wr_rsp_err;
  logic         [    NUM_CORES-1:0] jobq_disp_valid;
  logic         [    NUM_CORES-1:0] jobq_disp_ready;
  alc_job_ctx_t                     jobq_disp_ctx;
  logic         [    NUM_CORES-1:0] jobq_idle;
  logic         [    NUM_CORES-1:0] jobq_rec_valid;
  logic         [    NUM_CORES-1:0] jobq_rec_ready;
  alc_record_t  [    NUM_CORES-1:0] jobq_rec;
  logic         [ALC_NUM_RINGS-1:0] abort_ring;

  alc_jobq #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_jobq (
    .clk_i               (clk_i),
    .rst_ni              (rst_n),
    .ring_cfg_i          (ring_cfg),
    .ring_stat_o         (ring_stat),
    .ring_reads_pending_o(ring_reads_pending),
    .ring_clear_i        (ring_clear),
    .cring_cfg_i         (cring_cfg),
    .cring_prod_o        (cring_prod),
    .cring_writing_o     (cring_writing),
    .cring_clear_i       (cring_clear),
    .dispatch_hold_i     (dispatch_hold),
    .cwerr_clear_i       (cwerr_clear),
    .irq_event_o         (irq_event),
    .err_event_o         (err_event),
    .prof_rd_valid_o     (prof_rd_valid),
    .prof_rd_ready_i     (prof_rd_ready),
    .prof_rd_addr_o      (prof_rd_addr),
    .prof_rd_data_valid_i(prof_rd_data_valid),
    .prof_rd_data_i      (prof_rd_data),
    .prof_enabled_i      (prof_enabled),
    .prof_take_o         (prof_take),
    .prof_take_idx_o     (prof_take_idx),
    .prof_drop_o         (prof_drop),
    .prof_drop_idx_o     (prof_drop_idx),
    .rd_req_valid_o      (rd_req_valid[0]),
    .rd_req_ready_i      (rd_req_ready[0]),
    .rd_req_o            (rd_req[0]),
    .rd_valid_i          (rd_valid[0]),
    .rd_ready_o          (rd_ready[0]),
    .rd_beat_i           (rd_beat[0]),
    .wr_req_valid_o      (wr_req_valid[0]),
    .wr_req_ready_i      (wr_req_ready[0]),
    .wr_req_o            (wr_req[0]),
    .wr_valid_o          (wr_valid[0]),
    .wr_ready_i          (wr_ready[0]),
    .wr_beat_o           (wr_beat[0]),
    .wr_rsp_valid_i      (wr_rsp_valid[0]),
    .wr_rsp_err_i        (wr_rsp_err[0]),
    .disp_valid_o        (jobq_disp_valid),
    .disp_ready_i        (jobq_disp_ready),
    .disp_ctx_o          (jobq_disp_ctx),
    .idle_i              (jobq_idle),
    .rec_valid_i         (jobq_rec_valid),
    .rec_ready_o         (jobq_rec_ready),
    .rec_i               (jobq_rec),
    .abort_ring_o        (abort_ring)
  );

  // ==========================================================================
  // Memory port
  // ==========================================================================

  alc_dma #(
    .NUM_CLIENTS(NumClients),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_dma (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_valid_o     (rd_valid),
    .rd_ready_i     (rd_ready),
    .rd_beat_o      (rd_beat),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_valid_i     (wr_valid),
    .wr_ready_o     (wr_ready),
    .wr_beat_i      (wr_beat),
    .wr_rsp_valid_o (wr_rsp_valid),
    .wr_rsp_err_o   (wr_rsp_err),
    .m_axi_awvalid_o(axi_awvalid),
    .m_axi_awready_i(axi_awready),
    .m_axi_awid_o   (m_axi_awid_o),
    .m_axi_awaddr_o (m_axi_awaddr_o),
    .m_axi_awlen_o  (m_axi_awlen_o),
    .m_axi_awsize_o (m_axi_awsize_o),
    .m_axi_awburst_o(m_axi_awburst_o),
    .m_axi_awcache_o(m_axi_awcache_o),
    .m_axi_awprot_o (m_axi_awprot_o),
    .m_axi_wvalid_o (axi_wvalid),
    .m_axi_wready_i (axi_wready),
    .m_axi_wdata_o  (m_axi_wdata_o),
    .m_axi_wstrb_o  (m_axi_wstrb_o),
    .m_axi_wlast_o  (m_axi_wlast_o),
    .m_axi_bvalid_i (axi_bvalid),
    .m_axi_bready_o (axi_bready),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i),
    .m_axi_arvalid_o(axi_arvalid),
    .m_axi_arready_i(axi_arready),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (m_axi_araddr_o),
    .m_axi_arlen_o  (m_axi_arlen_o),
    .m_axi_arsize_o (m_axi_arsize_o),
    .m_axi_arburst_o(m_axi_arburst_o),
    .m_axi_arcache_o(m_axi_arcache_o),
    .m_axi_arprot_o (m_axi_arprot_o),
    .m_axi_rvalid_i (axi_rvalid),
    .m_axi_rready_o (axi_rready),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (m_axi_rdata_i),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i)
  );

  // ==========================================================================
  // Dispatch and status ports
  // ==========================================================================

  alc_shared_disp #(
    .NUM_CORES(NUM_CORES)
  ) u_disp (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .jobq_valid_i(jobq_disp_valid),
    .jobq_ready_o(jobq_disp_ready),
    .jobq_ctx_i  (jobq_disp_ctx),
    .jobq_idle_o (jobq_idle),
    .core_busy_o (core_busy),
    .abort_ring_i(abort_ring),
    .disp_valid_o(disp_valid_o),
    .disp_ready_i(disp_ready_i),
    .disp_ctx_o  (disp_ctx_o),
    .idle_i      (idle_i),
    .busy_i      (busy_i),
    .abort_ring_o(abort_ring_o)
  );

  // ==========================================================================
  // Slice ports
  // ==========================================================================

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_port
    localparam int unsigned Client = core + 1;

    alc_skid #(
      .WIDTH($bits(alc_record_t))
    ) u_rec_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (rec_valid_i[core]),
      .in_ready_o (rec_ready_o[core]),
      .in_data_i  (rec_i[core]),
      .out_valid_o(jobq_rec_valid[core]),
      .out_ready_i(jobq_rec_ready[core]),
      .out_data_o (jobq_rec[core])
    );

    alc_skid #(
      .WIDTH($bits(alc_mem_req_t))
    ) u_rd_req_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (rd_req_valid_i[core]),
      .in_ready_o (rd_req_ready_o[core]),
      .in_data_i  (rd_req_i[core]),
      .out_valid_o(rd_req_valid[Client]),
      .out_ready_i(rd_req_ready[Client]),
      .out_data_o (rd_req[Client])
    );

    alc_skid #(
      .WIDTH($bits(alc_rd_beat_t))
    ) u_rd_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (rd_valid[Client]),
      .in_ready_o (rd_ready[Client]),
      .in_data_i  (rd_beat[Client]),
      .out_valid_o(rd_valid_o[core]),
      .out_ready_i(rd_ready_i[core]),
      .out_data_o (rd_beat_o[core])
    );

    alc_skid #(
      .WIDTH($bits(alc_mem_req_t))
    ) u_wr_req_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (wr_req_valid_i[core]),
      .in_ready_o (wr_req_ready_o[core]),
      .in_data_i  (wr_req_i[core]),
      .out_valid_o(wr_req_valid[Client]),
      .out_ready_i(wr_req_ready[Client]),
      .out_data_o (wr_req[Client])
    );

    alc_skid #(
      .WIDTH($bits(alc_wr_beat_t))
    ) u_wr_skid (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (wr_valid_i[core]),
      .in_ready_o (wr_ready_o[core]),
      .in_data_i  (wr_beat_i[core]),
      .out_valid_o(wr_valid[Client]),
      .out_ready_i(wr_ready[Client]),
      .out_data_o (wr_beat[Client])
    );

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        wr_rsp_valid_o[core] <= 1'b0;
        wr_rsp_err_o[core]   <= 1'b0;
      end else begin
        wr_rsp_valid_o[core] <= wr_rsp_valid[Client];
        wr_rsp_err_o[core]   <= wr_rsp_err[Client];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_port_checks
    `ALC_ASSERT_HANDSHAKE(a_shared_rec_hold, rec_valid_i[core], rec_ready_o[core], rec_i[core])
  end

endmodule
