// ============================================================================
// tb_fv_csr.sv : random replay of the alc_csr formal properties
// ============================================================================

module tb_fv_csr;

  import alc_pkg::*;

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned NumAddrs = 12;

  // registers that events and software both reach
  localparam logic [NumAddrs-1:0][15:0] Addrs = {
    ALC_REG_IRQ_STATUS,
    ALC_REG_ERR_STATUS,
    ALC_REG_CWERR_SLOT,
    ALC_REG_IRQ_ENABLE,
    ALC_REG_CTRL,
    ALC_REG_RING_BASE + ALC_RING_CTRL,
    ALC_REG_RING_BASE + ALC_REG_RING_STRIDE + ALC_RING_CTRL,
    ALC_REG_RING_BASE + 16'd2 * ALC_REG_RING_STRIDE + ALC_RING_CTRL,
    ALC_REG_RING_BASE + 16'd3 * ALC_REG_RING_STRIDE + ALC_RING_CTRL,
    ALC_REG_RING_BASE + ALC_RING_PROD,
    ALC_REG_CRING_BASE + ALC_RING_SIZE,
    ALC_REG_PROFILE_BASE + ALC_PROF_CTRL
  };

  logic                                   clk_i = 1'b0;
  logic                                   rst_ni = 1'b0;
  logic                                   awvalid = 1'b0;
  logic                                   awready;
  logic           [  ALC_LITE_ADDR_W-1:0] awaddr = '0;
  logic                                   wvalid = 1'b0;
  logic                                   wready;
  logic           [  ALC_LITE_DATA_W-1:0] wdata = '0;
  logic           [ALC_LITE_DATA_W/8-1:0] wstrb = '0;
  logic                                   bvalid;
  logic                                   bready = 1'b0;
  logic                                   arvalid = 1'b0;
  logic                                   arready;
  logic           [  ALC_LITE_ADDR_W-1:0] araddr = '0;
  logic                                   rvalid;
  logic                                   rready = 1'b0;
  logic           [    ALC_NUM_RINGS-1:0] halted = '0;
  logic           [    ALC_NUM_RINGS-1:0] reads_pending = '0;
  logic           [       ALC_SLOT_W-1:0] cring_prod = '0;
  logic                                   prof_rd_valid = 1'b0;
  logic           [    ALC_PROFILE_W+6:0] prof_rd_addr = '0;
  logic                                   prof_take = 1'b0;
  logic           [    ALC_PROFILE_W-1:0] prof_take_idx = '0;
  logic                                   prof_drop = 1'b0;
  alc_irq_event_t                         irq_event = '0;
  alc_err_event_t                         err_event = '0;
  logic                                   core_busy = 1'b0;
  alc_ring_cfg_t  [    ALC_NUM_RINGS-1:0] ring_cfg;
  logic                                   cring_clear;
  int unsigned                            writes = 0;
  int unsigned                            events = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_csr u_harness (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .s_axil_awvalid_i(awvalid),
    .s_axil_awready_o(awready),
    .s_axil_awaddr_i (awaddr),
    .s_axil_wvalid_i (wvalid),
    .s_axil_wready_o (wready),
    .s_axil_wdata_i  (wdata),
    .s_axil_wstrb_i  (wstrb),
    .s_axil_bvalid_o (bvalid),
    .s_axil_bready_i (bready),
    .s_axil_arvalid_i(arvalid),
    .s_axil_arready_o(arready),
    .s_axil_araddr_i (araddr),
    .s_axil_rvalid_o (rvalid),
    .s_axil_rready_i (rready),
    .halted_i        (halted),
    .reads_pending_i (reads_pending),
    .cring_prod_i    (cring_prod),
    .prof_rd_valid_i (prof_rd_valid),
    .prof_rd_addr_i  (prof_rd_addr),
    .prof_take_i     (prof_take),
    .prof_take_idx_i (prof_take_idx),
    .prof_drop_i     (prof_drop),
    .irq_event_i     (irq_event),
    .err_event_i     (err_event),
    .core_busy_i     (core_busy),
    .ring_cfg_o      (ring_cfg),
    .cring_clear_o   (cring_clear)
  );

  function automatic logic chance(input int unsigned one_in);
    return ($urandom_range(one_in - 1) == 0);
  endfunction

  // ==========================================================================
  // Register port
  // ==========================================================================

  // Requests hold until taken. Writes carry mostly all-ones data, so W1C
  // clears and abort requests are frequent.
  logic aw_taken = 1'b0;
  logic w_taken = 1'b0;
  logic ar_taken = 1'b0;

  always @(posedge clk_i) begin
    aw_taken <= awvalid && awready;
    w_taken  <= wvalid && wready;
    ar_taken <= arvalid && arready;
  end

  always @(negedge clk_i) begin
    if (rst_ni) begin
      if (aw_taken) begin
        awvalid = 1'b0;
      end
      if (w_taken) begin
        wvalid = 1'b0;
      end
      if (ar_taken) begin
        arvalid = 1'b0;
      end
      if (!awvalid && !wvalid && chance(3)) begin
        awaddr  = Addrs[$urandom_range(NumAddrs-1)];
        awvalid = 1'b1;
        wvalid  = 1'b1;
        wdata   = chance(3) ? $urandom : '1;
        wstrb   = chance(4) ? 4'($urandom) : '1;
        writes++;
      end
      if (!arvalid && chance(4)) begin
        araddr  = Addrs[$urandom_range(NumAddrs-1)];
        arvalid = 1'b1;
      end
      bready = !chance(3);
      rready = !chance(3);
    end
  end

  // ==========================================================================
  // Job queue events
  // ==========================================================================

  logic [ALC_SLOT_W-1:0] prod_next;
  logic                  clear_seen = 1'b0;

  always @(negedge clk_i) begin
    if (rst_ni) begin
      irq_event             = '0;
      err_event             = '0;

      irq_event.record_done = chance(5);
      irq_event.job_err     = irq_event.record_done && chance(3);
      irq_event.cwrite_err  = !irq_event.job_err && chance(20);
      err_event.valid       = irq_event.job_err;
      err_event.status      = alc_status_e'($urandom);
      err_event.ring        = ALC_RING_W'($urandom);
      err_event.slot        = ALC_SLOT_W'($urandom);
      err_event.tag         = $urandom;

      // an abort finishes only on an aborting ring
      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        irq_event.abort_done[ring] = ring_cfg[ring].abort_req && chance(10);
      end

      // HALTED and the halt event rise together
      for (int unsigned ring = 0; ring < ALC_NUM_RINGS; ring++) begin
        if (!halted[ring] && chance(100)) begin
          halted[ring]        = 1'b1;
          irq_event.ring_halt = 1'b1;
        end else if (halted[ring] && chance(30)) begin
          halted[ring] = 1'b0;
        end
      end
      irq_event.ring_halt = irq_event.ring_halt || chance(200);

      // PROD moves with a written record or after a clear
      prod_next = cring_prod + 1'b1;
      if (clear_seen) begin
        cring_prod = '0;
      end else if (irq_event.record_done) begin
        cring_prod = prod_next;
      end
      clear_seen    = cring_clear;

      // one profile reference at a time, only on an enabled profile
      prof_take     = 1'b0;
      prof_drop     = 1'b0;
      prof_take_idx = ALC_PROFILE_W'($urandom);
      if (u_harness.u_dut.u_prof.ref_valid_q) begin
        prof_drop = chance(4);
      end else begin
        prof_take = u_harness.prof_enabled[prof_take_idx] && chance(2);
      end
      // the table port is always ready once out of reset
      prof_rd_valid = u_harness.u_dut.live_q && chance(4);
      prof_rd_addr  = {prof_take_idx, 7'($urandom)};

      reads_pending = ALC_NUM_RINGS'($urandom);
      core_busy     = chance(2);

      if (irq_event != '0) begin
        events++;
      end
    end
  end

  // ==========================================================================
  // Run
  // ==========================================================================

  initial begin
    void'($urandom(11));
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    repeat (Cycles) @(negedge clk_i);
    if (writes < Cycles / 10 || events < Cycles / 10) begin
      $display("FAIL tb_fv_csr: too little traffic (%0d writes, %0d event cycles)", writes, events);
      $fatal(1);
    end
    $display("PASS tb_fv_csr: %0d writes, %0d event cycles in %0d cycles", writes, events, Cycles);
    $finish;
  end

endmodule
