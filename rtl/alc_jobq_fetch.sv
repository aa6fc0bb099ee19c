// ============================================================================
// alc_jobq_fetch.sv : descriptor ring prefetch and assembly
// ============================================================================

`include "alc_assert.svh"

module alc_jobq_fetch
  import alc_pkg::*;
#(
    parameter int unsigned MAX_READS = 4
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

    // descriptors passed by the consumer index
    output logic                       desc_valid_o,
    input  logic                       desc_ready_i,
    output alc_desc_t                  desc_o,
    output logic      [ALC_RING_W-1:0] desc_ring_o,
    output logic      [ALC_SLOT_W-1:0] desc_slot_o,
    output logic                       desc_err_o
);

  localparam int unsigned CountWidth = $clog2(MAX_READS + 1);
  localparam int unsigned BeatWidth = $clog2(ALC_DESC_BEATS);
  localparam int unsigned DescShift = $clog2(ALC_DESC_BYTES);

  typedef struct packed {
    logic [ALC_RING_W-1:0] ring;
    logic [ALC_SLOT_W-1:0] slot;
  } order_t;

  function automatic logic [ALC_SLOT_W-1:0] next_index(input logic [ALC_SLOT_W-1:0] index,
                                                       input logic [ALC_LOG2SIZE_W-1:0] log2size);
    logic [ALC_SLOT_W-1:0] mask;
    mask = ALC_SLOT_W'((32'd1 << log2size) - 1);
    return (index + 1'b1) & mask;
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
  // Request issue
  // ==========================================================================

  logic                          req_valid_q;
  alc_mem_req_t                  req_q;
  logic                          issue;
  logic         [ALC_RING_W-1:0] issue_ring;
  logic                          order_in_ready;
  logic                          order_out_valid;
  order_t                        order_head;
  logic                          burst_done;

  // lowest ring with work wins
  always_comb begin
    issue_ring = '0;
    for (int ring = ALC_NUM_RINGS - 1; ring >= 0; ring--) begin
      if (has_work[ring]) begin
        issue_ring = ALC_RING_W'(ring);
      end
    end
  end

  assign issue = (|has_work) && order_in_ready && (!req_valid_q || rd_req_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (issue) begin
      req_valid_q <= 1'b1;
      req_q.addr  <= ring_cfg_i[issue_ring].base + (ALC_ADDR_W'(fetch_q[issue_ring]) << DescShift);
      req_q.len   <= ALC_LEN_W'(ALC_DESC_BEATS - 1);
    end else if (rd_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign rd_req_valid_o = req_valid_q;
  assign rd_req_o       = req_q;

  // ring and slot of every read in flight, in request order
  alc_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(MAX_READS)
  ) u_order_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue),
      .in_ready_o (order_in_ready),
      .in_data_i  ({issue_ring, fetch_q[issue_ring]}),
      .out_valid_o(order_out_valid),
      .out_ready_i(burst_done),
      .out_data_o (order_head),
      // verilator lint_off PINCONNECTEMPTY
      // the in_ready flag already bounds the reads in flight
      .count_o    ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // ==========================================================================
  // Beat assembly
  // ==========================================================================

  logic [ALC_DESC_BEATS-1:0][ALC_DATA_W-1:0] beats_q;
  logic [     BeatWidth-1:0]                 beat_q;
  logic                                      err_q;
  logic                                      out_valid_q;
  logic [    ALC_RING_W-1:0]                 out_ring_q;
  logic [    ALC_SLOT_W-1:0]                 out_slot_q;
  logic                                      out_err_q;
  logic                                      beat_take;
  logic                                      keep;

  logic                                      live_q;

  // the assembly buffer takes no beat while a finished descriptor waits
  assign rd_ready_o = live_q && !out_valid_q;
  assign beat_take  = rd_valid_i && rd_ready_o;
  assign burst_done = beat_take && (beat_q == BeatWidth'(ALC_DESC_BEATS - 1));
  assign keep       = running[order_head.ring] && !stale_q[order_head.ring];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q      <= 1'b0;
      beats_q     <= '0;
      beat_q      <= '0;
      err_q       <= 1'b0;
      out_valid_q <= 1'b0;
      out_ring_q  <= '0;
      out_slot_q  <= '0;
      out_err_q   <= 1'b0;
    end else begin
      live_q <= 1'b1;

      if (desc_valid_o && desc_ready_i) begin
        out_valid_q <= 1'b0;
      end

      if (beat_take) begin
        beats_q[beat_q] <= rd_beat_i.data;
        beat_q          <= beat_q + 1'b1;
        err_q           <= err_q || rd_beat_i.err;
        if (burst_done) begin
          err_q       <= 1'b0;
          out_valid_q <= keep;
          out_ring_q  <= order_head.ring;
          out_slot_q  <= order_head.slot;
          out_err_q   <= err_q || rd_beat_i.err;
        end
      end
    end
  end

  assign desc_valid_o = out_valid_q;
  assign desc_o       = alc_desc_t'(beats_q);
  assign desc_ring_o  = out_ring_q;
  assign desc_slot_o  = out_slot_q;
  assign desc_err_o   = out_err_q;

  // ==========================================================================
  // Ring indices
  // ==========================================================================

  logic burst_kept;
  logic burst_error;

  assign burst_kept  = burst_done && keep;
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
          fetch_q[ring] <= next_index(fetch_q[ring], ring_cfg_i[ring].log2size);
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
          cons_q[ring] <= next_index(cons_q[ring], ring_cfg_i[ring].log2size);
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
  `ALC_ASSERT_HANDSHAKE(a_fetch_desc_hold, desc_valid_o, desc_ready_i, {desc_o, desc_ring_o,
                                                                        desc_slot_o, desc_err_o})
  `ALC_ASSERT_HANDSHAKE(a_fetch_beat_hold, rd_valid_i, rd_ready_o, rd_beat_i)
  `ALC_ASSERT_IMPLY(a_fetch_beat_expected, rd_valid_i, order_out_valid)
  `ALC_ASSERT_IMPLY(a_fetch_last_aligned, beat_take,
                    rd_beat_i.last == (beat_q == BeatWidth'(ALC_DESC_BEATS - 1)))
  `ALC_ASSERT_IMPLY(a_fetch_cons_in_order, burst_kept, order_head.slot == cons_q[order_head.ring])
  `ALC_ASSERT_IMPLY(a_fetch_no_clear_in_flight, |ring_clear_i,
                    (ring_clear_i & ring_reads_pending_o) == '0)

endmodule
