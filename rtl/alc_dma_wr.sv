// ============================================================================
// alc_dma_wr.sv : AXI4 write engine with response routing
// ============================================================================

`include "alc_assert.svh"

module alc_dma_wr
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CLIENTS = ALC_NUM_CLIENTS,
  parameter  int unsigned ADDR_WIDTH  = 40,
  parameter  int unsigned MAX_WRITES  = ALC_MAX_WR_OUT,
  localparam int unsigned ClientWidth = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic         [NUM_CLIENTS-1:0] wr_req_valid_i,
  output logic         [NUM_CLIENTS-1:0] wr_req_ready_o,
  input  alc_mem_req_t [NUM_CLIENTS-1:0] wr_req_i,
  input  logic         [NUM_CLIENTS-1:0] wr_valid_i,
  output logic         [NUM_CLIENTS-1:0] wr_ready_o,
  input  alc_wr_beat_t [NUM_CLIENTS-1:0] wr_beat_i,
  output logic         [NUM_CLIENTS-1:0] wr_rsp_valid_o,
  output logic         [NUM_CLIENTS-1:0] wr_rsp_err_o,

  output logic                  m_axi_awvalid_o,
  input  logic                  m_axi_awready_i,
  output logic [  ALC_ID_W-1:0] m_axi_awid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_awaddr_o,
  output logic [           7:0] m_axi_awlen_o,
  output logic [           2:0] m_axi_awsize_o,
  output logic [           1:0] m_axi_awburst_o,
  output logic [           3:0] m_axi_awcache_o,
  output logic [           2:0] m_axi_awprot_o,
  output logic                  m_axi_wvalid_o,
  input  logic                  m_axi_wready_i,
  output logic [ALC_DATA_W-1:0] m_axi_wdata_o,
  output logic [ALC_STRB_W-1:0] m_axi_wstrb_o,
  output logic                  m_axi_wlast_o,
  input  logic                  m_axi_bvalid_i,
  output logic                  m_axi_bready_o,
  input  logic [  ALC_ID_W-1:0] m_axi_bid_i,
  input  logic [           1:0] m_axi_bresp_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned OutstandingWidth = $clog2(MAX_WRITES + 1);
  localparam int unsigned AwWidth = ALC_ID_W + ADDR_WIDTH + ALC_LEN_W;
  localparam int unsigned WWidth = $bits(alc_wr_beat_t);

  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  typedef struct packed {
    logic [ALC_ID_W-1:0]   id;
    logic [ADDR_WIDTH-1:0] addr;
    logic [ALC_LEN_W-1:0]  len;
  } aw_entry_t;

  typedef struct packed {
    logic [ADDR_WIDTH-1:0] addr;
    logic [ALC_LEN_W-1:0]  len;
  } pending_t;

  // ==========================================================================
  // Request acceptance
  // ==========================================================================

  // Each client may park one burst request. The request holds no AXI
  // resource until its first beat is offered, so a client that is slow to
  // present that beat delays only itself.
  logic     [NUM_CLIENTS-1:0] req_eligible;
  logic     [NUM_CLIENTS-1:0] req_grant;
  logic     [ClientWidth-1:0] req_client;
  logic                       req_any;
  logic     [NUM_CLIENTS-1:0] pending_q;
  pending_t [NUM_CLIENTS-1:0] pending_req_q;

  assign req_eligible = wr_req_valid_i & ~pending_q;

  alc_rr_arb #(
    .NUM(NUM_CLIENTS)
  ) u_req_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_eligible),
    .advance_i    (req_any),
    .grant_o      (req_grant),
    .grant_idx_o  (req_client),
    .grant_valid_o(req_any)
  );

  assign wr_req_ready_o = req_grant;

  // ==========================================================================
  // Burst start, once the first beat is offered
  // ==========================================================================

  logic [     NUM_CLIENTS-1:0] start_eligible;
  logic [     ClientWidth-1:0] start_client;
  logic                        start_any;
  logic                        start_take;
  logic                        aw_push_ready;
  logic [OutstandingWidth-1:0] outstanding_q;

  logic                        move_free;
  logic                        w_push;
  logic                        w_end;
  logic                        move_busy_q;
  logic [     ClientWidth-1:0] move_client_q;
  logic [       ALC_LEN_W-1:0] move_len_q;
  logic [       ALC_LEN_W-1:0] move_beat_q;

  // The client being moved is left out, because its wr_valid_i still
  // belongs to the current burst.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      start_eligible[c] = pending_q[c] && wr_valid_i[c] &&
                          !(move_busy_q && move_client_q == ClientWidth'(c));
    end
  end

  alc_rr_arb #(
    .NUM(NUM_CLIENTS)
  ) u_start_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (start_eligible),
    .advance_i    (start_take),
    // verilator lint_off PINCONNECTEMPTY
    .grant_o      (),
    // verilator lint_on PINCONNECTEMPTY
    .grant_idx_o  (start_client),
    .grant_valid_o(start_any)
  );

  // The next burst can start while the last beat of the current one moves.
  assign move_free = !move_busy_q || (w_push && w_end);
  assign start_take = start_any && move_free && aw_push_ready &&
                      (outstanding_q != OutstandingWidth'(MAX_WRITES));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      pending_req_q <= '0;
    end else begin
      if (start_take) begin
        pending_q[start_client] <= 1'b0;
      end
      if (req_any) begin
        pending_q[req_client]          <= 1'b1;
        pending_req_q[req_client].addr <= wr_req_i[req_client].addr[ADDR_WIDTH-1:0];
        pending_req_q[req_client].len  <= wr_req_i[req_client].len;
      end
    end
  end

  // ==========================================================================
  // AW channel
  // ==========================================================================

  aw_entry_t aw_push_entry;
  aw_entry_t aw_head;
  logic      aw_valid;

  assign aw_push_entry.id   = ALC_ID_W'(start_client);
  assign aw_push_entry.addr = pending_req_q[start_client].addr;
  assign aw_push_entry.len  = pending_req_q[start_client].len;

  alc_fifo #(
    .WIDTH(AwWidth),
    .DEPTH(2)
  ) u_aw_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (start_take),
    .in_ready_o (aw_push_ready),
    .in_data_i  (aw_push_entry),
    .out_valid_o(aw_valid),
    .out_ready_i(m_axi_awready_i),
    .out_data_o (aw_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_awvalid_o = aw_valid;
  assign m_axi_awid_o    = aw_head.id;
  assign m_axi_awaddr_o  = aw_head.addr;
  assign m_axi_awlen_o   = 8'(aw_head.len);
  assign m_axi_awsize_o  = AxiSize16;
  assign m_axi_awburst_o = AxiBurstIncr;
  assign m_axi_awcache_o = AxiCache;
  assign m_axi_awprot_o  = AxiProt;

  // ==========================================================================
  // W beats from the moving client
  // ==========================================================================

  logic         w_push_ready;
  alc_wr_beat_t w_push_beat;
  alc_wr_beat_t w_head;
  logic         w_valid;

  assign w_end = (move_beat_q == move_len_q);
  assign w_push = move_busy_q && wr_valid_i[move_client_q] && w_push_ready;

  assign w_push_beat.data = wr_beat_i[move_client_q].data;
  assign w_push_beat.last = w_end;

  always_comb begin
    wr_ready_o = '0;
    wr_ready_o[move_client_q] = move_busy_q && w_push_ready;
  end

  alc_fifo #(
    .WIDTH(WWidth),
    .DEPTH(2)
  ) u_w_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (w_push),
    .in_ready_o (w_push_ready),
    .in_data_i  (w_push_beat),
    .out_valid_o(w_valid),
    .out_ready_i(m_axi_wready_i),
    .out_data_o (w_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // W beats are not held back for AWREADY, because the AXI4 dependency rules
  // forbid that wait. The AW is queued one cycle ahead of the first beat.
  assign m_axi_wvalid_o = w_valid;
  assign m_axi_wdata_o  = w_head.data;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = w_head.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_busy_q   <= 1'b0;
      move_client_q <= '0;
      move_len_q    <= '0;
      move_beat_q   <= '0;
    end else begin
      if (start_take) begin
        move_busy_q   <= 1'b1;
        move_client_q <= start_client;
        move_len_q    <= pending_req_q[start_client].len;
        move_beat_q   <= '0;
      end else if (w_push) begin
        move_beat_q <= move_beat_q + 1'b1;
        if (w_end) begin
          move_busy_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // B channel
  // ==========================================================================

  logic                bready_q;
  logic                b_valid_q;
  logic [ALC_ID_W-1:0] b_id_q;
  logic                b_err_q;

  assign m_axi_bready_o = bready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q      <= 1'b0;
      b_valid_q     <= 1'b0;
      b_id_q        <= '0;
      b_err_q       <= 1'b0;
      outstanding_q <= '0;
    end else begin
      bready_q  <= 1'b1;
      b_valid_q <= m_axi_bvalid_i && bready_q;
      if (m_axi_bvalid_i) begin
        b_id_q  <= m_axi_bid_i;
        b_err_q <= (m_axi_bresp_i != AxiRespOkay);
      end
      outstanding_q <= outstanding_q + OutstandingWidth'(start_take) - OutstandingWidth'(b_valid_q);
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      wr_rsp_valid_o[c] = b_valid_q && (b_id_q == ALC_ID_W'(c));
      wr_rsp_err_o[c]   = b_err_q;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_aw_hold, m_axi_awvalid_o, m_axi_awready_i, aw_head)
  `ALC_ASSERT_HANDSHAKE(a_w_hold, m_axi_wvalid_o, m_axi_wready_i, w_head)
  `ALC_ASSERT_IMPLY(a_aw_4kb, m_axi_awvalid_o,
                    {1'b0, m_axi_awaddr_o[11:4]} + 9'(m_axi_awlen_o) < 9'd256)
  `ALC_ASSERT_IMPLY(a_aw_aligned, m_axi_awvalid_o, m_axi_awaddr_o[3:0] == 4'd0)
  `ALC_ASSERT_IMPLY(a_b_never_waits, m_axi_bvalid_i, m_axi_bready_o)
  `ALC_ASSERT_IMPLY(a_b_expected, b_valid_q, outstanding_q != '0 && int'(b_id_q) < NUM_CLIENTS)
  `ALC_ASSERT(a_outstanding_max, outstanding_q <= OutstandingWidth'(MAX_WRITES))
  `ALC_ASSERT_IMPLY(a_w_last_match, w_push, wr_beat_i[move_client_q].last == w_end)
  `ALC_ASSERT_IMPLY(a_start_pending, start_take, pending_q[start_client])
  `ALC_COVER(c_w_gap, move_busy_q && !wr_valid_i[move_client_q])

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    `ALC_ASSERT_HANDSHAKE(a_req_hold, wr_req_valid_i[c], wr_req_ready_o[c], wr_req_i[c])
    `ALC_ASSERT_HANDSHAKE(a_beat_hold, wr_valid_i[c], wr_ready_o[c], wr_beat_i[c])
    `ALC_ASSERT_IMPLY(a_req_4kb, wr_req_valid_i[c],
                      {1'b0, wr_req_i[c].addr[11:4]} + 9'(wr_req_i[c].len) < 9'd256)
    `ALC_ASSERT_IMPLY(a_req_aligned, wr_req_valid_i[c], wr_req_i[c].addr[3:0] == 4'd0)
  end

endmodule
