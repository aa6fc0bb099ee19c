// ============================================================================
// tb_fv_dma_wr.sv : random replay of the alc_dma write path properties
// ============================================================================

module tb_fv_dma_wr;

  import alc_pkg::*;

  localparam int unsigned NumClients = 3;
  localparam int unsigned AddrWidth = 16;
  localparam int unsigned Cycles = 40_000;

  logic                                        clk_i = 1'b0;
  logic                                        rst_ni = 1'b0;
  logic        [NumClients-1:0]                req_valid;
  logic        [NumClients-1:0][AddrWidth-1:0] req_addr;
  logic        [NumClients-1:0][ALC_LEN_W-1:0] req_len;
  logic        [NumClients-1:0]                beat_valid;
  logic        [NumClients-1:0]                req_ready;
  logic        [NumClients-1:0]                beat_ready;
  logic        [NumClients-1:0]                rsp_valid;
  logic                                        awready;
  logic                                        wready;
  logic                                        bvalid;
  logic        [  ALC_ID_W-1:0]                bid;
  logic        [           1:0]                bresp;
  logic                                        awvalid;
  logic                                        wvalid;
  logic        [NumClients-1:0]                cl_open;
  logic        [NumClients-1:0]                cl_moving;
  logic        [NumClients-1:0]                id_ready;
  logic        [NumClients-1:0]                req_taken_q;
  logic        [NumClients-1:0]                beat_taken_q;
  int unsigned                                 gap_left[NumClients];
  int unsigned                                 responses = 0;
  int unsigned                                 most_out = 0;
  int unsigned                                 most_out_gap = 0;
  int unsigned                                 gap_cycles = 0;
  int unsigned                                 gap_bursts = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_dma_wr #(
    .NUM_CLIENTS(NumClients)
  ) u_harness (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .wr_req_valid_i (req_valid),
    .wr_req_addr_i  (req_addr),
    .wr_req_len_i   (req_len),
    .wr_valid_i     (beat_valid),
    .wr_req_ready_o (req_ready),
    .wr_ready_o     (beat_ready),
    .wr_rsp_valid_o (rsp_valid),
    .m_axi_awready_i(awready),
    .m_axi_wready_i (wready),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .m_axi_awvalid_o(awvalid),
    .m_axi_wvalid_o (wvalid),
    .cl_open_o      (cl_open),
    .cl_moving_o    (cl_moving),
    .id_ready_o     (id_ready)
  );

  always @(posedge clk_i) begin
    req_taken_q  <= req_valid & req_ready;
    beat_taken_q <= beat_valid & beat_ready;
    responses    <= responses + $countones(rsp_valid);
    if (u_harness.axi_out_q > most_out) most_out <= u_harness.axi_out_q;
    if (rst_ni && u_harness.cl_gap != '0 && u_harness.axi_out_q > most_out_gap) begin
      most_out_gap <= u_harness.axi_out_q;
    end
    if (rst_ni) begin
      gap_cycles <= gap_cycles + $countones(u_harness.cl_gap);
      gap_bursts <= gap_bursts + $countones(u_harness.beat_fire & u_harness.cl_end & u_harness.cl_gap_q);
    end
  end

  // ==========================================================================
  // Clients and subordinate
  // ==========================================================================

  // The tb sees the open and moving flags after the edge, so it holds a
  // beat that was offered and not yet taken on its own. When a beat is
  // taken and its burst goes on, the client leaves a gap of 1 to 12 cycles
  // before the next beat one time in four, so the gaps fall inside bursts.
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
      if (beat_valid[c] && !beat_taken_q[c] && cl_open[c]) begin
        beat_valid[c] = 1'b1;
      end else if (gap_left[c] != 0) begin
        gap_left[c]   = gap_left[c] - 1;
        beat_valid[c] = 1'b0;
      end else if (cl_moving[c] && beat_taken_q[c] && $urandom_range(3) == 0) begin
        gap_left[c]   = $urandom_range(11);
        beat_valid[c] = 1'b0;
      end else begin
        beat_valid[c] = cl_open[c] && (cl_moving[c] || $urandom_range(1) == 0);
      end
    end
    awready = ($urandom_range(3) != 0);
    wready = ($urandom_range(3) != 0);

    bvalid = 1'b0;
    pick = $urandom_range(NumClients - 1);
    for (int unsigned step = 0; step < NumClients; step++) begin
      int unsigned c;
      c = (pick + step) % NumClients;
      if (!quiet && !bvalid && id_ready[c] && $urandom_range(1) == 0) begin
        bvalid = 1'b1;
        bid    = ALC_ID_W'(c);
        bresp  = ($urandom_range(15) == 0) ? 2'b10 : 2'b00;
      end
    end
  endtask

  initial begin
    void'($urandom(1));
    req_valid  = '0;
    req_addr   = '0;
    req_len    = '0;
    beat_valid = '0;
    awready    = 1'b0;
    wready     = 1'b0;
    bvalid     = 1'b0;
    bid        = '0;
    bresp      = '0;
    gap_left   = '{default: 0};
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive((cycle % 2000) >= 1700);
    end
    if (most_out != ALC_MAX_WR_OUT) begin
      $display("FAIL tb_fv_dma_wr: at most %0d writes outstanding", most_out);
      $fatal(1);
    end
    if (responses < Cycles / 40) begin
      $display("FAIL tb_fv_dma_wr: only %0d responses", responses);
      $fatal(1);
    end
    if (most_out_gap != ALC_MAX_WR_OUT || gap_bursts < Cycles / 400) begin
      $display("FAIL tb_fv_dma_wr: %0d bursts with a gap, at most %0d writes outstanding in a gap",
               gap_bursts, most_out_gap);
      $fatal(1);
    end
    $write("PASS tb_fv_dma_wr: %0d responses, %0d writes outstanding at most, ", responses,
           most_out);
    $display("%0d bursts with a gap (%0d gap cycles), %0d writes outstanding in a gap",
             gap_bursts, gap_cycles, most_out_gap);
    $finish;
  end

endmodule
