// ============================================================================
// tb_top.sv : alc_top testbench with bound core and read monitors
// ============================================================================

`include "alc_assert.svh"

module tb_top
  import alc_pkg::*;
  import tb_pkg::*;
  import tb_stream_pkg::*;
#(
  parameter int unsigned NUM_CORES   = 2,
  parameter int unsigned MAX_COUPLES = 512
);

  localparam int unsigned ADDR_WIDTH = TB_ADDR_WIDTH;

  logic clk;

  tb_clk_if                          cif (.clk_i(clk));
  tb_axil_if                         axil (.clk_i(clk));
  tb_axi_if #(.ADDR_WIDTH(ADDR_WIDTH)) axi (.clk_i(clk));

  // ==========================================================================
  // Clock, cycle count and watchdog
  // ==========================================================================

  longint max_cycles;

  // Reset falls after time zero, so that the asynchronous reset sees an
  // edge whatever the random initial state.
  initial begin
    clk       = 1'b0;
    cif.rst_n = 1'b1;
    cif.cycle = 0;
    clock_if  = cif;
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    fork
      #2 cif.rst_n = 1'b0;
    join_none
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cif.cycle <= cif.cycle + 1;
    if (cif.cycle >= max_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cif.cycle);
      $fatal(1, "watchdog");
    end
  end

  // ==========================================================================
  // Design under test
  // ==========================================================================

  alc_top #(
    .NUM_CORES  (NUM_CORES),
    .MAX_COUPLES(MAX_COUPLES),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_dut (
    .clk_i           (clk),
    .rst_ni          (cif.rst_n),
    .s_axil_awvalid_i(axil.awvalid),
    .s_axil_awready_o(axil.awready),
    .s_axil_awaddr_i (axil.awaddr),
    .s_axil_awprot_i (axil.awprot),
    .s_axil_wvalid_i (axil.wvalid),
    .s_axil_wready_o (axil.wready),
    .s_axil_wdata_i  (axil.wdata),
    .s_axil_wstrb_i  (axil.wstrb),
    .s_axil_bvalid_o (axil.bvalid),
    .s_axil_bready_i (axil.bready),
    .s_axil_bresp_o  (axil.bresp),
    .s_axil_arvalid_i(axil.arvalid),
    .s_axil_arready_o(axil.arready),
    .s_axil_araddr_i (axil.araddr),
    .s_axil_arprot_i (axil.arprot),
    .s_axil_rvalid_o (axil.rvalid),
    .s_axil_rready_i (axil.rready),
    .s_axil_rdata_o  (axil.rdata),
    .s_axil_rresp_o  (axil.rresp),
    .m_axi_awvalid_o (axi.awvalid),
    .m_axi_awready_i (axi.awready),
    .m_axi_awid_o    (axi.awid),
    .m_axi_awaddr_o  (axi.awaddr),
    .m_axi_awlen_o   (axi.awlen),
    .m_axi_awsize_o  (axi.awsize),
    .m_axi_awburst_o (axi.awburst),
    .m_axi_awcache_o (axi.awcache),
    .m_axi_awprot_o  (axi.awprot),
    .m_axi_wvalid_o  (axi.wvalid),
    .m_axi_wready_i  (axi.wready),
    .m_axi_wdata_o   (axi.wdata),
    .m_axi_wstrb_o   (axi.wstrb),
    .m_axi_wlast_o   (axi.wlast),
    .m_axi_bvalid_i  (axi.bvalid),
    .m_axi_bready_o  (axi.bready),
    .m_axi_bid_i     (axi.bid),
    .m_axi_bresp_i   (axi.bresp),
    .m_axi_arvalid_o (axi.arvalid),
    .m_axi_arready_i (axi.arready),
    .m_axi_arid_o    (axi.arid),
    .m_axi_araddr_o  (axi.araddr),
    .m_axi_arlen_o   (axi.arlen),
    .m_axi_arsize_o  (axi.arsize),
    .m_axi_arburst_o (axi.arburst),
    .m_axi_arcache_o (axi.arcache),
    .m_axi_arprot_o  (axi.arprot),
    .m_axi_rvalid_i  (axi.rvalid),
    .m_axi_rready_o  (axi.rready),
    .m_axi_rid_i     (axi.rid),
    .m_axi_rdata_i   (axi.rdata),
    .m_axi_rresp_i   (axi.rresp),
    .m_axi_rlast_i   (axi.rlast),
    .irq_o           (cif.irq)
  );

  bind alc_core tb_core_mon u_tb_core_mon (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(disp_valid_i),
    .disp_ready_i(disp_ready_o),
    .disp_ctx_i  (disp_ctx_i),
    .abort_i     (abort_i),
    .half_state_i(half_state_o),
    .ext_we_i    (mon_ext_we_o),
    .ext_addr_i  (mon_ext_addr_o),
    .ext_data_i  (mon_ext_data_o),
    .dec_we_i    (mon_dec_we_o),
    .dec_addr_i  (mon_dec_addr_o),
    .dec_bits_i  (mon_dec_bits_o),
    .half_iter_i (mon_half_iter_o),
    .tag_i       (mon_tag_o)
  );

  bind alc_slice tb_slice_mon u_tb_slice_mon (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .disp_valid_i(disp_valid_i),
    .disp_ready_i(disp_ready_o),
    .disp_ctx_i  (disp_ctx_i),
    .idle_i      (idle_o),
    .busy_i      (busy_o)
  );

  bind alc_shared tb_shared_mon u_tb_shared_mon (
    .clk_i      (clk_i),
    .rst_ni     (rst_no),
    .handshake_i({
      s_axil_awready_o,
      s_axil_wready_o,
      s_axil_bvalid_o,
      s_axil_arready_o,
      s_axil_rvalid_o,
      m_axi_awvalid_o,
      m_axi_wvalid_o,
      m_axi_bready_o,
      m_axi_arvalid_o,
      m_axi_rready_o
    })
  );

  // The slot table is read only to check the count formed at the ports.
  bind alc_dma tb_read_hold_mon #(
    .NUM_CLIENTS (NUM_CLIENTS),
    .MAX_READS   (MAX_READS),
    .CLIENT_SLOTS(CLIENT_SLOTS)
  ) u_tb_read_hold_mon (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .rd_req_valid_i(rd_req_valid_i),
    .rd_req_ready_i(rd_req_ready_o),
    .rd_valid_i    (rd_valid_o),
    .rd_ready_i    (rd_ready_i),
    .rd_beat_i     (rd_beat_o),
    .arvalid_i     (m_axi_arvalid_o),
    .arready_i     (m_axi_arready_i),
    .arid_i        (m_axi_arid_o),
    .rvalid_i      (m_axi_rvalid_i),
    .rready_i      (m_axi_rready_o),
    .rid_i         (m_axi_rid_i),
    .rlast_i       (m_axi_rlast_i),
    .slot_busy_i   (u_rd.slot_busy_q)
  );

  // ==========================================================================
  // Port rules around reset
  // ==========================================================================

  int unsigned cycles_out_of_reset;

  always @(posedge clk or negedge cif.rst_n) begin
    if (!cif.rst_n) cycles_out_of_reset <= 0;
    else if (cycles_out_of_reset < 1000) cycles_out_of_reset <= cycles_out_of_reset + 1;
  end

  // While reset is low and for two cycles after it rises, no ready or valid
  // output of either bus port may be high. The first edge is left out. The
  // port flops sit on the synchronized reset, and where its random start
  // value already reads as asserted they see no reset edge, so the simulator
  // clears them only at that edge, where silicon holds them by level.
  always @(posedge clk) begin
    if (cif.cycle > 0 && (!cif.rst_n || cycles_out_of_reset < 2)) begin
      if (axil.awready || axil.wready || axil.bvalid || axil.arready || axil.rvalid ||
          axi.awvalid || axi.wvalid || axi.bready || axi.arvalid || axi.rready) begin
        tb_error("bus port ready or valid high in or just after reset");
      end
    end else if (cycles_out_of_reset > 2 && (!axi.rready || !axi.bready)) begin
      tb_error("RREADY or BREADY low out of reset");
    end
  end

  // ==========================================================================
  // Assertions on the DUT ports
  // ==========================================================================

  logic clk_i;
  logic rst_ni;
  assign clk_i  = clk;
  assign rst_ni = cif.rst_n;

  `ALC_ASSERT_HANDSHAKE(tb_aw_hold, axi.awvalid, axi.awready,
                        {axi.awid, axi.awaddr, axi.awlen, axi.awsize, axi.awburst})
  `ALC_ASSERT_HANDSHAKE(tb_w_hold, axi.wvalid, axi.wready, {axi.wdata, axi.wstrb, axi.wlast})
  `ALC_ASSERT_HANDSHAKE(tb_ar_hold, axi.arvalid, axi.arready,
                        {axi.arid, axi.araddr, axi.arlen, axi.arsize, axi.arburst})
  `ALC_ASSERT_HANDSHAKE(tb_lite_b_hold, axil.bvalid, axil.bready, axil.bresp)
  `ALC_ASSERT_HANDSHAKE(tb_lite_r_hold, axil.rvalid, axil.rready, {axil.rdata, axil.rresp})
  `ALC_ASSERT_KNOWN(tb_known_valid, {axi.awvalid, axi.wvalid, axi.arvalid, axil.bvalid,
                                     axil.rvalid, axil.awready, axil.wready, axil.arready,
                                     cif.irq})

  // ==========================================================================
  // Test
  // ==========================================================================

  tb_axil_drv axil_drv;
  tb_axi_mem  mem;
  tb_env      env;
  tb_tests_spec_drain tests;
  string      test_name;

  // counts, PASS or FAIL line and exit status
  function automatic void end_test();
    tb_info($sformatf({"%0d records, %0d extrinsic and %0d decision writes checked,",
                       " peak %0d reads and %0d writes outstanding, %0d write beats before",
                       " their address"}, env.sb.records, env.sb.ext_checked, env.sb.dec_checked,
                      mem.rd_peak, mem.wr_peak, mem.w_early));
    tb_info($sformatf({"%0d job starts checked, %0d aborts of a decoding half beside a waiting",
                       " successor, %0d with the successor kept"}, env.sb.starts,
                      env.sb.successor_aborts, env.sb.successor_kept));
    if (error_count == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else begin
      $display("FAIL: %s with %0d errors", test_name, error_count);
      $fatal(1, "test failed");
    end
  endfunction

  // The stop runs in a process of its own, because a fork in the test
  // sequence would take two draws from the test stream.
  initial begin
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    @(error_limit_reached);
    tb_info($sformatf("stopped at error %0d, +ERROR_LIMIT=%0d", error_count, error_limit));
    end_test();
  end

  initial begin
    tb_seed_process("test");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    verbose = $test$plusargs("VERBOSE");

    // for diagnosis only, never in the test list
    if ($test$plusargs("DUT_ASSERT_OFF")) $assertoff(0, u_dut);
    axil_drv = new(axil, cif);
    mem      = new(axi, cif);
    env      = new(cif, axil_drv, mem, NUM_CORES, MAX_COUPLES, ADDR_WIDTH);
    sb       = env.sb;
    tests    = new(env, cif);
    axil_drv.idle();
    mem.run();
    @(posedge clk);
    if (core_names.size() != NUM_CORES) begin
      tb_error($sformatf("%0d core monitors bound, %0d cores built", core_names.size(),
                         NUM_CORES));
    end

    tb_info($sformatf("test %s, %0d cores, %0d couples", test_name, NUM_CORES, MAX_COUPLES));
    tests.run(test_name);
    end_test();
  end

endmodule
