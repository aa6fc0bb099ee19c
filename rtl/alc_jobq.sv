// ============================================================================
// alc_jobq.sv : descriptor rings, validation, dispatch and records
// ============================================================================

`include "alc_assert.svh"

module alc_jobq
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CORES     = 16,
  parameter  int unsigned MAX_COUPLES   = 2048,
  parameter  int unsigned ADDR_WIDTH    = 40,
  localparam int unsigned ProfAddrWidth = ALC_PROFILE_W + 7
) (
  input logic clk_i,
  input logic rst_ni,

  // registers
  input  alc_ring_cfg_t  [ALC_NUM_RINGS-1:0] ring_cfg_i,
  output alc_ring_stat_t [ALC_NUM_RINGS-1:0] ring_stat_o,
  output logic           [ALC_NUM_RINGS-1:0] ring_reads_pending_o,
  input  logic           [ALC_NUM_RINGS-1:0] ring_clear_i,
  input  alc_cring_cfg_t                     cring_cfg_i,
  output logic           [   ALC_SLOT_W-1:0] cring_prod_o,
  output logic                               cring_writing_o,
  input  logic                               cring_clear_i,
  input  logic                               dispatch_hold_i,
  input  logic                               cwerr_clear_i,
  output alc_irq_event_t                     irq_event_o,
  output alc_err_event_t                     err_event_o,

  // profiles
  output logic                        prof_rd_valid_o,
  input  logic                        prof_rd_ready_i,
  output logic [   ProfAddrWidth-1:0] prof_rd_addr_o,
  input  logic                        prof_rd_data_valid_i,
  input  logic [ ALC_LITE_DATA_W-1:0] prof_rd_data_i,
  input  logic [ALC_NUM_PROFILES-1:0] prof_enabled_i,
  output logic                        prof_take_o,
  output logic [   ALC_PROFILE_W-1:0] prof_take_idx_o,
  output logic                        prof_drop_o,
  output logic [   ALC_PROFILE_W-1:0] prof_drop_idx_o,

  // read client of alc_dma
  output logic         rd_req_valid_o,
  input  logic         rd_req_ready_i,
  output alc_mem_req_t rd_req_o,
  input  logic         rd_valid_i,
  output logic         rd_ready_o,
  input  alc_rd_beat_t rd_beat_i,

  // write client of alc_dma
  output logic         wr_req_valid_o,
  input  logic         wr_req_ready_i,
  output alc_mem_req_t wr_req_o,
  output logic         wr_valid_o,
  input  logic         wr_ready_i,
  output alc_wr_beat_t wr_beat_o,
  input  logic         wr_rsp_valid_i,
  input  logic         wr_rsp_err_i,

  // slices
  output logic         [    NUM_CORES-1:0] disp_valid_o,
  input  logic         [    NUM_CORES-1:0] disp_ready_i,
  output alc_job_ctx_t                     disp_ctx_o,
  input  logic         [    NUM_CORES-1:0] idle_i,
  input  logic         [    NUM_CORES-1:0] rec_valid_i,
  output logic         [    NUM_CORES-1:0] rec_ready_o,
  input  alc_record_t  [    NUM_CORES-1:0] rec_i,
  output logic         [ALC_NUM_RINGS-1:0] abort_ring_o
);

  // A core holds two jobs in its halves and up to four finished records in
  // the skid buffers between its drain units and alc_jobq_cmpl.
  localparam int unsigned CoreJobs = 2 + 4;
  localparam int unsigned MaxInFlight = CoreJobs * NUM_CORES + 8;
  localparam int unsigned JobCountWidth = $clog2(MaxInFlight + 1);
  localparam int unsigned CoreWidth = (NUM_CORES > 1) ? $clog2(NUM_CORES) : 1;
  localparam int unsigned BeatWidth = $clog2(ALC_DESC_BEATS);

  // ==========================================================================
  // Fetch
  // ==========================================================================

  logic      [ALC_NUM_RINGS-1:0]                 ring_abort;
  logic      [ALC_NUM_RINGS-1:0][ALC_SLOT_W-1:0] ring_cons;
  logic      [ALC_NUM_RINGS-1:0]                 ring_running;
  logic      [ALC_NUM_RINGS-1:0]                 ring_halted;
  logic                                          ring_halt;
  logic      [ALC_NUM_RINGS-1:0]                 ring_queued;
  logic                                          desc_valid;
  logic                                          desc_ready;
  alc_desc_t                                     desc;
  logic      [   ALC_RING_W-1:0]                 desc_ring;
  logic      [   ALC_SLOT_W-1:0]                 desc_slot;
  logic                                          desc_err;
  logic                                          desc_beat_valid;
  logic      [    BeatWidth-1:0]                 desc_beat_index;
  logic      [   ALC_DATA_W-1:0]                 desc_beat;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_abort[ring] = ring_cfg_i[ring].abort_req;
    end
  end

  alc_jobq_fetch u_fetch (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ring_cfg_i          (ring_cfg_i),
    .ring_clear_i        (ring_clear_i),
    .ring_cons_o         (ring_cons),
    .ring_running_o      (ring_running),
    .ring_halted_o       (ring_halted),
    .ring_reads_pending_o(ring_reads_pending_o),
    .ring_halt_o         (ring_halt),
    .ring_queued_o       (ring_queued),
    .rd_req_valid_o      (rd_req_valid_o),
    .rd_req_ready_i      (rd_req_ready_i),
    .rd_req_o            (rd_req_o),
    .rd_valid_i          (rd_valid_i),
    .rd_ready_o          (rd_ready_o),
    .rd_beat_i           (rd_beat_i),
    .desc_valid_o        (desc_valid),
    .desc_ready_i        (desc_ready),
    .desc_o              (desc),
    .desc_ring_o         (desc_ring),
    .desc_slot_o         (desc_slot),
    .desc_err_o          (desc_err),
    .desc_beat_valid_o   (desc_beat_valid),
    .desc_beat_index_o   (desc_beat_index),
    .desc_beat_o         (desc_beat)
  );

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_stat_o[ring].cons       = ring_cons[ring];
      ring_stat_o[ring].active     = ring_running[ring];
      ring_stat_o[ring].halted     = ring_halted[ring];
      ring_stat_o[ring].abort_busy = ring_abort[ring];
    end
  end

  // ==========================================================================
  // Validation
  // ==========================================================================

  logic         job_valid;
  logic         job_ready;
  alc_job_ctx_t job;
  logic         rej_valid;
  logic         rej_ready;
  alc_record_t  rej;

  alc_jobq_valid #(
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_valid (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .desc_valid_i        (desc_valid),
    .desc_ready_o        (desc_ready),
    .desc_i              (desc),
    .desc_ring_i         (desc_ring),
    .desc_slot_i         (desc_slot),
    .desc_err_i          (desc_err),
    .ring_abort_i        (ring_abort),
    .desc_beat_valid_i   (desc_beat_valid),
    .desc_beat_index_i   (desc_beat_index),
    .desc_beat_i         (desc_beat),
    .prof_enabled_i      (prof_enabled_i),
    .prof_take_o         (prof_take_o),
    .prof_take_idx_o     (prof_take_idx_o),
    .prof_drop_o         (prof_drop_o),
    .prof_drop_idx_o     (prof_drop_idx_o),
    .prof_rd_valid_o     (prof_rd_valid_o),
    .prof_rd_ready_i     (prof_rd_ready_i),
    .prof_rd_addr_o      (prof_rd_addr_o),
    .prof_rd_data_valid_i(prof_rd_data_valid_i),
    .prof_rd_data_i      (prof_rd_data_i),
    .job_valid_o         (job_valid),
    .job_ready_i         (job_ready),
    .job_o               (job),
    .rej_valid_o         (rej_valid),
    .rej_ready_i         (rej_ready),
    .rej_o               (rej)
  );

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  logic                         held_valid_q;
  alc_job_ctx_t                 held_q;
  logic                         held_aborted;
  logic                         held_ready;
  logic                         job_aborted;
  logic                         direct;
  logic         [NUM_CORES-1:0] target;
  logic                         dispatch;
  logic                         local_valid;
  logic                         local_held;
  logic                         local_pending_q;
  logic                         local_held_q;
  logic                         local_ready;
  alc_record_t                  local_record;
  alc_record_t                  abort_record;

  // an idle core first, else any core with a free half, lowest index on ties
  always_comb begin
    logic                 found_idle;
    logic                 found_free;
    logic [CoreWidth-1:0] idle_index;
    logic [CoreWidth-1:0] free_index;
    found_idle = 1'b0;
    found_free = 1'b0;
    idle_index = '0;
    free_index = '0;
    for (int core = NUM_CORES - 1; core >= 0; core--) begin
      if (disp_ready_i[core] && idle_i[core]) begin
        found_idle = 1'b1;
        idle_index = CoreWidth'(core);
      end
      if (disp_ready_i[core]) begin
        found_free = 1'b1;
        free_index = CoreWidth'(core);
      end
    end
    target = '0;
    if (found_idle) begin
      target[idle_index] = 1'b1;
    end else if (found_free) begin
      target[free_index] = 1'b1;
    end
  end

  // a validated job of a lower ring overtakes the one waiting for a core
  assign held_aborted = held_valid_q && ring_abort[held_q.ring];
  assign held_ready   = held_valid_q && !held_aborted;
  assign job_aborted  = ring_abort[job.ring];
  assign direct       = job_valid && held_valid_q && !job_aborted && (job.ring < held_q.ring);
  assign dispatch     = (direct || held_ready) && !dispatch_hold_i && (|target);
  assign disp_valid_o = dispatch ? target : '0;
  assign disp_ctx_o   = alc_job_kept_addrs(direct ? job : held_q, ADDR_WIDTH);
  assign job_ready    = !held_valid_q || (direct && dispatch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_valid_q <= 1'b0;
    end else if (job_valid && !held_valid_q) begin
      held_valid_q <= 1'b1;
    end else if ((dispatch && !direct) || (local_held && local_ready)) begin
      held_valid_q <= 1'b0;
    end
  end

  // The held job is payload behind held_valid_q and carries no reset.
  always_ff @(posedge clk_i) begin
    if (job_valid && !held_valid_q) begin
      held_q <= alc_job_kept_addrs(job, ADDR_WIDTH);
    end
  end

  // a job of an aborting ring that has not reached a core completes here
  always_comb begin
    abort_record        = '0;
    abort_record.tag    = held_q.tag;
    abort_record.status = ALC_ST_ABORTED;
    abort_record.ring   = held_q.ring;
    abort_record.slot   = held_q.slot;
  end

  // the source offered first keeps the port until it is taken
  assign local_held   = local_pending_q ? local_held_q : held_aborted;
  assign local_valid  = held_aborted || rej_valid;
  assign local_record = local_held ? abort_record : rej;
  assign rej_ready    = local_ready && !local_held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_pending_q <= 1'b0;
      local_held_q    <= 1'b0;
    end else begin
      local_pending_q <= local_valid && !local_ready;
      local_held_q    <= local_held;
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  logic                  written;
  logic [ALC_RING_W-1:0] written_ring;
  logic                  record_done;
  logic                  job_err;
  logic                  cwrite_err;

  alc_jobq_cmpl #(
    .NUM_CORES(NUM_CORES)
  ) u_cmpl (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rec_valid_i    (rec_valid_i),
    .rec_ready_o    (rec_ready_o),
    .rec_i          (rec_i),
    .local_valid_i  (local_valid),
    .local_ready_o  (local_ready),
    .local_i        (local_record),
    .written_o      (written),
    .written_ring_o (written_ring),
    .cring_cfg_i    (cring_cfg_i),
    .cring_clear_i  (cring_clear_i),
    .cring_prod_o   (cring_prod_o),
    .cring_writing_o(cring_writing_o),
    .cwerr_clear_i  (cwerr_clear_i),
    .wr_req_valid_o (wr_req_valid_o),
    .wr_req_ready_i (wr_req_ready_i),
    .wr_req_o       (wr_req_o),
    .wr_valid_o     (wr_valid_o),
    .wr_ready_i     (wr_ready_i),
    .wr_beat_o      (wr_beat_o),
    .wr_rsp_valid_i (wr_rsp_valid_i),
    .wr_rsp_err_i   (wr_rsp_err_i),
    .record_done_o  (record_done),
    .job_err_o      (job_err),
    .cwrite_err_o   (cwrite_err),
    .err_event_o    (err_event_o)
  );

  // ==========================================================================
  // Jobs per ring and abort completion
  // ==========================================================================

  // A job counts until the write response of its record, so every record of
  // an aborted ring is in memory before ABORT_DONE. A record handed over but
  // not yet written still holds the abort open.

  logic [ALC_NUM_RINGS-1:0][JobCountWidth-1:0] ring_jobs_q;
  logic [ALC_NUM_RINGS-1:0]                    abort_done_q;
  logic [ALC_NUM_RINGS-1:0]                    abort_finished;
  logic                                        desc_take;

  assign desc_take = desc_valid && desc_ready;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      abort_finished[ring] = ring_abort[ring] && !ring_reads_pending_o[ring] &&
                             (ring_jobs_q[ring] == '0) &&
                             !ring_queued[ring];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_jobs_q  <= '0;
      abort_done_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        ring_jobs_q[ring] <= ring_jobs_q[ring] +
                             JobCountWidth'(desc_take && (desc_ring == ALC_RING_W'(ring))) -
                             JobCountWidth'(written && (written_ring == ALC_RING_W'(ring)));
      end
      abort_done_q <= abort_finished & ~abort_done_q;
    end
  end

  assign abort_ring_o            = ring_abort;

  assign irq_event_o.record_done = record_done;
  assign irq_event_o.abort_done  = abort_done_q;
  assign irq_event_o.ring_halt   = ring_halt;
  assign irq_event_o.cwrite_err  = cwrite_err;
  assign irq_event_o.job_err     = job_err;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_jobq_disp_onehot, $onehot0(disp_valid_o))
  `ALC_ASSERT_HANDSHAKE(a_jobq_local_hold, local_valid, local_ready, local_record)
  `ALC_ASSERT_IMPLY(a_jobq_local_source, local_valid, local_held ? held_aborted : rej_valid)
  `ALC_ASSERT_IMPLY(a_jobq_disp_ready, |disp_valid_o, |(disp_valid_o & disp_ready_i))
  `ALC_ASSERT_IMPLY(a_jobq_disp_lowest, dispatch && !direct,
                    !(job_valid && !job_aborted && (job.ring < held_q.ring)))

  for (genvar core = 0; core < NUM_CORES; core++) begin : g_core_checks
    `ALC_ASSERT_HANDSHAKE(a_jobq_rec_hold, rec_valid_i[core], rec_ready_o[core], rec_i[core])
  end

  for (genvar ring = 0; ring < ALC_NUM_RINGS; ring++) begin : g_ring_checks
    `ALC_ASSERT_IMPLY(a_jobq_ring_jobs_underflow,
                      written && (written_ring == ALC_RING_W'(ring)) &&
                      !(desc_take && (desc_ring == ALC_RING_W'(ring))),
                      ring_jobs_q[ring] != '0)
    `ALC_ASSERT(a_jobq_ring_jobs_range, ring_jobs_q[ring] <= JobCountWidth'(MaxInFlight))
  end

`ifndef SYNTHESIS
  // every descriptor the consumer index passes completes exactly once
  longint unsigned passed_count_q;
  longint unsigned written_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_count_q  <= '0;
      written_count_q <= '0;
    end else begin
      passed_count_q  <= passed_count_q + longint'(desc_take);
      written_count_q <= written_count_q + longint'(record_done);
    end
  end

  `ALC_ASSERT(a_jobq_exactly_once, written_count_q <= passed_count_q)
  `ALC_ASSERT(a_jobq_in_flight_bound, passed_count_q - written_count_q <= longint'(MaxInFlight))
`endif

endmodule
