// ============================================================================
// alc_dma_rd.sv : AXI4 read engine with shared reorder buffer
// ============================================================================

`include "alc_assert.svh"

module alc_dma_rd
  import alc_pkg::*;
#(
  parameter  int unsigned NUM_CLIENTS  = ALC_NUM_CLIENTS,
  parameter  int unsigned ADDR_WIDTH   = 40,
  parameter  int unsigned MAX_READS    = ALC_MAX_RD_OUT,
  parameter  int unsigned CLIENT_SLOTS = 16,
  parameter  int unsigned HOLD_BURSTS  = 4,
  localparam int unsigned ClientWidth  = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic         [NUM_CLIENTS-1:0] rd_req_valid_i,
  output logic         [NUM_CLIENTS-1:0] rd_req_ready_o,
  input  alc_mem_req_t [NUM_CLIENTS-1:0] rd_req_i,
  output logic         [NUM_CLIENTS-1:0] rd_valid_o,
  input  logic         [NUM_CLIENTS-1:0] rd_ready_i,
  output alc_rd_beat_t [NUM_CLIENTS-1:0] rd_beat_o,

  output logic                  m_axi_arvalid_o,
  input  logic                  m_axi_arready_i,
  output logic [  ALC_ID_W-1:0] m_axi_arid_o,
  output logic [ADDR_WIDTH-1:0] m_axi_araddr_o,
  output logic [           7:0] m_axi_arlen_o,
  output logic [           2:0] m_axi_arsize_o,
  output logic [           1:0] m_axi_arburst_o,
  output logic [           3:0] m_axi_arcache_o,
  output logic [           2:0] m_axi_arprot_o,
  input  logic                  m_axi_rvalid_i,
  output logic                  m_axi_rready_o,
  input  logic [  ALC_ID_W-1:0] m_axi_rid_i,
  input  logic [ALC_DATA_W-1:0] m_axi_rdata_i,
  input  logic [           1:0] m_axi_rresp_i,
  input  logic                  m_axi_rlast_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // A client holds data back only with HOLD_BURSTS bursts or fewer, so
  // CLIENT_SLOTS / HOLD_BURSTS such clients still leave MAX_READS slots.
  localparam int unsigned NumSlots = MAX_READS + CLIENT_SLOTS;
  localparam int unsigned SlotWidth = $clog2(NumSlots);
  localparam int unsigned BeatWidth = ALC_LEN_W;
  localparam int unsigned QueueWidth = $clog2(CLIENT_SLOTS);
  localparam int unsigned QueuePtrWidth = QueueWidth + 1;
  localparam int unsigned ReadyWidth = $clog2(CLIENT_SLOTS * ALC_MAX_BEATS + 1);
  localparam int unsigned OutstandingWidth = $clog2(MAX_READS + 1);
  localparam int unsigned BufferDepth = NumSlots * ALC_MAX_BEATS;
  localparam int unsigned BufferWidth = ALC_DATA_W + 1;
  localparam int unsigned ArWidth = ALC_ID_W + ADDR_WIDTH + ALC_LEN_W;

  localparam logic [2:0] AxiSize16 = 3'd4;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [3:0] AxiCache = 4'b0011;
  localparam logic [2:0] AxiProt = 3'b000;
  localparam logic [1:0] AxiRespOkay = 2'b00;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [BeatWidth-1:0] beat_t;
  typedef logic [QueuePtrWidth-1:0] queue_ptr_t;
  typedef logic [ReadyWidth-1:0] ready_t;

  typedef struct packed {
    logic [ALC_ID_W-1:0]   id;
    logic [ADDR_WIDTH-1:0] addr;
    logic [ALC_LEN_W-1:0]  len;
  } ar_entry_t;

  typedef struct packed {
    slot_t slot;
    beat_t len;
  } queue_entry_t;

  typedef logic [NUM_CLIENTS-1:0] client_set_t;

  function automatic client_set_t first_client(client_set_t clients);
    client_set_t first;
    logic        seen;
    seen = 1'b0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      first[c] = clients[c] && !seen;
      seen     = seen || clients[c];
    end
    return first;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  logic         [        NumSlots-1:0]                   slot_busy_q;
  logic         [        NumSlots-1:0]                   slot_busy_d;

  // per-client bursts in request order
  queue_entry_t [     NUM_CLIENTS-1:0][CLIENT_SLOTS-1:0] queue_q;
  queue_ptr_t   [     NUM_CLIENTS-1:0]                   alloc_ptr_q;
  queue_ptr_t   [     NUM_CLIENTS-1:0]                   rx_ptr_q;
  queue_ptr_t   [     NUM_CLIENTS-1:0]                   fetch_ptr_q;
  queue_ptr_t   [     NUM_CLIENTS-1:0]                   dlv_ptr_q;
  beat_t        [     NUM_CLIENTS-1:0]                   rx_beat_q;
  beat_t        [     NUM_CLIENTS-1:0]                   fetch_beat_q;
  beat_t        [     NUM_CLIENTS-1:0]                   dlv_beat_q;
  ready_t       [     NUM_CLIENTS-1:0]                   ready_q;
  ready_t       [     NUM_CLIENTS-1:0]                   ready_d;
  logic         [     NUM_CLIENTS-1:0]                   waiting_q;
  logic         [     NUM_CLIENTS-1:0]                   waiting_d;

  logic         [OutstandingWidth-1:0]                   outstanding_q;

  // ==========================================================================
  // Request arbitration and slot allocation
  // ==========================================================================

  logic         [     NUM_CLIENTS-1:0]                   req_eligible;
  logic         [     NUM_CLIENTS-1:0]                   req_grant;
  logic         [     ClientWidth-1:0]                   req_client;
  logic                                                  req_any;
  logic                                                  req_take;
  logic                                                  slot_free_any;
  slot_t                                                 slot_free_idx;
  logic                                                  ar_push_ready;
  alc_mem_req_t                                          req_sel;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      req_eligible[c] = rd_req_valid_i[c] &&
                        ((alloc_ptr_q[c] - dlv_ptr_q[c]) != queue_ptr_t'(CLIENT_SLOTS));
    end
  end

  alc_rr_arb #(
    .NUM(NUM_CLIENTS)
  ) u_req_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req_eligible),
    .advance_i    (req_take),
    .grant_o      (req_grant),
    .grant_idx_o  (req_client),
    .grant_valid_o(req_any)
  );

  // lowest free slot
  always_comb begin
    slot_free_any = 1'b0;
    slot_free_idx = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (!slot_busy_q[s]) begin
        slot_free_any = 1'b1;
        slot_free_idx = slot_t'(s);
      end
    end
  end

  assign req_take = req_any && slot_free_any && ar_push_ready &&
                    (outstanding_q != OutstandingWidth'(MAX_READS));
  assign req_sel = rd_req_i[req_client];
  assign rd_req_ready_o = req_take ? req_grant : '0;

  // ==========================================================================
  // AR channel
  // ==========================================================================

  ar_entry_t ar_push_entry;
  ar_entry_t ar_head;
  logic      ar_valid;

  assign ar_push_entry.id   = ALC_ID_W'(req_client);
  assign ar_push_entry.addr = req_sel.addr[ADDR_WIDTH-1:0];
  assign ar_push_entry.len  = req_sel.len;

  alc_fifo #(
    .WIDTH(ArWidth),
    .DEPTH(2)
  ) u_ar_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (req_take),
    .in_ready_o (ar_push_ready),
    .in_data_i  (ar_push_entry),
    .out_valid_o(ar_valid),
    .out_ready_i(m_axi_arready_i),
    .out_data_o (ar_head),
    // verilator lint_off PINCONNECTEMPTY
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  assign m_axi_arvalid_o = ar_valid;
  assign m_axi_arid_o    = ar_head.id;
  assign m_axi_araddr_o  = ar_head.addr;
  assign m_axi_arlen_o   = 8'(ar_head.len);
  assign m_axi_arsize_o  = AxiSize16;
  assign m_axi_arburst_o = AxiBurstIncr;
  assign m_axi_arcache_o = AxiCache;
  assign m_axi_arprot_o  = AxiProt;

  // ==========================================================================
  // R channel into the reorder buffer
  // ==========================================================================

  logic                           rready_q;
  logic                           r_valid_q;
  logic         [   ALC_ID_W-1:0] r_id_q;
  logic         [ ALC_DATA_W-1:0] r_data_q;
  logic                           r_err_q;
  logic                           r_last_q;
  logic         [ClientWidth-1:0] r_client;
  queue_entry_t                   r_entry;
  beat_t                          r_beat;
  logic                           r_end;

  assign m_axi_rready_o = rready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rready_q  <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      rready_q  <= 1'b1;
      r_valid_q <= m_axi_rvalid_i && rready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i) begin
      r_id_q   <= m_axi_rid_i;
      r_data_q <= m_axi_rdata_i;
      r_err_q  <= (m_axi_rresp_i != AxiRespOkay);
      r_last_q <= m_axi_rlast_i;
    end
  end

  assign r_client = r_id_q[ClientWidth-1:0];
  assign r_entry  = queue_q[r_client][rx_ptr_q[r_client][QueueWidth-1:0]];
  assign r_beat   = rx_beat_q[r_client];
  assign r_end    = (r_beat == r_entry.len);

  // ==========================================================================
  // Fetch arbitration
  // ==========================================================================

  // The buffer output holds its data while no read is issued, and serves
  // as a fetch stage shared by all clients. A beat is committed to a client
  // only when it moves into that client's output register. A held beat is
  // dropped when another client fetches, and its client reads it again
  // later, so a stalled client never blocks the buffer port.
  logic         [NUM_CLIENTS-1:0] out_valid_q;
  alc_rd_beat_t [NUM_CLIENTS-1:0] out_beat_q;
  logic         [NUM_CLIENTS-1:0] out_pop;
  logic         [NUM_CLIENTS-1:0] out_free;
  logic         [NUM_CLIENTS-1:0] stalled_q;

  logic         [NUM_CLIENTS-1:0] fetch_active;
  logic         [NUM_CLIENTS-1:0] fetch_active_above;
  logic         [NUM_CLIENTS-1:0] fetch_waiting_above;
  logic         [NUM_CLIENTS-1:0] fetch_active_grant;
  logic         [NUM_CLIENTS-1:0] fetch_waiting_grant;
  logic         [NUM_CLIENTS-1:0] fetch_grant;
  logic         [NUM_CLIENTS-1:0] fetch_mask_d;
  logic         [NUM_CLIENTS-1:0] fetch_mask_q;
  logic                           fetch_any;
  logic                           fetch_repeat;
  logic                           fetch_take;

  queue_entry_t [NUM_CLIENTS-1:0] head_entry;
  logic         [NUM_CLIENTS-1:0] head_end;
  slot_t                          fetch_slot;
  beat_t                          fetch_beat;
  logic                           fetch_end;

  logic                           pipe_valid_q;
  logic         [NUM_CLIENTS-1:0] pipe_owner_q;
  slot_t                          pipe_slot_q;
  logic                           pipe_last_q;
  logic                           pipe_push;
  logic                           pipe_drop;

  assign out_pop = out_valid_q & rd_ready_i;
  assign out_free = ~out_valid_q | rd_ready_i;

  // The arbiter sees registered state only, so no client's ready logic
  // reaches the buffer address. A client that left its beat in the output
  // register last cycle is served only while no other client waits.
  assign fetch_active = waiting_q & ~stalled_q;
  assign fetch_any = (waiting_q != '0);

  // round robin from the client after the last grant, both sets at once
  assign fetch_active_above = fetch_active & fetch_mask_q;
  assign fetch_waiting_above = waiting_q & fetch_mask_q;

  assign fetch_active_grant = (fetch_active_above != '0) ? first_client(
    fetch_active_above
  ) : first_client(
    fetch_active
  );
  assign fetch_waiting_grant = (fetch_waiting_above != '0) ? first_client(
    fetch_waiting_above
  ) : first_client(
    waiting_q
  );
  assign fetch_grant = (fetch_active != '0) ? fetch_active_grant : fetch_waiting_grant;

  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      fetch_mask_d[c] = seen;
      seen            = seen || fetch_grant[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_mask_q <= '1;
      stalled_q    <= '0;
    end else begin
      if (fetch_any) begin
        fetch_mask_q <= fetch_mask_d;
      end
      stalled_q <= out_valid_q & ~rd_ready_i;
    end
  end

  // head burst of every client, ahead of the grant
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      head_entry[c] = queue_q[c][fetch_ptr_q[c][QueueWidth-1:0]];
      head_end[c]   = (fetch_beat_q[c] == head_entry[c].len);
    end
  end

  always_comb begin
    fetch_slot = '0;
    fetch_beat = '0;
    fetch_end  = 1'b0;
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (fetch_grant[c]) begin
        fetch_slot = fetch_slot | head_entry[c].slot;
        fetch_beat = fetch_beat | fetch_beat_q[c];
        fetch_end  = fetch_end | head_end[c];
      end
    end
  end

  // A grant to the client whose held beat cannot move is not issued,
  // because its next beat would replace the held one at the buffer output.
  assign pipe_push    = pipe_valid_q && ((pipe_owner_q & out_free) != '0);
  assign fetch_repeat = pipe_valid_q && !pipe_push && ((pipe_owner_q & fetch_grant) != '0);
  assign fetch_take   = fetch_any && !fetch_repeat;
  assign pipe_drop    = pipe_valid_q && !pipe_push && fetch_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= 1'b0;
      pipe_owner_q <= '0;
      pipe_slot_q  <= '0;
      pipe_last_q  <= 1'b0;
    end else begin
      if (fetch_take) begin
        pipe_valid_q <= 1'b1;
        pipe_owner_q <= fetch_grant;
        pipe_slot_q  <= fetch_slot;
        pipe_last_q  <= fetch_end;
      end else if (pipe_push) begin
        pipe_valid_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================

  logic [BufferWidth-1:0] buf_rdata;

  alc_ram_1r1w #(
    .DEPTH(BufferDepth),
    .WIDTH(BufferWidth)
  ) u_buffer (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (fetch_take),
    .raddr_i({fetch_slot, fetch_beat}),
    .rdata_o(buf_rdata),
    .we_i   (r_valid_q),
    .waddr_i({r_entry.slot, r_beat}),
    .wdata_i({r_data_q, r_err_q})
  );

  // ==========================================================================
  // Client output registers
  // ==========================================================================

  alc_rd_beat_t pipe_beat;

  assign pipe_beat.data = buf_rdata[BufferWidth-1:1];
  assign pipe_beat.last = pipe_last_q;
  assign pipe_beat.err  = buf_rdata[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        if (pipe_push && pipe_owner_q[c]) begin
          out_valid_q[c] <= 1'b1;
        end else if (out_pop[c]) begin
          out_valid_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (pipe_push && pipe_owner_q[c]) begin
        out_beat_q[c] <= pipe_beat;
      end
    end
  end

  assign rd_valid_o = out_valid_q;
  assign rd_beat_o  = out_beat_q;

  // ==========================================================================
  // Slot table, queues and counters
  // ==========================================================================

  // Arrived beats not yet fetched. Each client's bursts arrive in request
  // order, so a beat is waiting for it exactly when its count is not zero.
  // The fetch and the drop come late in the cycle, so the possible counts
  // are formed first and the fetch only selects one.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      ready_t same;
      same = ready_q[c] + ReadyWidth'(r_valid_q && r_client == ClientWidth'(c));
      if (fetch_take && fetch_grant[c]) begin
        ready_d[c]   = same - 1'b1;
        waiting_d[c] = (same != ReadyWidth'(1));
      end else if (pipe_drop && pipe_owner_q[c]) begin
        ready_d[c]   = same + 1'b1;
        waiting_d[c] = 1'b1;
      end else begin
        ready_d[c]   = same;
        waiting_d[c] = (same != '0);
      end
    end
  end

  always_comb begin
    slot_busy_d = slot_busy_q;
    if (req_take) begin
      slot_busy_d[slot_free_idx] = 1'b1;
    end
    if (pipe_push && pipe_last_q) begin
      slot_busy_d[pipe_slot_q] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_busy_q   <= '0;
      queue_q       <= '0;
      alloc_ptr_q   <= '0;
      rx_ptr_q      <= '0;
      fetch_ptr_q   <= '0;
      dlv_ptr_q     <= '0;
      rx_beat_q     <= '0;
      fetch_beat_q  <= '0;
      dlv_beat_q    <= '0;
      ready_q       <= '0;
      waiting_q     <= '0;
      outstanding_q <= '0;
    end else begin
      slot_busy_q <= slot_busy_d;

      // allocation
      if (req_take) begin
        queue_q[req_client][alloc_ptr_q[req_client][QueueWidth-1:0]] <= '{
          slot: slot_free_idx,
          len: req_sel.len
        };
        alloc_ptr_q[req_client] <= alloc_ptr_q[req_client] + 1'b1;
      end

      // arrival
      if (r_valid_q) begin
        if (r_end) begin
          rx_beat_q[r_client] <= '0;
          rx_ptr_q[r_client]  <= rx_ptr_q[r_client] + 1'b1;
        end else begin
          rx_beat_q[r_client] <= r_beat + 1'b1;
        end
      end

      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        // fetch, or back to the committed position after a drop
        if (fetch_take && fetch_grant[c]) begin
          if (head_end[c]) begin
            fetch_beat_q[c] <= '0;
            fetch_ptr_q[c]  <= fetch_ptr_q[c] + 1'b1;
          end else begin
            fetch_beat_q[c] <= fetch_beat_q[c] + 1'b1;
          end
        end else if (pipe_drop && pipe_owner_q[c]) begin
          fetch_beat_q[c] <= dlv_beat_q[c];
          fetch_ptr_q[c]  <= dlv_ptr_q[c];
        end

        // commit
        if (pipe_push && pipe_owner_q[c]) begin
          if (pipe_last_q) begin
            dlv_beat_q[c] <= '0;
            dlv_ptr_q[c]  <= dlv_ptr_q[c] + 1'b1;
          end else begin
            dlv_beat_q[c] <= dlv_beat_q[c] + 1'b1;
          end
        end
      end

      ready_q <= ready_d;
      waiting_q <= waiting_d;

      outstanding_q <= outstanding_q + OutstandingWidth'(req_take) -
                       OutstandingWidth'(r_valid_q && r_end);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (CLIENT_SLOTS < 2 || CLIENT_SLOTS > MAX_READS || (1 << QueueWidth) != CLIENT_SLOTS)
  begin : g_bad_client_slots
    $error("CLIENT_SLOTS must be a power of two from 2 to MAX_READS (%0d)", MAX_READS);
  end

  if (HOLD_BURSTS < 1) begin : g_bad_hold_bursts
    $error("HOLD_BURSTS must be at least 1");
  end

  `ALC_ASSERT_HANDSHAKE(a_ar_hold, m_axi_arvalid_o, m_axi_arready_i, ar_head)
  `ALC_ASSERT_IMPLY(a_ar_4kb, m_axi_arvalid_o,
                    {1'b0, m_axi_araddr_o[11:4]} + 9'(m_axi_arlen_o) < 9'd256)
  `ALC_ASSERT_IMPLY(a_ar_aligned, m_axi_arvalid_o, m_axi_araddr_o[3:0] == 4'd0)
  `ALC_ASSERT_IMPLY(a_r_never_waits, m_axi_rvalid_i, m_axi_rready_o)
  `ALC_ASSERT(a_outstanding_max, outstanding_q <= OutstandingWidth'(MAX_READS))
  `ALC_ASSERT_IMPLY(a_alloc_free_slot, req_take, !slot_busy_q[slot_free_idx])
  `ALC_ASSERT_IMPLY(a_r_expected, r_valid_q,
                    int'(r_id_q) < NUM_CLIENTS && rx_ptr_q[r_client] != alloc_ptr_q[r_client])
  `ALC_ASSERT_IMPLY(a_r_slot_owned, r_valid_q, slot_busy_q[r_entry.slot])
  `ALC_ASSERT_IMPLY(a_r_last_match, r_valid_q, r_last_q == r_end)
  `ALC_ASSERT(a_fetch_onehot, $onehot0(fetch_grant))
  `ALC_ASSERT(a_fetch_grant_waiting, (fetch_grant & ~waiting_q) == '0)
  `ALC_ASSERT(a_fetch_grant_any, (fetch_grant != '0) == fetch_any)
  `ALC_ASSERT_IMPLY(a_fetch_stalled_last, (fetch_grant & stalled_q) != '0, fetch_active == '0)
  `ALC_ASSERT(a_pipe_owner_onehot, $onehot0(pipe_owner_q))
  `ALC_ASSERT_IMPLY(a_pipe_owner_set, pipe_valid_q, pipe_owner_q != '0)
  `ALC_ASSERT_IMPLY(a_drop_other, pipe_drop, (fetch_grant & pipe_owner_q) == '0)

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_client_checks
    `ALC_ASSERT_HANDSHAKE(a_req_hold, rd_req_valid_i[c], rd_req_ready_o[c], rd_req_i[c])
    `ALC_ASSERT_IMPLY(a_req_4kb, rd_req_valid_i[c],
                      {1'b0, rd_req_i[c].addr[11:4]} + 9'(rd_req_i[c].len) < 9'd256)
    `ALC_ASSERT_IMPLY(a_req_aligned, rd_req_valid_i[c], rd_req_i[c].addr[3:0] == 4'd0)
    `ALC_ASSERT(a_queue_range, (alloc_ptr_q[c] - dlv_ptr_q[c]) <= queue_ptr_t'(CLIENT_SLOTS))
    `ALC_ASSERT(a_rx_order, (rx_ptr_q[c] - dlv_ptr_q[c]) <= (alloc_ptr_q[c] - dlv_ptr_q[c]))
    `ALC_ASSERT_IMPLY(a_ready_queued, ready_q[c] != '0, fetch_ptr_q[c] != alloc_ptr_q[c])
    `ALC_ASSERT(a_waiting_count, waiting_q[c] == (ready_q[c] != '0))
    `ALC_ASSERT_IMPLY(a_fetch_committed, !(pipe_valid_q && pipe_owner_q[c]),
                      fetch_ptr_q[c] == dlv_ptr_q[c] && fetch_beat_q[c] == dlv_beat_q[c])
    `ALC_ASSERT_IMPLY(a_fetch_arrived, fetch_take && fetch_grant[c],
                      slot_busy_q[head_entry[c].slot] &&
                      (fetch_ptr_q[c] != rx_ptr_q[c] || fetch_beat_q[c] < rx_beat_q[c]))
    `ALC_ASSERT_HANDSHAKE(a_out_hold, rd_valid_o[c], rd_ready_i[c], rd_beat_o[c])
  end

`ifndef SYNTHESIS
  // Owner and queue position of every slot, kept only to check that each
  // client is served from its own queue in request order.
  logic       [NumSlots-1:0][ClientWidth-1:0] slot_owner_q;
  queue_ptr_t [NumSlots-1:0]                  slot_seq_q;

  // bursts at each client port, from request to last beat taken
  localparam int unsigned HeldWidth = $clog2(CLIENT_SLOTS + 2);
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);

  typedef logic [HeldWidth-1:0] held_t;
  typedef logic [CountWidth-1:0] count_t;

  held_t  [NUM_CLIENTS-1:0] held_q;
  held_t  [NUM_CLIENTS-1:0] queued;
  held_t  [NUM_CLIENTS-1:0] held_in_queue;
  count_t                   slots_busy;
  count_t                   slots_queued;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
        held_q[c] <= held_q[c] + held_t'(rd_req_valid_i[c] && rd_req_ready_o[c]) -
                     held_t'(out_pop[c] && out_beat_q[c].last);
      end
    end
  end

  // A last beat waiting in its output register has already freed its slot.
  always_comb begin
    slots_busy   = '0;
    slots_queued = '0;
    for (int unsigned s = 0; s < NumSlots; s++) begin
      slots_busy = slots_busy + count_t'(slot_busy_q[s]);
    end
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      queued[c]        = held_t'(alloc_ptr_q[c] - dlv_ptr_q[c]);
      held_in_queue[c] = queued[c] + held_t'(out_valid_q[c] && out_beat_q[c].last);
      slots_queued     = slots_queued + count_t'(queued[c]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_take) begin
      slot_owner_q[slot_free_idx] <= req_client;
      slot_seq_q[slot_free_idx]   <= alloc_ptr_q[req_client];
    end
  end

  `ALC_ASSERT_IMPLY(
    a_r_order, r_valid_q,
    slot_owner_q[r_entry.slot] == r_client && slot_seq_q[r_entry.slot] == rx_ptr_q[r_client])
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_order_checks
    `ALC_ASSERT_IMPLY(a_fetch_order, fetch_take && fetch_grant[c],
                      slot_owner_q[head_entry[c].slot] == ClientWidth'(c) &&
                      slot_seq_q[head_entry[c].slot] == fetch_ptr_q[c])
  end

  // Every busy slot belongs to the bursts of one client port, so a client
  // that keeps the hold rule never holds more than HOLD_BURSTS slots while
  // it leaves a beat untaken.
  `ALC_ASSERT(a_slots_queued, slots_busy == slots_queued)
  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_hold_checks
    `ALC_ASSERT(a_held_queue, held_q[c] == held_in_queue[c])
    `ALC_ASSERT_IMPLY(a_hold_rule, rd_valid_o[c] && !rd_ready_i[c], int'(held_q[c]) <= HOLD_BURSTS)
  end
`endif

endmodule
