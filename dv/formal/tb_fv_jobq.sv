// ============================================================================
// tb_fv_jobq.sv : random replay of the alc_jobq formal properties
// ============================================================================

module tb_fv_jobq;

  import alc_pkg::*;

  localparam int unsigned NumCores = 2;
  localparam int unsigned NumRings = 2;
  localparam int unsigned Delay = 2;
  localparam int unsigned Bound = 48;
  localparam int unsigned PortBound = 160;
  localparam int unsigned NumHarnesses = 6;
  localparam int unsigned Cycles = 60_000;
  localparam int unsigned DrainCycles = 2_000;

  // A profile word that passes every check for a length of 49 couples:
  // period 1, prologue 0, P0 and every Q equal to 3, CRC length 3, mask
  // period 3 and circulation valid for N mod p of 0.
  localparam logic [31:0] GoodWord = 32'h0000_1003;
  localparam logic [11:0] GoodLength = 12'd49;

  logic                                     clk_i = 1'b0;
  logic                                     rst_ni = 1'b0;
  logic        [NumRings-1:0]               ring_enable;
  logic        [NumRings-1:0]               ring_abort;
  logic        [NumRings-1:0]               ring_resize;
  logic        [NumRings-1:0]               ring_large;
  logic        [NumRings-1:0][ALC_SLOT_W-1:0] ring_prod;
  logic                                     dispatch_hold;
  logic                                     cring_enable;
  logic        [NumHarnesses-1:0][ALC_SLOT_W-1:0] cring_cons;
  logic                                     cring_clear;
  logic                                     cwerr_clear;
  logic                                     rd_req_ready;
  logic                                     rd_beat;
  logic                                     rd_err;
  logic        [ALC_DATA_W-1:0]             rd_data;
  logic                                     prof_rd_ready;
  logic                                     prof_data;
  logic        [ALC_LITE_DATA_W-1:0]        prof_rd_data;
  logic        [ALC_NUM_PROFILES-1:0]       prof_enabled;
  logic                                     wr_req_ready;
  logic                                     wr_ready;
  logic                                     wr_rsp;
  logic                                     wr_rsp_err;
  logic        [NumCores-1:0]               core_take;
  logic        [NumCores-1:0]               core_done;
  alc_status_e                              core_status;
  logic                                     watch;
  logic                                     prio_watch;
  logic        [NumHarnesses-1:0][31:0]     passed;
  logic        [NumHarnesses-1:0][31:0]     written;
  logic        [NumHarnesses-1:0]           watch_done;
  alc_desc_t                                desc;
  logic                                     draining = 1'b0;
  int unsigned                              bound_watches = 0;
  int unsigned                              longest = 0;
  int unsigned                              port_watches = 0;
  int unsigned                              port_longest = 0;
  int unsigned                              prio_dispatches = 0;
  int unsigned                              prio_counts[3] = '{0, 0, 0};
  string                                    prio_text;

  always #1 clk_i = ~clk_i;

  // ==========================================================================
  // Harnesses
  // ==========================================================================

  // The same stimulus drives a free environment, one with bounded answers,
  // where the job bound is checked, and a free one with a two-entry
  // completion ring, first with the cores at alc_jobq and then behind the
  // slice ports.
  for (genvar mode = 0; mode < NumHarnesses; mode++) begin : g_harness
    localparam int unsigned Variant = mode % 3;
    localparam int unsigned Ports = mode / 3;

    alc_fv_jobq #(
      .NUM_CORES (NumCores),
      .NUM_RINGS (NumRings),
      .DELAY     ((Variant == 1) ? Delay : 0),
      .BOUND     ((Variant == 1) ? ((Ports != 0) ? PortBound : Bound) : 0),
      .CRING_LOG2((Variant == 2) ? 1 : 2),
      .PORTS     (Ports)
    ) u_harness (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ring_enable_i  (ring_enable),
      .ring_abort_i   (ring_abort),
      .ring_resize_i  (ring_resize),
      .ring_large_i   (ring_large),
      .ring_prod_i    (ring_prod),
      .dispatch_hold_i(dispatch_hold),
      .cring_enable_i (cring_enable),
      .cring_cons_i   (cring_cons[mode]),
      .cring_clear_i  (cring_clear),
      .cwerr_clear_i  (cwerr_clear),
      .rd_req_ready_i (rd_req_ready),
      .rd_beat_i      (rd_beat),
      .rd_err_i       (rd_err),
      .rd_data_i      (rd_data),
      .prof_rd_ready_i(prof_rd_ready),
      .prof_data_i    (prof_data),
      .prof_rd_data_i (prof_rd_data),
      .prof_enabled_i (prof_enabled),
      .wr_req_ready_i (wr_req_ready),
      .wr_ready_i     (wr_ready),
      .wr_rsp_i       (wr_rsp),
      .wr_rsp_err_i   (wr_rsp_err),
      .core_take_i    (core_take),
      .core_done_i    (core_done),
      .core_status_i  (core_status),
      .watch_i        (watch),
      .prio_watch_i   (prio_watch),
      .passed_o       (passed[mode]),
      .written_o      (written[mode]),
      .watch_done_o   (watch_done[mode])
    );
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic logic chance(input int unsigned one_in);
    return ($urandom_range(one_in - 1) == 0);
  endfunction

  // Most descriptors pass validation. The rest carry random fields.
  task automatic new_descriptor();
    desc            = '0;
    desc.n_couples  = GoodLength;
    desc.iterations = 5'd1;
    desc.llr_width  = 4'd8;
    desc.replicas   = 3'd1;
    desc.tag        = $urandom;
    if (chance(4)) begin
      desc.n_couples  = 12'($urandom);
      desc.profile    = 3'($urandom);
      desc.iterations = 5'($urandom);
    end
  endtask

  task automatic drive();
    for (int unsigned ring = 0; ring < NumRings; ring++) begin
      if (chance(200)) begin
        ring_enable[ring] = !ring_enable[ring] || chance(2);
      end
      ring_abort[ring]  = !draining && chance(3000);
      ring_resize[ring] = chance(50);
      ring_large[ring]  = chance(2);
      if (!draining && chance(20)) begin
        ring_prod[ring] = ALC_SLOT_W'($urandom_range(7));
      end
    end
    if (draining) begin
      ring_enable = '0;
    end
    dispatch_hold = !draining && chance(8);
    cring_enable  = draining || !chance(20);
    if (draining || chance(4)) begin
      cring_cons[0] = g_harness[0].u_harness.cring_prod;
      cring_cons[1] = g_harness[1].u_harness.cring_prod;
      cring_cons[2] = g_harness[2].u_harness.cring_prod;
      cring_cons[3] = g_harness[3].u_harness.cring_prod;
      cring_cons[4] = g_harness[4].u_harness.cring_prod;
      cring_cons[5] = g_harness[5].u_harness.cring_prod;
    end
    cring_clear   = !draining && chance(2000);
    cwerr_clear   = draining || chance(30);
    rd_req_ready  = chance(2);
    rd_beat       = !chance(3);
    rd_err        = !draining && chance(40);
    if (g_harness[0].u_harness.beat_q == 2'd0 && !(rd_beat && rd_err)) begin
      new_descriptor();
    end
    rd_data       = desc[ALC_DATA_W*g_harness[0].u_harness.beat_q+:ALC_DATA_W];
    prof_rd_ready = !chance(4);
    prof_data     = !chance(4);
    prof_rd_data  = chance(64) ? $urandom : GoodWord;
    prof_enabled  = chance(50) ? 8'($urandom) : '1;
    wr_req_ready  = !chance(4);
    wr_ready      = !chance(4);
    wr_rsp        = !chance(3);
    wr_rsp_err    = !draining && chance(50);
    for (int unsigned core = 0; core < NumCores; core++) begin
      core_take[core] = !chance(3);
      core_done[core] = chance(6);
    end
    core_status = chance(2) ? ALC_ST_OK : ALC_ST_NOT_CONVERGED;
    watch       = chance(4);
    prio_watch  = chance(8);
  endtask

  always @(posedge clk_i) begin
    if (rst_ni && g_harness[1].u_harness.watch_start) begin
      bound_watches <= bound_watches + 1;
    end
    if (rst_ni && g_harness[0].u_harness.own_dispatch) begin
      prio_dispatches <= prio_dispatches + 1;
      prio_counts[g_harness[0].u_harness.prio_count_q] <=
          prio_counts[g_harness[0].u_harness.prio_count_q] + 1;
    end
    if (rst_ni && g_harness[1].u_harness.watching_q &&
        int'(g_harness[1].u_harness.age_q) > longest) begin
      longest <= int'(g_harness[1].u_harness.age_q);
    end
    if (rst_ni && g_harness[4].u_harness.watch_start) begin
      port_watches <= port_watches + 1;
    end
    if (rst_ni && g_harness[4].u_harness.watching_q &&
        int'(g_harness[4].u_harness.age_q) > port_longest) begin
      port_longest <= int'(g_harness[4].u_harness.age_q);
    end
  end

  // ==========================================================================
  // Run and drain
  // ==========================================================================

  initial begin
    void'($urandom(7));
    ring_enable = '0;
    ring_prod   = '0;
    desc        = '0;
    cring_cons  = '0;
    drive();
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      drive();
    end
    draining = 1'b1;
    for (int unsigned cycle = 0; cycle < DrainCycles; cycle++) begin
      @(negedge clk_i);
      drive();
    end
    for (int unsigned mode = 0; mode < NumHarnesses; mode++) begin
      if (passed[mode] != written[mode]) begin
        $display("FAIL tb_fv_jobq: harness %0d passed %0d descriptors, wrote %0d records", mode,
                 passed[mode], written[mode]);
        $fatal(1);
      end
    end
    for (int unsigned mode = 0; mode < NumHarnesses; mode++) begin
      if (written[mode] < Cycles / 200) begin
        $display("FAIL tb_fv_jobq: too little traffic (harness %0d wrote %0d records)", mode,
                 written[mode]);
        $fatal(1);
      end
    end
    if (bound_watches < 20 || port_watches < 20 || prio_dispatches < 20) begin
      $display("FAIL tb_fv_jobq: too few watched jobs (%0d, %0d) or dispatches (%0d)",
               bound_watches, port_watches, prio_dispatches);
      $fatal(1);
    end
    prio_text = $sformatf(
        "%0d watched dispatches after 0, 1 and 2 higher-ring ones (%0d, %0d, %0d)",
        prio_dispatches, prio_counts[0], prio_counts[1], prio_counts[2]);
    $display(
        "PASS tb_fv_jobq: %0d, %0d and %0d records, %0d watched jobs within %0d of %0d cycles, %s",
        written[0], written[1], written[2], bound_watches, longest + 1, Bound, prio_text);
    $display(
        "PASS tb_fv_jobq ports: %0d, %0d and %0d records, %0d watched jobs within %0d of %0d cycles",
        written[3], written[4], written[5], port_watches, port_longest + 1, PortBound);
    $finish;
  end

endmodule
