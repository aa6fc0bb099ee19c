// ============================================================================
// alc_slice.sv : one decoder core with its fetch and output units
// ============================================================================

`include "alc_assert.svh"

module alc_slice
  import alc_pkg::*;
#(
  parameter int unsigned MAX_COUPLES = 2048
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // dispatch and records
  input  logic                             disp_valid_i,
  output logic                             disp_ready_o,
  input  alc_job_ctx_t                     disp_ctx_i,
  output logic                             idle_o,
  output logic                             busy_o,
  output logic                             rec_valid_o,
  input  logic                             rec_ready_i,
  output alc_record_t                      rec_o,
  // The abort and watchdog inputs are reserved and not read here.
  // verilator lint_off UNUSEDSIGNAL
  input  logic         [ALC_NUM_RINGS-1:0] abort_ring_i,
  input  logic         [   ALC_WDOG_W-1:0] wdog_limit_i,
  // verilator lint_on UNUSEDSIGNAL
  // read client of alc_dma
  output logic                             rd_req_valid_o,
  input  logic                             rd_req_ready_i,
  output alc_mem_req_t                     rd_req_o,
  input  logic                             rd_valid_i,
  output logic                             rd_ready_o,
  input  alc_rd_beat_t                     rd_beat_i,
  // write client of alc_dma
  output logic                             wr_req_valid_o,
  input  logic                             wr_req_ready_i,
  output alc_mem_req_t                     wr_req_o,
  output logic                             wr_valid_o,
  input  logic                             wr_ready_i,
  output alc_wr_beat_t                     wr_beat_o,
  input  logic                             wr_rsp_valid_i,
  input  logic                             wr_rsp_err_i
);

  // ==========================================================================
  // Load port
  // ==========================================================================

  logic                                 load_valid;
  logic                                 load_ready;
  alc_job_ctx_t                         load_ctx;
  logic                                 load_we;
  alc_index_t                           load_addr;
  alc_sys_word_t                        load_sys;
  alc_par2_word_t                       load_par2;
  logic                                 load_done;
  alc_status_e                          load_status;

  // ==========================================================================
  // Decision-write port
  // ==========================================================================

  logic                                 hi_start;
  logic                                 hi_dec2;
  logic                                 hi_end;
  logic                                 hi_last;
  logic                                 dw_valid;
  logic           [                1:0] dw_bits;
  logic                                 dw_swap;
  logic           [      ALC_RES_W-1:0] dw_nat_res;
  logic           [      ALC_RES_W-1:0] dw_ord_res;
  alc_job_ctx_t                         dec_ctx;

  // ==========================================================================
  // Drain port
  // ==========================================================================

  logic                                 drain_valid;
  logic                                 drain_ready;
  alc_job_ctx_t                         drain_ctx;
  alc_status_e                          drain_status;
  logic           [     ALC_HALF_W-1:0] drain_half_iters;
  logic                                 drain_last_dec2;
  logic                                 drain_rd;
  alc_index_t                           drain_nat_addr;
  alc_index_t                           drain_int_addr;
  logic           [                1:0] drain_nat_dec;
  logic           [                1:0] drain_int_dec;
  alc_sys_word_t                        drain_sys;
  alc_par2_word_t                       drain_par2;
  logic                                 drain_done;

  // ==========================================================================
  // Re-encoder towards output
  // ==========================================================================

  logic           [     ALC_RING_W-1:0] lookup_ring;
  logic           [     ALC_SLOT_W-1:0] lookup_slot;
  logic           [      ALC_TAG_W-1:0] lookup_tag;
  logic                                 lookup_hit;
  logic           [    ALC_STATE_W-1:0] lookup_s0n1;
  logic           [    ALC_STATE_W-1:0] lookup_s0n2;
  logic                                 lookup_dec2;
  logic                                 lookup_busy;
  logic                                 lookup_release;

  logic                                 job_valid;
  logic                                 job_ready;
  alc_job_ctx_t                         job_ctx;
  alc_status_e                          job_status;
  logic           [     ALC_HALF_W-1:0] job_half_iters;
  logic                                 job_write;
  logic                                 cpl_valid;
  logic                                 cpl_ready;
  logic           [                1:0] cpl_dec;
  logic           [ALC_NUM_STREAMS-1:0] cpl_code;
  logic           [ALC_NUM_STREAMS-1:0] cpl_code_en;
  logic                                 cpl_last;
  logic                                 sum_valid;
  logic                                 sum_ready;
  logic                                 sum_end_err;
  logic           [   ALC_ERRCNT_W-1:0] sum_chan_errors;

  // ==========================================================================
  // Units
  // ==========================================================================

  alc_derm u_derm (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .load_valid_i  (load_valid),
    .load_ready_o  (load_ready),
    .load_ctx_i    (load_ctx),
    .load_we_o     (load_we),
    .load_addr_o   (load_addr),
    .load_sys_o    (load_sys),
    .load_par2_o   (load_par2),
    .load_done_o   (load_done),
    .load_status_o (load_status),
    .rd_req_valid_o(rd_req_valid_o),
    .rd_req_ready_i(rd_req_ready_i),
    .rd_req_o      (rd_req_o),
    .rd_valid_i    (rd_valid_i),
    .rd_ready_o    (rd_ready_o),
    .rd_beat_i     (rd_beat_i)
  );

  // The monitor outputs feed a testbench monitor bound inside alc_core.
  alc_core #(
    .MAX_COUPLES(MAX_COUPLES)
  ) u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .disp_valid_i      (disp_valid_i),
    .disp_ready_o      (disp_ready_o),
    .disp_ctx_i        (disp_ctx_i),
    .idle_o            (idle_o),
    .busy_o            (busy_o),
    .load_valid_o      (load_valid),
    .load_ready_i      (load_ready),
    .load_ctx_o        (load_ctx),
    .load_we_i         (load_we),
    .load_addr_i       (load_addr),
    .load_sys_i        (load_sys),
    .load_par2_i       (load_par2),
    .load_done_i       (load_done),
    .load_status_i     (load_status),
    .abort_i           ('0),
    .hi_start_o        (hi_start),
    .hi_dec2_o         (hi_dec2),
    .hi_end_o          (hi_end),
    .hi_last_o         (hi_last),
    .dw_valid_o        (dw_valid),
    .dw_bits_o         (dw_bits),
    .dw_swap_o         (dw_swap),
    .dw_nat_res_o      (dw_nat_res),
    .dw_ord_res_o      (dw_ord_res),
    .dec_ctx_o         (dec_ctx),
    .drain_valid_o     (drain_valid),
    .drain_ready_i     (drain_ready),
    .drain_ctx_o       (drain_ctx),
    .drain_status_o    (drain_status),
    .drain_half_iters_o(drain_half_iters),
    .drain_last_dec2_o (drain_last_dec2),
    .drain_rd_i        (drain_rd),
    .drain_nat_addr_i  (drain_nat_addr),
    .drain_int_addr_i  (drain_int_addr),
    .drain_nat_dec_o   (drain_nat_dec),
    .drain_int_dec_o   (drain_int_dec),
    .drain_sys_o       (drain_sys),
    .drain_par2_o      (drain_par2),
    .drain_done_i      (drain_done),
    // verilator lint_off PINCONNECTEMPTY
    .mon_ext_we_o      (),
    .mon_ext_addr_o    (),
    .mon_ext_data_o    (),
    .mon_dec_we_o      (),
    .mon_dec_addr_o    (),
    .mon_dec_bits_o    (),
    .mon_half_iter_o   (),
    .mon_tag_o         ()
    // verilator lint_on PINCONNECTEMPTY
  );

  alc_enc_acc u_enc_acc (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .hi_start_i      (hi_start),
    .hi_dec2_i       (hi_dec2),
    .hi_end_i        (hi_end),
    .hi_last_i       (hi_last),
    .dw_valid_i      (dw_valid),
    .dw_bits_i       (dw_bits),
    .dw_swap_i       (dw_swap),
    .dw_nat_res_i    (dw_nat_res),
    .dw_ord_res_i    (dw_ord_res),
    .dec_ctx_i       (dec_ctx),
    .lookup_ring_i   (lookup_ring),
    .lookup_slot_i   (lookup_slot),
    .lookup_tag_i    (lookup_tag),
    .lookup_hit_o    (lookup_hit),
    .lookup_s0n1_o   (lookup_s0n1),
    .lookup_s0n2_o   (lookup_s0n2),
    .lookup_dec2_o   (lookup_dec2),
    .lookup_busy_o   (lookup_busy),
    .lookup_release_i(lookup_release)
  );

  alc_enc u_enc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .drain_valid_i     (drain_valid),
    .drain_ready_o     (drain_ready),
    .drain_ctx_i       (drain_ctx),
    .drain_status_i    (drain_status),
    .drain_half_iters_i(drain_half_iters),
    .drain_last_dec2_i (drain_last_dec2),
    .drain_rd_o        (drain_rd),
    .drain_nat_addr_o  (drain_nat_addr),
    .drain_int_addr_o  (drain_int_addr),
    .drain_nat_dec_i   (drain_nat_dec),
    .drain_int_dec_i   (drain_int_dec),
    .drain_sys_i       (drain_sys),
    .drain_par2_i      (drain_par2),
    .drain_done_i      (drain_done),
    .lookup_ring_o     (lookup_ring),
    .lookup_slot_o     (lookup_slot),
    .lookup_tag_o      (lookup_tag),
    .lookup_hit_i      (lookup_hit),
    .lookup_s0n1_i     (lookup_s0n1),
    .lookup_s0n2_i     (lookup_s0n2),
    .lookup_dec2_i     (lookup_dec2),
    .lookup_busy_i     (lookup_busy),
    .lookup_release_o  (lookup_release),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
    .job_ctx_o         (job_ctx),
    .job_status_o      (job_status),
    .job_half_iters_o  (job_half_iters),
    .job_write_o       (job_write),
    .cpl_valid_o       (cpl_valid),
    .cpl_ready_i       (cpl_ready),
    .cpl_dec_o         (cpl_dec),
    .cpl_code_o        (cpl_code),
    .cpl_code_en_o     (cpl_code_en),
    .cpl_last_o        (cpl_last),
    .sum_valid_o       (sum_valid),
    .sum_ready_i       (sum_ready),
    .sum_end_err_o     (sum_end_err),
    .sum_chan_errors_o (sum_chan_errors)
  );

  alc_out u_out (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
    .job_ctx_i        (job_ctx),
    .job_status_i     (job_status),
    .job_half_iters_i (job_half_iters),
    .job_write_i      (job_write),
    .cpl_valid_i      (cpl_valid),
    .cpl_ready_o      (cpl_ready),
    .cpl_dec_i        (cpl_dec),
    .cpl_code_i       (cpl_code),
    .cpl_code_en_i    (cpl_code_en),
    .cpl_last_i       (cpl_last),
    .sum_valid_i      (sum_valid),
    .sum_ready_o      (sum_ready),
    .sum_end_err_i    (sum_end_err),
    .sum_chan_errors_i(sum_chan_errors),
    .wr_req_valid_o   (wr_req_valid_o),
    .wr_req_ready_i   (wr_req_ready_i),
    .wr_req_o         (wr_req_o),
    .wr_valid_o       (wr_valid_o),
    .wr_ready_i       (wr_ready_i),
    .wr_beat_o        (wr_beat_o),
    .wr_rsp_valid_i   (wr_rsp_valid_i),
    .wr_rsp_err_i     (wr_rsp_err_i),
    .rec_valid_o      (rec_valid_o),
    .rec_ready_i      (rec_ready_i),
    .rec_o            (rec_o),
    .drain_done_o     (drain_done)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_slice_disp_hold, disp_valid_i, disp_ready_o, disp_ctx_i)
  `ALC_ASSERT_HANDSHAKE(a_slice_rec_hold, rec_valid_o, rec_ready_i, rec_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_rd_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_wr_req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_wr_hold, wr_valid_o, wr_ready_i, wr_beat_o)
  `ALC_ASSERT(a_slice_idle_busy, !(idle_o && busy_o))

endmodule
