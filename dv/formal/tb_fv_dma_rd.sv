// ============================================================================
// tb_fv_dma_rd.sv : random replay of the alc_dma read path properties
// ============================================================================

module tb_fv_dma_rd;

  import alc_pkg::*;

  localparam int unsigned NumClients = 3;
  localparam int unsigned ClientSlots = 16;
  localparam int unsigned HoldBursts = 4;
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned TagWidth = 1 + $clog2(2 * ClientSlots) + ALC_LEN_W;
  localparam int unsigned Cycles = 40_000;

  logic                                        clk_i = 1'b0;
  logic                                        rst_ni = 1'b0;
  logic        [NumClients-1:0]                req_valid;
  logic        [NumClients-1:0][AddrWidth-1:0] req_addr;
  logic        [NumClients-1:0][ALC_LEN_W-1:0] req_len;
  logic        [NumClients-1:0]                rd_ready;
  logic        [NumClients-1:0]                req_ready;
  logic                                        arready;
  logic                                        rvalid;
  logic        [  ALC_ID_W-1:0]                rid;
  logic        [  TagWidth-1:0]                rtag;
  logic        [           1:0]                rresp;
  logic                                        rlast;
  logic                                        arvalid;
  logic        [  ALC_ID_W-1:0]                arid;
  logic        [ ALC_LEN_W-1:0]                arlen;
  logic        [NumClients-1:0]                id_pending;
  logic        [NumClients-1:0]                id_last;
  logic        [NumClients-1:0][ TagWidth-1:0] id_tag;
  logic        [NumClients-1:0]                burst_done;
  logic        [NumClients-1:0]                req_taken_q;
  int unsigned                                 bursts = 0;
  int unsigned                                 most_out = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_dma_rd #(
    .NUM_CLIENTS (NumClients),
    .CLIENT_SLOTS(ClientSlots),
    .HOLD_BURSTS (HoldBursts)
  ) u_harness (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_valid_i (req_valid),
    .rd_req_addr_i  (req_addr),
    .rd_req_len_i   (req_len),
    .rd_ready_i     (rd_ready),
    .rd_req_ready_o (req_ready),
    .m_axi_arready_i(arready),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rid_i    (rid),
    .m_axi_rtag_i   (rtag),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arid_o   (arid),
    .m_axi_arlen_o  (arlen),
    .id_pending_o   (id_pending),
    .id_last_o      (id_last),
    .id_tag_o       (id_tag),
    .burst_done_o   (burst_done)
  );

  always @(posedge clk_i) begin
    req_taken_q <= req_valid & req_ready;
    bursts      <= bursts + $countones(burst_done);
    if (u_harness.axi_out_q > most_out) most_out <= u_harness.axi_out_q;
  end

  // ==========================================================================
  // Clients and subordinate
  // ==========================================================================

  task automatic drive(bit quiet);
    int unsigned pick;
    for (int unsigned c = 0; c < NumClients; c++) begin
      if (!req_valid[c] || req_taken_q[c]) begin
        logic [7:0] line;
        line         = 8'($urandom());
        req_valid[c] = ($urandom_range(3) == 0);
        req_addr[c]  = {4'($urandom()), line, 4'd0};
        req_len[c]   = ALC_LEN_W'($urandom());
        if (int'(line) + int'(req_len[c]) > 255) begin
          req_len[c] = ALC_LEN_W'(255 - int'(line));
        end
      end
      rd_ready[c] = ($urandom_range(3) != 0) ||
                    (int'(u_harness.cl_wr_q[c] - u_harness.cl_rd_q[c]) > HoldBursts);
    end
    arready = ($urandom_range(3) != 0);

    // any open ID, chosen at random
    rvalid = 1'b0;
    pick = $urandom_range(NumClients - 1);
    for (int unsigned step = 0; step < NumClients; step++) begin
      int unsigned c;
      c = (pick + step) % NumClients;
      if (!quiet && !rvalid && id_pending[c] && $urandom_range(3) != 0) begin
        rvalid = 1'b1;
        rid    = ALC_ID_W'(c);
        rresp  = ($urandom_range(15) == 0) ? 2'b10 : 2'b00;
        rlast  = id_last[c];
        rtag   = id_tag[c] | {rresp != 2'b00, (TagWidth - 1)'(0)};
      end
    end
  endtask

  initial begin
    void'($urandom(1));
    req_valid = '0;
    req_addr  = '0;
    req_len   = '0;
    rd_ready  = '0;
    arready   = 1'b0;
    rvalid    = 1'b0;
    rid       = '0;
    rtag      = '0;
    rresp     = '0;
    rlast     = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive((cycle % 2000) >= 1700);
    end
    if (most_out != ALC_MAX_RD_OUT) begin
      $display("FAIL tb_fv_dma_rd: at most %0d reads outstanding", most_out);
      $fatal(1);
    end
    if (bursts < Cycles / 40) begin
      $display("FAIL tb_fv_dma_rd: only %0d bursts delivered", bursts);
      $fatal(1);
    end
    $display("PASS tb_fv_dma_rd: %0d bursts delivered, %0d reads outstanding at most", bursts,
             most_out);
    $finish;
  end

endmodule
