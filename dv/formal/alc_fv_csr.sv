// ============================================================================
// alc_fv_csr.sv : formal harness for alc_csr event register timing
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_csr
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CORES     = 1,
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7
) (
  input logic clk_i,
  input logic rst_ni,

  // AXI4-Lite subordinate
  input  logic                         s_axil_awvalid_i,
  output logic                         s_axil_awready_o,
  input  logic [  ALC_LITE_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic                         s_axil_wvalid_i,
  output logic                         s_axil_wready_o,
  input  logic [  ALC_LITE_DATA_W-1:0] s_axil_wdata_i,
  input  logic [ALC_LITE_DATA_W/8-1:0] s_axil_wstrb_i,
  output logic                         s_axil_bvalid_o,
  input  logic                         s_axil_bready_i,
  input  logic                         s_axil_arvalid_i,
  output logic                         s_axil_arready_o,
  input  logic [  ALC_LITE_ADDR_W-1:0] s_axil_araddr_i,
  output logic                         s_axil_rvalid_o,
  input  logic                         s_axil_rready_i,

  // job queue side
  input logic           [ALC_NUM_RINGS-1:0] halted_i,
  input logic           [ALC_NUM_RINGS-1:0] reads_pending_i,
  input logic           [   ALC_SLOT_W-1:0] cring_prod_i,
  input logic                               cring_writing_i,
  input logic                               prof_rd_valid_i,
  input logic           [ProfAddrWidth-1:0] prof_rd_addr_i,
  input logic                               prof_take_i,
  input logic           [ALC_PROFILE_W-1:0] prof_take_idx_i,
  input logic                               prof_drop_i,
  input alc_irq_event_t                     irq_event_i,
  input alc_err_event_t                     err_event_i,
  input logic           [    NUM_CORES-1:0] core_busy_i,

  output alc_ring_cfg_t [ALC_NUM_RINGS-1:0] ring_cfg_o,
  output logic                              cring_clear_o
);

  localparam int unsigned IrqWidth = 8;
  localparam int unsigned IrqRecord = 0;
  localparam int unsigned IrqJobErr = 1;
  localparam int unsigned IrqRingHalt = 2;
  localparam int unsigned IrqCwriteErr = 3;
  localparam int unsigned IrqAbortDone = 4;
  localparam logic [2:0] RingCtrl = 3'(ALC_RING_CTRL >> 2);
  localparam logic [5:0] IrqStatusWord = 6'(ALC_REG_IRQ_STATUS >> 2);

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  alc_ring_stat_t [   ALC_NUM_RINGS-1:0] ring_stat;
  logic           [   ALC_NUM_RINGS-1:0] ring_clear;
  alc_cring_cfg_t                        cring_cfg;
  logic                                  dispatch_hold;
  logic                                  prof_rd_ready;
  logic                                  prof_rd_data_valid;
  logic           [ ALC_LITE_DATA_W-1:0] prof_rd_data;
  logic           [ALC_NUM_PROFILES-1:0] prof_enabled;
  logic           [      ALC_WDOG_W-1:0] wdog_limit;
  logic                                  cwerr_clear;
  logic                                  irq;
  logic           [                 1:0] bresp;
  logic           [ ALC_LITE_DATA_W-1:0] rdata;
  logic           [                 1:0] rresp;

  always_comb begin
    ring_stat = '0;
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_stat[ring].halted = halted_i[ring];
    end
  end

  alc_csr #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(ALC_ABS_MAX_COUPLES),
    .ADDR_WIDTH (40)
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .s_axil_awvalid_i    (s_axil_awvalid_i),
    .s_axil_awready_o    (s_axil_awready_o),
    .s_axil_awaddr_i     (s_axil_awaddr_i),
    .s_axil_awprot_i     (3'd0),
    .s_axil_wvalid_i     (s_axil_wvalid_i),
    .s_axil_wready_o     (s_axil_wready_o),
    .s_axil_wdata_i      (s_axil_wdata_i),
    .s_axil_wstrb_i      (s_axil_wstrb_i),
    .s_axil_bvalid_o     (s_axil_bvalid_o),
    .s_axil_bready_i     (s_axil_bready_i),
    .s_axil_bresp_o      (bresp),
    .s_axil_arvalid_i    (s_axil_arvalid_i),
    .s_axil_arready_o    (s_axil_arready_o),
    .s_axil_araddr_i     (s_axil_araddr_i),
    .s_axil_arprot_i     (3'd0),
    .s_axil_rvalid_o     (s_axil_rvalid_o),
    .s_axil_rready_i     (s_axil_rready_i),
    .s_axil_rdata_o      (rdata),
    .s_axil_rresp_o      (rresp),
    .ring_cfg_o          (ring_cfg_o),
    .ring_stat_i         (ring_stat),
    .ring_reads_pending_i(reads_pending_i),
    .ring_clear_o        (ring_clear),
    .cring_cfg_o         (cring_cfg),
    .cring_prod_i        (cring_prod_i),
    .cring_writing_i     (cring_writing_i),
    .cring_clear_o       (cring_clear_o),
    .dispatch_hold_o     (dispatch_hold),
    .prof_rd_valid_i     (prof_rd_valid_i),
    .prof_rd_ready_o     (prof_rd_ready),
    .prof_rd_addr_i      (prof_rd_addr_i),
    .prof_rd_data_valid_o(prof_rd_data_valid),
    .prof_rd_data_o      (prof_rd_data),
    .prof_enabled_o      (prof_enabled),
    .prof_take_i         (prof_take_i),
    .prof_take_idx_i     (prof_take_idx_i),
    .prof_drop_i         (prof_drop_i),
    .prof_drop_idx_i     (u_dut.u_prof.ref_profile_q),
    .wdog_limit_o        (wdog_limit),
    .irq_event_i         (irq_event_i),
    .err_event_i         (err_event_i),
    .cwerr_clear_o       (cwerr_clear),
    .core_busy_i         (core_busy_i),
    .irq_o               (irq)
  );

  `ALC_FV_RESET

  logic [ALC_NUM_RINGS-1:0] ring_enable;
  logic [ALC_NUM_RINGS-1:0] abort_requested;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_enable[ring]     = ring_cfg_o[ring].enable;
      abort_requested[ring] = ring_cfg_o[ring].abort_req;
    end
  end

  // ==========================================================================
  // Job queue contract
  // ==========================================================================

  // The job queue raises the error event only with JOB_ERR and never with
  // CWRITE_ERR, sets HALTED only together with the halt event, finishes an
  // abort only on an aborting ring and moves PROD only with RECORD or in the
  // cycle after a clear. The prio task of jobq.sby checks this timing on
  // alc_jobq (a_fv_event_*). Validation takes a reference only on an enabled
  // profile and holds one at a time.
  logic [ALC_NUM_RINGS-1:0] halted_q;
  logic [   ALC_SLOT_W-1:0] cring_prod_q;
  logic                     cring_clear_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q      <= '0;
      cring_prod_q  <= '0;
      cring_clear_q <= 1'b0;
    end else begin
      halted_q      <= halted_i;
      cring_prod_q  <= cring_prod_i;
      cring_clear_q <= cring_clear_o;
    end
  end

  `ALC_ASSUME(m_fv_err_event, 1'b1, err_event_i.valid == irq_event_i.job_err)
  `ALC_ASSUME(m_fv_err_single, irq_event_i.job_err, !irq_event_i.cwrite_err)
  `ALC_ASSUME(m_fv_halt_event, |(halted_i & ~halted_q), irq_event_i.ring_halt)
  `ALC_ASSUME(m_fv_abort_event, 1'b1, (irq_event_i.abort_done & ~abort_requested) == '0)
  `ALC_ASSUME(m_fv_prod_event, cring_prod_i != cring_prod_q,
              irq_event_i.record_done || cring_clear_q)
  `ALC_ASSUME(m_fv_take, prof_take_i,
              prof_enabled[prof_take_idx_i] && !prof_drop_i && !u_dut.u_prof.ref_valid_q)
  `ALC_ASSUME(m_fv_drop, prof_drop_i, u_dut.u_prof.ref_valid_q)

  // ==========================================================================
  // Previous cycle
  // ==========================================================================

  alc_irq_event_t                     event_q;
  alc_err_event_t                     err_event_q;
  logic           [     IrqWidth-1:0] irq_set_q;
  logic           [     IrqWidth-1:0] irq_status_q;
  logic           [ALC_NUM_RINGS-1:0] enable_q;
  logic           [ALC_NUM_RINGS-1:0] abort_q;
  logic           [ALC_NUM_RINGS-1:0] ctrl_write_q;
  logic                               err_clear_q;
  logic                               err_valid_q;
  logic                               err_overflow_q;
  alc_status_e                        err_code_q;
  logic           [   ALC_SLOT_W-1:0] err_slot_q;
  logic           [   ALC_RING_W-1:0] err_ring_q;
  logic           [    ALC_TAG_W-1:0] err_tag_q;
  logic                               cwerr_pending_q;
  logic           [   ALC_SLOT_W-1:0] cwerr_slot_q;
  logic           [    ALC_TAG_W-1:0] cwerr_tag_q;
  logic                               prod_moved_q;
  logic                               halt_rose_q;
  logic           [ALC_NUM_RINGS-1:0] ctrl_write;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ctrl_write[ring] = u_dut.ring_write && (u_dut.wr_decode.ring == 2'(ring)) &&
                         (u_dut.wr_decode.ring_reg == RingCtrl);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q         <= '0;
      err_event_q     <= '0;
      irq_set_q       <= '0;
      irq_status_q    <= '0;
      enable_q        <= '0;
      abort_q         <= '0;
      ctrl_write_q    <= '0;
      err_clear_q     <= 1'b0;
      err_valid_q     <= 1'b0;
      err_overflow_q  <= 1'b0;
      err_code_q      <= ALC_ST_OK;
      err_slot_q      <= '0;
      err_ring_q      <= '0;
      err_tag_q       <= '0;
      cwerr_pending_q <= 1'b0;
      cwerr_slot_q    <= '0;
      cwerr_tag_q     <= '0;
      prod_moved_q    <= 1'b0;
      halt_rose_q     <= 1'b0;
    end else begin
      event_q         <= irq_event_i;
      err_event_q     <= err_event_i;
      irq_set_q       <= u_dut.irq_set;
      irq_status_q    <= u_dut.irq_status_q;
      enable_q        <= ring_enable;
      abort_q         <= abort_requested;
      ctrl_write_q    <= ctrl_write;
      err_clear_q     <= u_dut.err_clear;
      err_valid_q     <= u_dut.err_valid_q;
      err_overflow_q  <= u_dut.err_overflow_q;
      err_code_q      <= u_dut.err_code_q;
      err_slot_q      <= u_dut.err_slot_q;
      err_ring_q      <= u_dut.err_ring_q;
      err_tag_q       <= u_dut.err_tag_q;
      cwerr_pending_q <= u_dut.cwerr_pending_q;
      cwerr_slot_q    <= u_dut.cwerr_slot_q;
      cwerr_tag_q     <= u_dut.cwerr_tag_q;
      prod_moved_q    <= (cring_prod_i != cring_prod_q) && !cring_clear_q;
      halt_rose_q     <= |(halted_i & ~halted_q);
    end
  end

  // ==========================================================================
  // Event timing
  // ==========================================================================

  // Every register below is read by the register port as it stands, so a
  // change of the register is a change of what a read returns.
  logic [IrqWidth-1:0] irq_status;
  logic                captured;
  logic                err_record;
  logic                err_kept;
  logic                err_changed;
  logic                cwerr_record;
  logic                cwerr_changed;

  assign irq_status    = u_dut.irq_status_q;
  assign captured      = event_q.job_err && (!err_valid_q || err_clear_q);
  assign err_record    = (u_dut.err_code_q == err_event_q.status) &&
                         (u_dut.err_slot_q == err_event_q.slot) &&
                         (u_dut.err_ring_q == err_event_q.ring) &&
                         (u_dut.err_tag_q == err_event_q.tag);
  assign err_kept      = (u_dut.err_code_q == err_code_q) && (u_dut.err_slot_q == err_slot_q) &&
                         (u_dut.err_ring_q == err_ring_q) && (u_dut.err_tag_q == err_tag_q);
  assign err_changed   = (u_dut.err_valid_q && !err_valid_q) ||
                         (u_dut.err_overflow_q && !err_overflow_q) || !err_kept;
  assign cwerr_record  = (u_dut.cwerr_slot_q == err_event_q.slot) &&
                         (u_dut.cwerr_tag_q == err_event_q.tag);
  assign cwerr_changed = (u_dut.cwerr_pending_q && !cwerr_pending_q) ||
                         (u_dut.cwerr_slot_q != cwerr_slot_q) || (u_dut.cwerr_tag_q != cwerr_tag_q);

  // IRQ_STATUS, a clear in the event cycle included
  `ALC_ASSERT(a_fv_irq_set, (irq_status & irq_set_q) == irq_set_q)
  `ALC_ASSERT(a_fv_irq_cause, (irq_status & ~irq_status_q & ~irq_set_q) == '0)

  // ABORT_DONE and the ring CTRL
  for (genvar ring = 0; ring < ALC_NUM_RINGS; ring++) begin : g_ring
    `ALC_ASSERT(a_fv_abort_ctrl, !event_q.abort_done[ring] ||
                                 (irq_status[IrqAbortDone+ring] && !ring_enable[ring] &&
                                  !abort_requested[ring]))
    `ALC_ASSERT(a_fv_abort_cause, !(abort_q[ring] && !abort_requested[ring]) ||
                                  event_q.abort_done[ring])
    `ALC_ASSERT(a_fv_enable_cause, !(enable_q[ring] && !ring_enable[ring]) ||
                                   event_q.abort_done[ring] || ctrl_write_q[ring])
  end

  // JOB_ERR and the error capture
  `ALC_ASSERT(a_fv_err_capture, !event_q.job_err ||
                                (irq_status[IrqJobErr] && u_dut.err_valid_q &&
                                 (captured ? (err_record && !u_dut.err_overflow_q) :
                                             u_dut.err_overflow_q)))
  `ALC_ASSERT(a_fv_err_cause, !err_changed || event_q.job_err)
  `ALC_ASSERT(a_fv_err_kept, captured || err_kept)
  `ALC_ASSERT(a_fv_err_clear, !(err_valid_q && !u_dut.err_valid_q) || err_clear_q)
  `ALC_ASSERT(a_fv_err_overflow, !u_dut.err_overflow_q || u_dut.err_valid_q)

  // CWRITE_ERR, CWERR_SLOT and CWERR_TAG
  `ALC_ASSERT(a_fv_cwerr_capture, !event_q.cwrite_err ||
                                  (irq_status[IrqCwriteErr] && u_dut.cwerr_pending_q &&
                                   cwerr_record))
  `ALC_ASSERT(a_fv_cwerr_cause, !cwerr_changed || event_q.cwrite_err)

  // HALTED one cycle ahead of RING_HALT, PROD one cycle ahead of RECORD
  `ALC_ASSERT(a_fv_halt_irq, !halt_rose_q || irq_status[IrqRingHalt])
  `ALC_ASSERT(a_fv_prod_irq, !prod_moved_q || irq_status[IrqRecord])

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_abort_write, event_q.abort_done[1] && ctrl_write_q[1])
  `ALC_FV_COVER(c_fv_err_clear, event_q.job_err && err_clear_q && err_valid_q)
  `ALC_FV_COVER(c_fv_err_overflow, u_dut.err_overflow_q)
  `ALC_FV_COVER(c_fv_irq_clear, u_dut.irq_set[IrqCwriteErr] && u_dut.wr_commit &&
                                (u_dut.wr_decode.area == 2'd0) &&
                                (u_dut.wr_decode.global_reg == IrqStatusWord) &&
                                u_dut.wr_ones[IrqCwriteErr])

  // the remaining register outputs are not checked here
  logic unused_outputs;
  assign unused_outputs = ^{ring_clear, cring_cfg, dispatch_hold, prof_rd_ready,
                            prof_rd_data_valid, prof_rd_data, wdog_limit, cwerr_clear, irq,
                            bresp, rdata, rresp};

endmodule
