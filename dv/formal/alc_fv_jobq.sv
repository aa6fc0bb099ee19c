// ============================================================================
// alc_fv_jobq.sv : formal harness for alc_jobq completion accounting
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_jobq
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CORES  = 1,
  parameter  int unsigned NUM_RINGS  = 2,
  parameter  int unsigned DELAY      = 0,
  parameter  int unsigned BOUND      = 0,
  parameter  int unsigned CRING_LOG2 = 2,
  parameter  int unsigned PORTS      = 0,
  localparam int unsigned SlotBits   = 2,
  localparam int unsigned NumSlots   = 1 << SlotBits,
  localparam int unsigned CountWidth = $clog2(2 * NUM_CORES + 13 + PORTS * 4 * NUM_CORES),
  localparam int unsigned WaitWidth  = 6,
  localparam int unsigned AgeWidth   = 8
) (
  input logic clk_i,
  input logic rst_ni,

  // software
  input logic [NUM_RINGS-1:0]                 ring_enable_i,
  input logic [NUM_RINGS-1:0]                 ring_abort_i,
  input logic [NUM_RINGS-1:0]                 ring_resize_i,
  input logic [NUM_RINGS-1:0]                 ring_large_i,
  input logic [NUM_RINGS-1:0][ALC_SLOT_W-1:0] ring_prod_i,
  input logic                                 dispatch_hold_i,
  input logic                                 cring_enable_i,
  input logic [     ALC_SLOT_W-1:0]           cring_cons_i,
  input logic                                 cring_clear_i,
  input logic                                 cwerr_clear_i,

  // descriptor and profile memory
  input logic                        rd_req_ready_i,
  input logic                        rd_beat_i,
  input logic                        rd_err_i,
  input logic [      ALC_DATA_W-1:0] rd_data_i,
  input logic                        prof_rd_ready_i,
  input logic                        prof_data_i,
  input logic [ ALC_LITE_DATA_W-1:0] prof_rd_data_i,
  input logic [ALC_NUM_PROFILES-1:0] prof_enabled_i,

  // record memory
  input logic wr_req_ready_i,
  input logic wr_ready_i,
  input logic wr_rsp_i,
  input logic wr_rsp_err_i,

  // cores
  input logic [NUM_CORES-1:0] core_take_i,
  input logic [NUM_CORES-1:0] core_done_i,
  input alc_status_e          core_status_i,
  input logic                 watch_i,
  input logic                 prio_watch_i,

  // progress, for the simulation driver
  output logic [31:0] passed_o,
  output logic [31:0] written_o,
  output logic        watch_done_o
);

  localparam int unsigned CoreDepth = 2;
  localparam int unsigned RecordWidth = $clog2(3);
  localparam logic [ALC_LOG2SIZE_W-1:0] CringLog2Size = ALC_LOG2SIZE_W'(CRING_LOG2);

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  alc_ring_cfg_t  [ALC_NUM_RINGS-1:0] ring_cfg;
  alc_ring_stat_t [ALC_NUM_RINGS-1:0] ring_stat;
  logic           [ALC_NUM_RINGS-1:0] reads_pending;
  logic           [ALC_NUM_RINGS-1:0] ring_clear;
  alc_cring_cfg_t                     cring_cfg;
  logic           [   ALC_SLOT_W-1:0] cring_prod;
  logic                               cring_writing;
  logic                               cring_clear;

  // The registers refuse a new completion-ring size while a record write
  // is outstanding.
  assign cring_clear = cring_clear_i && (BOUND == 0) && !cring_writing;
  logic                               hold;
  logic                               cwerr_clear;
  alc_irq_event_t                     irq_event;
  alc_err_event_t                     err_event;
  logic                               prof_rd_valid;
  logic           [ALC_PROFILE_W+6:0] prof_rd_addr;
  logic                               prof_data_valid;
  logic                               rd_req_valid;
  logic                               rd_req_ready;
  alc_mem_req_t                       rd_req;
  logic                               rd_valid;
  logic                               rd_ready;
  alc_rd_beat_t                       rd_beat;
  logic                               wr_req_valid;
  logic                               wr_req_ready;
  logic                               wr_ready;
  alc_mem_req_t                       wr_req;
  logic                               wr_valid;
  alc_wr_beat_t                       wr_beat;
  logic                               wr_rsp_valid;
  logic                               wr_rsp_err;
  logic           [    NUM_CORES-1:0] disp_valid;
  logic           [    NUM_CORES-1:0] disp_ready;
  alc_job_ctx_t                       disp_ctx;
  logic           [    NUM_CORES-1:0] idle;
  logic           [    NUM_CORES-1:0] rec_valid;
  logic           [    NUM_CORES-1:0] rec_ready;
  alc_record_t    [    NUM_CORES-1:0] rec;
  logic           [ALC_NUM_RINGS-1:0] abort_ring;

  alc_jobq #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(ALC_ABS_MAX_COUPLES),
    .ADDR_WIDTH (40)
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .ring_cfg_i          (ring_cfg),
    .ring_stat_o         (ring_stat),
    .ring_reads_pending_o(reads_pending),
    .ring_clear_i        (ring_clear),
    .cring_cfg_i         (cring_cfg),
    .cring_prod_o        (cring_prod),
    .cring_writing_o     (cring_writing),
    .cring_clear_i       (cring_clear),
    .dispatch_hold_i     (hold),
    .cwerr_clear_i       (cwerr_clear),
    .irq_event_o         (irq_event),
    .err_event_o         (err_event),
    .prof_rd_valid_o     (prof_rd_valid),
    .prof_rd_ready_i     (prof_rd_ready_i),
    .prof_rd_addr_o      (prof_rd_addr),
    .prof_rd_data_valid_i(prof_data_valid),
    .prof_rd_data_i      (prof_rd_data_i),
    .prof_enabled_i      (prof_enabled_i),
    // verilator lint_off PINCONNECTEMPTY
    .prof_take_o         (),
    .prof_take_idx_o     (),
    .prof_drop_o         (),
    .prof_drop_idx_o     (),
    // verilator lint_on PINCONNECTEMPTY
    .rd_req_valid_o      (rd_req_valid),
    .rd_req_ready_i      (rd_req_ready),
    .rd_req_o            (rd_req),
    .rd_valid_i          (rd_valid),
    .rd_ready_o          (rd_ready),
    .rd_beat_i           (rd_beat),
    .wr_req_valid_o      (wr_req_valid),
    .wr_req_ready_i      (wr_req_ready),
    .wr_req_o            (wr_req),
    .wr_valid_o          (wr_valid),
    .wr_ready_i          (wr_ready),
    .wr_beat_o           (wr_beat),
    .wr_rsp_valid_i      (wr_rsp_valid),
    .wr_rsp_err_i        (wr_rsp_err),
    .disp_valid_o        (disp_valid),
    .disp_ready_i        (disp_ready),
    .disp_ctx_o          (disp_ctx),
    .idle_i              (idle),
    .rec_valid_i         (rec_valid),
    .rec_ready_o         (rec_ready),
    .rec_i               (rec),
    .abort_ring_o        (abort_ring)
  );

  `ALC_FV_RESET

  // ==========================================================================
  // Ring registers
  // ==========================================================================

  // A ring is resized only while it is disabled and has no read in flight,
  // as software must. An abort is cleared only by its own completion.
  logic [NUM_RINGS-1:0]                     enable_q;
  logic [NUM_RINGS-1:0]                     abort_q;
  logic [NUM_RINGS-1:0]                     clear_q;
  logic [NUM_RINGS-1:0][ALC_LOG2SIZE_W-1:0] log2size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q   <= '0;
      abort_q    <= '0;
      clear_q    <= '0;
      log2size_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
        clear_q[ring] <= 1'b0;
        if (irq_event.abort_done[ring]) begin
          abort_q[ring]  <= 1'b0;
          enable_q[ring] <= 1'b0;
        end else if (ring_resize_i[ring] && !enable_q[ring] && !reads_pending[ring] &&
                     !clear_q[ring]) begin
          clear_q[ring]    <= 1'b1;
          log2size_q[ring] <= ring_large_i[ring] ? ALC_LOG2SIZE_W'(2) : ALC_LOG2SIZE_W'(1);
        end else begin
          enable_q[ring] <= ring_enable_i[ring] && (log2size_q[ring] != '0);
          abort_q[ring]  <= abort_q[ring] || ring_abort_i[ring];
        end
      end
    end
  end

  always_comb begin
    ring_cfg   = '0;
    ring_clear = '0;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      ring_cfg[ring].base      = ALC_ADDR_W'(ring) << 12;
      ring_cfg[ring].log2size  = log2size_q[ring];
      ring_cfg[ring].prod      = ring_prod_i[ring];
      ring_cfg[ring].enable    = enable_q[ring];
      ring_cfg[ring].abort_req = abort_q[ring];
      ring_clear[ring]         = clear_q[ring];
    end
  end

  // The bound proof keeps the completion ring open and drained, so a record
  // never waits for software.
  always_comb begin
    cring_cfg          = '0;
    cring_cfg.base     = ALC_ADDR_W'(1) << 16;
    cring_cfg.log2size = CringLog2Size;
    cring_cfg.enable   = (BOUND != 0) || cring_enable_i;
    cring_cfg.cons     = (BOUND != 0) ? cring_prod : cring_cons_i;
  end

  assign hold        = dispatch_hold_i && (BOUND == 0);
  assign cwerr_clear = cwerr_clear_i || (BOUND != 0);

  // ==========================================================================
  // Memory
  // ==========================================================================

  // Each wait is forced to end after DELAY cycles when DELAY is set.
  function automatic logic due(input logic [WaitWidth-1:0] wait_cycles);
    return (DELAY != 0) && (wait_cycles >= WaitWidth'(DELAY));
  endfunction

  logic [          2:0] bursts_q;
  logic [          1:0] beat_q;
  logic [          4:0] prof_reads_q;
  logic                 wr_open_q;
  logic [WaitWidth-1:0] rd_req_wait_q;
  logic [WaitWidth-1:0] rd_wait_q;
  logic [WaitWidth-1:0] prof_wait_q;
  logic [WaitWidth-1:0] wr_req_wait_q;
  logic [WaitWidth-1:0] wr_wait_q;
  logic [WaitWidth-1:0] rsp_wait_q;

  assign rd_req_ready    = rd_req_ready_i || due(rd_req_wait_q);
  assign rd_valid        = (bursts_q != '0) && (rd_beat_i || due(rd_wait_q));
  assign rd_beat.data    = rd_data_i;
  assign rd_beat.last    = (beat_q == 2'd3);
  assign rd_beat.err     = rd_err_i;
  assign prof_data_valid = (prof_reads_q != '0) && (prof_data_i || due(prof_wait_q));
  assign wr_req_ready    = wr_req_ready_i || due(wr_req_wait_q);
  assign wr_ready        = wr_ready_i || due(wr_wait_q);
  assign wr_rsp_valid    = wr_open_q && (wr_rsp_i || due(rsp_wait_q));
  assign wr_rsp_err      = wr_rsp_err_i && (BOUND == 0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts_q      <= '0;
      beat_q        <= '0;
      prof_reads_q  <= '0;
      wr_open_q     <= 1'b0;
      rd_req_wait_q <= '0;
      rd_wait_q     <= '0;
      prof_wait_q   <= '0;
      wr_req_wait_q <= '0;
      wr_wait_q     <= '0;
      rsp_wait_q    <= '0;
    end else begin
      bursts_q <= bursts_q + 3'(rd_req_valid && rd_req_ready) -
                  3'(rd_valid && rd_ready && rd_beat.last);
      if (rd_valid && rd_ready) begin
        beat_q <= beat_q + 1'b1;
      end
      prof_reads_q <= prof_reads_q + 5'(prof_rd_valid && prof_rd_ready_i) - 5'(prof_data_valid);
      if (wr_valid && wr_ready) begin
        wr_open_q <= 1'b1;
      end else if (wr_rsp_valid) begin
        wr_open_q <= 1'b0;
      end

      rd_req_wait_q <= (rd_req_valid && !rd_req_ready) ? rd_req_wait_q + 1'b1 : '0;
      rd_wait_q     <= ((bursts_q != '0) && !rd_valid) ? rd_wait_q + 1'b1 : '0;
      prof_wait_q   <= ((prof_reads_q != '0) && !prof_data_valid) ? prof_wait_q + 1'b1 : '0;
      wr_req_wait_q <= (wr_req_valid && !wr_req_ready) ? wr_req_wait_q + 1'b1 : '0;
      wr_wait_q     <= (wr_valid && !wr_ready) ? wr_wait_q + 1'b1 : '0;
      rsp_wait_q    <= (wr_open_q && !wr_rsp_valid) ? rsp_wait_q + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Cores
  // ==========================================================================

  // Every core holds two jobs and answers them in dispatch order with the
  // ring and slot of the job. One dispatched job can be marked as watched.
  // Behind the port registers a ready core stays ready until a job arrives,
  // as a core with a FREE half does, and a job of an aborting ring whose
  // record is not yet offered ends with ABORTED.
  typedef struct packed {
    logic                  watched;
    logic [ALC_RING_W-1:0] ring;
    logic [ALC_SLOT_W-1:0] slot;
    logic [ALC_TAG_W-1:0]  tag;
    alc_status_e           status;
  } job_t;

  logic         [NUM_CORES-1:0]                    core_valid;
  logic         [NUM_CORES-1:0]                    core_ready;
  alc_job_ctx_t [NUM_CORES-1:0]                    core_ctx;
  logic         [NUM_CORES-1:0]                    core_watch;
  logic         [NUM_CORES-1:0]                    core_idle;
  logic         [NUM_CORES-1:0]                    core_busy;
  logic         [NUM_CORES-1:0]                    core_rec_valid;
  logic         [NUM_CORES-1:0]                    core_rec_ready;
  alc_record_t  [NUM_CORES-1:0]                    core_rec;
  logic         [NUM_CORES-1:0]                    core_rec_watch;
  logic         [NUM_CORES-1:0][ALC_NUM_RINGS-1:0] core_abort;
  logic         [NUM_CORES-1:0]                    rec_watch;

  job_t [NUM_CORES-1:0][CoreDepth-1:0] jobs_q;
  job_t [NUM_CORES-1:0][CoreDepth-1:0] jobs_d;
  logic [NUM_CORES-1:0][          1:0] held_q;
  logic [NUM_CORES-1:0][WaitWidth-1:0] core_wait_q;
  logic [NUM_CORES-1:0]                offered_q;
  logic [NUM_CORES-1:0]                armed_q;
  logic                                watching_q;
  logic                                dispatch;
  logic                                watch_start;

  assign dispatch    = |(disp_valid & disp_ready);
  assign watch_start = dispatch && watch_i && !watching_q;

  logic [NUM_CORES-1:0]      core_pop;
  logic [NUM_CORES-1:0]      core_push;
  logic [NUM_CORES-1:0][1:0] core_slot;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_ready[core]      = (core_take_i[core] || armed_q[core]) &&
                              (held_q[core] != 2'(CoreDepth));
      core_idle[core]       = (held_q[core] == '0);
      core_busy[core]       = (held_q[core] != '0);
      core_rec_valid[core]  = (held_q[core] != '0) &&
                              (offered_q[core] || core_done_i[core] || due(core_wait_q[core]));
      core_rec[core]        = '0;
      core_rec[core].tag    = jobs_q[core][0].tag;
      core_rec[core].status = jobs_q[core][0].status;
      core_rec[core].ring   = jobs_q[core][0].ring;
      core_rec[core].slot   = jobs_q[core][0].slot;
      core_rec_watch[core]  = jobs_q[core][0].watched;
    end
  end

  assign core_pop  = core_rec_valid & core_rec_ready;
  assign core_push = core_valid & core_ready;

  always_comb begin
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      core_slot[core] = held_q[core] - 2'(core_pop[core]);
      jobs_d[core]    = jobs_q[core];
      for (int unsigned entry = 0; entry < CoreDepth; entry++) begin
        if ((entry < int'(held_q[core])) && core_abort[core][jobs_q[core][entry].ring] &&
            !((entry == 0) && core_rec_valid[core])) begin
          jobs_d[core][entry].status = ALC_ST_ABORTED;
        end
      end
      if (core_pop[core]) begin
        jobs_d[core][0] = jobs_d[core][1];
      end
      if (core_push[core]) begin
        jobs_d[core][core_slot[core][0]].watched = core_watch[core];
        jobs_d[core][core_slot[core][0]].ring    = core_ctx[core].ring;
        jobs_d[core][core_slot[core][0]].slot    = core_ctx[core].slot;
        jobs_d[core][core_slot[core][0]].tag     = core_ctx[core].tag;
        jobs_d[core][core_slot[core][0]].status  = core_status_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q      <= '0;
      held_q      <= '0;
      core_wait_q <= '0;
      offered_q   <= '0;
      armed_q     <= '0;
    end else begin
      jobs_q <= jobs_d;
      for (int unsigned core = 0; core < NUM_CORES; core++) begin
        held_q[core]      <= core_slot[core] + 2'(core_push[core]);
        offered_q[core]   <= core_rec_valid[core] && !core_rec_ready[core];
        armed_q[core]     <= (PORTS != 0) && core_ready[core] && !core_push[core];
        core_wait_q[core] <= ((held_q[core] != '0) && !core_pop[core]) ?
                             core_wait_q[core] + 1'b1 : '0;
      end
    end
  end

  // ==========================================================================
  // Ports between alc_shared and the slices
  // ==========================================================================

  // With PORTS set, every core sits behind the dispatch and status registers
  // of alc_shared, its record buffer in alc_shared and a slice model with
  // the registers of the slice promise. The watched flag rides beside each
  // job and record as one more payload bit.
  localparam int unsigned PortSpots  = (PORTS != 0) ? 1 + 5 * NUM_CORES : 1;
  localparam int unsigned RecordBits = $bits(alc_record_t);

  logic [PortSpots-1:0]                 port_valid;
  logic [PortSpots-1:0][ALC_RING_W-1:0] port_ring;
  logic [PortSpots-1:0][ALC_SLOT_W-1:0] port_slot;

  if (PORTS != 0) begin : g_ports
    logic         [    NUM_CORES-1:0] slice_valid;
    logic         [    NUM_CORES-1:0] slice_ready;
    alc_job_ctx_t                     slice_ctx;
    logic         [    NUM_CORES-1:0] slice_idle;
    logic         [    NUM_CORES-1:0] slice_busy;
    logic         [ALC_NUM_RINGS-1:0] slice_abort;
    logic         [    NUM_CORES-1:0] slice_rec_valid;
    logic         [    NUM_CORES-1:0] slice_rec_ready;
    alc_record_t  [    NUM_CORES-1:0] slice_rec;
    logic         [    NUM_CORES-1:0] slice_rec_watch;
    logic                             sent_watch_q;

    alc_shared_disp #(
      .NUM_CORES(NUM_CORES)
    ) u_disp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .jobq_valid_i(disp_valid),
      .jobq_ready_o(disp_ready),
      .jobq_ctx_i  (disp_ctx),
      .jobq_idle_o (idle),
      // verilator lint_off PINCONNECTEMPTY
      .core_busy_o (),
      // verilator lint_on PINCONNECTEMPTY
      .abort_ring_i(abort_ring),
      .disp_valid_o(slice_valid),
      .disp_ready_i(slice_ready),
      .disp_ctx_o  (slice_ctx),
      .idle_i      (slice_idle),
      .busy_i      (slice_busy),
      .abort_ring_o(slice_abort)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sent_watch_q <= 1'b0;
      end else begin
        sent_watch_q <= watch_start;
      end
    end

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      alc_fv_jobq_slice u_slice (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .disp_valid_i     (slice_valid[core]),
        .disp_ready_o     (slice_ready[core]),
        .disp_ctx_i       (slice_ctx),
        .disp_watch_i     (sent_watch_q),
        .idle_o           (slice_idle[core]),
        .busy_o           (slice_busy[core]),
        .rec_valid_o      (slice_rec_valid[core]),
        .rec_ready_i      (slice_rec_ready[core]),
        .rec_o            (slice_rec[core]),
        .rec_watch_o      (slice_rec_watch[core]),
        .abort_ring_i     (slice_abort),
        .core_valid_o     (core_valid[core]),
        .core_ready_i     (core_ready[core]),
        .core_ctx_o       (core_ctx[core]),
        .core_watch_o     (core_watch[core]),
        .core_idle_i      (core_idle[core]),
        .core_busy_i      (core_busy[core]),
        .core_rec_valid_i (core_rec_valid[core]),
        .core_rec_ready_o (core_rec_ready[core]),
        .core_rec_i       (core_rec[core]),
        .core_rec_watch_i (core_rec_watch[core]),
        .core_abort_ring_o(core_abort[core])
      );

      alc_skid #(
        .WIDTH(RecordBits + 1)
      ) u_rec_skid (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (slice_rec_valid[core]),
        .in_ready_o (slice_rec_ready[core]),
        .in_data_i  ({slice_rec_watch[core], slice_rec[core]}),
        .out_valid_o(rec_valid[core]),
        .out_ready_i(rec_ready[core]),
        .out_data_o ({rec_watch[core], rec[core]})
      );

      // census spots of the dispatch register and of both record buffers
      localparam int unsigned Spot = 1 + 5 * core;

      alc_record_t slice_out;
      alc_record_t slice_skid;
      alc_record_t shared_out;
      alc_record_t shared_skid;

      assign slice_out   = alc_record_t'(u_slice.u_rec_skid.out_data_q[RecordBits-1:0]);
      assign slice_skid  = alc_record_t'(u_slice.u_rec_skid.skid_data_q[RecordBits-1:0]);
      assign shared_out  = alc_record_t'(u_rec_skid.out_data_q[RecordBits-1:0]);
      assign shared_skid = alc_record_t'(u_rec_skid.skid_data_q[RecordBits-1:0]);

      assign port_valid[Spot]   = u_slice.disp_valid_q;
      assign port_ring[Spot]    = u_slice.disp_ctx_q.ring;
      assign port_slot[Spot]    = u_slice.disp_ctx_q.slot;
      assign port_valid[Spot+1] = u_slice.u_rec_skid.out_valid_q;
      assign port_ring[Spot+1]  = slice_out.ring;
      assign port_slot[Spot+1]  = slice_out.slot;
      assign port_valid[Spot+2] = u_slice.u_rec_skid.skid_valid_q;
      assign port_ring[Spot+2]  = slice_skid.ring;
      assign port_slot[Spot+2]  = slice_skid.slot;
      assign port_valid[Spot+3] = u_rec_skid.out_valid_q;
      assign port_ring[Spot+3]  = shared_out.ring;
      assign port_slot[Spot+3]  = shared_out.slot;
      assign port_valid[Spot+4] = u_rec_skid.skid_valid_q;
      assign port_ring[Spot+4]  = shared_skid.ring;
      assign port_slot[Spot+4]  = shared_skid.slot;

      // The copy of the slice ready that alc_jobq acts on is true unless a
      // job was sent in the two cycles before. A ready slice or a job in the
      // dispatch register has a core that takes the job in the next cycle,
      // and each record buffer fills its output register first.
      logic promise_ok;
      logic buffers_ok;

      assign promise_ok =
          (!u_slice.disp_ready_q ||
           (!u_slice.disp_valid_q && armed_q[core] && (held_q[core] != 2'(CoreDepth)))) &&
          (!u_slice.disp_valid_q ||
           (!u_slice.disp_ready_q && armed_q[core] && (held_q[core] != 2'(CoreDepth)))) &&
          (!u_disp.disp_sent_q[core] || !u_slice.disp_ready_q) &&
          (!u_disp.disp_ready_q[core] || u_disp.disp_sent_q[core] || u_slice.disp_ready_q);
      assign buffers_ok =
          (!u_slice.u_rec_skid.skid_valid_q ||
           (u_slice.u_rec_skid.out_valid_q && !u_slice.u_rec_skid.in_ready_q)) &&
          (!u_rec_skid.skid_valid_q || (u_rec_skid.out_valid_q && !u_rec_skid.in_ready_q));

      `ALC_ASSERT(a_fv_port_promise, promise_ok)
      `ALC_ASSERT(a_fv_port_buffers, buffers_ok)
    end

    // The send checks of alc_shared_disp keep their own copy of the sends.
    `ALC_ASSERT(a_fv_port_checks, (u_disp.check_last_q == u_disp.disp_sent_q) &&
                                  (u_disp.check_pending_q == u_disp.disp_sent_q))

    // the job between the dispatch flops of alc_shared and the slice
    assign port_valid[0] = |slice_valid;
    assign port_ring[0]  = slice_ctx.ring;
    assign port_slot[0]  = slice_ctx.slot;
  end else begin : g_direct
    assign core_valid     = disp_valid;
    assign disp_ready     = core_ready;
    assign idle           = core_idle;
    assign rec_valid      = core_rec_valid;
    assign core_rec_ready = rec_ready;
    assign rec            = core_rec;
    assign rec_watch      = core_rec_watch;
    assign core_abort     = '0;
    assign port_valid     = '0;
    assign port_ring      = '0;
    assign port_slot      = '0;

    for (genvar core = 0; core < NUM_CORES; core++) begin : g_core
      assign core_ctx[core]   = disp_ctx;
      assign core_watch[core] = watch_start;
    end
  end

  // ==========================================================================
  // Shadow counters
  // ==========================================================================

  // Passes are counted where the consumer index moves and records where the
  // completion ring write is answered without error. A ring resize restarts
  // its slots while older jobs are in flight, so a count is wide enough for
  // every job in flight to share one ring and slot.
  typedef logic [NUM_RINGS-1:0][NumSlots-1:0][CountWidth-1:0] count_t;

  count_t      open_q;
  logic [31:0] passed_q;
  logic [31:0] written_q;
  logic        pass;
  logic        written;
  logic [ALC_RING_W-1:0] pass_ring;
  logic [ALC_SLOT_W-1:0] pass_slot;
  alc_record_t record;

  assign pass      = |u_dut.u_fetch.queue_push;
  assign pass_ring = u_dut.u_fetch.order_head.ring;
  assign pass_slot = u_dut.u_fetch.order_head.slot;
  assign written   = wr_rsp_valid && !wr_rsp_err;
  assign record    = alc_record_t'(wr_beat.data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      passed_q  <= '0;
      written_q <= '0;
    end else begin
      for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
        for (int unsigned slot = 0; slot < NumSlots; slot++) begin
          open_q[ring][slot] <= open_q[ring][slot] +
              CountWidth'(pass && (pass_ring == ALC_RING_W'(ring)) &&
                          (pass_slot == ALC_SLOT_W'(slot))) -
              CountWidth'(written && (record.ring == ALC_RING_W'(ring)) &&
                          (record.slot == ALC_SLOT_W'(slot)));
        end
      end
      passed_q  <= passed_q + 32'(pass);
      written_q <= written_q + 32'(written);
    end
  end

  assign passed_o  = passed_q;
  assign written_o = written_q;

  // ==========================================================================
  // Exactly once
  // ==========================================================================

  logic open_any;
  logic empty;
  logic record_open;

  always_comb begin
    open_any = 1'b0;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        open_any = open_any || (open_q[ring][slot] != '0);
      end
    end
    record_open = (int'(record.ring) < NUM_RINGS) && (record.slot < ALC_SLOT_W'(NumSlots)) &&
                  (open_q[record.ring[0]][record.slot[SlotBits-1:0]] != '0);
  end

  // nothing left anywhere between the consumer index and the record ring
  assign empty = (u_dut.u_fetch.queued == '0) && (u_dut.u_valid.state_q == 3'd0) &&
                 !u_dut.held_valid_q && (u_dut.u_cmpl.u_rec_fifo.count_q == '0) &&
                 (held_q == '0) && (port_valid == '0);

  `ALC_ASSERT(a_fv_pass_slot, !pass || (int'(pass_ring) < NUM_RINGS &&
                                        pass_slot < ALC_SLOT_W'(NumSlots)))
  `ALC_ASSERT(a_fv_no_stray_record, !written || record_open)
  `ALC_ASSERT(a_fv_no_overflow, !pass || (open_q[pass_ring[0]][pass_slot[SlotBits-1:0]] !=
                                          '1))
  `ALC_ASSERT(a_fv_none_lost, !empty || !open_any)
  `ALC_ASSERT(a_fv_count_order, written_q <= passed_q)

  // ==========================================================================
  // Job census
  // ==========================================================================

  // Every passed job sits in exactly one spot between the fetch queues and
  // the record ring writer. The census counts them by ring and slot and must
  // match the shadow counters, which makes the exactly-once checks
  // inductive. The sizes below are those of alc_jobq_fetch at four reads,
  // alc_jobq_cmpl at a one-record queue and the job counters of alc_jobq.
  localparam int unsigned ReadDepth   = 4;
  localparam int unsigned NumBuffers  = ReadDepth + ALC_NUM_RINGS - 1;
  localparam int unsigned BufferWidth = $clog2(NumBuffers);
  localparam int unsigned QueueWidth  = $clog2(NumBuffers + 1);
  localparam int unsigned RecDepth    = 1;
  localparam int unsigned QueueSpots  = ALC_NUM_RINGS * NumBuffers;
  localparam int unsigned LaterSpots  = 2 + NUM_CORES * CoreDepth + RecDepth;
  localparam int unsigned PortCensus  = (PORTS != 0) ? PortSpots : 0;
  localparam int unsigned NumSpots    = QueueSpots + LaterSpots + PortCensus;
  localparam int unsigned JobsWidth   = $clog2((2 + 4) * NUM_CORES + 9);

  typedef struct packed {
    logic [ALC_RING_W-1:0]  ring;
    logic [BufferWidth-1:0] index;
  } order_t;

  typedef struct packed {
    logic [ALC_SLOT_W-1:0] slot;
    logic [ALC_RING_W-1:0] ring;
    alc_status_e           status;
    logic [ALC_TAG_W-1:0]  tag;
  } stored_key_t;

  // fetch state
  order_t [    ReadDepth-1:0]                                  order_mem;
  logic   [              1:0]                                  order_rd;
  logic   [              1:0]                                  order_wr;
  logic   [              2:0]                                  order_count;
  logic   [ALC_NUM_RINGS-1:0][NumBuffers-1:0][BufferWidth-1:0] queue_mem;
  logic   [ALC_NUM_RINGS-1:0][             BufferWidth-1:0]    queue_rd;
  logic   [ALC_NUM_RINGS-1:0][             BufferWidth-1:0]    queue_wr;
  logic   [ALC_NUM_RINGS-1:0][              QueueWidth-1:0]    queue_count;
  logic   [   NumBuffers-1:0][              ALC_SLOT_W-1:0]    entry_slot;
  logic   [   NumBuffers-1:0]                                  used;

  assign order_mem   = u_dut.u_fetch.u_order_fifo.mem_q;
  assign order_rd    = u_dut.u_fetch.u_order_fifo.rd_ptr_q;
  assign order_wr    = u_dut.u_fetch.u_order_fifo.wr_ptr_q;
  assign order_count = u_dut.u_fetch.u_order_fifo.count_q;
  assign entry_slot  = u_dut.u_fetch.entry_slot_q;
  assign used        = u_dut.u_fetch.used_q;

  for (genvar ring = 0; ring < ALC_NUM_RINGS; ring++) begin : g_queue_view
    assign queue_mem[ring]   = u_dut.u_fetch.g_queue[ring].u_queue.mem_q;
    assign queue_rd[ring]    = u_dut.u_fetch.g_queue[ring].u_queue.rd_ptr_q;
    assign queue_wr[ring]    = u_dut.u_fetch.g_queue[ring].u_queue.wr_ptr_q;
    assign queue_count[ring] = u_dut.u_fetch.g_queue[ring].u_queue.count_q;
  end

  // record queue state
  stored_key_t [RecDepth-1:0] rec_key;
  logic                       rec_rd;
  logic                       rec_wr;
  logic                       rec_count;
  logic [1:0]                 writer_state;

  for (genvar entry = 0; entry < RecDepth; entry++) begin : g_rec_view
    assign rec_key[entry] =
        stored_key_t'(u_dut.u_cmpl.u_rec_fifo.mem_q[entry][$bits(stored_key_t)-1:0]);
  end

  assign rec_rd       = u_dut.u_cmpl.u_rec_fifo.rd_ptr_q;
  assign rec_wr       = u_dut.u_cmpl.u_rec_fifo.wr_ptr_q;
  assign rec_count    = u_dut.u_cmpl.u_rec_fifo.count_q;
  assign writer_state = u_dut.u_cmpl.state_q;

  // Entries are taken by storage position, not by age, so a push or a pop
  // changes the census at one position only.
  function automatic logic held_entry(input int unsigned position, input int unsigned read,
                                      input int unsigned count, input int unsigned depth);
    int unsigned distance;
    distance = (position >= read) ? position - read : position + depth - read;
    return distance < count;
  endfunction

  // spots, queue entries first
  logic [NumSpots-1:0]                 spot_valid;
  logic [NumSpots-1:0][ALC_RING_W-1:0] spot_ring;
  logic [NumSpots-1:0][ALC_SLOT_W-1:0] spot_slot;

  always_comb begin
    int unsigned spot;
    int unsigned index;
    spot_valid = '0;
    spot_ring  = '0;
    spot_slot  = '0;

    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      for (int unsigned position = 0; position < NumBuffers; position++) begin
        spot  = ring * NumBuffers + position;
        index = int'(queue_mem[ring][position]);
        spot_valid[spot] = held_entry(position, int'(queue_rd[ring]), int'(queue_count[ring]),
                                      NumBuffers);
        spot_ring[spot]  = ALC_RING_W'(ring);
        spot_slot[spot]  = (index < NumBuffers) ? entry_slot[index] : '1;
      end
    end

    spot = QueueSpots;
    spot_valid[spot] = (u_dut.u_valid.state_q != 3'd0);
    spot_ring[spot]  = u_dut.u_valid.ctx_q.ring;
    spot_slot[spot]  = u_dut.u_valid.ctx_q.slot;

    spot = spot + 1;
    spot_valid[spot] = u_dut.held_valid_q;
    spot_ring[spot]  = u_dut.held_q.ring;
    spot_slot[spot]  = u_dut.held_q.slot;

    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      for (int unsigned entry = 0; entry < CoreDepth; entry++) begin
        spot = QueueSpots + 2 + core * CoreDepth + entry;
        spot_valid[spot] = (entry < int'(held_q[core]));
        spot_ring[spot]  = jobs_q[core][entry].ring;
        spot_slot[spot]  = jobs_q[core][entry].slot;
      end
    end

    for (int unsigned position = 0; position < RecDepth; position++) begin
      spot = QueueSpots + 2 + NUM_CORES * CoreDepth + position;
      spot_valid[spot] = held_entry(position, int'(rec_rd), int'(rec_count), RecDepth);
      spot_ring[spot]  = rec_key[position].ring;
      spot_slot[spot]  = rec_key[position].slot;
    end

    for (int unsigned position = 0; position < PortCensus; position++) begin
      spot = QueueSpots + LaterSpots + position;
      spot_valid[spot] = port_valid[position];
      spot_ring[spot]  = port_ring[position];
      spot_slot[spot]  = port_slot[position];
    end
  end

  // counts by key and by ring
  count_t                                   census;
  logic                                     stray;
  logic [ALC_NUM_RINGS-1:0][JobsWidth-1:0]  ring_census;
  logic [CountWidth-1:0]                    open_total;

  always_comb begin
    census      = '0;
    stray       = 1'b0;
    ring_census = '0;
    open_total  = '0;
    for (int unsigned spot = 0; spot < NumSpots; spot++) begin
      if (spot_valid[spot]) begin
        if ((int'(spot_ring[spot]) >= NUM_RINGS) ||
            (spot_slot[spot] >= ALC_SLOT_W'(NumSlots))) begin
          stray = 1'b1;
        end
        for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
          for (int unsigned slot = 0; slot < NumSlots; slot++) begin
            if ((spot_ring[spot] == ALC_RING_W'(ring)) &&
                (spot_slot[spot] == ALC_SLOT_W'(slot))) begin
              census[ring][slot] = census[ring][slot] + 1'b1;
            end
          end
        end
        if (spot >= QueueSpots) begin
          ring_census[spot_ring[spot]] = ring_census[spot_ring[spot]] + 1'b1;
        end
      end
    end
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      for (int unsigned slot = 0; slot < NumSlots; slot++) begin
        open_total = open_total + open_q[ring][slot];
      end
    end
  end

  // Buffers named by reads in flight, by queue entries or by the address
  // beats of a taken descriptor. Every buffer has at most one holder, checked
  // pairwise to keep the proof free of sums.
  localparam int unsigned HolderSpots = ReadDepth + QueueSpots + 1;
  localparam int unsigned HolderWidth = $clog2(HolderSpots + 1);

  logic [HolderSpots-1:0]                  holder_valid;
  logic [HolderSpots-1:0][BufferWidth-1:0] holder_index;
  logic [NumBuffers-1:0]                   held_buffer;
  logic                                    bad_index;
  logic                                    shared_buffer;
  logic [HolderWidth-1:0]                  buffers_held;

  always_comb begin
    for (int unsigned position = 0; position < ReadDepth; position++) begin
      holder_valid[position] = held_entry(position, int'(order_rd), int'(order_count), ReadDepth);
      holder_index[position] = order_mem[position].index;
    end
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      for (int unsigned position = 0; position < NumBuffers; position++) begin
        holder_valid[ReadDepth+ring*NumBuffers+position] = spot_valid[ring*NumBuffers+position];
        holder_index[ReadDepth+ring*NumBuffers+position] = queue_mem[ring][position];
      end
    end
    holder_valid[HolderSpots-1] = u_dut.u_fetch.stream_q;
    holder_index[HolderSpots-1] = u_dut.u_fetch.stream_index_q;

    held_buffer   = '0;
    bad_index     = 1'b0;
    shared_buffer = 1'b0;
    for (int unsigned first = 0; first < HolderSpots; first++) begin
      if (holder_valid[first]) begin
        if (int'(holder_index[first]) >= NumBuffers) begin
          bad_index = 1'b1;
        end
        for (int unsigned buffer = 0; buffer < NumBuffers; buffer++) begin
          if (int'(holder_index[first]) == buffer) begin
            held_buffer[buffer] = 1'b1;
          end
        end
        for (int unsigned second = first + 1; second < HolderSpots; second++) begin
          if (holder_valid[second] && (holder_index[first] == holder_index[second])) begin
            shared_buffer = 1'b1;
          end
        end
      end
    end

    buffers_held = HolderWidth'(order_count) + HolderWidth'(u_dut.u_fetch.stream_q);
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      buffers_held = buffers_held + HolderWidth'(queue_count[ring]);
    end
  end

  // reads in flight, in request order
  logic order_keys_ok;
  logic indices_ok;

  always_comb begin
    order_keys_ok = 1'b1;
    for (int unsigned position = 0; position < ReadDepth; position++) begin
      if (held_entry(position, int'(order_rd), int'(order_count), ReadDepth) &&
          (int'(order_mem[position].ring) >= NUM_RINGS)) begin
        order_keys_ok = 1'b0;
      end
    end
    indices_ok = 1'b1;
    for (int unsigned ring = 0; ring < NUM_RINGS; ring++) begin
      if ((u_dut.u_fetch.fetch_q[ring] >= ALC_SLOT_W'(NumSlots)) ||
          (u_dut.u_fetch.cons_q[ring] >= ALC_SLOT_W'(NumSlots)) ||
          (log2size_q[ring] > ALC_LOG2SIZE_W'(2))) begin
        indices_ok = 1'b0;
      end
    end
  end

  // FIFO pointers
  logic pointers_ok;

  always_comb begin
    int unsigned position;
    pointers_ok = (order_count <= 3'(ReadDepth)) && (order_wr == order_rd + order_count[1:0]) &&
                  (rec_rd == '0) && (rec_wr == '0);
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      position = int'(queue_rd[ring]) + int'(queue_count[ring]);
      if (position >= NumBuffers) begin
        position = position - NumBuffers;
      end
      if ((int'(queue_rd[ring]) >= NumBuffers) || (int'(queue_wr[ring]) != position)) begin
        pointers_ok = 1'b0;
      end
    end
  end

  // pending aborts
  logic aborts_ok;

  always_comb begin
    aborts_ok = 1'b1;
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      if (u_dut.abort_done_q[ring] && (u_dut.ring_jobs_q[ring] != '0)) begin
        aborts_ok = 1'b0;
      end
    end
  end

  // core models
  logic cores_ok;

  always_comb begin
    cores_ok = 1'b1;
    for (int unsigned core = 0; core < NUM_CORES; core++) begin
      if (held_q[core] > 2'(CoreDepth)) begin
        cores_ok = 1'b0;
      end
    end
  end

  // The registered pick of the fetch stage is one cycle old. In the cycle
  // after a take it still names the taken buffer, which is then held by the
  // address beats and no longer queued.
  logic [ ALC_RING_W-1:0] offer_ring;
  logic [BufferWidth-1:0] offer_index;
  logic                   offer_streamed;

  assign offer_ring     = u_dut.u_fetch.sel_ring_q;
  assign offer_index    = u_dut.u_fetch.sel_index_q;
  assign offer_streamed = u_dut.u_fetch.stream_q && (u_dut.u_fetch.stream_index_q == offer_index);

  `ALC_ASSERT(a_fv_census_keys, (census == open_q) && !stray)
  `ALC_ASSERT(a_fv_census_rings, ring_census == u_dut.ring_jobs_q)
  `ALC_ASSERT(a_fv_census_total, (passed_q - written_q) == 32'(open_total))
  `ALC_ASSERT(a_fv_census_buffers, !bad_index && !shared_buffer && (held_buffer == used) &&
                                   (buffers_held + HolderWidth'(u_dut.u_fetch.free_count) ==
                                    HolderWidth'(NumBuffers)))
  `ALC_ASSERT(a_fv_census_offer, !(u_dut.u_fetch.sel_valid_q && used[offer_index]) ||
                                 offer_streamed ||
                                 ((queue_count[offer_ring] != '0) &&
                                  (queue_mem[offer_ring][queue_rd[offer_ring]] == offer_index)))
  `ALC_ASSERT(a_fv_census_pointers, pointers_ok)
  `ALC_ASSERT(a_fv_census_indices, order_keys_ok && indices_ok)
  `ALC_ASSERT(a_fv_census_reads,
              (4'(order_count) == 4'(bursts_q) + 4'(u_dut.u_fetch.req_valid_q)) &&
              (u_dut.u_fetch.beat_q == beat_q))
  `ALC_ASSERT(a_fv_census_valid, u_dut.u_valid.state_q <= 3'd4)
  `ALC_ASSERT(a_fv_census_writer, ((writer_state == 2'd0) || (rec_count != '0)) &&
                                  (wr_open_q == (writer_state == 2'd3)))
  `ALC_ASSERT(a_fv_census_local, !u_dut.local_pending_q ||
                                 (u_dut.local_held_q ? u_dut.held_aborted : u_dut.rej_valid))
  `ALC_ASSERT(a_fv_census_aborts, aborts_ok)
  `ALC_ASSERT(a_fv_census_cores, cores_ok)

  // ==========================================================================
  // Job bound
  // ==========================================================================

  // The watched record is followed into the record queue by its position,
  // which drops by one with every record written ahead of it.
  logic [AgeWidth-1:0]    age_q;
  logic                   queued_q;
  logic [RecordWidth-1:0] position_q;
  logic                   watch_push;
  logic                   watch_done_q;
  logic [ALC_RING_W-1:0]  watch_ring_q;
  logic [ALC_SLOT_W-1:0]  watch_slot_q;

  assign watch_push = |(rec_valid & rec_ready & rec_watch);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q   <= 1'b0;
      watch_done_q <= 1'b0;
      queued_q     <= 1'b0;
      position_q   <= '0;
      age_q        <= '0;
    end else begin
      if (watch_start) begin
        watching_q   <= 1'b1;
        age_q        <= '0;
      end else if (watching_q && (age_q != '1)) begin
        age_q <= age_q + 1'b1;
      end
      if (watch_push) begin
        queued_q   <= 1'b1;
        position_q <= RecordWidth'(u_dut.u_cmpl.u_rec_fifo.count_q) - RecordWidth'(written);
      end else if (queued_q && written) begin
        if (position_q == '0) begin
          queued_q     <= 1'b0;
          watching_q   <= 1'b0;
          watch_done_q <= 1'b1;
        end else begin
          position_q <= position_q - 1'b1;
        end
      end
    end
  end

  assign watch_done_o = watch_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_ring_q <= '0;
      watch_slot_q <= '0;
    end else if (watch_start) begin
      watch_ring_q <= disp_ctx.ring;
      watch_slot_q <= disp_ctx.slot;
    end
  end

  `ALC_ASSERT(a_fv_watch_record, !(queued_q && written && position_q == '0) ||
                                 (record.ring == watch_ring_q &&
                                  record.slot == watch_slot_q))
  `ALC_ASSERT(a_fv_job_bound, (BOUND == 0) || !watching_q || (age_q < AgeWidth'(BOUND)))

  // The bound proof may cut the fetch and validation stages loose. Their
  // outputs then keep only the handshake that the real stages keep.
  if (BOUND != 0) begin : g_stage_hold
    logic                  job_stall_q;
    logic                  rej_stall_q;
    logic [ALC_RING_W-1:0] job_ring_q;
    logic [ALC_SLOT_W-1:0] job_slot_q;
    logic [ ALC_TAG_W-1:0] job_tag_q;
    alc_record_t           rej_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        job_stall_q <= 1'b0;
        rej_stall_q <= 1'b0;
        job_ring_q  <= '0;
        job_slot_q  <= '0;
        job_tag_q   <= '0;
        rej_q       <= '0;
      end else begin
        job_stall_q <= u_dut.job_valid && !u_dut.job_ready;
        rej_stall_q <= u_dut.rej_valid && !u_dut.rej_ready;
        job_ring_q  <= u_dut.job.ring;
        job_slot_q  <= u_dut.job.slot;
        job_tag_q   <= u_dut.job.tag;
        rej_q       <= u_dut.rej;
      end
    end

    `ALC_ASSUME(m_fv_job_hold, job_stall_q,
                u_dut.job_valid && (u_dut.job.ring == job_ring_q) &&
                (u_dut.job.slot == job_slot_q) && (u_dut.job.tag == job_tag_q))
    `ALC_ASSUME(m_fv_rej_hold, rej_stall_q, u_dut.rej_valid && (u_dut.rej == rej_q))
  end

  // ==========================================================================
  // Ring priority
  // ==========================================================================

  // A passed descriptor is followed by its buffer through the ring queue,
  // then through validation and the held place until it is dispatched or
  // completes without dispatch. Dispatches of higher rings in the cycles
  // after its pass are counted. Every buffer, the validation stage and the
  // held place carry a flag that marks a descriptor passed after the
  // watched one. The flags are cleared when a watch starts, so the replay
  // can watch one descriptor after another.
  typedef enum logic [2:0] {
    PRIO_IDLE,
    PRIO_QUEUED,
    PRIO_VALID,
    PRIO_HELD
  } prio_state_e;

  prio_state_e            prio_state_q;
  logic [ ALC_RING_W-1:0] prio_ring_q;
  logic [BufferWidth-1:0] prio_index_q;
  logic [            1:0] prio_count_q;
  logic                   prio_first_q;
  logic [ NumBuffers-1:0] young_q;
  logic                   valid_young_q;
  logic                   held_young_q;

  logic                   prio_watching;
  logic                   prio_start;
  logic [BufferWidth-1:0] pass_index;
  logic                   desc_take;
  logic [BufferWidth-1:0] take_index;
  logic                   validating;
  logic                   job_move;
  logic                   job_direct;
  logic                   held_local;
  logic                   rej_done;
  logic                   own_dispatch;
  logic                   other_dispatch;
  logic                   dispatch_young;

  assign prio_watching = (prio_state_q == PRIO_QUEUED) || (prio_state_q == PRIO_VALID) ||
                         (prio_state_q == PRIO_HELD);
  assign prio_start    = pass && prio_watch_i && (prio_state_q == PRIO_IDLE);
  assign pass_index    = u_dut.u_fetch.order_head.index;
  assign desc_take     = u_dut.u_fetch.take;
  assign take_index    = u_dut.u_fetch.sel_index_q;
  assign validating    = (u_dut.u_valid.state_q != 3'd0);
  assign job_move      = u_dut.job_valid && u_dut.job_ready;
  assign job_direct    = dispatch && u_dut.direct;
  assign held_local    = u_dut.local_held && u_dut.local_ready;
  assign rej_done      = u_dut.rej_valid && u_dut.rej_ready;

  assign own_dispatch   = ((prio_state_q == PRIO_VALID) && job_direct) ||
                          ((prio_state_q == PRIO_HELD) && dispatch && !u_dut.direct);
  assign other_dispatch = prio_watching && dispatch && !own_dispatch &&
                          (disp_ctx.ring > prio_ring_q);
  assign dispatch_young = u_dut.direct ? valid_young_q : held_young_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prio_state_q <= PRIO_IDLE;
      prio_ring_q  <= '0;
      prio_index_q <= '0;
      prio_count_q <= '0;
      prio_first_q <= 1'b0;
    end else begin
      prio_first_q <= prio_start;
      if (prio_start) begin
        prio_count_q <= '0;
      end else if (other_dispatch && (prio_count_q != '1)) begin
        prio_count_q <= prio_count_q + 1'b1;
      end

      unique case (prio_state_q)
        PRIO_IDLE: begin
          if (prio_start) begin
            prio_state_q <= PRIO_QUEUED;
            prio_ring_q  <= pass_ring;
            prio_index_q <= pass_index;
          end
        end
        PRIO_QUEUED: begin
          if (desc_take && (take_index == prio_index_q)) begin
            prio_state_q <= PRIO_VALID;
          end
        end
        PRIO_VALID: begin
          if (rej_done || job_direct) begin
            prio_state_q <= PRIO_IDLE;
          end else if (job_move) begin
            prio_state_q <= PRIO_HELD;
          end
        end
        PRIO_HELD: begin
          if (own_dispatch || held_local) begin
            prio_state_q <= PRIO_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // passed-after flags, moved with the descriptor
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      young_q       <= '0;
      valid_young_q <= 1'b0;
      held_young_q  <= 1'b0;
    end else if (prio_start) begin
      young_q       <= '0;
      valid_young_q <= 1'b0;
      held_young_q  <= 1'b0;
    end else begin
      if (pass) begin
        young_q[pass_index] <= prio_watching;
      end
      if (desc_take) begin
        valid_young_q <= young_q[take_index];
      end
      if (u_dut.job_valid && !u_dut.held_valid_q) begin
        held_young_q <= valid_young_q;
      end
    end
  end

  `ALC_ASSERT(a_fv_prio_count, prio_count_q <= 2'd2)
  `ALC_ASSERT(a_fv_prio_older, !(other_dispatch && dispatch_young))

  // Induction invariants. A higher ring job that can still be dispatched
  // ahead sits in the held place, in validation or, in the first cycle
  // after the pass only, behind the registered pick, which still shows the
  // queues of the pass cycle.
  logic [ALC_NUM_RINGS-1:0] aborting;
  logic                     queued_here;
  logic                     held_ahead;
  logic                     valid_ahead;
  logic                     pick_ahead;
  logic [              2:0] ahead;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      aborting[ring] = u_dut.ring_cfg_i[ring].abort_req;
    end
    queued_here = 1'b0;
    for (int unsigned position = 0; position < NumBuffers; position++) begin
      if (spot_valid[int'(prio_ring_q)*NumBuffers+position] &&
          (queue_mem[prio_ring_q][position] == prio_index_q)) begin
        queued_here = 1'b1;
      end
    end
  end

  assign held_ahead  = u_dut.held_valid_q && (u_dut.held_q.ring > prio_ring_q) &&
                       !aborting[u_dut.held_q.ring];
  assign valid_ahead = validating && (u_dut.u_valid.ctx_q.ring > prio_ring_q) &&
                       !aborting[u_dut.u_valid.ctx_q.ring];
  assign pick_ahead  = prio_first_q && !validating && u_dut.u_fetch.target_valid &&
                       (u_dut.u_fetch.sel_ring_q > prio_ring_q) &&
                       !aborting[u_dut.u_fetch.sel_ring_q];
  assign ahead       = 3'(prio_count_q) + 3'(held_ahead) + 3'(valid_ahead) + 3'(pick_ahead);

  `ALC_ASSERT(a_fv_prio_queued, (prio_state_q != PRIO_QUEUED) ||
                                (queued_here && !young_q[prio_index_q] && (ahead <= 3'd2)))
  `ALC_ASSERT(a_fv_prio_valid, (prio_state_q != PRIO_VALID) ||
                               (validating && (u_dut.u_valid.ctx_q.ring == prio_ring_q) &&
                                !valid_young_q && (3'(prio_count_q) + 3'(held_ahead) <= 3'd2)))
  `ALC_ASSERT(a_fv_prio_held, (prio_state_q != PRIO_HELD) ||
                              (u_dut.held_valid_q && (u_dut.held_q.ring == prio_ring_q) &&
                               !held_young_q))
  `ALC_ASSERT(a_fv_prio_first, !prio_first_q || (prio_state_q == PRIO_QUEUED))
  `ALC_ASSERT(a_fv_prio_pick, (prio_state_q != PRIO_QUEUED) || !u_dut.u_fetch.target_valid ||
                              (u_dut.u_fetch.sel_ring_q <= prio_ring_q) ||
                              aborting[u_dut.u_fetch.sel_ring_q] ||
                              (prio_first_q && !young_q[u_dut.u_fetch.sel_index_q]))
  `ALC_ASSERT(a_fv_prio_young, !((prio_state_q == PRIO_QUEUED) || (prio_state_q == PRIO_VALID)) ||
                               ((!(validating && valid_young_q) ||
                                 (u_dut.u_valid.ctx_q.ring <= prio_ring_q) ||
                                 aborting[u_dut.u_valid.ctx_q.ring]) &&
                                (!(u_dut.held_valid_q && held_young_q) ||
                                 (u_dut.held_q.ring <= prio_ring_q) ||
                                 aborting[u_dut.held_q.ring])))

  // ==========================================================================
  // Event port
  // ==========================================================================

  // The register block sets IRQ_STATUS, the error capture and the ring CTRL
  // from these events alone, and its own proof assumes this timing.
  logic [ALC_NUM_RINGS-1:0] halted_q;
  logic [   ALC_SLOT_W-1:0] cring_prod_q;
  logic                     cring_clear_q;
  logic [ALC_NUM_RINGS-1:0] halted;
  logic [ALC_NUM_RINGS-1:0] abort_requested;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      halted[ring]          = ring_stat[ring].halted;
      abort_requested[ring] = ring_cfg[ring].abort_req;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      halted_q      <= '0;
      cring_prod_q  <= '0;
      cring_clear_q <= 1'b0;
    end else begin
      halted_q      <= halted;
      cring_prod_q  <= cring_prod;
      cring_clear_q <= cring_clear;
    end
  end

  `ALC_ASSERT(a_fv_event_err, (err_event.valid == irq_event.job_err) &&
                              !(irq_event.job_err && irq_event.cwrite_err))
  `ALC_ASSERT(a_fv_event_halt, ((halted & ~halted_q) == '0) || irq_event.ring_halt)
  `ALC_ASSERT(a_fv_event_abort, (irq_event.abort_done & ~abort_requested) == '0)
  `ALC_ASSERT(a_fv_event_prod, (cring_prod == cring_prod_q) || irq_event.record_done ||
                               cring_clear_q)

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_record_written, written)
  `ALC_FV_COVER(c_fv_abort_record, written && (record.status == ALC_ST_ABORTED))
  `ALC_FV_COVER(c_fv_ring_wrap, written && (written_q == 32'((1 << CRING_LOG2) - 1)))

  // a second higher-ring dispatch ahead of the watched descriptor, and a
  // take from the stale pick
  `ALC_FV_COVER(c_fv_prio_two, other_dispatch && (prio_count_q == 2'd1))
  `ALC_FV_COVER(c_fv_prio_stale, desc_take && prio_first_q &&
                                 (u_dut.u_fetch.sel_ring_q > prio_ring_q))

  // a decoded job needs more cycles than the bounded runs reach
  if (BOUND != 0) begin : g_job_covers
    `ALC_FV_COVER(c_fv_job_record, written && (record.status == ALC_ST_NOT_CONVERGED))
    `ALC_FV_COVER(c_fv_watch_done, watch_done_q)
  end

endmodule
