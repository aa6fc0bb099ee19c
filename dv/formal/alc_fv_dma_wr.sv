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
  localparam int unsigned AddrWidth   = 16,
  localparam int unsigned ClientWidth = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1,
  localparam int unsigned SeqWidth    = 2,
  localparam int unsigned TagWidth    = ClientWidth + SeqWidth + ALC_LEN_W,
  localparam int unsigned CountWidth  = $clog2(ALC_MAX_WR_OUT + 2)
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

  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueWidth = $clog2(QueueDepth);

  // Pointers carry two spare bits, so the AW and W positions can be
  // compared in both directions.
  typedef logic [QueueWidth+1:0] qptr_t;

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
    .ADDR_WIDTH (AddrWidth)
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
  // checked against the grant order.
  logic  [NUM_CLIENTS-1:0][QueueDepth-1:0][ALC_LEN_W-1:0] cl_len_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_wr_q;
  qptr_t [NUM_CLIENTS-1:0]                                cl_rd_q;
  logic  [NUM_CLIENTS-1:0][ ALC_LEN_W-1:0]                cl_beat_q;
  logic  [NUM_CLIENTS-1:0][CountWidth-1:0]                cl_out_q;
  logic  [NUM_CLIENTS-1:0]                                cl_end;

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client
    logic [TagWidth-1:0] tag;

    assign wr_req[c].addr  = ALC_ADDR_W'(wr_req_addr_i[c]);
    assign wr_req[c].len   = wr_req_len_i[c];
    assign cl_open_o[c]    = (cl_wr_q[c] != cl_rd_q[c]);
    assign cl_moving_o[c]  = (cl_beat_q[c] != '0);
    assign cl_end[c]       = (cl_beat_q[c] == cl_len_q[c][cl_rd_q[c][QueueWidth-1:0]]);
    assign tag             = {ClientWidth'(c), cl_rd_q[c][SeqWidth-1:0], cl_beat_q[c]};
    assign wr_beat[c].data = ALC_DATA_W'(tag);
    assign wr_beat[c].last = cl_end[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cl_len_q[c]  <= '0;
        cl_wr_q[c]   <= '0;
        cl_rd_q[c]   <= '0;
        cl_beat_q[c] <= '0;
        cl_out_q[c]  <= '0;
      end else begin
        if (req_fire[c]) begin
          cl_len_q[c][cl_wr_q[c][QueueWidth-1:0]] <= wr_req_len_i[c];
          cl_wr_q[c]                              <= cl_wr_q[c] + 1'b1;
        end
        if (beat_fire[c]) begin
          if (cl_end[c]) begin
            cl_beat_q[c] <= '0;
            cl_rd_q[c]   <= cl_rd_q[c] + 1'b1;
          end else begin
            cl_beat_q[c] <= cl_beat_q[c] + 1'b1;
          end
        end
        cl_out_q[c] <= cl_out_q[c] + CountWidth'(req_fire[c]) - CountWidth'(wr_rsp_valid_o[c]);
      end
    end
  end

  // ==========================================================================
  // Bursts in grant order, until their AW and their last W beat
  // ==========================================================================

  typedef struct packed {
    logic [ClientWidth-1:0] client;
    logic [SeqWidth-1:0]    seq;
    logic [AddrWidth-1:0]   addr;
    logic [ALC_LEN_W-1:0]   len;
  } burst_t;

  burst_t [QueueDepth-1:0] burst_q;
  qptr_t                   burst_wr_q;
  qptr_t                   aw_rd_q;
  qptr_t                   w_rd_q;
  logic   [ ALC_LEN_W-1:0] w_beat_q;
  burst_t                  burst_push;
  // Each channel reads only its own fields of the shared entry.
  // verilator lint_off UNUSEDSIGNAL
  burst_t                  aw_head;
  burst_t                  w_head;
  // verilator lint_on UNUSEDSIGNAL
  logic   [  TagWidth-1:0] w_tag;

  always_comb begin
    burst_push = '0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (req_fire[c]) begin
        burst_push.client = ClientWidth'(c);
        burst_push.seq    = cl_wr_q[c][SeqWidth-1:0];
        burst_push.addr   = wr_req_addr_i[c];
        burst_push.len    = wr_req_len_i[c];
      end
    end
  end

  assign aw_head = burst_q[aw_rd_q[QueueWidth-1:0]];
  assign w_head  = burst_q[w_rd_q[QueueWidth-1:0]];
  assign w_tag   = {w_head.client, w_head.seq, w_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_q    <= '0;
      burst_wr_q <= '0;
      aw_rd_q    <= '0;
      w_rd_q     <= '0;
      w_beat_q   <= '0;
    end else begin
      if (req_fire != '0) begin
        burst_q[burst_wr_q[QueueWidth-1:0]] <= burst_push;
        burst_wr_q                          <= burst_wr_q + 1'b1;
      end
      if (aw_fire) begin
        aw_rd_q <= aw_rd_q + 1'b1;
      end
      if (w_fire) begin
        if (wlast) begin
          w_beat_q <= '0;
          w_rd_q   <= w_rd_q + 1'b1;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Bursts the subordinate may answer
  // ==========================================================================

  // A burst can be answered once both its AW and its last beat are in.
  // Bursts keep one order on both channels, so the burst that qualifies is
  // the one at the lagging pointer.
  logic [NUM_CLIENTS-1:0][CountWidth-1:0] id_ready_q;
  logic [NUM_CLIENTS-1:0][CountWidth-1:0] id_done_q;
  logic                                   w_end_fire;
  logic                                   aw_ahead;
  logic                                   newly_ready;
  logic [ClientWidth-1:0]                 ready_client;
  logic [ CountWidth-1:0]                 axi_out_q;
  logic [ CountWidth-1:0]                 granted_q;

  assign w_end_fire = w_fire && wlast;
  assign aw_ahead = qptr_t'(aw_rd_q - w_rd_q) <= qptr_t'(QueueDepth);
  assign newly_ready = (aw_rd_q == w_rd_q) ? (aw_fire && w_end_fire) :
                       aw_ahead ? w_end_fire : aw_fire;
  assign ready_client = aw_ahead ? w_head.client : aw_head.client;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_ready_q <= '0;
      id_done_q  <= '0;
      axi_out_q  <= '0;
      granted_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (newly_ready && ready_client == ClientWidth'(c)) begin
          id_ready_q[c] <= id_ready_q[c] + 1'b1;
        end
        if (b_fire && b_client == ClientWidth'(c)) begin
          id_done_q[c] <= id_done_q[c] + 1'b1;
        end
      end
      axi_out_q <= axi_out_q + CountWidth'(aw_fire) - CountWidth'(b_fire);
      granted_q <= granted_q + CountWidth'(req_fire != '0) - CountWidth'(b_fire);
    end
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_id
    assign id_ready_o[c] = (id_ready_q[c] != id_done_q[c]);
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

  // Clients keep requests and beats steady until taken, never cross 4 KB,
  // offer beats only for accepted bursts and send a burst without a gap
  // once its first beat is taken.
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
    `ALC_ASSUME(m_fv_beat_no_gap, cl_moving_o[c], wr_valid_i[c])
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
  `ALC_ASSERT_IMPLY(a_fv_aw_expected, m_axi_awvalid_o, burst_wr_q != aw_rd_q)
  `ALC_ASSERT_IMPLY(
    a_fv_aw_match, m_axi_awvalid_o,
    int'(awid) < NUM_CLIENTS && awid[ClientWidth-1:0] == aw_head.client && awaddr == aw_head.addr && awlen[ALC_LEN_W-1:0] == aw_head.len)

  // ==========================================================================
  // W channel
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_fv_w_hold, w_stall_q,
                    m_axi_wvalid_o && wdata == w_data_q && wlast == w_last_q)
  `ALC_ASSERT_IMPLY(a_fv_w_expected, m_axi_wvalid_o, burst_wr_q != w_rd_q)
  `ALC_ASSERT_IMPLY(a_fv_w_order, m_axi_wvalid_o, wdata == ALC_DATA_W'(w_tag) && wstrb == '1)
  `ALC_ASSERT_IMPLY(a_fv_w_last, m_axi_wvalid_o, wlast == (w_beat_q == w_head.len))
  `ALC_ASSERT_IMPLY(
    a_fv_burst_room, req_fire != '0,
    qptr_t'(burst_wr_q - w_rd_q) != qptr_t'(QueueDepth) && qptr_t'(burst_wr_q - aw_rd_q) != qptr_t'(QueueDepth))
  `ALC_ASSERT(a_fv_req_single, (req_fire & (req_fire - 1'b1)) == '0)

  // ==========================================================================
  // Responses and outstanding bursts
  // ==========================================================================

  `ALC_ASSERT(a_fv_bready_out_of_reset, !out_of_reset_q || bready)
  `ALC_ASSERT(a_fv_rsp_route, wr_rsp_valid_o == (b_fire_q ? (NUM_CLIENTS'(1) << b_client_q) : '0))
  `ALC_ASSERT(a_fv_axi_outstanding, axi_out_q <= CountWidth'(ALC_MAX_WR_OUT))
  `ALC_ASSERT(a_fv_granted_outstanding, granted_q <= CountWidth'(ALC_MAX_WR_OUT))

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    `ALC_ASSERT_IMPLY(a_fv_rsp_err, wr_rsp_valid_o[c], wr_rsp_err[c] == b_err_q)
    `ALC_ASSERT_IMPLY(a_fv_rsp_expected, wr_rsp_valid_o[c], cl_out_q[c] != '0)
    `ALC_ASSERT(a_fv_client_open, qptr_t'(cl_wr_q[c] - cl_rd_q[c]) <= qptr_t'(2))
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  `ALC_FV_COVER(c_fv_response, wr_rsp_valid_o[NUM_CLIENTS-1])
  `ALC_FV_COVER(c_fv_w_before_aw, w_end_fire && aw_rd_q == w_rd_q)
  `ALC_FV_COVER(c_fv_two_waiting, id_ready_o[0] && id_ready_o[NUM_CLIENTS-1])

endmodule
