// ============================================================================
// alc_jobq_fetch.sv : descriptor prefetch and queues per ring
// ============================================================================

`include "alc_assert.svh"

module alc_jobq_fetch
  import alc_pkg::*;
#(
  parameter  int unsigned MAX_READS = 4,
  localparam int unsigned BeatWidth = $clog2(ALC_DESC_BEATS)
) (
  input logic clk_i,
  input logic rst_ni,

  // ring registers
  input  alc_ring_cfg_t [ALC_NUM_RINGS-1:0]                 ring_cfg_i,
  input  logic          [ALC_NUM_RINGS-1:0]                 ring_clear_i,
  output logic          [ALC_NUM_RINGS-1:0][ALC_SLOT_W-1:0] ring_cons_o,
  output logic          [ALC_NUM_RINGS-1:0]                 ring_running_o,
  output logic          [ALC_NUM_RINGS-1:0]                 ring_halted_o,
  output logic          [ALC_NUM_RINGS-1:0]                 ring_reads_pending_o,
  output logic                                              ring_halt_o,

  // read client of alc_dma
  output logic         rd_req_valid_o,
  input  logic         rd_req_ready_i,
  output alc_mem_req_t rd_req_o,
  input  logic         rd_valid_i,
  output logic         rd_ready_o,
  input  alc_rd_beat_t rd_beat_i,

  // descriptors passed by the consumer index, lowest ring first
  output logic      [ALC_NUM_RINGS-1:0] ring_queued_o,
  output logic                          desc_valid_o,
  input  logic                          desc_ready_i,
  output alc_desc_t                     desc_o,
  output logic      [   ALC_RING_W-1:0] desc_ring_o,
  output logic      [   ALC_SLOT_W-1:0] desc_slot_o,
  output logic                          desc_err_o,

  // address beats of the taken descriptor, one per cycle after the take
  output logic                  desc_beat_valid_o,
  output logic [ BeatWidth-1:0] desc_beat_index_o,
  output logic [ALC_DATA_W-1:0] desc_beat_o
);

  localparam int unsigned CountWidth = $clog2(MAX_READS + 1);
  localparam int unsigned DescShift = $clog2(ALC_DESC_BYTES);

  localparam int unsigned NumBuffers = MAX_READS + ALC_NUM_RINGS - 1;
  localparam int unsigned BufferWidth = $clog2(NumBuffers);
  localparam int unsigned BufferCountWidth = $clog2(NumBuffers + 1);

  typedef struct packed {
    logic [ALC_RING_W-1:0]  ring;
    logic [BufferWidth-1:0] index;
  } order_entry_t;

  typedef struct packed {
    logic [ALC_RING_W-1:0]  ring;
    logic [ALC_SLOT_W-1:0]  slot;
    logic [BufferWidth-1:0] index;
  } order_t;

  function automatic logic [ALC_SLOT_W-1:0] next_index(input logic [ALC_SLOT_W-1:0] index,
                                                       input logic [ALC_LOG2SIZE_W-1:0] log2size);
    logic [ALC_SLOT_W-1:0] mask;
    mask = ALC_SLOT_W'((32'd1 << log2size) - 1);
    return (index + 1'b1) & mask;
  endfunction

  function automatic logic [ALC_SLOT_W-1:0] next_slot(input logic [ALC_SLOT_W-1:0] index,
                                                      input logic [CountWidth-1:0] ahead,
                                                      input logic [ALC_LOG2SIZE_W-1:0] log2size);
    logic [ALC_SLOT_W-1:0] mask;
    mask = ALC_SLOT_W'((32'd1 << log2size) - 1);
    return (index + ALC_SLOT_W'(ahead)) & mask;
  endfunction

  // ==========================================================================
  // Ring state
  // ==========================================================================

  logic [ALC_NUM_RINGS-1:0][ALC_SLOT_W-1:0] fetch_q;
  logic [ALC_NUM_RINGS-1:0][ALC_SLOT_W-1:0] cons_q;
  logic [ALC_NUM_RINGS-1:0][CountWidth-1:0] pending_q;
  logic [ALC_NUM_RINGS-1:0]                 halted_q;
  logic [ALC_NUM_RINGS-1:0]                 stale_q;
  logic [ALC_NUM_RINGS-1:0]                 running;
  logic [ALC_NUM_RINGS-1:0]                 has_work;

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      running[ring]  = ring_cfg_i[ring].enable && !halted_q[ring] &&
                       !ring_cfg_i[ring].abort_req && (ring_cfg_i[ring].log2size != '0);
      has_work[ring] = running[ring] && !stale_q[ring] &&
                       (fetch_q[ring] != (ring_cfg_i[ring].prod &
                                          ALC_SLOT_W'((32'd1 << ring_cfg_i[ring].log2size) - 1)));
    end
  end

  // ==========================================================================
  // Descriptor buffers
  // ==========================================================================

  logic [      NumBuffers-1:0] used_q;
  logic [      NumBuffers-1:0] alloc_onehot;
  logic [     BufferWidth-1:0] alloc_index;
  logic [BufferCountWidth-1:0] free_count;
  logic [   ALC_NUM_RINGS-1:0] allowed;

  // Ring r needs more than r free buffers, so a busy high ring never takes the
  // last buffers and a newly active low ring can always fetch.
  always_comb begin
    free_count   = '0;
    alloc_index  = '0;
    alloc_onehot = '0;
    for (int entry = NumBuffers - 1; entry >= 0; entry--) begin
      if (!used_q[entry]) begin
        alloc_index = BufferWidth'(entry);
      end
    end
    for (int unsigned entry = 0; entry < NumBuffers; entry++) begin
      free_count = free_count + BufferCountWidth'(!used_q[entry]);
    end
    alloc_onehot[alloc_index] = 1'b1;
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      allowed[ring] = (free_count > BufferCountWidth'(ring));
    end
  end

  // ==========================================================================
  // Request issue
  // ==========================================================================

  logic                             req_valid_q;
  alc_mem_req_t                     req_q;
  logic         [ALC_NUM_RINGS-1:0] candidate;
  logic                             issue;
  logic         [   ALC_RING_W-1:0] issue_ring;
  logic         [   ALC_SLOT_W-1:0] issue_slot;
  logic         [   ALC_SLOT_W-1:0] issue_next;
  logic                             order_in_ready;
  logic                             order_out_valid;
  order_entry_t                     order_in;
  order_entry_t                     order_out;
  order_t                           order_head;
  logic                             burst_done;

  // lowest ring with work wins
  assign candidate = has_work & allowed;

  always_comb begin
    issue_ring = '0;
    for (int ring = ALC_NUM_RINGS - 1; ring >= 0; ring--) begin
      if (candidate[ring]) begin
        issue_ring = ALC_RING_W'(ring);
      end
    end
  end

  assign issue = (|candidate) && order_in_ready && (!req_valid_q || rd_req_ready_i);

  // one increment for the issuing ring
  assign issue_slot = fetch_q[issue_ring];
  assign issue_next = next_index(issue_slot, ring_cfg_i[issue_ring].log2size);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  // the request is payload behind req_valid_q and carries no reset
  always_ff @(posedge clk_i) begin
    if (issue) begin
      req_q.addr <= ring_cfg_i[issue_ring].base + (ALC_ADDR_W'(issue_slot) << DescShift);
      req_q.len  <= ALC_LEN_W'(ALC_DESC_BEATS - 1);
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  always_comb begin
    order_in.ring  = issue_ring;
    order_in.index = alloc_index;
  end

  // ring and buffer of every read in flight, in request order
  alc_fifo #(
    .WIDTH($bits(order_entry_t)),
    .DEPTH(MAX_READS)
  ) u_order_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (issue),
    .in_ready_o (order_in_ready),
    .in_data_i  (order_in),
    .out_valid_o(order_out_valid),
    .out_ready_i(burst_done),
    .out_data_o (order_out),
    // verilator lint_off PINCONNECTEMPTY
    // the in_ready flag already bounds the reads in flight
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // A ring issues its reads in slot order and keeps its bursts in the same
  // order, so the slot of the oldest read is the consumer index of its ring.
  always_comb begin
    order_head.ring  = order_out.ring;
    order_head.slot  = cons_q[order_out.ring];
    order_head.index = order_out.index;
  end

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  localparam int unsigned StoreDepth = NumBuffers * ALC_DESC_BEATS;
  localparam int unsigned StoreAddrWidth = BufferWidth + BeatWidth;

  logic [NumBuffers-1:0][ALC_SLOT_W-1:0] entry_slot_q;
  logic [NumBuffers-1:0]                 entry_err_q;
  logic [ BeatWidth-1:0]                 beat_q;
  logic                                  err_q;
  logic                                  beat_take;
  logic                                  keep;
  logic                                  live_q;

  // every read owns a buffer from issue on, so beats are never refused
  assign rd_ready_o = live_q;
  assign beat_take  = rd_valid_i && rd_ready_o;
  assign burst_done = beat_take && (beat_q == BeatWidth'(ALC_DESC_BEATS - 1));
  assign keep       = running[order_head.ring] && !stale_q[order_head.ring];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
      beat_q <= '0;
      err_q  <= 1'b0;
    end else begin
      live_q <= 1'b1;
      if (beat_take) begin
        beat_q <= beat_q + 1'b1;
        err_q  <= err_q || rd_beat_i.err;
        if (burst_done) begin
          err_q <= 1'b0;
        end
      end
    end
  end

  // slot and error of a buffer are payload behind used_q and carry no reset
  always_ff @(posedge clk_i) begin
    if (burst_done) begin
      entry_slot_q[order_head.index] <= order_head.slot;
      entry_err_q[order_head.index]  <= err_q || rd_beat_i.err;
    end
  end

  // descriptor beats, one line per beat of every buffer
  logic                      store_re;
  logic [StoreAddrWidth-1:0] store_raddr;
  logic [    ALC_DATA_W-1:0] store_rdata;

  alc_ram_1r1w #(
    .DEPTH(StoreDepth),
    .WIDTH(ALC_DATA_W)
  ) u_store (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (store_re),
    .raddr_i(store_raddr),
    .rdata_o(store_rdata),
    .we_i   (beat_take),
    .waddr_i({order_head.index, beat_q}),
    .wdata_i(rd_beat_i.data)
  );

  // ==========================================================================
  // Queues per ring
  // ==========================================================================

  logic                                      burst_kept;
  logic                                      take;
  logic                                      stream_q;
  logic                                      stream_last;
  logic [  BufferWidth-1:0]                  stream_index_q;
  logic [    BeatWidth-1:0]                  stream_beat_q;
  logic                                      stream_out_q;
  logic [    BeatWidth-1:0]                  stream_out_beat_q;
  logic [ALC_NUM_RINGS-1:0]                  queue_push;
  logic [ALC_NUM_RINGS-1:0]                  queue_room;
  logic [ALC_NUM_RINGS-1:0]                  queued;
  logic [ALC_NUM_RINGS-1:0][BufferWidth-1:0] head_index;
  logic                                      sel_valid_q;
  logic [   ALC_RING_W-1:0]                  sel_ring_q;
  logic [  BufferWidth-1:0]                  sel_index_q;

  assign burst_kept = burst_done && keep;
  assign take       = desc_valid_o && desc_ready_i;

  for (genvar ring = 0; ring < ALC_NUM_RINGS; ring++) begin : g_queue
    assign queue_push[ring] = burst_kept && (order_head.ring == ALC_RING_W'(ring));

    alc_fifo #(
      .WIDTH(BufferWidth),
      .DEPTH(NumBuffers)
    ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (queue_push[ring]),
      .in_ready_o (queue_room[ring]),
      .in_data_i  (order_head.index),
      .out_valid_o(queued[ring]),
      .out_ready_i(take && (sel_ring_q == ALC_RING_W'(ring))),
      .out_data_o (head_index[ring]),
      // verilator lint_off PINCONNECTEMPTY
      // the buffer count already bounds every queue
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      for (int unsigned entry = 0; entry < NumBuffers; entry++) begin
        if ((issue && alloc_onehot[entry]) ||
            (used_q[entry] &&
             !(burst_done && !keep && (order_head.index == BufferWidth'(entry))) &&
             !(stream_last && (stream_index_q == BufferWidth'(entry))))) begin
          used_q[entry] <= 1'b1;
        end else begin
          used_q[entry] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Priority pick
  // ==========================================================================

  logic [ALC_NUM_RINGS-1:0] aborting;
  logic [ALC_NUM_RINGS-1:0] urgent;
  logic [ALC_NUM_RINGS-1:0] pick_set;
  logic [ALC_RING_W-1:0]    pick_ring;

  // An aborting ring goes first because its descriptors only turn into
  // records, and the abort must not wait behind the traffic of lower rings.
  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      aborting[ring] = ring_cfg_i[ring].abort_req;
    end
    urgent    = queued & aborting;
    pick_set  = (|urgent) ? urgent : queued;
    pick_ring = '0;
    for (int ring = ALC_NUM_RINGS - 1; ring >= 0; ring--) begin
      if (pick_set[ring]) begin
        pick_ring = ALC_RING_W'(ring);
      end
    end
  end

  // pick registered for timing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q <= 1'b0;
      sel_ring_q  <= '0;
      sel_index_q <= '0;
    end else begin
      sel_valid_q <= |queued;
      sel_ring_q  <= pick_ring;
      sel_index_q <= head_index[pick_ring];
    end
  end

  // ==========================================================================
  // Descriptor offer
  // ==========================================================================

  logic                        stream_busy;
  logic                        target_valid;
  logic                        restart;
  logic                        load_valid_q;
  logic      [BufferWidth-1:0] load_index_q;
  logic                        arrive_q;
  logic                        full_q;
  logic                        capture_start;
  logic                        capturing_q;
  logic      [ ALC_DATA_W-1:0] head_q;
  alc_desc_t                   desc_head;

  // Only the first beat waits in the offer register. A new pick reloads it,
  // so a lower ring still overtakes a descriptor that waits there. The stale
  // pick of the cycle after a take names the buffer being streamed, and the
  // stream masks it.
  assign stream_busy = stream_q || stream_out_q;
  assign target_valid = sel_valid_q && used_q[sel_index_q] && !stream_busy;
  assign restart = target_valid && (!load_valid_q || (load_index_q != sel_index_q));

  // An idle register also captures the first beat arriving from memory, so
  // the first descriptor after a quiet spell is offered without the read back.
  assign capture_start = beat_take && (beat_q == '0) && !load_valid_q && !sel_valid_q && !(|queued);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_index_q <= '0;
      arrive_q     <= 1'b0;
      full_q       <= 1'b0;
      capturing_q  <= 1'b0;
    end else begin
      arrive_q <= restart;
      if (take) begin
        load_valid_q <= 1'b0;
        full_q       <= 1'b0;
        capturing_q  <= 1'b0;
      end else if (restart) begin
        load_valid_q <= 1'b1;
        load_index_q <= sel_index_q;
        full_q       <= 1'b0;
        capturing_q  <= 1'b0;
      end else if (capture_start) begin
        load_valid_q <= 1'b1;
        load_index_q <= order_head.index;
        capturing_q  <= 1'b1;
        full_q       <= 1'b0;
      end else begin
        if (capturing_q && burst_done) begin
          load_valid_q <= keep;
          capturing_q  <= 1'b0;
          full_q       <= keep;
        end
        if (arrive_q) begin
          full_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_start) begin
      head_q <= rd_beat_i.data;
    end else if (arrive_q) begin
      head_q <= store_rdata;
    end
  end

  // reserved fields are not kept, and the address beats follow the take
  always_comb begin
    desc_head            = alc_desc_t'({{((ALC_DESC_BEATS - 1) * ALC_DATA_W) {1'b0}}, head_q});
    desc_head.reserved0  = '0;
    desc_head.reserved0a = '0;
    desc_head.reserved0b = '0;
    desc_head.reserved1  = '0;
    desc_head.reserved3  = '0;
  end

  assign desc_valid_o  = target_valid && full_q && (load_index_q == sel_index_q);
  assign desc_o        = desc_head;
  assign desc_ring_o   = sel_ring_q;
  assign desc_slot_o   = entry_slot_q[sel_index_q];
  assign desc_err_o    = entry_err_q[sel_index_q];
  assign ring_queued_o = queued;

  // ==========================================================================
  // Address beats
  // ==========================================================================

  // The buffer stays in use until its last beat has been read, and no new
  // descriptor is offered before that beat has been handed on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q          <= 1'b0;
      stream_beat_q     <= '0;
      stream_index_q    <= '0;
      stream_out_q      <= 1'b0;
      stream_out_beat_q <= '0;
    end else begin
      stream_out_q      <= stream_q;
      stream_out_beat_q <= stream_beat_q;
      if (take) begin
        stream_q       <= 1'b1;
        stream_beat_q  <= BeatWidth'(1);
        stream_index_q <= sel_index_q;
      end else if (stream_q) begin
        stream_beat_q <= stream_beat_q + 1'b1;
        if (stream_last) begin
          stream_q <= 1'b0;
        end
      end
    end
  end

  assign stream_last = stream_q && (stream_beat_q == BeatWidth'(ALC_DESC_BEATS - 1));
  assign store_re = restart || stream_q;
  assign store_raddr = stream_q ? {stream_index_q, stream_beat_q} : {sel_index_q, BeatWidth'(0)};

  assign desc_beat_valid_o = stream_out_q;
  assign desc_beat_index_o = stream_out_beat_q;
  assign desc_beat_o = store_rdata;

  // ==========================================================================
  // Ring indices
  // ==========================================================================

  logic                  burst_error;
  logic [ALC_SLOT_W-1:0] kept_next;

  // one increment for the ring of the oldest read
  assign kept_next   = next_index(order_head.slot, ring_cfg_i[order_head.ring].log2size);

  assign burst_error = burst_kept && (err_q || rd_beat_i.err);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_q     <= '0;
      cons_q      <= '0;
      pending_q   <= '0;
      halted_q    <= '0;
      stale_q     <= '0;
      ring_halt_o <= 1'b0;
    end else begin
      ring_halt_o <= burst_error;
      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        pending_q[ring] <= pending_q[ring] +
                           CountWidth'(issue && (issue_ring == ALC_RING_W'(ring))) -
                           CountWidth'(burst_done && (order_head.ring == ALC_RING_W'(ring)));

        if (issue && (issue_ring == ALC_RING_W'(ring))) begin
          fetch_q[ring] <= issue_next;
        end else if (stale_q[ring] && (pending_q[ring] == '0)) begin
          fetch_q[ring] <= cons_q[ring];
        end

        // Once a ring stops, every read still in flight for it is dropped,
        // even if the ring restarts first, because a kept burst after a
        // dropped one would pass the consumer index out of order.
        if (!running[ring]) begin
          stale_q[ring] <= 1'b1;
        end else if (pending_q[ring] == '0) begin
          stale_q[ring] <= 1'b0;
        end

        if (burst_kept && (order_head.ring == ALC_RING_W'(ring))) begin
          cons_q[ring] <= kept_next;
        end

        if (burst_error && (order_head.ring == ALC_RING_W'(ring))) begin
          halted_q[ring] <= 1'b1;
        end else if (!ring_cfg_i[ring].enable) begin
          halted_q[ring] <= 1'b0;
        end

        if (ring_clear_i[ring]) begin
          fetch_q[ring] <= '0;
          cons_q[ring]  <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
      ring_cons_o[ring]          = cons_q[ring];
      ring_reads_pending_o[ring] = (pending_q[ring] != '0);
    end
  end

  assign ring_running_o = running;
  assign ring_halted_o  = halted_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_fetch_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALC_ASSERT_IMPLY(a_fetch_alloc_free, issue, !used_q[alloc_index])
  `ALC_ASSERT_IMPLY(a_fetch_alloc_allowed, issue, free_count > BufferCountWidth'(issue_ring))
  `ALC_ASSERT_IMPLY(a_fetch_burst_owned, beat_take, used_q[order_head.index])
  `ALC_ASSERT_IMPLY(a_fetch_load_owned, full_q, load_valid_q && used_q[load_index_q])
  `ALC_ASSERT_IMPLY(a_fetch_load_done, full_q, !arrive_q && !capturing_q)
  `ALC_ASSERT_IMPLY(a_fetch_fill_one, capture_start, !arrive_q && !restart)
  `ALC_ASSERT_IMPLY(a_fetch_stream_owned, stream_q, used_q[stream_index_q])
  `ALC_ASSERT_IMPLY(a_fetch_stream_alone, stream_busy, !desc_valid_o && !restart)
  `ALC_ASSERT_IMPLY(a_fetch_read_one, stream_out_q, !arrive_q)
  `ALC_ASSERT_IMPLY(a_fetch_capture_head, capturing_q, order_head.index == load_index_q)
  `ALC_ASSERT_IMPLY(a_fetch_queue_room, |queue_push, |(queue_push & queue_room))
  `ALC_ASSERT_IMPLY(a_fetch_offer_queued, desc_valid_o,
                    queued[desc_ring_o] && (head_index[desc_ring_o] == sel_index_q))
  `ALC_ASSERT_HANDSHAKE(a_fetch_beat_hold, rd_valid_i, rd_ready_o, rd_beat_i)
  `ALC_ASSERT_IMPLY(a_fetch_beat_expected, rd_valid_i, order_out_valid)
  `ALC_ASSERT_IMPLY(a_fetch_last_aligned, beat_take,
                    rd_beat_i.last == (beat_q == BeatWidth'(ALC_DESC_BEATS - 1)))
  `ALC_ASSERT_IMPLY(a_fetch_cons_in_order, issue && !stale_q[issue_ring],
                    fetch_q[issue_ring] == next_slot(cons_q[issue_ring], pending_q[issue_ring],
                                                     ring_cfg_i[issue_ring].log2size))
  `ALC_ASSERT_IMPLY(a_fetch_no_clear_in_flight, |ring_clear_i,
                    (ring_clear_i & ring_reads_pending_o) == '0)

endmodule
