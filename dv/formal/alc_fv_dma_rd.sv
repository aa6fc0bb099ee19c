// ============================================================================
// alc_fv_dma_rd.sv : formal harness for the alc_dma read path
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_dma_rd
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CLIENTS  = 2,
  parameter  int unsigned MAX_READS    = ALC_MAX_RD_OUT,
  parameter  int unsigned CLIENT_SLOTS = 16,
  parameter  int unsigned HOLD_BURSTS  = 4,
  parameter  int unsigned MAX_LEN      = ALC_MAX_BEATS - 1,
  localparam int unsigned AddrWidth    = 16,
  localparam int unsigned ClientWidth  = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1,
  localparam int unsigned TrackDepth   = 2 * CLIENT_SLOTS,
  localparam int unsigned SeqWidth     = $clog2(TrackDepth),
  localparam int unsigned PtrWidth     = SeqWidth + 1,
  localparam int unsigned TagWidth     = 1 + SeqWidth + ALC_LEN_W
) (
  input logic clk_i,
  input logic rst_ni,

  // clients
  input  logic [NUM_CLIENTS-1:0]                rd_req_valid_i,
  input  logic [NUM_CLIENTS-1:0][AddrWidth-1:0] rd_req_addr_i,
  input  logic [NUM_CLIENTS-1:0][ALC_LEN_W-1:0] rd_req_len_i,
  input  logic [NUM_CLIENTS-1:0]                rd_ready_i,
  output logic [NUM_CLIENTS-1:0]                rd_req_ready_o,

  // subordinate
  input  logic                 m_axi_arready_i,
  input  logic                 m_axi_rvalid_i,
  input  logic [ ALC_ID_W-1:0] m_axi_rid_i,
  input  logic [ TagWidth-1:0] m_axi_rtag_i,
  input  logic [          1:0] m_axi_rresp_i,
  input  logic                 m_axi_rlast_i,
  output logic                 m_axi_arvalid_o,
  output logic [ ALC_ID_W-1:0] m_axi_arid_o,
  output logic [ALC_LEN_W-1:0] m_axi_arlen_o,

  // legal subordinate answers, for the simulation driver
  output logic [NUM_CLIENTS-1:0]               id_pending_o,
  output logic [NUM_CLIENTS-1:0]               id_last_o,
  output logic [NUM_CLIENTS-1:0][TagWidth-1:0] id_tag_o,

  // delivered bursts, for the simulation progress check
  output logic [NUM_CLIENTS-1:0] burst_done_o
);

  typedef logic [PtrWidth-1:0] ptr_t;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  alc_mem_req_t [NUM_CLIENTS-1:0] rd_req;
  logic         [NUM_CLIENTS-1:0] rd_valid;
  alc_rd_beat_t [NUM_CLIENTS-1:0] rd_beat;
  logic         [  AddrWidth-1:0] araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic                           rready;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_req
    assign rd_req[c].addr = ALC_ADDR_W'(rd_req_addr_i[c]);
    assign rd_req[c].len  = rd_req_len_i[c];
  end

  alc_dma_rd #(
    .NUM_CLIENTS (NUM_CLIENTS),
    .ADDR_WIDTH  (AddrWidth),
    .MAX_READS   (MAX_READS),
    .CLIENT_SLOTS(CLIENT_SLOTS),
    .HOLD_BURSTS (HOLD_BURSTS)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_valid_i (rd_req_valid_i),
    .rd_req_ready_o (rd_req_ready_o),
    .rd_req_i       (rd_req),
    .rd_valid_o     (rd_valid),
    .rd_ready_i     (rd_ready_i),
    .rd_beat_o      (rd_beat),
    .m_axi_arvalid_o(m_axi_arvalid_o),
    .m_axi_arready_i(m_axi_arready_i),
    .m_axi_arid_o   (m_axi_arid_o),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    // verilator lint_off PINCONNECTEMPTY
    .m_axi_arcache_o(),
    .m_axi_arprot_o (),
    // verilator lint_on PINCONNECTEMPTY
    .m_axi_rvalid_i (m_axi_rvalid_i),
    .m_axi_rready_o (rready),
    .m_axi_rid_i    (m_axi_rid_i),
    .m_axi_rdata_i  (ALC_DATA_W'(m_axi_rtag_i)),
    .m_axi_rresp_i  (m_axi_rresp_i),
    .m_axi_rlast_i  (m_axi_rlast_i)
  );

  assign m_axi_arlen_o = arlen[ALC_LEN_W-1:0];

  `ALC_FV_RESET

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic [NUM_CLIENTS-1:0] req_fire;
  logic [NUM_CLIENTS-1:0] dlv_fire;
  logic                   ar_fire;
  logic                   r_fire;
  logic [ClientWidth-1:0] ar_client;
  logic [ClientWidth-1:0] r_client;

  assign req_fire  = rd_req_valid_i & rd_req_ready_o;
  assign dlv_fire  = rd_valid & rd_ready_i;
  assign ar_fire   = m_axi_arvalid_o && m_axi_arready_i;
  assign r_fire    = m_axi_rvalid_i && rready;
  assign ar_client = m_axi_arid_o[ClientWidth-1:0];
  assign r_client  = m_axi_rid_i[ClientWidth-1:0];

  // ==========================================================================
  // Requests in acceptance order, until their AR
  // ==========================================================================

  // The AR queue of the design holds two entries, so four is ample. A push
  // into a full copy fails a_fv_req_room.
  localparam int unsigned OrderDepth = 4;
  localparam int unsigned OrderWidth = $clog2(OrderDepth);

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic [AddrWidth-1:0]   addr;
    logic [ALC_LEN_W-1:0]   len;
  } order_t;

  order_t [OrderDepth-1:0] order_q;
  logic   [  OrderWidth:0] order_wr_q;
  logic   [  OrderWidth:0] order_rd_q;
  order_t                  order_head;
  order_t                  order_push;
  logic                    order_room;

  always_comb begin
    order_push = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (req_fire[c]) begin
        order_push.client = ClientWidth'(c);
        order_push.addr   = rd_req_addr_i[c];
        order_push.len    = rd_req_len_i[c];
      end
    end
  end

  assign order_head = order_q[order_rd_q[OrderWidth-1:0]];
  assign order_room = (order_wr_q - order_rd_q) != (OrderWidth + 1)'(OrderDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q    <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
    end else begin
      if (req_fire != '0) begin
        order_q[order_wr_q[OrderWidth-1:0]] <= order_push;
        order_wr_q                          <= order_wr_q + 1'b1;
      end
      if (ar_fire) begin
        order_rd_q <= order_rd_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Client side queues
  // ==========================================================================

  logic [NUM_CLIENTS-1:0][TrackDepth-1:0][ALC_LEN_W-1:0] cl_len_q;
  ptr_t [NUM_CLIENTS-1:0]                                cl_wr_q;
  ptr_t [NUM_CLIENTS-1:0]                                cl_rd_q;
  logic [NUM_CLIENTS-1:0][ ALC_LEN_W-1:0]                cl_beat_q;
  logic [NUM_CLIENTS-1:0][ ALC_LEN_W-1:0]                cl_head_len;
  logic [NUM_CLIENTS-1:0]                                cl_end;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    assign cl_head_len[c]  = cl_len_q[c][cl_rd_q[c][SeqWidth-1:0]];
    assign cl_end[c]       = (cl_beat_q[c] == cl_head_len[c]);
    assign burst_done_o[c] = dlv_fire[c] && cl_end[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cl_len_q[c]  <= '0;
        cl_wr_q[c]   <= '0;
        cl_rd_q[c]   <= '0;
        cl_beat_q[c] <= '0;
      end else begin
        if (req_fire[c]) begin
          cl_len_q[c][cl_wr_q[c][SeqWidth-1:0]] <= rd_req_len_i[c];
          cl_wr_q[c]                            <= cl_wr_q[c] + 1'b1;
        end
        if (dlv_fire[c]) begin
          if (cl_end[c]) begin
            cl_beat_q[c] <= '0;
            cl_rd_q[c]   <= cl_rd_q[c] + 1'b1;
          end else begin
            cl_beat_q[c] <= cl_beat_q[c] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Subordinate side queues, one per ID
  // ==========================================================================

  logic [NUM_CLIENTS-1:0][TrackDepth-1:0][ALC_LEN_W-1:0] id_len_q;
  ptr_t [NUM_CLIENTS-1:0]                                id_wr_q;
  ptr_t [NUM_CLIENTS-1:0]                                id_rd_q;
  logic [NUM_CLIENTS-1:0][ ALC_LEN_W-1:0]                id_beat_q;
  localparam int unsigned OutWidth = $clog2(MAX_READS + 2);

  logic [OutWidth-1:0] axi_out_q;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_id
    logic ar_here;
    logic r_here;

    assign ar_here         = ar_fire && (ar_client == ClientWidth'(c));
    assign r_here          = r_fire && (r_client == ClientWidth'(c));
    assign id_pending_o[c] = (id_wr_q[c] != id_rd_q[c]);
    assign id_last_o[c]    = (id_beat_q[c] == id_len_q[c][id_rd_q[c][SeqWidth-1:0]]);
    assign id_tag_o[c]     = {1'b0, id_rd_q[c][SeqWidth-1:0], id_beat_q[c]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_len_q[c]  <= '0;
        id_wr_q[c]   <= '0;
        id_rd_q[c]   <= '0;
        id_beat_q[c] <= '0;
      end else begin
        if (ar_here) begin
          id_len_q[c][id_wr_q[c][SeqWidth-1:0]] <= m_axi_arlen_o;
          id_wr_q[c]                            <= id_wr_q[c] + 1'b1;
        end
        if (r_here) begin
          if (m_axi_rlast_i) begin
            id_beat_q[c] <= '0;
            id_rd_q[c]   <= id_rd_q[c] + 1'b1;
          end else begin
            id_beat_q[c] <= id_beat_q[c] + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_out_q <= '0;
    end else begin
      axi_out_q <= axi_out_q + OutWidth'(ar_fire) - OutWidth'(r_fire && m_axi_rlast_i);
    end
  end

  // ==========================================================================
  // Stall and reset history
  // ==========================================================================

  logic                           ar_stall_q;
  logic         [   ALC_ID_W-1:0] ar_id_q;
  logic         [  AddrWidth-1:0] ar_addr_q;
  logic         [            7:0] ar_len_q;
  logic         [NUM_CLIENTS-1:0] req_stall_q;
  alc_mem_req_t [NUM_CLIENTS-1:0] req_q;
  logic                           out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stall_q     <= 1'b0;
      ar_id_q        <= '0;
      ar_addr_q      <= '0;
      ar_len_q       <= '0;
      req_stall_q    <= '0;
      req_q          <= '0;
      out_of_reset_q <= 1'b0;
    end else begin
      ar_stall_q     <= m_axi_arvalid_o && !m_axi_arready_i;
      ar_id_q        <= m_axi_arid_o;
      ar_addr_q      <= araddr;
      ar_len_q       <= arlen;
      req_stall_q    <= rd_req_valid_i & ~rd_req_ready_o;
      req_q          <= rd_req;
      out_of_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Clients keep a request steady until it is taken and never cross 4 KB.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_env
    `ALC_ASSUME(m_fv_req_hold, req_stall_q[c], rd_req_valid_i[c] && rd_req[c] == req_q[c])
    `ALC_ASSUME(m_fv_req_aligned, rd_req_valid_i[c], rd_req_addr_i[c][3:0] == 4'd0)
    `ALC_ASSUME(m_fv_req_4kb, rd_req_valid_i[c],
                {1'b0, rd_req_addr_i[c][11:4]} + 9'(rd_req_len_i[c]) < 9'd256)
    // The full length range makes this compare constant.
    // verilator lint_off CMPCONST
    `ALC_ASSUME(m_fv_req_len, rd_req_valid_i[c], int'(rd_req_len_i[c]) <= MAX_LEN)
    // verilator lint_on CMPCONST
  end

  // A client leaves a beat untaken only with HOLD_BURSTS bursts or fewer
  // open. At the proof sizes a port holds at most CLIENT_SLOTS + 1 bursts,
  // below the default, so the proofs keep clients that hold every slot.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_hold_env
    `ALC_ASSUME(m_fv_hold_rule, rd_valid[c] && !rd_ready_i[c],
                int'(ptr_t'(cl_wr_q[c] - cl_rd_q[c])) <= HOLD_BURSTS)
  end

  // The subordinate answers only IDs with an open burst, keeps the order of
  // each ID and marks the last beat. Each beat carries its burst number and
  // position, and an error copy, so the client side can check them.
  `ALC_ASSUME(m_fv_r_known_id, m_axi_rvalid_i,
              int'(m_axi_rid_i) < NUM_CLIENTS && id_pending_o[r_client])
  `ALC_ASSUME(m_fv_r_last, m_axi_rvalid_i, m_axi_rlast_i == id_last_o[r_client])
  `ALC_ASSUME(m_fv_r_tag, m_axi_rvalid_i,
              m_axi_rtag_i == (id_tag_o[r_client] | {m_axi_rresp_i != 2'b00, (TagWidth - 1)'(0)}))

  // ==========================================================================
  // AR channel
  // ==========================================================================

  `ALC_ASSERT_IMPLY(
    a_fv_ar_hold, ar_stall_q,
    m_axi_arvalid_o && m_axi_arid_o == ar_id_q && araddr == ar_addr_q && arlen == ar_len_q)
  `ALC_ASSERT_IMPLY(a_fv_ar_shape, m_axi_arvalid_o,
                    arsize == 3'd4 && arburst == 2'b01 && arlen[7:ALC_LEN_W] == '0)
  `ALC_ASSERT_IMPLY(a_fv_ar_aligned, m_axi_arvalid_o, araddr[3:0] == 4'd0)
  `ALC_ASSERT_IMPLY(a_fv_ar_4kb, m_axi_arvalid_o, {1'b0, araddr[11:4]} + 9'(arlen) < 9'd256)
  `ALC_ASSERT_IMPLY(a_fv_ar_expected, m_axi_arvalid_o, order_wr_q != order_rd_q)
  `ALC_ASSERT_IMPLY(
    a_fv_ar_match, m_axi_arvalid_o,
    int'(m_axi_arid_o) < NUM_CLIENTS && ar_client == order_head.client && araddr == order_head.addr && m_axi_arlen_o == order_head.len)
  `ALC_ASSERT_IMPLY(a_fv_req_room, req_fire != '0, order_room)
  `ALC_ASSERT(a_fv_req_single, (req_fire & (req_fire - 1'b1)) == '0)
  `ALC_ASSERT(a_fv_axi_outstanding, axi_out_q <= OutWidth'(MAX_READS))

  // ==========================================================================
  // R channel
  // ==========================================================================

  `ALC_ASSERT(a_fv_rready_out_of_reset, !out_of_reset_q || rready)

  // ==========================================================================
  // Delivery to clients
  // ==========================================================================

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    // The last beat of a burst can wait in the output register after its
    // slot is released, so a client sees one burst more than its slots.
    `ALC_ASSERT(a_fv_client_depth, ptr_t'(cl_wr_q[c] - cl_rd_q[c]) <= ptr_t'(CLIENT_SLOTS + 1))
    `ALC_ASSERT(a_fv_id_depth, ptr_t'(id_wr_q[c] - id_rd_q[c]) <= ptr_t'(CLIENT_SLOTS))
    `ALC_ASSERT_IMPLY(a_fv_beat_expected, rd_valid[c], cl_wr_q[c] != cl_rd_q[c])
    `ALC_ASSERT_IMPLY(a_fv_beat_last, rd_valid[c], rd_beat[c].last == cl_end[c])

    logic [TagWidth-1:0] tag;

    assign tag = rd_beat[c].data[TagWidth-1:0];

    `ALC_ASSERT_IMPLY(a_fv_beat_order, rd_valid[c],
                      tag[TagWidth-2:0] == {cl_rd_q[c][SeqWidth-1:0], cl_beat_q[c]})
    `ALC_ASSERT_IMPLY(a_fv_beat_err, rd_valid[c], rd_beat[c].err == tag[TagWidth-1])
  end

  // ==========================================================================
  // Delivery progress
  // ==========================================================================

  // Once every beat of a client's open bursts has arrived and the client
  // keeps rd_ready_i high, the next beat must reach it within the bound.
  localparam int unsigned ProgressBound = 8;
  localparam int unsigned WaitWidth = $clog2(ProgressBound + 1);

  logic [NUM_CLIENTS-1:0]                in_order;
  logic [NUM_CLIENTS-1:0]                returned;
  logic [NUM_CLIENTS-1:0][WaitWidth-1:0] wait_q;

  always_comb begin
    in_order = '0;
    for (int unsigned i = 0; i < OrderDepth; i++) begin
      if ((OrderWidth + 1)'(i) < (order_wr_q - order_rd_q)) begin
        in_order[order_q[order_rd_q[OrderWidth-1:0]+OrderWidth'(i)].client] = 1'b1;
      end
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_progress
    assign returned[c] = (cl_wr_q[c] != cl_rd_q[c]) && !id_pending_o[c] && !in_order[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q[c] <= '0;
      end else if (returned[c] && rd_ready_i[c] && !dlv_fire[c]) begin
        wait_q[c] <= wait_q[c] + 1'b1;
      end else begin
        wait_q[c] <= '0;
      end
    end

    `ALC_ASSERT(a_fv_delivery_bound, wait_q[c] < WaitWidth'(ProgressBound))
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // These checks tie the shadow queues and counters above to the state of
  // alc_dma_rd, so that the induction step starts only from states that the
  // bursts in flight explain. The queues, pointers, slot table, reorder
  // buffer and pipeline of the design are reached by hierarchical names.
  // A pointer of the design has SeqWidth bits and is lifted to a harness
  // pointer by its distance from cl_rd_q.
  localparam int unsigned FifoDepth  = 2;
  localparam int unsigned NumSlots   = MAX_READS + CLIENT_SLOTS;
  localparam int unsigned SlotWidth  = $clog2(NumSlots);
  localparam int unsigned QueueWidth = SeqWidth - 1;
  localparam int unsigned ReadyWidth = $clog2(CLIENT_SLOTS * ALC_MAX_BEATS + 1);
  localparam int unsigned HeldWidth  = $clog2(CLIENT_SLOTS + 2);
  localparam int unsigned WordWidth  = ALC_DATA_W + 1;

  typedef logic [SeqWidth-1:0]  seq_t;
  typedef logic [ALC_LEN_W-1:0] beat_t;

  typedef struct packed {
    logic [ALC_ID_W-1:0]  id;
    logic [AddrWidth-1:0] addr;
    logic [ALC_LEN_W-1:0] len;
  } ar_entry_t;

  typedef struct packed {
    logic [SlotWidth-1:0] slot;
    beat_t                len;
  } queue_entry_t;

  function automatic logic [WordWidth-1:0] beat_word(seq_t burst, beat_t beat, logic err);
    return {ALC_DATA_W'({err, burst, beat}), err};
  endfunction

  // A position past the last burst must be at its first beat.
  function automatic logic in_burst(beat_t beat, ptr_t burst, ptr_t last, beat_t len);
    return (burst == last) ? (beat == '0) : (beat <= len);
  endfunction

  ar_entry_t [FifoDepth-1:0] ar_entry;
  logic      [          1:0] ar_queued;

  for (genvar j = 0; j < FifoDepth; j++) begin : g_ar_entry
    assign ar_entry[j] = ar_entry_t'(u_dut.u_ar_fifo.mem_q[u_dut.u_ar_fifo.rd_ptr_q ^ 1'(j)]);
  end

  assign ar_queued = u_dut.u_ar_fifo.count_q;

  // The positions of each client follow one another: delivered (cl_rd_q
  // and cl_beat_q), committed, fetched, received and taken from the R
  // channel (id_rd_q and id_beat_q).
  ptr_t  [NUM_CLIENTS-1:0] commit_ptr;
  beat_t [NUM_CLIENTS-1:0] commit_beat;
  ptr_t  [NUM_CLIENTS-1:0] fetch_ptr;
  beat_t [NUM_CLIENTS-1:0] fetch_beat;
  ptr_t  [NUM_CLIENTS-1:0] rx_ptr;
  logic  [NUM_CLIENTS-1:0] rx_pending;
  logic                    positions_ok;

  always_comb begin
    positions_ok = 1'b1;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      logic  piped;
      ptr_t  id_ptr;
      beat_t id_beat;
      ptr_t  open;

      // committed: one beat past the output register
      commit_ptr[c]  = cl_rd_q[c];
      commit_beat[c] = cl_beat_q[c];
      if (u_dut.out_valid_q[c]) begin
        if (u_dut.out_beat_q[c].last) begin
          commit_ptr[c]  = cl_rd_q[c] + 1'b1;
          commit_beat[c] = '0;
        end else begin
          commit_beat[c] = cl_beat_q[c] + 1'b1;
        end
      end

      // fetched: one beat past the pipeline register
      piped         = u_dut.pipe_valid_q && u_dut.pipe_owner_q[c];
      fetch_ptr[c]  = commit_ptr[c];
      fetch_beat[c] = commit_beat[c];
      if (piped) begin
        if (u_dut.pipe_last_q) begin
          fetch_ptr[c]  = commit_ptr[c] + 1'b1;
          fetch_beat[c] = '0;
        end else begin
          fetch_beat[c] = commit_beat[c] + 1'b1;
        end
      end

      // received: the registered R beat is one behind the ID counters
      rx_ptr[c]     = cl_rd_q[c] + ptr_t'(seq_t'(u_dut.rx_ptr_q[c] - cl_rd_q[c][SeqWidth-1:0]));
      rx_pending[c] = u_dut.r_valid_q && (u_dut.r_id_q == ALC_ID_W'(c));
      id_ptr        = rx_ptr[c];
      id_beat       = u_dut.rx_beat_q[c];
      if (rx_pending[c]) begin
        if (u_dut.r_last_q) begin
          id_ptr  = rx_ptr[c] + 1'b1;
          id_beat = '0;
        end else begin
          id_beat = u_dut.rx_beat_q[c] + 1'b1;
        end
      end

      open = ptr_t'(cl_wr_q[c] - cl_rd_q[c]);
      if ((u_dut.dlv_ptr_q[c] != commit_ptr[c][SeqWidth-1:0]) ||
          (u_dut.dlv_beat_q[c] != commit_beat[c]) ||
          (u_dut.fetch_ptr_q[c] != fetch_ptr[c][SeqWidth-1:0]) ||
          (u_dut.fetch_beat_q[c] != fetch_beat[c]) ||
          (u_dut.alloc_ptr_q[c] != cl_wr_q[c][SeqWidth-1:0]) ||
          (id_rd_q[c] != id_ptr) || (id_beat_q[c] != id_beat) ||
          (ptr_t'(commit_ptr[c] - cl_rd_q[c]) > ptr_t'(fetch_ptr[c] - cl_rd_q[c])) ||
          (ptr_t'(fetch_ptr[c] - cl_rd_q[c]) > ptr_t'(rx_ptr[c] - cl_rd_q[c])) ||
          ((fetch_ptr[c] == rx_ptr[c]) && (fetch_beat[c] > u_dut.rx_beat_q[c])) ||
          (ptr_t'(rx_ptr[c] - cl_rd_q[c]) > ptr_t'(id_wr_q[c] - cl_rd_q[c])) ||
          (ptr_t'(id_wr_q[c] - cl_rd_q[c]) > open) ||
          (ptr_t'(cl_wr_q[c] - commit_ptr[c]) > ptr_t'(CLIENT_SLOTS)) ||
          (u_dut.held_q[c] != HeldWidth'(open)) ||
          (u_dut.stalled_q[c] && !u_dut.out_valid_q[c])) begin
        positions_ok = 1'b0;
      end

      // beats within their bursts
      if (!in_burst(cl_beat_q[c], cl_rd_q[c], cl_wr_q[c], cl_len_q[c][cl_rd_q[c][SeqWidth-1:0]]) ||
          !in_burst(commit_beat[c], commit_ptr[c], cl_wr_q[c],
                  cl_len_q[c][commit_ptr[c][SeqWidth-1:0]]) ||
          !in_burst(fetch_beat[c], fetch_ptr[c], cl_wr_q[c],
                  cl_len_q[c][fetch_ptr[c][SeqWidth-1:0]]) ||
          !in_burst(u_dut.rx_beat_q[c], rx_ptr[c], id_wr_q[c],
                  cl_len_q[c][rx_ptr[c][SeqWidth-1:0]])) begin
        positions_ok = 1'b0;
      end
    end
  end

  // queue entries, slot table and the received beats in the buffer
  logic queues_ok;
  logic slots_ok;
  logic buffer_ok;

  always_comb begin
    queues_ok = 1'b1;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      for (int unsigned k = 0; k < CLIENT_SLOTS; k++) begin
        ptr_t         burst;
        queue_entry_t entry;
        burst = commit_ptr[c] + ptr_t'(k);
        entry = queue_entry_t'(u_dut.queue_q[c][burst[QueueWidth-1:0]]);
        if (ptr_t'(k) < ptr_t'(cl_wr_q[c] - commit_ptr[c])) begin
          if ((entry.len != cl_len_q[c][burst[SeqWidth-1:0]]) || !u_dut.slot_busy_q[entry.slot] ||
              (u_dut.slot_owner_q[entry.slot] != ClientWidth'(c)) ||
              (u_dut.slot_seq_q[entry.slot] != burst[SeqWidth-1:0])) begin
            queues_ok = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    slots_ok  = 1'b1;
    buffer_ok = 1'b1;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      logic [ClientWidth-1:0] owner;
      seq_t                   seq;
      ptr_t                   burst;
      queue_entry_t           entry;
      owner = u_dut.slot_owner_q[s];
      seq   = u_dut.slot_seq_q[s];
      burst = cl_rd_q[owner] + ptr_t'(seq_t'(seq - cl_rd_q[owner][SeqWidth-1:0]));
      entry = queue_entry_t'(u_dut.queue_q[owner][seq[QueueWidth-1:0]]);
      if (u_dut.slot_busy_q[s]) begin
        if ((int'(owner) >= NUM_CLIENTS) || (entry.slot != SlotWidth'(s)) ||
            (ptr_t'(burst - commit_ptr[owner]) >= ptr_t'(cl_wr_q[owner] - commit_ptr[owner]))) begin
          slots_ok = 1'b0;
        end
        for (int unsigned b = 0; b < ALC_MAX_BEATS; b++) begin
          logic [WordWidth-1:0] word;
          logic                 received;
          word     = u_dut.u_buffer.g_flops.mem_q[{SlotWidth'(s), beat_t'(b)}];
          received = (ptr_t'(burst - cl_rd_q[owner]) < ptr_t'(rx_ptr[owner] - cl_rd_q[owner]) &&
                      beat_t'(b) <= cl_len_q[owner][seq]) ||
                     (burst == rx_ptr[owner] && beat_t'(b) < u_dut.rx_beat_q[owner]);
          if (received && (word != beat_word(seq, beat_t'(b), word[0]))) begin
            buffer_ok = 1'b0;
          end
        end
      end
    end
  end

  // pipeline, output registers and the registered R beat
  logic pipe_ok;

  always_comb begin
    pipe_ok = ((u_dut.pipe_owner_q & (u_dut.pipe_owner_q - 1'b1)) == '0) &&
              (!u_dut.pipe_valid_q || (u_dut.pipe_owner_q != '0)) &&
              (u_dut.rready_q == out_of_reset_q);
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      queue_entry_t entry;
      seq_t         seq;
      entry = queue_entry_t'(u_dut.queue_q[c][commit_ptr[c][QueueWidth-1:0]]);
      seq   = commit_ptr[c][SeqWidth-1:0];
      if (u_dut.pipe_valid_q && u_dut.pipe_owner_q[c]) begin
        if ((commit_ptr[c] == cl_wr_q[c]) || (u_dut.pipe_slot_q != entry.slot) ||
            (u_dut.pipe_last_q != (commit_beat[c] == entry.len)) ||
            (u_dut.buf_rdata != beat_word(seq, commit_beat[c], u_dut.buf_rdata[0]))) begin
          pipe_ok = 1'b0;
        end
      end
      if (u_dut.out_valid_q[c]) begin
        if ((cl_rd_q[c] == cl_wr_q[c]) ||
            (u_dut.out_beat_q[c] != {ALC_DATA_W'({u_dut.out_beat_q[c].err, cl_rd_q[c][SeqWidth-1:0],
                                                   cl_beat_q[c]}),
                                     cl_end[c], u_dut.out_beat_q[c].err})) begin
          pipe_ok = 1'b0;
        end
      end
      if (rx_pending[c]) begin
        if ((rx_ptr[c] == id_wr_q[c]) ||
            (u_dut.r_last_q != (u_dut.rx_beat_q[c] == cl_len_q[c][rx_ptr[c][SeqWidth-1:0]])) ||
            ({u_dut.r_data_q, u_dut.r_err_q} !=
             beat_word(rx_ptr[c][SeqWidth-1:0], u_dut.rx_beat_q[c], u_dut.r_err_q))) begin
          pipe_ok = 1'b0;
        end
      end
    end
    if (u_dut.r_valid_q && (int'(u_dut.r_id_q) >= NUM_CLIENTS)) begin
      pipe_ok = 1'b0;
    end
    if (!out_of_reset_q && (axi_out_q != '0)) begin
      pipe_ok = 1'b0;
    end
  end

  // arrived beats not yet fetched
  logic ready_ok;

  always_comb begin
    ready_ok = 1'b1;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      logic [ReadyWidth-1:0] count;
      count = ReadyWidth'(u_dut.rx_beat_q[c]) - ReadyWidth'(fetch_beat[c]);
      for (int unsigned k = 0; k <= CLIENT_SLOTS; k++) begin
        ptr_t burst;
        burst = fetch_ptr[c] + ptr_t'(k);
        if (ptr_t'(k) < ptr_t'(rx_ptr[c] - fetch_ptr[c])) begin
          count = count + ReadyWidth'(cl_len_q[c][burst[SeqWidth-1:0]]) + 1'b1;
        end
      end
      if (u_dut.ready_q[c] != count) begin
        ready_ok = 1'b0;
      end
    end
  end

  // AR FIFO against the requests in order, and the ID queues
  logic requests_ok;

  always_comb begin
    ptr_t [NUM_CLIENTS-1:0] ar_next;
    int unsigned            on_bus;
    ar_next     = id_wr_q;
    on_bus      = '0;
    requests_ok = (ar_queued <= 2'(FifoDepth)) &&
                  (u_dut.u_ar_fifo.wr_ptr_q == (u_dut.u_ar_fifo.rd_ptr_q ^ ar_queued[0])) &&
                  ((OrderWidth + 1)'(order_wr_q - order_rd_q) == (OrderWidth + 1)'(ar_queued));
    for (int unsigned j = 0; j < FifoDepth; j++) begin
      order_t expected;
      ptr_t   burst;
      expected = order_q[order_rd_q[OrderWidth-1:0] + OrderWidth'(j)];
      burst    = ar_next[expected.client];
      if (j < int'(ar_queued)) begin
        if ((ar_entry[j].id != ALC_ID_W'(expected.client)) ||
            (int'(expected.client) >= NUM_CLIENTS) || (ar_entry[j].addr != expected.addr) ||
            (ar_entry[j].len != expected.len) ||
            (expected.len != cl_len_q[expected.client][burst[SeqWidth-1:0]])) begin
          requests_ok = 1'b0;
        end
        ar_next[expected.client] = ar_next[expected.client] + 1'b1;
      end
    end
    for (int unsigned i = 0; i < OrderDepth; i++) begin
      if ((order_q[i].addr[3:0] != 4'd0) ||
          ({1'b0, order_q[i].addr[11:4]} + 9'(order_q[i].len) >= 9'd256)) begin
        requests_ok = 1'b0;
      end
    end
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (ar_next[c] != cl_wr_q[c]) begin
        requests_ok = 1'b0;
      end
      for (int unsigned k = 0; k < TrackDepth; k++) begin
        ptr_t burst;
        burst = cl_rd_q[c] + ptr_t'(k);
        if ((ptr_t'(k) < ptr_t'(id_wr_q[c] - cl_rd_q[c])) &&
            (id_len_q[c][burst[SeqWidth-1:0]] != cl_len_q[c][burst[SeqWidth-1:0]])) begin
          requests_ok = 1'b0;
        end
      end
      on_bus = on_bus + int'(ptr_t'(id_wr_q[c] - id_rd_q[c]));
    end
    if ((int'(axi_out_q) != on_bus) ||
        (int'(u_dut.outstanding_q) !=
         int'(axi_out_q) + int'(ar_queued) + int'(u_dut.r_valid_q && u_dut.r_last_q))) begin
      requests_ok = 1'b0;
    end
  end

  // A client that has waited for a cycle is served by the fetch arbiter
  // within NUM_CLIENTS cycles, and its beat then takes two more cycles
  // through the pipeline and the output register.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_progress_state
    logic piped;
    logic shown;

    assign piped = u_dut.pipe_valid_q && u_dut.pipe_owner_q[c];
    assign shown = u_dut.out_valid_q[c];

    `ALC_ASSERT(a_fv_state_progress,
                (wait_q[c] == '0 || (!u_dut.stalled_q[c] && !rx_pending[c] &&
                                     (u_dut.waiting_q[c] || piped || shown))) &&
                (wait_q[c] < WaitWidth'(NUM_CLIENTS) || u_dut.fetch_grant[c] || piped || shown) &&
                (wait_q[c] <= WaitWidth'(NUM_CLIENTS) || piped || shown) &&
                (wait_q[c] <= WaitWidth'(NUM_CLIENTS + 1) || shown) &&
                wait_q[c] <= WaitWidth'(NUM_CLIENTS + 2))
  end

  `ALC_ASSERT(a_fv_state_positions, positions_ok)
  `ALC_ASSERT(a_fv_state_queues, queues_ok)
  `ALC_ASSERT(a_fv_state_slots, slots_ok)
  `ALC_ASSERT(a_fv_state_buffer, buffer_ok)
  `ALC_ASSERT(a_fv_state_pipe, pipe_ok)
  `ALC_ASSERT(a_fv_state_ready, ready_ok)
  `ALC_ASSERT(a_fv_state_requests, requests_ok)

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_long_wait, wait_q[0] == WaitWidth'(3))
  `ALC_FV_COVER(c_fv_long_burst, burst_done_o[0] && cl_head_len[0] != '0)
  `ALC_FV_COVER(c_fv_both_open, id_pending_o[0] && id_pending_o[NUM_CLIENTS-1])
  `ALC_FV_COVER(c_fv_reads_full, axi_out_q == OutWidth'(MAX_READS))
  `ALC_FV_COVER(c_fv_client_full, ptr_t'(id_wr_q[0] - id_rd_q[0]) == ptr_t'(CLIENT_SLOTS))
  `ALC_FV_COVER(c_fv_second_burst, burst_done_o[NUM_CLIENTS-1] && cl_rd_q[NUM_CLIENTS-1] != '0)

endmodule
