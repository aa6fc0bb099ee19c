// ============================================================================
// tb_dma.sv : alc_dma unit testbench top
// ============================================================================

module tb_dma;

  import alc_pkg::*;
  import tb_dma_pkg::*;

  parameter int unsigned NUM_CLIENTS = 5;
  parameter int unsigned ADDR_WIDTH = 40;

  localparam longint WatchdogCycles = 400_000;

  // ==========================================================================
  // Clock, reset and DUT signals
  // ==========================================================================

  logic   clk_i = 1'b0;
  logic   rst_ni = 1'b0;
  longint cycle = 0;

  always #1 clk_i = ~clk_i;

  logic         [NUM_CLIENTS-1:0] rd_req_valid;
  logic         [NUM_CLIENTS-1:0] rd_req_ready;
  alc_mem_req_t [NUM_CLIENTS-1:0] rd_req;
  logic         [NUM_CLIENTS-1:0] rd_valid;
  logic         [NUM_CLIENTS-1:0] rd_ready;
  alc_rd_beat_t [NUM_CLIENTS-1:0] rd_beat;
  logic         [NUM_CLIENTS-1:0] wr_req_valid;
  logic         [NUM_CLIENTS-1:0] wr_req_ready;
  alc_mem_req_t [NUM_CLIENTS-1:0] wr_req;
  logic         [NUM_CLIENTS-1:0] wr_valid;
  logic         [NUM_CLIENTS-1:0] wr_ready;
  alc_wr_beat_t [NUM_CLIENTS-1:0] wr_beat;
  logic         [NUM_CLIENTS-1:0] wr_rsp_valid;
  logic         [NUM_CLIENTS-1:0] wr_rsp_err;

  logic                           awvalid;
  logic                           awready;
  logic         [   ALC_ID_W-1:0] awid;
  logic         [ ADDR_WIDTH-1:0] awaddr;
  logic         [            7:0] awlen;
  logic         [            2:0] awsize;
  logic         [            1:0] awburst;
  logic         [            3:0] awcache;
  logic         [            2:0] awprot;
  logic                           wvalid;
  logic                           wready;
  logic         [ ALC_DATA_W-1:0] wdata;
  logic         [ ALC_STRB_W-1:0] wstrb;
  logic                           wlast;
  logic                           bvalid;
  logic                           bready;
  logic         [   ALC_ID_W-1:0] bid;
  logic         [            1:0] bresp;
  logic                           arvalid;
  logic                           arready;
  logic         [   ALC_ID_W-1:0] arid;
  logic         [ ADDR_WIDTH-1:0] araddr;
  logic         [            7:0] arlen;
  logic         [            2:0] arsize;
  logic         [            1:0] arburst;
  logic         [            3:0] arcache;
  logic         [            2:0] arprot;
  logic                           rvalid;
  logic                           rready;
  logic         [   ALC_ID_W-1:0] rid;
  logic         [ ALC_DATA_W-1:0] rdata;
  logic         [            1:0] rresp;
  logic                           rlast;

  alc_dma #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .ADDR_WIDTH (ADDR_WIDTH)
  ) u_dut (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_valid_o     (rd_valid),
    .rd_ready_i     (rd_ready),
    .rd_beat_o      (rd_beat),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_valid_i     (wr_valid),
    .wr_ready_o     (wr_ready),
    .wr_beat_i      (wr_beat),
    .wr_rsp_valid_o (wr_rsp_valid),
    .wr_rsp_err_o   (wr_rsp_err),
    .m_axi_awvalid_o(awvalid),
    .m_axi_awready_i(awready),
    .m_axi_awid_o   (awid),
    .m_axi_awaddr_o (awaddr),
    .m_axi_awlen_o  (awlen),
    .m_axi_awsize_o (awsize),
    .m_axi_awburst_o(awburst),
    .m_axi_awcache_o(awcache),
    .m_axi_awprot_o (awprot),
    .m_axi_wvalid_o (wvalid),
    .m_axi_wready_i (wready),
    .m_axi_wdata_o  (wdata),
    .m_axi_wstrb_o  (wstrb),
    .m_axi_wlast_o  (wlast),
    .m_axi_bvalid_i (bvalid),
    .m_axi_bready_o (bready),
    .m_axi_bid_i    (bid),
    .m_axi_bresp_i  (bresp),
    .m_axi_arvalid_o(arvalid),
    .m_axi_arready_i(arready),
    .m_axi_arid_o   (arid),
    .m_axi_araddr_o (araddr),
    .m_axi_arlen_o  (arlen),
    .m_axi_arsize_o (arsize),
    .m_axi_arburst_o(arburst),
    .m_axi_arcache_o(arcache),
    .m_axi_arprot_o (arprot),
    .m_axi_rvalid_i (rvalid),
    .m_axi_rready_o (rready),
    .m_axi_rid_i    (rid),
    .m_axi_rdata_i  (rdata),
    .m_axi_rresp_i  (rresp),
    .m_axi_rlast_i  (rlast)
  );

  // ==========================================================================
  // Models, stepped on every rising edge
  // ==========================================================================

  tb_cfg     cfg;
  tb_axi_mem mem;
  tb_client  clients        [NUM_CLIENTS];
  bit        running = 1'b0;
  longint    rready_low = 0;

  always @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (running) begin
      if (!rready || !bready) rready_low++;

      mem.arvalid = arvalid;
      mem.arid    = arid;
      mem.araddr  = longint'(araddr);
      mem.arlen   = arlen;
      mem.arsize  = arsize;
      mem.arburst = arburst;
      mem.arcache = arcache;
      mem.arprot  = arprot;
      mem.rready  = rready;
      mem.awvalid = awvalid;
      mem.awid    = awid;
      mem.awaddr  = longint'(awaddr);
      mem.awlen   = awlen;
      mem.awsize  = awsize;
      mem.awburst = awburst;
      mem.awcache = awcache;
      mem.awprot  = awprot;
      mem.wvalid  = wvalid;
      mem.wdata   = wdata;
      mem.wstrb   = wstrb;
      mem.wlast   = wlast;
      mem.bready  = bready;
      mem.step(cycle);

      for (int c = 0; c < NUM_CLIENTS; c++) begin
        clients[c].rd_req_ready = rd_req_ready[c];
        clients[c].rd_valid     = rd_valid[c];
        clients[c].rd_beat      = rd_beat[c];
        clients[c].wr_req_ready = wr_req_ready[c];
        clients[c].wr_ready     = wr_ready[c];
        clients[c].wr_rsp_valid = wr_rsp_valid[c];
        clients[c].wr_rsp_err   = wr_rsp_err[c];
        clients[c].step();
      end
    end
    drive_outputs();
  end

  function automatic void drive_outputs();
    if (!running) begin
      arready      <= 1'b0;
      awready      <= 1'b0;
      wready       <= 1'b0;
      rvalid       <= 1'b0;
      bvalid       <= 1'b0;
      rd_req_valid <= '0;
      rd_ready     <= '0;
      wr_req_valid <= '0;
      wr_valid     <= '0;
      return;
    end
    arready <= mem.arready;
    awready <= mem.awready;
    wready  <= mem.wready;
    rvalid  <= mem.rvalid;
    rid     <= mem.rid;
    rdata   <= mem.rdata;
    rresp   <= mem.rresp;
    rlast   <= mem.rlast;
    bvalid  <= mem.bvalid;
    bid     <= mem.bid;
    bresp   <= mem.bresp;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      rd_req_valid[c] <= clients[c].rd_req_valid;
      rd_req[c]       <= clients[c].rd_req;
      rd_ready[c]     <= clients[c].rd_ready;
      wr_req_valid[c] <= clients[c].wr_req_valid;
      wr_req[c]       <= clients[c].wr_req;
      wr_valid[c]     <= clients[c].wr_valid;
      wr_beat[c]      <= clients[c].wr_beat;
    end
  endfunction

  // ==========================================================================
  // Scenario helpers
  // ==========================================================================

  longint start_cycle;

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk_i);
  endtask

  function automatic bit all_done();
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      if (!clients[c].done()) return 1'b0;
    end
    return mem.idle();
  endfunction

  task automatic wait_done(string what);
    while (!all_done()) begin
      @(posedge clk_i);
      if (cycle - start_cycle > WatchdogCycles) begin
        tb_error($sformatf("%s: watchdog after %0d cycles", what, WatchdogCycles));
        for (int c = 0; c < NUM_CLIENTS; c++) begin
          $display("  client %0d: reads %0d/%0d writes %0d/%0d", c, clients[c].rd_done,
                   clients[c].rd_total, clients[c].wr_done, clients[c].wr_total);
        end
        finish();
      end
    end
  endtask

  // stop every client from first on at the bursts it has issued
  function automatic void stop_clients(int unsigned first);
    for (int c = first; c < NUM_CLIENTS; c++) clients[c].stop();
  endfunction

  typedef enum int {
    BEATS_READ,
    BEATS_WRITE,
    BEATS_CLIENT0,
    BEATS_OTHERS,
    BEATS_OTHER_WRITES
  } beat_count_e;

  function automatic longint beats(beat_count_e count);
    longint sum;
    case (count)
      BEATS_READ:    return mem.r_beats;
      BEATS_WRITE:   return mem.w_beats;
      BEATS_CLIENT0: return clients[0].rd_beats;
      BEATS_OTHER_WRITES: begin
        sum = 0;
        for (int c = 1; c < NUM_CLIENTS; c++) sum += clients[c].wr_beats;
        return sum;
      end
      default: begin
        sum = 0;
        for (int c = 1; c < NUM_CLIENTS; c++) sum += clients[c].rd_beats;
        return sum;
      end
    endcase
  endfunction

  // beats per clock over a window that follows a settling time
  task automatic measure(beat_count_e count, int unsigned settle, int unsigned window,
                         output real rate);
    longint first_beats;
    longint first_cycle;
    wait_cycles(settle);
    first_beats = beats(count);
    first_cycle = cycle;
    wait_cycles(window);
    rate = real'(beats(count) - first_beats) / real'(cycle - first_cycle);
  endtask

  // Every answered burst must hold its own words in memory, and the W
  // channel must have carried no beat that a client did not hand over.
  function automatic void check_landing();
    int unsigned     expect_writes[longint unsigned];
    longint          burst_beats;
    longint          taken_beats;
    longint unsigned addr;
    burst_beats = 0;
    taken_beats = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      taken_beats += clients[c].wr_beats;
      foreach (clients[c].wr_answered[b]) begin
        for (int beat = 0; beat <= clients[c].wr_answered[b].len; beat++) begin
          addr = clients[c].wr_answered[b].beat_addr(beat);
          if (expect_writes.exists(addr)) begin
            expect_writes[addr]++;
          end else begin
            expect_writes[addr] = 1;
          end
          burst_beats++;
        end
      end
    end

    // An address written by two bursts keeps the later one, so only its
    // count is compared.
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      foreach (clients[c].wr_answered[b]) begin
        tb_burst burst;
        burst = clients[c].wr_answered[b];
        for (int beat = 0; beat <= burst.len; beat++) begin
          addr = burst.beat_addr(beat);
          if (expect_writes[addr] != 1) continue;
          if (!mem.stored.exists(addr) || mem.stored[addr] !== write_word(addr, c, burst.seq)) begin
            tb_error($sformatf("client %0d: write %0d beat %0d did not land at %h", c, burst.seq,
                               beat, addr));
          end
        end
      end
    end
    foreach (mem.stored_writes[a]) begin
      if (!expect_writes.exists(a) || expect_writes[a] != mem.stored_writes[a]) begin
        tb_error($sformatf("address %h written %0d times, expected %0d", a, mem.stored_writes[a],
                           expect_writes.exists(a) ? expect_writes[a] : 0));
      end
    end
    if (mem.w_beats != burst_beats || taken_beats != burst_beats) begin
      tb_error($sformatf("%0d W beats and %0d client beats for %0d beats of answered bursts",
                         mem.w_beats, taken_beats, burst_beats));
    end
  endfunction

  string test_name;

  function automatic void finish();
    if (rready_low != 0) begin
      tb_error($sformatf("RREADY or BREADY low for %0d cycles out of reset", rready_low));
    end
    if (error_count == 0) begin
      $display("PASS tb_dma %s clients %0d", test_name, NUM_CLIENTS);
      $finish;
    end else begin
      $display("FAIL tb_dma %s clients %0d: %0d errors", test_name, NUM_CLIENTS, error_count);
      $fatal(1, "test failed");
    end
  endfunction

  function automatic void new_cfg(int unsigned lat_min, int unsigned lat_max, bit reorder);
    cfg            = new();
    cfg.addr_width = ADDR_WIDTH;
    cfg.lat_min    = lat_min;
    cfg.lat_max    = lat_max;
    cfg.reorder    = reorder;
  endfunction

  task automatic reset_and_start(longint unsigned seed);
    mem = new(cfg, seed);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      clients[c] = new(c, cfg, seed);
    end
    running = 1'b0;
    rst_ni  = 1'b0;
    wait_cycles(5);
    @(negedge clk_i);
    rst_ni = 1'b1;
    wait_cycles(2);
    running     = 1'b1;
    start_cycle = cycle;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // mixed traffic with random latency, backpressure, reordering and errors
  task automatic test_random(longint unsigned seed);
    tb_rng rng;
    int unsigned reads;
    int unsigned writes;
    rng                 = new(seed ^ 64'hC0FFEE);
    cfg                 = new();
    cfg.addr_width      = ADDR_WIDTH;
    cfg.lat_min         = rng.range(1, 20);
    cfg.lat_max         = rng.range(40, 300);
    cfg.ar_ready_pct    = rng.range(30, 100);
    cfg.aw_ready_pct    = rng.range(30, 100);
    cfg.w_ready_pct     = rng.range(30, 100);
    cfg.r_valid_pct     = rng.range(40, 100);
    cfg.b_valid_pct     = rng.range(40, 100);
    cfg.reorder         = 1'b1;
    cfg.rd_err_permille = 40;
    cfg.wr_err_permille = 80;
    reset_and_start(seed);
    reads  = (NUM_CLIENTS > 8) ? 30 : 80;
    writes = (NUM_CLIENTS > 8) ? 20 : 50;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      clients[c].rd_req_pct   = rng.range(5, 100);
      clients[c].wr_req_pct   = rng.range(5, 100);
      clients[c].rd_ready_pct = rng.range(20, 100);
      clients[c].add_work(reads, writes);
    end

    // some seeds let most writers leave gaps inside their bursts
    cfg.wr_gaps = rng.chance(50);
    if (cfg.wr_gaps) begin
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        clients[c].wr_gap_pct = rng.chance(25) ? 0 : rng.range(5, 40);
        clients[c].wr_gap_max = rng.range(1, 12);
      end
    end
    wait_done("random");
    begin
      longint rd_errors;
      longint wr_errors;
      rd_errors = 0;
      wr_errors = 0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        rd_errors += clients[c].rd_errors;
        wr_errors += clients[c].wr_errors;
      end
      $display("random seed %0d: %0d cycles, %0d read and %0d write beats", seed,
               cycle - start_cycle, mem.r_beats, mem.w_beats);
      $display("  errors delivered %0d on reads and %0d on writes", rd_errors, wr_errors);
      $display("  outstanding at most %0d reads and %0d writes", mem.rd_outstanding_max,
               mem.wr_outstanding_max);
      $display("  %0d W beats ahead of their AW", mem.w_early);
      if (cfg.wr_gaps) begin
        longint gaps;
        gaps = 0;
        for (int c = 0; c < NUM_CLIENTS; c++) gaps += clients[c].wr_gaps;
        $display("  write gaps: %0d client cycles, %0d W cycles inside a burst", gaps,
                 mem.w_gap_cycles);
        if (gaps == 0) tb_error("no write gap was exercised");
      end
      if (rd_errors == 0 || wr_errors == 0) tb_error("no error response was exercised");
    end
  endtask

  // full bursts at a fixed 200-cycle latency with no backpressure
  task automatic test_throughput();
    real rate;
    new_cfg(200, 200, 1'b0);
    reset_and_start(7);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      clients[c].full_bursts = 1'b1;
      clients[c].rd_req_pct  = 100;
      clients[c].add_work(2000, 0);
    end
    measure(BEATS_READ, 1000, 4000, rate);
    $display("read throughput at 200-cycle latency: %0.3f beats per clock", rate);
    $display("  %0d reads outstanding at most", mem.rd_outstanding_max);
    if (rate < 0.95) tb_error($sformatf("read throughput %0.3f below 0.95", rate));
    if (mem.rd_outstanding_max != ALC_MAX_RD_OUT) begin
      tb_error($sformatf(
               "%0d reads outstanding at most, expected %0d", mem.rd_outstanding_max, ALC_MAX_RD_OUT
               ));
    end
    stop_clients(0);
    wait_done("throughput");

    // One client alone with rd_ready held high must take a beat on every
    // clock of a long stream, as it does in a one-core build.
    clients[0].add_work(2000, 0);
    measure(BEATS_CLIENT0, 1000, 20000, rate);
    $display("read throughput of one client: %0.3f beats per clock over 20000 cycles", rate);
    if (rate < 1.0) tb_error($sformatf("one client took %0.3f beats per clock, below 1.0", rate));
    clients[0].stop();
    wait_done("one client throughput");

    // Writes are bound by eight bursts outstanding, 8 x 16 beats per
    // 200-cycle response latency plus the burst itself.
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      clients[c].wr_req_pct = 100;
      clients[c].add_work(0, 2000);
    end
    measure(BEATS_WRITE, 1000, 4000, rate);
    $display("write throughput at 200-cycle latency: %0.3f beats per clock", rate);
    $display("  %0d writes outstanding at most", mem.wr_outstanding_max);
    if (rate < 0.55) tb_error($sformatf("write throughput %0.3f below 0.55", rate));
    if (mem.wr_outstanding_max != ALC_MAX_WR_OUT) begin
      tb_error(
          $sformatf(
          "%0d writes outstanding at most, expected %0d", mem.wr_outstanding_max, ALC_MAX_WR_OUT));
    end
    stop_clients(0);
    wait_done("write throughput");
  endtask

  // Clients 0 to held - 1 each take HoldBursts full bursts and then stop
  // taking data, the most the hold rule allows.
  task automatic hold_clients(int unsigned held);
    for (int c = 0; c < held; c++) begin
      clients[c].stall       = 1'b1;
      clients[c].full_bursts = 1'b1;
      clients[c].rd_req_pct  = 100;
      clients[c].add_work(HoldBursts, 0);
    end
  endtask

  // wait until every beat of the held bursts has arrived
  task automatic wait_held(int unsigned held);
    longint first;
    bit     arrived;
    first = cycle;
    do begin
      @(posedge clk_i);
      arrived = 1'b1;
      for (int c = 0; c < held; c++) begin
        if (mem.r_beats_id[c] != longint'(HoldBursts * ALC_MAX_BEATS)) arrived = 1'b0;
      end
      if (cycle - first > 20000) begin
        tb_error("held bursts did not arrive within 20000 cycles");
        finish();
      end
    end while (!arrived);
    for (int c = 0; c < held; c++) begin
      if (clients[c].rd_beats != 0 || clients[c].rd_issued != HoldBursts) begin
        tb_error($sformatf("held client %0d issued %0d bursts and took %0d beats", c,
                           clients[c].rd_issued, clients[c].rd_beats));
      end
    end
  endtask

  function automatic void release_clients(int unsigned held);
    for (int c = 0; c < held; c++) clients[c].stall = 1'b0;
  endfunction

  // The other clients read while some clients hold data back. Each of those
  // holds at most HoldBursts slots, so up to ClientSlots / HoldBursts of them
  // leave the others every slot the AXI read limit needs, and the others
  // must keep the rate they reach alone. Saturating traffic at a short
  // latency shows that no beat of theirs waits behind a held one, and a
  // demand of 0.4 beats per clock at 200 cycles must be carried in full.
  task automatic test_stall(int unsigned lat_min, int unsigned lat_max, int unsigned interval,
                            int unsigned held);
    real base_rate;
    real stall_rate;
    new_cfg(lat_min, lat_max, 1'b1);
    reset_and_start(11 + interval + held);
    for (int c = held; c < NUM_CLIENTS; c++) begin
      clients[c].full_bursts = 1'b1;
      clients[c].rd_req_pct  = 100;
      clients[c].rd_interval = interval;
      clients[c].rd_wait     = (interval * c) / NUM_CLIENTS;
      clients[c].add_work(100000, 0);
    end

    // baseline with the held clients idle
    measure(BEATS_OTHERS, 1000, 4000, base_rate);

    hold_clients(held);
    wait_held(held);
    measure(BEATS_OTHERS, 0, 4000, stall_rate);

    $display("latency %0d..%0d: other clients %0.3f beats per clock alone, %0.3f beside %0d held",
             lat_min, lat_max, base_rate, stall_rate, held);
    if (stall_rate < 0.95 * base_rate) begin
      tb_error($sformatf("%0d held clients slowed the others to %0.3f of their rate", held,
                         stall_rate / base_rate));
    end

    // release and drain
    release_clients(held);
    stop_clients(held);
    wait_done("stall");
  endtask

  // The clients that hold data back leave one client alone the full AXI
  // read limit at 200 cycles, so it must still take a beat on every clock,
  // and all the others together must reach the port rate of the throughput
  // test.
  task automatic test_hold(int unsigned held);
    real    rate;
    longint first_beats;
    longint first_cycle;
    new_cfg(200, 200, 1'b0);
    reset_and_start(17 + held);
    hold_clients(held);
    wait_held(held);

    clients[held].full_bursts = 1'b1;
    clients[held].rd_req_pct  = 100;
    clients[held].add_work(2000, 0);
    wait_cycles(1000);
    first_beats = clients[held].rd_beats;
    first_cycle = cycle;
    wait_cycles(20000);
    rate = real'(clients[held].rd_beats - first_beats) / real'(cycle - first_cycle);
    $display("read throughput of one client beside %0d held: %0.3f beats per clock", held, rate);
    $display("  %0d reads outstanding at most", mem.rd_outstanding_max);
    if (rate < 1.0) begin
      tb_error($sformatf("one client beside %0d held took %0.3f beats per clock, below 1.0", held,
                         rate));
    end
    if (mem.rd_outstanding_max != ALC_MAX_RD_OUT) begin
      tb_error($sformatf(
               "%0d reads outstanding at most, expected %0d", mem.rd_outstanding_max, ALC_MAX_RD_OUT
               ));
    end
    clients[held].stop();

    for (int c = held; c < NUM_CLIENTS; c++) begin
      clients[c].full_bursts = 1'b1;
      clients[c].rd_req_pct  = 100;
      clients[c].add_work(2000, 0);
    end
    measure(BEATS_OTHERS, 1000, 4000, rate);
    $display("read throughput of the other clients beside %0d held: %0.3f beats per clock", held,
             rate);
    if (rate < 0.95) begin
      tb_error($sformatf("other clients beside %0d held read %0.3f beats per clock, below 0.95",
                         held, rate));
    end
    stop_clients(held);

    // the held clients take their data once they are released
    release_clients(held);
    wait_done("hold");
    for (int c = 0; c < held; c++) begin
      if (clients[c].rd_done != HoldBursts) tb_error($sformatf("held client %0d unfinished", c));
    end
  endtask

  // Client 0 is granted bursts but offers each first beat only 3000 cycles
  // later. The other writers must keep their rate while it waits.
  task automatic test_late_write();
    real base_rate;
    real late_rate;
    new_cfg(20, 60, 1'b1);
    reset_and_start(13);
    for (int c = 1; c < NUM_CLIENTS; c++) begin
      clients[c].wr_req_pct = 100;
      clients[c].add_work(0, 100000);
    end

    // baseline with client 0 idle
    measure(BEATS_WRITE, 1000, 2000, base_rate);

    // client 0 holds back the first beat of each of its bursts
    clients[0].wr_first_delay = 3000;
    clients[0].wr_req_pct     = 100;
    clients[0].add_work(0, 3);
    wait_cycles(100);
    if (clients[0].wr_issued == 0) tb_error("late writer was never granted");
    measure(BEATS_WRITE, 0, 2000, late_rate);

    $display("write throughput of the other clients: %0.3f alone, %0.3f with a late writer",
             base_rate, late_rate);
    if (late_rate < 0.95 * base_rate) begin
      tb_error($sformatf("late first beat slowed the other writers to %0.3f of their rate",
                         late_rate / base_rate));
    end

    // stop the others and let the late writer finish
    stop_clients(1);
    wait_done("late write");
    if (clients[0].wr_done != 3) tb_error("late writer did not finish its bursts");
  endtask

  // Client 0 leaves gaps of 1 to 8 cycles after a third of its beats while
  // the others write without gaps. A gap may delay the W channel behind it,
  // so the rate of the others is only shown then. Once client 0 stops
  // leaving gaps the others must reach the rate they had before it began.
  task automatic test_write_gap();
    real base_rate;
    real gap_rate;
    real after_rate;
    longint first_gaps;
    longint first_done;
    new_cfg(20, 60, 1'b1);
    cfg.wr_gaps = 1'b1;
    reset_and_start(19);
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      clients[c].wr_req_pct = 100;
      clients[c].add_work(0, 100000);
    end

    // baseline, no client leaves a gap
    measure(BEATS_OTHER_WRITES, 1000, 4000, base_rate);

    clients[0].wr_gap_pct = 35;
    clients[0].wr_gap_max = 8;
    first_gaps = clients[0].wr_gaps;
    first_done = clients[0].wr_done;
    measure(BEATS_OTHER_WRITES, 200, 4000, gap_rate);
    if (clients[0].wr_gaps == first_gaps || clients[0].wr_done == first_done) begin
      tb_error("client 0 finished no burst with a gap");
    end

    clients[0].wr_gap_pct = 0;
    measure(BEATS_OTHER_WRITES, 200, 4000, after_rate);

    $display("write throughput of clients 1 and up: %0.3f, %0.3f beside gaps, %0.3f after",
             base_rate, gap_rate, after_rate);
    $display("  client 0: %0d gap cycles, %0d W cycles inside a burst", clients[0].wr_gaps,
             mem.w_gap_cycles);
    if (after_rate < 0.95 * base_rate) begin
      tb_error($sformatf("write rate of clients 1 and up at %0.3f of its rate before the gaps",
                         after_rate / base_rate));
    end

    // a last stretch of gaps, then drain
    clients[0].wr_gap_pct = 35;
    wait_cycles(1000);
    stop_clients(0);
    wait_done("write gap");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    cfg = new();
    case (test_name)
      "random": begin
        test_name = $sformatf("random seed %0d", seed);
        test_random(seed);
      end
      "throughput": test_throughput();
      "late_write": test_late_write();
      "write_gap":  test_write_gap();
      "stall": begin
        test_stall(20, 60, 0, 1);
        test_stall(20, 60, 0, 2);
        test_stall(200, 200, 40 * (NUM_CLIENTS - 1), 2);
        test_stall(200, 200, 0, 2);
      end
      "hold": begin
        test_hold(2);
        test_hold(ClientSlots / HoldBursts);
      end
      default:      tb_error($sformatf("unknown test %s", test_name));
    endcase
    if (mem != null && mem.idle() == 0) tb_error("memory model not idle at the end");
    if (mem != null) check_landing();
    finish();
  end

endmodule
