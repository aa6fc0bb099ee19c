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
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_long_wait, wait_q[0] == WaitWidth'(3))
  `ALC_FV_COVER(c_fv_long_burst, burst_done_o[0] && cl_head_len[0] != '0)
  `ALC_FV_COVER(c_fv_both_open, id_pending_o[0] && id_pending_o[NUM_CLIENTS-1])
  `ALC_FV_COVER(c_fv_reads_full, axi_out_q == OutWidth'(MAX_READS))
  `ALC_FV_COVER(c_fv_client_full, ptr_t'(id_wr_q[0] - id_rd_q[0]) == ptr_t'(CLIENT_SLOTS))
  `ALC_FV_COVER(c_fv_second_burst, burst_done_o[NUM_CLIENTS-1] && cl_rd_q[NUM_CLIENTS-1] != '0)

endmodule
