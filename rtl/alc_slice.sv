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
  input  logic         [ALC_NUM_RINGS-1:0] abort_ring_i,
  input  logic         [   ALC_WDOG_W-1:0] wdog_limit_i,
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

  localparam int unsigned NumHalves = 2;

  typedef logic [ALC_WDOG_W-1:0] wdog_count_t;

  // ==========================================================================
  // Port registers
  // ==========================================================================

  logic                                  disp_valid_q;
  alc_job_ctx_t                          disp_ctx_q;
  logic                                  disp_ready_q;
  logic                                  core_disp_ready;
  logic                                  core_idle;
  logic                                  core_busy;
  logic                                  idle_q;
  logic                                  busy_q;
  logic            [  ALC_NUM_RINGS-1:0] abort_ring_q;
  logic                                  wr_rsp_valid_q;
  logic                                  wr_rsp_err_q;

  logic                                  rec_valid;
  logic                                  rec_ready;
  alc_record_t                           rec;
  logic                                  derm_rd_req_valid;
  logic                                  derm_rd_req_ready;
  alc_mem_req_t                          derm_rd_req;
  logic                                  derm_rd_valid;
  logic                                  derm_rd_ready;
  alc_rd_beat_t                          derm_rd_beat;
  logic                                  out_wr_req_valid;
  logic                                  out_wr_req_ready;
  alc_mem_req_t                          out_wr_req;
  logic                                  out_wr_valid;
  logic                                  out_wr_ready;
  alc_wr_beat_t                          out_wr_beat;

  // ==========================================================================
  // Load port
  // ==========================================================================

  logic                                  load_valid;
  logic                                  load_ready;
  alc_load_ctx_t                         load_ctx;
  logic                                  load_we;
  alc_index_t                            load_addr;
  alc_sys_word_t   [                1:0] load_sys;
  alc_par2_word_t  [                1:0] load_par2;
  logic                                  load_done;
  alc_status_e                           load_status;

  // ==========================================================================
  // Decision-write port
  // ==========================================================================

  logic                                  hi_start;
  logic                                  hi_dec2;
  logic                                  hi_end;
  logic                                  hi_last;
  logic                                  dw_valid;
  logic            [                1:0] dw_bits;
  logic                                  dw_swap;
  logic            [      ALC_RES_W-1:0] dw_nat_res;
  logic            [      ALC_RES_W-1:0] dw_ord_res;
  alc_dec_ctx_t                          dec_ctx;

  // ==========================================================================
  // Drain port
  // ==========================================================================

  logic                                  drain_valid;
  logic                                  drain_ready;
  logic                                  drain_take;
  alc_drain_ctx_t                        drain_ctx;
  alc_status_e                           drain_status;
  logic            [     ALC_HALF_W-1:0] drain_half_iters;
  logic                                  drain_last_dec2;
  logic                                  drain_rd;
  alc_index_t                            drain_nat_addr;
  alc_index_t                            drain_int_addr;
  logic            [                1:0] drain_nat_dec;
  logic            [                1:0] drain_int_dec;
  alc_sys_word_t                         drain_sys;
  alc_par2_word_t                        drain_par2;
  logic                                  drain_done;

  // ==========================================================================
  // Re-encoder towards output
  // ==========================================================================

  logic                                  lookup_hit;
  logic            [    ALC_STATE_W-1:0] lookup_s0n1;
  logic            [    ALC_STATE_W-1:0] lookup_s0n2;
  logic                                  lookup_dec2;
  logic                                  lookup_busy;
  logic                                  lookup_release;

  logic                                  job_valid;
  logic                                  job_ready;
  alc_status_e                           job_status;
  logic            [     ALC_HALF_W-1:0] job_half_iters;
  logic                                  job_write;
  logic                                  cpl_valid;
  logic                                  cpl_ready;
  logic            [                1:0] cpl_dec;
  logic            [ALC_NUM_STREAMS-1:0] cpl_code;
  logic            [ALC_NUM_STREAMS-1:0] cpl_code_en;
  logic                                  cpl_last;
  logic                                  sum_valid;
  logic                                  sum_ready;
  logic                                  sum_end_err;
  logic            [   ALC_ERRCNT_W-1:0] sum_chan_errors;

  // ==========================================================================
  // Abort and watchdog
  // ==========================================================================

  alc_half_state_e [      NumHalves-1:0] half_state;
  logic                                  load_ptr;
  logic                                  dec_ptr;
  logic                                  drain_ptr;
  logic                                  disp_ptr_q;
  logic                                  dispatch;
  logic                                  rec_take;

  logic            [      NumHalves-1:0] pending_q;
  logic            [      NumHalves-1:0] kill_q;
  logic            [      NumHalves-1:0] timeout_q;
  logic            [     ALC_RING_W-1:0] ring_q             [NumHalves];
  wdog_count_t                           count_q            [NumHalves];
  wdog_count_t                           count_d            [NumHalves];
  wdog_count_t                           limit_q;

  logic            [      NumHalves-1:0] offered;
  logic            [      NumHalves-1:0] paused;
  logic            [      NumHalves-1:0] counting;
  logic            [      NumHalves-1:0] expire;
  logic            [      NumHalves-1:0] ring_hit;
  logic            [      NumHalves-1:0] killable;

  logic                                  load_abort;
  logic                                  drain_abort;
  alc_status_e                           drain_abort_status;

  assign dispatch   = disp_valid_q && core_disp_ready;
  assign drain_take = drain_valid && drain_ready;
  assign rec_take   = rec_valid && rec_ready;

  // ==========================================================================
  // Dispatch and status ports
  // ==========================================================================

  // A job is taken into disp_ctx_q only while disp_ready_o is high, and the
  // core takes it from there in the next cycle. Ready falls for the cycles a
  // job is on its way in, so it never promises a half twice.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= 1'b0;
      disp_ready_q <= 1'b0;
      idle_q       <= 1'b0;
      busy_q       <= 1'b0;
      abort_ring_q <= '0;
      limit_q      <= '0;
    end else begin
      if (disp_valid_i) begin
        disp_valid_q <= 1'b1;
      end else if (dispatch) begin
        disp_valid_q <= 1'b0;
      end
      disp_ready_q <= core_disp_ready && !disp_valid_i && !disp_valid_q;
      idle_q       <= core_idle && !disp_valid_i && !disp_valid_q;
      busy_q       <= core_busy || disp_valid_i || disp_valid_q;
      abort_ring_q <= abort_ring_i;
      limit_q      <= wdog_limit_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      disp_ctx_q <= disp_ctx_i;
    end
  end

  assign disp_ready_o = disp_ready_q;
  assign idle_o       = idle_q;
  assign busy_o       = busy_q;

  // ==========================================================================
  // Memory ports
  // ==========================================================================

  alc_skid #(
    .WIDTH($bits(alc_mem_req_t))
  ) u_rd_req_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (derm_rd_req_valid),
    .in_ready_o (derm_rd_req_ready),
    .in_data_i  (derm_rd_req),
    .out_valid_o(rd_req_valid_o),
    .out_ready_i(rd_req_ready_i),
    .out_data_o (rd_req_o)
  );

  alc_skid #(
    .WIDTH($bits(alc_rd_beat_t))
  ) u_rd_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rd_valid_i),
    .in_ready_o (rd_ready_o),
    .in_data_i  (rd_beat_i),
    .out_valid_o(derm_rd_valid),
    .out_ready_i(derm_rd_ready),
    .out_data_o (derm_rd_beat)
  );

  alc_skid #(
    .WIDTH($bits(alc_mem_req_t))
  ) u_wr_req_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_wr_req_valid),
    .in_ready_o (out_wr_req_ready),
    .in_data_i  (out_wr_req),
    .out_valid_o(wr_req_valid_o),
    .out_ready_i(wr_req_ready_i),
    .out_data_o (wr_req_o)
  );

  alc_skid #(
    .WIDTH($bits(alc_wr_beat_t))
  ) u_wr_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (out_wr_valid),
    .in_ready_o (out_wr_ready),
    .in_data_i  (out_wr_beat),
    .out_valid_o(wr_valid_o),
    .out_ready_i(wr_ready_i),
    .out_data_o (wr_beat_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_rsp_valid_q <= 1'b0;
      wr_rsp_err_q   <= 1'b0;
    end else begin
      wr_rsp_valid_q <= wr_rsp_valid_i;
      wr_rsp_err_q   <= wr_rsp_err_i;
    end
  end

  // ==========================================================================
  // Record port
  // ==========================================================================

  // A record is handed over when it enters the skid buffer, which ends the
  // watchdog of its job.
  alc_skid #(
    .WIDTH($bits(alc_record_t))
  ) u_rec_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rec_valid),
    .in_ready_o (rec_ready),
    .in_data_i  (rec),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o (rec_o)
  );

  // Halves are dispatched in strict alternation, as in the core.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_ptr_q <= 1'b0;
    end else if (dispatch) begin
      disp_ptr_q <= !disp_ptr_q;
    end
  end

  // The count stops at the limit and holds while the job waits for the
  // decoder, for the drain units of the other half or for record space.
  always_comb begin
    for (int half = 0; half < NumHalves; half++) begin
      logic other_draining;
      other_draining = (half_state[1-half] == ALC_HALF_DRAINING);
      offered[half] = rec_valid && (drain_ptr == 1'(half));
      paused[half]   = (half_state[half] == ALC_HALF_READY) ||
                       ((half_state[half] == ALC_HALF_DECODED) && other_draining) ||
                       (offered[half] && !rec_ready);
      killable[half] = pending_q[half] && !kill_q[half] && !offered[half];
      ring_hit[half] = killable[half] && abort_ring_q[ring_q[half]];
      expire[half] = killable[half] && (limit_q != '0) && (count_q[half] >= limit_q);
      counting[half] = pending_q[half] && !kill_q[half] && !paused[half] &&
                       (limit_q != '0) && (count_q[half] < limit_q);
      count_d[half] = count_q[half] + wdog_count_t'(counting[half]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      kill_q    <= '0;
      timeout_q <= '0;
      for (int half = 0; half < NumHalves; half++) begin
        ring_q[half]  <= '0;
        count_q[half] <= '0;
      end
    end else begin
      for (int half = 0; half < NumHalves; half++) begin
        if (dispatch && (disp_ptr_q == 1'(half))) begin
          pending_q[half] <= 1'b1;
          kill_q[half]    <= 1'b0;
          timeout_q[half] <= 1'b0;
          ring_q[half]    <= disp_ctx_q.ring;
          count_q[half]   <= '0;
        end else begin
          count_q[half] <= count_d[half];
          if (rec_take && (drain_ptr == 1'(half))) begin
            pending_q[half] <= 1'b0;
            kill_q[half]    <= 1'b0;
          end else if (ring_hit[half] || expire[half]) begin
            // A ring abort in the same cycle as expiry takes precedence.
            kill_q[half]    <= 1'b1;
            timeout_q[half] <= !ring_hit[half];
          end
        end
      end
    end
  end

  assign load_abort = kill_q[load_ptr] && (half_state[load_ptr] == ALC_HALF_LOADING);
  assign drain_abort = kill_q[drain_ptr] && (half_state[drain_ptr] == ALC_HALF_DRAINING);
  assign drain_abort_status = timeout_q[drain_ptr] ? ALC_ST_TIMEOUT : ALC_ST_ABORTED;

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
    .abort_i       (load_abort),
    .rd_req_valid_o(derm_rd_req_valid),
    .rd_req_ready_i(derm_rd_req_ready),
    .rd_req_o      (derm_rd_req),
    .rd_valid_i    (derm_rd_valid),
    .rd_ready_o    (derm_rd_ready),
    .rd_beat_i     (derm_rd_beat)
  );

  // The monitor outputs feed a testbench monitor bound inside alc_core.
  alc_core #(
    .MAX_COUPLES(MAX_COUPLES)
  ) u_core (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .disp_valid_i      (disp_valid_q),
    .disp_ready_o      (core_disp_ready),
    .disp_ctx_i        (disp_ctx_q),
    .idle_o            (core_idle),
    .busy_o            (core_busy),
    .load_valid_o      (load_valid),
    .load_ready_i      (load_ready),
    .load_ctx_o        (load_ctx),
    .load_we_i         (load_we),
    .load_addr_i       (load_addr),
    .load_sys_i        (load_sys),
    .load_par2_i       (load_par2),
    .load_done_i       (load_done),
    .load_status_i     (load_status),
    .abort_i           (kill_q),
    .half_state_o      (half_state),
    .load_ptr_o        (load_ptr),
    .dec_ptr_o         (dec_ptr),
    .drain_ptr_o       (drain_ptr),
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
    .dec_half_i      (dec_ptr),
    .lookup_half_i   (drain_ptr),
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
    .lookup_hit_i      (lookup_hit),
    .lookup_s0n1_i     (lookup_s0n1),
    .lookup_s0n2_i     (lookup_s0n2),
    .lookup_dec2_i     (lookup_dec2),
    .lookup_busy_i     (lookup_busy),
    .lookup_release_o  (lookup_release),
    .job_valid_o       (job_valid),
    .job_ready_i       (job_ready),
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
    .sum_chan_errors_o (sum_chan_errors),
    .abort_i           (drain_abort)
  );

  alc_out u_out (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .drain_take_i     (drain_take),
    .drain_ctx_i      (drain_ctx),
    .job_valid_i      (job_valid),
    .job_ready_o      (job_ready),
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
    .wr_req_valid_o   (out_wr_req_valid),
    .wr_req_ready_i   (out_wr_req_ready),
    .wr_req_o         (out_wr_req),
    .wr_valid_o       (out_wr_valid),
    .wr_ready_i       (out_wr_ready),
    .wr_beat_o        (out_wr_beat),
    .wr_rsp_valid_i   (wr_rsp_valid_q),
    .wr_rsp_err_i     (wr_rsp_err_q),
    .rec_valid_o      (rec_valid),
    .rec_ready_i      (rec_ready),
    .rec_o            (rec),
    .drain_done_o     (drain_done),
    .abort_i          (drain_abort),
    .abort_status_i   (drain_abort_status)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_slice_disp_promised, disp_valid_i, disp_ready_o)
  `ALC_ASSERT_IMPLY(a_slice_disp_taken, disp_valid_q, core_disp_ready)
  `ALC_ASSERT_HANDSHAKE(a_slice_rec_hold, rec_valid_o, rec_ready_i, rec_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_rd_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_wr_req_hold, wr_req_valid_o, wr_req_ready_i, wr_req_o)
  `ALC_ASSERT_HANDSHAKE(a_slice_wr_hold, wr_valid_o, wr_ready_i, wr_beat_o)
  `ALC_ASSERT(a_slice_idle_busy, !(idle_o && busy_o))

  // one record per dispatched job
  `ALC_ASSERT_IMPLY(a_slice_disp_free, dispatch,
                    !pending_q[disp_ptr_q] && (half_state[disp_ptr_q] == ALC_HALF_FREE))
  `ALC_ASSERT_IMPLY(a_slice_rec_pending, rec_valid, pending_q[drain_ptr])
  `ALC_ASSERT_IMPLY(a_slice_rec_ring, rec_valid, rec.ring == ring_q[drain_ptr])
  `ALC_ASSERT_IMPLY(a_slice_free_after_rec, drain_done, !pending_q[drain_ptr])
  `ALC_ASSERT_IMPLY(a_slice_pending_busy, pending_q != '0, core_busy)

  // watchdog paused
  `ALC_ASSERT_IMPLY(a_slice_wdog_pause0, paused[0] && !dispatch, count_d[0] == count_q[0])
  `ALC_ASSERT_IMPLY(a_slice_wdog_pause1, paused[1] && !dispatch, count_d[1] == count_q[1])

  // an abort reaches only the half it was meant for
  `ALC_ASSERT_IMPLY(a_slice_load_abort_own, load_done && (load_status == ALC_ST_ABORTED),
                    kill_q[load_ptr])
  `ALC_ASSERT_IMPLY(a_slice_drain_abort_own, drain_valid && (drain_status == ALC_ST_ABORTED),
                    kill_q[drain_ptr])
  `ALC_ASSERT_IMPLY(
    a_slice_rec_abort_own, rec_valid && (rec.status inside {ALC_ST_ABORTED, ALC_ST_TIMEOUT}),
    kill_q[drain_ptr] && (rec.status == (timeout_q[drain_ptr] ? ALC_ST_TIMEOUT : ALC_ST_ABORTED)))
  `ALC_ASSERT_IMPLY(a_slice_kill_pending0, kill_q[0], pending_q[0])
  `ALC_ASSERT_IMPLY(a_slice_kill_pending1, kill_q[1], pending_q[1])

endmodule
