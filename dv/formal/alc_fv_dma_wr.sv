// ============================================================================
// alc_fv_dma_wr.sv : formal harness for the alc_dma write path
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_dma_wr
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CLIENTS = 2,
  parameter  int unsigned MAX_LEN     = ALC_MAX_BEATS - 1,
  parameter  int unsigned MAX_WRITES  = ALC_MAX_WR_OUT,
  localparam int unsigned AddrWidth   = 16,
  localparam int unsigned ClientWidth = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1,
  localparam int unsigned QueueDepth  = 1 << $clog2(MAX_WRITES + 2),
  localparam int unsigned QueueWidth  = $clog2(QueueDepth),
  localparam int unsigned TagWidth    = ClientWidth + QueueWidth + ALC_LEN_W,
  localparam int unsigned CountWidth  = $clog2(MAX_WRITES + NUM_CLIENTS + 2)
) (
  input logic clk_i,
  input logic rst_ni,

  // clients
  input  logic [NUM_CLIENTS-1:0]                wr_req_valid_i,
  input  logic [NUM_CLIENTS-1:0][AddrWidth-1:0] wr_req_addr_i,
  input  logic [NUM_CLIENTS-1:0][ALC_LEN_W-1:0] wr_req_len_i,
  input  logic [NUM_CLIENTS-1:0]                wr_valid_i,
  output logic [NUM_CLIENTS-1:0]                wr_req_ready_o,
  output logic [NUM_CLIENTS-1:0]                wr_ready_o,
  output logic [NUM_CLIENTS-1:0]                wr_rsp_valid_o,

  // subordinate
  input  logic                m_axi_awready_i,
  input  logic                m_axi_wready_i,
  input  logic                m_axi_bvalid_i,
  input  logic [ALC_ID_W-1:0] m_axi_bid_i,
  input  logic [         1:0] m_axi_bresp_i,
  output logic                m_axi_awvalid_o,
  output logic                m_axi_wvalid_o,

  // legal client beats and subordinate answers, for the simulation driver
  output logic [NUM_CLIENTS-1:0] cl_open_o,
  output logic [NUM_CLIENTS-1:0] cl_moving_o,
  output logic [NUM_CLIENTS-1:0] id_ready_o
);

  // A client holds at most MAX_WRITES bursts on the bus and one parked
  // request, so each of its queues has room for every burst it can open.
  typedef logic [QueueWidth:0] qptr_t;

  // ==========================================================================
  // Design under proof
  // ==========================================================================

  alc_mem_req_t [NUM_CLIENTS-1:0] wr_req;
  alc_wr_beat_t [NUM_CLIENTS-1:0] wr_beat;
  logic         [NUM_CLIENTS-1:0] wr_rsp_err;
  logic         [   ALC_ID_W-1:0] awid;
  logic         [  AddrWidth-1:0] awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic         [ ALC_DATA_W-1:0] wdata;
  logic         [ ALC_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           bready;

  alc_dma_wr #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .ADDR_WIDTH (AddrWidth),
    .MAX_WRITES (MAX_WRITES)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_req_valid_i (wr_req_valid_i),
    .wr_req_ready_o (wr_req_ready_o),
    .wr_req_i       (wr_req),
    .wr_valid_i     (wr_valid_i),
    .wr_ready_o     (wr_ready_o),
    .wr_beat_i      (wr_beat),
    .wr_rsp_valid_o (wr_rsp_valid_o),
    .wr_rsp_err_o   (wr_rsp_err),
    .m_axi_awvalid_o(m_axi_awvalid_o),
    .m_axi_awready_i(m_axi_awready_i),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    // verilator lint_off PINCONNECTEMPTY
    .m_axi_awcache_o(),
    .m_axi_awprot_o (),
    // verilator lint_on PINCONNECTEMPTY
    .m_axi_wvalid_o (m_axi_wvalid_o),
    .m_axi_wready_i (m_axi_wready_i),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_bvalid_i (m_axi_bvalid_i),
    .m_axi_bready_o (bready),
    .m_axi_bid_i    (m_axi_bid_i),
    .m_axi_bresp_i  (m_axi_bresp_i)
  );

  `ALC_FV_RESET

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  logic [NUM_CLIENTS-1:0] req_fire;
  logic [NUM_CLIENTS-1:0] beat_fire;
  logic                   aw_fire;
  logic                   w_fire;
  logic                   b_fire;
  logic [ClientWidth-1:0] b_client;

  assign req_fire  = wr_req_valid_i & wr_req_ready_o;
  assign beat_fire = wr_valid_i & wr_ready_o;
  assign aw_fire   = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire    = m_axi_wvalid_o && m_axi_wready_i;
  assign b_fire    = m_axi_bvalid_i && bready;
  assign b_client  = m_axi_bid_i[ClientWidth-1:0];

  // ==========================================================================
  // Clients
  // ==========================================================================

  // Each client holds its accepted bursts in order. A beat carries the
  // client, its burst number and its position, so the W channel can be
  // checked against the order of each client. While wr_valid_i is low the
  // client drives the complement of its next beat, so a beat taken in a gap
  // reaches the W channel with data that no beat carries.
  logic  [NUM_CLIENTS-1:0][QueueDepth-1:0][ALC_LEN_W-1:0] cl_len_q;
  logic  [NUM_CLIENTS-1:0][QueueDepth-1:0][AddrWidth-1:0] cl_addr_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_wr_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_rd_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_aw_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_w_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_b_q;
  logic  [NUM_CLIENTS-1:0][ ALC_LEN_W-1:0]                cl_beat_q;
  logic  [NUM_CLIENTS-1:0][CountWidth-1:0]                cl_out_q;
  logic  [NUM_CLIENTS-1:0]                                cl_end;
  logic  [NUM_CLIENTS-1:0]                                cl_gap;
  logic  [NUM_CLIENTS-1:0]                                cl_gap_q;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic [TagWidth-1:0] tag;

    assign wr_req[c].addr  = ALC_ADDR_W'(wr_req_addr_i[c]);
    assign wr_req[c].len   = wr_req_len_i[c];
    assign cl_open_o[c]    = (cl_wr_q[c] != cl_rd_q[c]);
    assign cl_moving_o[c]  = (cl_beat_q[c] != '0);
    assign cl_end[c]       = (cl_beat_q[c] == cl_len_q[c][cl_rd_q[c][QueueWidth-1:0]]);
    assign tag             = {ClientWidth'(c), cl_rd_q[c][QueueWidth-1:0], cl_beat_q[c]};
    assign cl_gap[c]       = cl_moving_o[c] && !wr_valid_i[c];
    assign wr_beat[c].data = wr_valid_i[c] ? ALC_DATA_W'(tag) : ~ALC_DATA_W'(tag);
    assign wr_beat[c].last = wr_valid_i[c] ? cl_end[c] : !cl_end[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cl_len_q[c]  <= '0;
        cl_addr_q[c] <= '0;
        cl_wr_q[c]   <= '0;
        cl_rd_q[c]   <= '0;
        cl_beat_q[c] <= '0;
        cl_out_q[c]  <= '0;
        cl_gap_q[c]  <= 1'b0;
      end else begin
        if (req_fire[c]) begin
          cl_len_q[c][cl_wr_q[c][QueueWidth-1:0]]  <= wr_req_len_i[c];
          cl_addr_q[c][cl_wr_q[c][QueueWidth-1:0]] <= wr_req_addr_i[c];
          cl_wr_q[c]                               <= cl_wr_q[c] + 1'b1;
        end
        if (cl_gap[c]) begin
          cl_gap_q[c] <= 1'b1;
        end
        if (beat_fire[c]) begin
          if (cl_end[c]) begin
            cl_beat_q[c] <= '0;
            cl_rd_q[c]   <= cl_rd_q[c] + 1'b1;
            cl_gap_q[c]  <= 1'b0;
          end else begin
            cl_beat_q[c] <= cl_beat_q[c] + 1'b1;
          end
        end
        cl_out_q[c] <= cl_out_q[c] + CountWidth'(req_fire[c]) - CountWidth'(wr_rsp_valid_o[c]);
      end
    end
  end

  // ==========================================================================
  // AW and W channels against each client's order
  // ==========================================================================

  logic [ClientWidth-1:0] aw_client;
  logic [ClientWidth-1:0] w_client;
  logic                   w_open_q;
  logic [ClientWidth-1:0] w_client_q;
  logic [ ALC_LEN_W-1:0]  w_beat_q;
  logic [  TagWidth-1:0]  w_data_tag;
  logic [  TagWidth-1:0]  w_tag;
  logic                   w_start_fire;
  logic                   w_end_fire;
  logic [ALC_LEN_W-1:0]   w_len;

  // A new W burst names its client in its first beat.
  assign aw_client    = awid[ClientWidth-1:0];
  assign w_data_tag   = wdata[TagWidth-1:0];
  assign w_client     = w_open_q ? w_client_q : w_data_tag[TagWidth-1-:ClientWidth];
  assign w_tag        = {w_client, cl_w_q[w_client][QueueWidth-1:0], w_beat_q};
  assign w_len        = cl_len_q[w_client][cl_w_q[w_client][QueueWidth-1:0]];
  assign w_start_fire = w_fire && !w_open_q;
  assign w_end_fire   = w_fire && wlast;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cl_aw_q    <= '0;
      cl_w_q     <= '0;
      cl_b_q     <= '0;
      w_open_q   <= 1'b0;
      w_client_q <= '0;
      w_beat_q   <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (aw_fire && aw_client == ClientWidth'(c)) begin
          cl_aw_q[c] <= cl_aw_q[c] + 1'b1;
        end
        if (w_end_fire && w_client == ClientWidth'(c)) begin
          cl_w_q[c] <= cl_w_q[c] + 1'b1;
        end
        if (b_fire && b_client == ClientWidth'(c)) begin
          cl_b_q[c] <= cl_b_q[c] + 1'b1;
        end
      end
      if (w_fire) begin
        w_open_q   <= !wlast;
        w_client_q <= w_client;
        w_beat_q   <= wlast ? '0 : w_beat_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Burst order shared by AW and W
  // ==========================================================================

  // AXI4 requires W bursts in AW order. Whichever channel reaches a burst
  // first records its client, and the other channel is checked against it.
  localparam int unsigned OrderDepth = QueueDepth;

  logic [OrderDepth-1:0][ClientWidth-1:0] order_q;
  qptr_t                                  aw_count_q;
  qptr_t                                  w_count_q;
  logic                                   w_ahead;
  logic                                   aw_ahead;

  assign w_ahead  = (w_count_q != aw_count_q) && qptr_t'(w_count_q - aw_count_q) <= qptr_t'(OrderDepth);
  assign aw_ahead = (w_count_q != aw_count_q) && !w_ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q    <= '0;
      aw_count_q <= '0;
      w_count_q  <= '0;
    end else begin
      if (aw_fire) begin
        aw_count_q <= aw_count_q + 1'b1;
        if (!w_ahead) begin
          order_q[aw_count_q[QueueWidth-1:0]] <= aw_client;
        end
      end
      if (w_start_fire) begin
        w_count_q <= w_count_q + 1'b1;
        if (!aw_ahead && !(aw_fire && aw_count_q == w_count_q)) begin
          order_q[w_count_q[QueueWidth-1:0]] <= w_client;
        end
      end
    end
  end

  // ==========================================================================
  // Bursts the subordinate may answer
  // ==========================================================================

  // A burst can be answered once both its AW and its last beat are in. Each
  // ID keeps one order on both channels.
  logic [CountWidth-1:0] axi_out_q;
  logic [CountWidth-1:0] granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_out_q <= '0;
      granted_q <= '0;
    end else begin
      axi_out_q <= axi_out_q + CountWidth'(aw_fire) - CountWidth'(b_fire);
      granted_q <= granted_q + CountWidth'(req_fire != '0) - CountWidth'(b_fire);
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_id
    assign id_ready_o[c] = (cl_aw_q[c] != cl_b_q[c]) && (cl_w_q[c] != cl_b_q[c]);
  end

  // ==========================================================================
  // Stall and response history
  // ==========================================================================

  logic                           aw_stall_q;
  logic         [   ALC_ID_W-1:0] aw_id_q;
  logic         [  AddrWidth-1:0] aw_addr_q;
  logic         [            7:0] aw_len_q;
  logic                           w_stall_q;
  logic         [ ALC_DATA_W-1:0] w_data_q;
  logic                           w_last_q;
  logic         [NUM_CLIENTS-1:0] req_stall_q;
  alc_mem_req_t [NUM_CLIENTS-1:0] req_q;
  logic         [NUM_CLIENTS-1:0] beat_stall_q;
  logic                           b_fire_q;
  logic         [ClientWidth-1:0] b_client_q;
  logic                           b_err_q;
  logic                           out_of_reset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q     <= 1'b0;
      aw_id_q        <= '0;
      aw_addr_q      <= '0;
      aw_len_q       <= '0;
      w_stall_q      <= 1'b0;
      w_data_q       <= '0;
      w_last_q       <= 1'b0;
      req_stall_q    <= '0;
      req_q          <= '0;
      beat_stall_q   <= '0;
      b_fire_q       <= 1'b0;
      b_client_q     <= '0;
      b_err_q        <= 1'b0;
      out_of_reset_q <= 1'b0;
    end else begin
      aw_stall_q     <= m_axi_awvalid_o && !m_axi_awready_i;
      aw_id_q        <= awid;
      aw_addr_q      <= awaddr;
      aw_len_q       <= awlen;
      w_stall_q      <= m_axi_wvalid_o && !m_axi_wready_i;
      w_data_q       <= wdata;
      w_last_q       <= wlast;
      req_stall_q    <= wr_req_valid_i & ~wr_req_ready_o;
      req_q          <= wr_req;
      beat_stall_q   <= wr_valid_i & ~wr_ready_o;
      b_fire_q       <= b_fire;
      b_client_q     <= b_client;
      b_err_q        <= (m_axi_bresp_i != 2'b00);
      out_of_reset_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Clients keep requests and beats steady until taken, never cross 4 KB
  // and offer beats only for accepted bursts. Once a beat is taken, the
  // client may hold wr_valid_i low for any number of cycles before its next
  // beat, inside a burst as well as between bursts.
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_env
    `ALC_ASSUME(m_fv_req_hold, req_stall_q[c], wr_req_valid_i[c] && wr_req[c] == req_q[c])
    `ALC_ASSUME(m_fv_req_aligned, wr_req_valid_i[c], wr_req_addr_i[c][3:0] == 4'd0)
    `ALC_ASSUME(m_fv_req_4kb, wr_req_valid_i[c],
                {1'b0, wr_req_addr_i[c][11:4]} + 9'(wr_req_len_i[c]) < 9'd256)
    // The full length range makes this compare constant.
    // verilator lint_off CMPCONST
    `ALC_ASSUME(m_fv_req_len, wr_req_valid_i[c], int'(wr_req_len_i[c]) <= MAX_LEN)
    // verilator lint_on CMPCONST
    `ALC_ASSUME(m_fv_beat_open, wr_valid_i[c], cl_open_o[c])
    `ALC_ASSUME(m_fv_beat_hold, beat_stall_q[c], wr_valid_i[c])
  end

  // The subordinate answers only bursts whose AW and last beat it has
  // taken, in order per ID.
  `ALC_ASSUME(m_fv_b_known, m_axi_bvalid_i, int'(m_axi_bid_i) < NUM_CLIENTS && id_ready_o[b_client])

  // ==========================================================================
  // AW channel
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_fv_aw_hold, aw_stall_q,
                    m_axi_awvalid_o && awid == aw_id_q && awaddr == aw_addr_q && awlen == aw_len_q)
  `ALC_ASSERT_IMPLY(a_fv_aw_shape, m_axi_awvalid_o,
                    awsize == 3'd4 && awburst == 2'b01 && awlen[7:ALC_LEN_W] == '0)
  `ALC_ASSERT_IMPLY(a_fv_aw_aligned, m_axi_awvalid_o, awaddr[3:0] == 4'd0)
  `ALC_ASSERT_IMPLY(a_fv_aw_4kb, m_axi_awvalid_o, {1'b0, awaddr[11:4]} + 9'(awlen) < 9'd256)
  `ALC_ASSERT_IMPLY(a_fv_aw_expected, m_axi_awvalid_o,
                    int'(awid) < NUM_CLIENTS && cl_aw_q[aw_client] != cl_wr_q[aw_client])
  `ALC_ASSERT_IMPLY(a_fv_aw_match, m_axi_awvalid_o,
                    awaddr == cl_addr_q[aw_client][cl_aw_q[aw_client][QueueWidth-1:0]] &&
                    awlen[ALC_LEN_W-1:0] == cl_len_q[aw_client][cl_aw_q[aw_client][QueueWidth-1:0]])
  `ALC_ASSERT_IMPLY(a_fv_aw_order, m_axi_awvalid_o && w_ahead,
                    aw_client == order_q[aw_count_q[QueueWidth-1:0]])

  // ==========================================================================
  // W channel
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_fv_w_hold, w_stall_q,
                    m_axi_wvalid_o && wdata == w_data_q && wlast == w_last_q)
  `ALC_ASSERT_IMPLY(a_fv_w_expected, m_axi_wvalid_o,
                    int'(w_client) < NUM_CLIENTS && cl_w_q[w_client] != cl_wr_q[w_client])
  `ALC_ASSERT_IMPLY(a_fv_w_beat, m_axi_wvalid_o, wdata == ALC_DATA_W'(w_tag) && wstrb == '1)
  `ALC_ASSERT_IMPLY(a_fv_w_last, m_axi_wvalid_o, wlast == (w_beat_q == w_len))
  `ALC_ASSERT_IMPLY(a_fv_w_order, m_axi_wvalid_o && !w_open_q && aw_ahead,
                    w_client == order_q[w_count_q[QueueWidth-1:0]])
  `ALC_ASSERT_IMPLY(a_fv_order_same, aw_fire && w_start_fire && aw_count_q == w_count_q,
                    aw_client == w_client)
  `ALC_ASSERT(a_fv_order_room, qptr_t'(aw_count_q - w_count_q) <= qptr_t'(MAX_WRITES) ||
                               qptr_t'(w_count_q - aw_count_q) <= qptr_t'(2))
  `ALC_ASSERT(a_fv_req_single, (req_fire & (req_fire - 1'b1)) == '0)

  // ==========================================================================
  // Responses and outstanding bursts
  // ==========================================================================

  `ALC_ASSERT(a_fv_bready_out_of_reset, !out_of_reset_q || bready)
  `ALC_ASSERT(a_fv_rsp_route, wr_rsp_valid_o == (b_fire_q ? (NUM_CLIENTS'(1) << b_client_q) : '0))
  `ALC_ASSERT(a_fv_axi_outstanding, axi_out_q <= CountWidth'(MAX_WRITES))
  `ALC_ASSERT(a_fv_granted_outstanding, granted_q <= CountWidth'(MAX_WRITES + NUM_CLIENTS))

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    `ALC_ASSERT_IMPLY(a_fv_rsp_err, wr_rsp_valid_o[c], wr_rsp_err[c] == b_err_q)
    `ALC_ASSERT_IMPLY(a_fv_rsp_expected, wr_rsp_valid_o[c], cl_out_q[c] != '0)
    `ALC_ASSERT(a_fv_client_open, qptr_t'(cl_wr_q[c] - cl_rd_q[c]) <= qptr_t'(2))
    `ALC_ASSERT(a_fv_client_room, qptr_t'(cl_wr_q[c] - cl_b_q[c]) <= qptr_t'(MAX_WRITES + 1))
  end

  // ==========================================================================
  // Induction invariants
  // ==========================================================================

  // These checks tie the shadow counters and queues above to the state of
  // alc_dma_wr, so that the induction step starts only from states that the
  // bursts in flight explain. The FIFOs, the parked requests and the move
  // registers are reached by hierarchical names. Both FIFOs of alc_dma_wr
  // hold two entries.
  localparam int unsigned FifoDepth = 2;
  localparam int unsigned ListDepth = FifoDepth + 1;

  typedef struct packed {
    logic [ALC_ID_W-1:0]  id;
    logic [AddrWidth-1:0] addr;
    logic [ALC_LEN_W-1:0] len;
  } aw_entry_t;

  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [ALC_LEN_W-1:0] len;
  } parked_t;

  aw_entry_t    [FifoDepth-1:0] aw_entry;
  alc_wr_beat_t [FifoDepth-1:0] w_entry;
  logic         [          1:0] aw_queued;
  logic         [          1:0] w_queued;
  logic                         aw_fifo_ok;
  logic                         w_fifo_ok;

  // FIFO entries from the head
  for (genvar j = 0; j < FifoDepth; j++) begin : g_fifo_entry
    assign aw_entry[j] = aw_entry_t'(u_dut.u_aw_fifo.mem_q[u_dut.u_aw_fifo.rd_ptr_q ^ 1'(j)]);
    assign w_entry[j]  = alc_wr_beat_t'(u_dut.u_w_fifo.mem_q[u_dut.u_w_fifo.rd_ptr_q ^ 1'(j)]);
  end

  assign aw_queued  = u_dut.u_aw_fifo.count_q;
  assign w_queued   = u_dut.u_w_fifo.count_q;
  assign aw_fifo_ok = (aw_queued <= 2'(FifoDepth)) &&
                      (u_dut.u_aw_fifo.wr_ptr_q == (u_dut.u_aw_fifo.rd_ptr_q ^ aw_queued[0]));
  assign w_fifo_ok  = (w_queued <= 2'(FifoDepth)) &&
                      (u_dut.u_w_fifo.wr_ptr_q == (u_dut.u_w_fifo.rd_ptr_q ^ w_queued[0]));

  // Per client, cl_b_q <= cl_aw_q <= started and cl_b_q <= cl_w_q <= cl_rd_q
  // <= started, where started counts the bursts whose AW was queued. The
  // parked request is the burst after them.
  logic  [NUM_CLIENTS-1:0] moving;
  qptr_t [NUM_CLIENTS-1:0] started;
  logic                    clients_ok;
  logic                    move_ok;

  always_comb begin
    clients_ok = 1'b1;
    move_ok    = !u_dut.move_busy_q || (int'(u_dut.move_client_q) < NUM_CLIENTS);
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      qptr_t                 open;
      logic [QueueWidth-1:0] parked;
      logic [QueueWidth-1:0] head;
      moving[c]  = u_dut.move_busy_q && (u_dut.move_client_q == ClientWidth'(c));
      started[c] = cl_rd_q[c] + qptr_t'(moving[c]);
      open       = qptr_t'(started[c] - cl_b_q[c]);
      parked     = started[c][QueueWidth-1:0];
      head       = cl_rd_q[c][QueueWidth-1:0];

      if ((open > qptr_t'(MAX_WRITES)) || (qptr_t'(cl_aw_q[c] - cl_b_q[c]) > open) ||
          (qptr_t'(cl_rd_q[c] - cl_b_q[c]) > open) ||
          (qptr_t'(cl_w_q[c] - cl_b_q[c]) > qptr_t'(cl_rd_q[c] - cl_b_q[c])) ||
          (qptr_t'(cl_wr_q[c] - started[c]) != qptr_t'(u_dut.pending_q[c]))) begin
        clients_ok = 1'b0;
      end
      if (u_dut.pending_q[c] && (parked_t'(u_dut.pending_req_q[c]) !=
                                 {cl_addr_q[c][parked], cl_len_q[c][parked]})) begin
        clients_ok = 1'b0;
      end

      if (moving[c]) begin
        if ((u_dut.move_len_q != cl_len_q[c][head]) || (u_dut.move_beat_q != cl_beat_q[c]) ||
            (u_dut.move_beat_q > u_dut.move_len_q)) begin
          move_ok = 1'b0;
        end
      end else if (cl_beat_q[c] != '0) begin
        move_ok = 1'b0;
      end
    end
  end

  // Every stored request is aligned and within 4 KB, because the queues are
  // written only from valid requests.
  logic requests_ok;

  always_comb begin
    requests_ok = 1'b1;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      for (int unsigned entry = 0; entry < QueueDepth; entry++) begin
        if ((cl_addr_q[c][entry][3:0] != 4'd0) ||
            ({1'b0, cl_addr_q[c][entry][11:4]} + 9'(cl_len_q[c][entry]) >= 9'd256)) begin
          requests_ok = 1'b0;
        end
      end
    end
  end

  // Each AW entry is the next burst of its client after the AWs already taken
  // and the entries ahead of it.
  logic [FifoDepth-1:0][ClientWidth-1:0] aw_list;
  logic                                  aw_entries_ok;

  always_comb begin
    qptr_t [NUM_CLIENTS-1:0] aw_next;
    aw_next       = cl_aw_q;
    aw_list       = '0;
    aw_entries_ok = aw_fifo_ok;
    for (int unsigned j = 0; j < FifoDepth; j++) begin
      if (j < int'(aw_queued)) begin
        logic [ClientWidth-1:0] client;
        logic [ QueueWidth-1:0] burst;
        client     = aw_entry[j].id[ClientWidth-1:0];
        burst      = aw_next[client][QueueWidth-1:0];
        aw_list[j] = client;
        if ((int'(aw_entry[j].id) >= NUM_CLIENTS) ||
            (aw_entry[j].addr != cl_addr_q[client][burst]) ||
            (aw_entry[j].len != cl_len_q[client][burst])) begin
          aw_entries_ok = 1'b0;
        end
        aw_next[client] = aw_next[client] + 1'b1;
      end
    end
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (aw_next[c] != started[c]) begin
        aw_entries_ok = 1'b0;
      end
    end
  end

  // The beats in the W FIFO carry on from the W channel position, and the
  // move carries on from the last of them. A burst that has not yet shown
  // its first beat on the W channel is listed in first_list.
  logic [ListDepth-1:0][ClientWidth-1:0] first_list;
  logic [          1:0]                  first_count;
  logic                                  w_entries_ok;

  always_comb begin
    qptr_t [NUM_CLIENTS-1:0] w_next;
    logic                    open;
    logic  [ClientWidth-1:0] open_client;
    logic  [  ALC_LEN_W-1:0] open_beat;
    w_next       = cl_w_q;
    open         = w_open_q;
    open_client  = w_client_q;
    open_beat    = w_beat_q;
    first_list   = '0;
    first_count  = '0;
    w_entries_ok = w_fifo_ok && (w_open_q == (w_beat_q != '0)) &&
                   (!w_open_q || (int'(w_client_q) < NUM_CLIENTS));

    // queued beats
    for (int unsigned j = 0; j < FifoDepth; j++) begin
      if (j < int'(w_queued)) begin
        logic [   TagWidth-1:0] tag;
        logic [ClientWidth-1:0] client;
        logic [ QueueWidth-1:0] burst;
        logic [  ALC_LEN_W-1:0] beat;
        logic [  ALC_LEN_W-1:0] len;
        tag    = w_entry[j].data[TagWidth-1:0];
        client = tag[TagWidth-1-:ClientWidth];
        burst  = w_next[client][QueueWidth-1:0];
        beat   = tag[ALC_LEN_W-1:0];
        len    = cl_len_q[client][burst];
        if ((w_entry[j].data != ALC_DATA_W'(tag)) || (int'(client) >= NUM_CLIENTS) ||
            (open && (client != open_client)) || (beat != (open ? open_beat : '0)) ||
            (tag[ALC_LEN_W+:QueueWidth] != burst) || (beat > len) ||
            (w_entry[j].last != (beat == len))) begin
          w_entries_ok = 1'b0;
        end
        if (!open) begin
          first_list[first_count] = client;
          first_count             = first_count + 1'b1;
        end
        if (w_entry[j].last) begin
          w_next[client] = w_next[client] + 1'b1;
          open           = 1'b0;
        end else begin
          open        = 1'b1;
          open_client = client;
          open_beat   = beat + 1'b1;
        end
      end
    end

    // beat to be moved next
    if (open) begin
      if (!moving[open_client] || (u_dut.move_beat_q != open_beat)) begin
        w_entries_ok = 1'b0;
      end
    end else if (u_dut.move_busy_q) begin
      if (u_dut.move_beat_q != '0) begin
        w_entries_ok = 1'b0;
      end
      first_list[first_count] = u_dut.move_client_q;
      first_count             = first_count + 1'b1;
    end

    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (w_next[c] != cl_rd_q[c]) begin
        w_entries_ok = 1'b0;
      end
    end
  end

  // A burst that one channel has taken and the other has not is recorded in
  // order_q and still held by the other channel, in its FIFO or its move.
  // Bursts that neither has taken are held by both, in the same order.
  logic order_ok;

  always_comb begin
    qptr_t aw_lead;
    qptr_t w_lead;
    aw_lead  = qptr_t'(aw_count_q - w_count_q);
    w_lead   = qptr_t'(w_count_q - aw_count_q);
    order_ok = (qptr_t'(aw_count_q + qptr_t'(aw_queued)) ==
                qptr_t'(w_count_q + qptr_t'(first_count)));
    for (int unsigned j = 0; j < FifoDepth; j++) begin
      qptr_t position;
      qptr_t offset;
      position = qptr_t'(aw_count_q + qptr_t'(j));
      offset   = qptr_t'(position - w_count_q);
      if (j < int'(aw_queued)) begin
        if (w_ahead && (qptr_t'(j) < w_lead)) begin
          if (order_q[position[QueueWidth-1:0]] != aw_list[j]) begin
            order_ok = 1'b0;
          end
        end else if ((offset >= qptr_t'(first_count)) || (first_list[offset] != aw_list[j])) begin
          order_ok = 1'b0;
        end
      end
    end
    for (int unsigned j = 0; j < ListDepth; j++) begin
      qptr_t position;
      position = qptr_t'(w_count_q + qptr_t'(j));
      if ((j < int'(first_count)) && aw_ahead && (qptr_t'(j) < aw_lead)) begin
        if (order_q[position[QueueWidth-1:0]] != first_list[j]) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  // outstanding counts
  logic counts_ok;

  always_comb begin
    logic  [CountWidth-1:0] on_bus;
    logic  [CountWidth-1:0] granted;
    qptr_t                  aw_taken;
    qptr_t                  w_taken;
    on_bus   = '0;
    granted  = '0;
    aw_taken = '0;
    w_taken  = qptr_t'(w_open_q);
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      on_bus   = on_bus + CountWidth'(qptr_t'(cl_aw_q[c] - cl_b_q[c]));
      granted  = granted + CountWidth'(qptr_t'(cl_wr_q[c] - cl_b_q[c]));
      aw_taken = aw_taken + cl_aw_q[c];
      w_taken  = w_taken + cl_w_q[c];
    end
    counts_ok = (axi_out_q == on_bus) && (granted_q == granted) && (aw_count_q == aw_taken) &&
                (w_count_q == w_taken) &&
                (CountWidth'(u_dut.outstanding_q) ==
                 axi_out_q + CountWidth'(aw_queued) + CountWidth'(u_dut.b_valid_q));
  end

  `ALC_ASSERT(a_fv_state_clients, clients_ok)
  `ALC_ASSERT(a_fv_state_move, move_ok)
  `ALC_ASSERT(a_fv_state_requests, requests_ok)
  `ALC_ASSERT(a_fv_state_aw, aw_entries_ok)
  `ALC_ASSERT(a_fv_state_w, w_entries_ok)
  `ALC_ASSERT(a_fv_state_order, order_ok)
  `ALC_ASSERT(a_fv_state_counts, counts_ok)
  `ALC_ASSERT(a_fv_state_bready, bready == out_of_reset_q && (out_of_reset_q || axi_out_q == '0))
  `ALC_ASSERT(a_fv_state_b, b_fire_q == u_dut.b_valid_q &&
                            (!b_fire_q || (u_dut.b_id_q == ALC_ID_W'(b_client_q) &&
                                           u_dut.b_err_q == b_err_q)))

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_state
    `ALC_ASSERT(a_fv_state_rsp,
                cl_out_q[c] == CountWidth'(qptr_t'(cl_wr_q[c] - cl_b_q[c])) +
                               CountWidth'(b_fire_q && b_client_q == ClientWidth'(c)))
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_response, wr_rsp_valid_o[NUM_CLIENTS-1])
  `ALC_FV_COVER(c_fv_w_before_aw, w_end_fire && !aw_ahead && cl_aw_q[w_client] == cl_w_q[w_client])
  `ALC_FV_COVER(c_fv_writes_full, axi_out_q == CountWidth'(MAX_WRITES))
  `ALC_FV_COVER(c_fv_late_first_beat, cl_open_o[0] && !wr_valid_i[0] && w_start_fire && w_client != '0)
  `ALC_FV_COVER(c_fv_two_waiting, id_ready_o[0] && id_ready_o[NUM_CLIENTS-1])

  // Gaps inside a burst, with each limit reached during a gap and a burst
  // that had a gap ending.
  `ALC_FV_COVER(c_fv_gap_writes_full, axi_out_q == CountWidth'(MAX_WRITES) && cl_gap[0])
  `ALC_FV_COVER(c_fv_gap_granted_full,
                granted_q == CountWidth'(MAX_WRITES + NUM_CLIENTS) && cl_gap != '0)
  `ALC_FV_COVER(c_fv_gap_room_full,
                qptr_t'(cl_wr_q[0] - cl_b_q[0]) == qptr_t'(MAX_WRITES + 1) && cl_gap[0])
  `ALC_FV_COVER(c_fv_gap_last_beat, beat_fire[0] && cl_end[0] && cl_gap_q[0])

endmodule
