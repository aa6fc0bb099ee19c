// ============================================================================
// tb_tests_spec_trace.svh : resets cut into traffic, first access after
// ============================================================================

class tb_tests_spec_trace extends tb_tests_spec_rules;

  // where the reset meets the traffic
  typedef enum int {
    CUT_POWER_ON,
    CUT_READ_BEAT,
    CUT_WRITE_BEAT,
    CUT_RECORD_WRITE,
    CUT_DESC_READ,
    CUT_LITE_AW,
    CUT_LITE_W,
    CUT_LITE_B,
    CUT_LITE_R
  } cut_e;

  // rst_ni low across one clock edge, or low again after 1 to 3 edges of
  // its release and then low across one more edge
  typedef enum int {
    PULSE_ONE_EDGE,
    PULSE_AGAIN_1,
    PULSE_AGAIN_2,
    PULSE_AGAIN_3
  } pulse_e;

  // requests offered from the first cycle after rst_ni rises
  typedef enum int {
    FIRST_ALL,
    FIRST_W,
    FIRST_AW,
    FIRST_HELD
  } first_e;

  localparam logic [31:0] CUT_WRITE_VALUE = 32'h0000_00FF;
  localparam int          HELD_CYCLES     = 20;
  localparam int          CUT_WAIT        = 60_000;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Jobs and profiles
  // ==========================================================================

  // DVB-RCS at N = 48, a random code at the largest N, and DVB-RCS again
  // with masks 3 to 5 that transmit nothing
  task load_trace_profiles();
    tb_profile prof;
    program_dvb(0);
    program_large(1);
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    set_silent_masks(prof);
    env.program_profile(2, prof);
  endtask

  function tb_job big_job();
    tb_job job;
    job            = env.new_job(1, env.profiles[1].n_couples);
    env.randomize_job(job);
    job.iterations = 1;
    job.es_mode    = ALC_ES_OFF;
    job.reenc_mode = ALC_REENC_MOTHER;
    env.prepare(job);
    return job;
  endfunction

  task traffic(bit doorbell);
    for (int j = 0; j < 6; j++) begin
      tb_job job;
      job = (j % 3 == 0) ? big_job() : short_job(0);
      env.submit(job, j % ALC_NUM_RINGS, doorbell);
    end
  endtask

  // The core halves still hold the RAM contents of the jobs that the reset
  // cut off. A zero-beat job decodes with every channel value zero.
  task service(int round);
    tb_job zero;
    env.setup_rings();
    load_trace_profiles();
    restart_consumer();
    zero = zero_job(2, 3 + round % 3, 1 + round % 2, round % 3, ALC_ES_OFF);
    env.prepare(zero);
    check_zero_model(zero);
    env.submit(zero, round % ALC_NUM_RINGS);
    env.submit(big_job(), (round + 1) % ALC_NUM_RINGS);
    env.submit(short_job(0), (round + 2) % ALC_NUM_RINGS);
    env.submit(big_job(), (round + 3) % ALC_NUM_RINGS);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Reset waveform
  // ==========================================================================

  function bit any_transfer();
    return (env.mem.vif.awvalid && env.mem.vif.awready) ||
           (env.mem.vif.wvalid && env.mem.vif.wready) ||
           (env.mem.vif.bvalid && env.mem.vif.bready) ||
           (env.mem.vif.arvalid && env.mem.vif.arready) ||
           (env.mem.vif.rvalid && env.mem.vif.rready) ||
           (env.axil.vif.awvalid && env.axil.vif.awready) ||
           (env.axil.vif.wvalid && env.axil.vif.wready) ||
           (env.axil.vif.bvalid && env.axil.vif.bready) ||
           (env.axil.vif.arvalid && env.axil.vif.arready) ||
           (env.axil.vif.rvalid && env.axil.vif.rready);
  endfunction

  // rst_ni falls between clock edges, and every ready and valid output and
  // irq_o must be low one time step later.
  task fall(string what, bit on_next_negedge = 1'b1);
    if (on_next_negedge) @(negedge cif.clk_i);
    cif.rst_n = 1'b0;
    #1;
    if (env.axil.vif.awready !== 1'b0 || env.axil.vif.wready !== 1'b0 ||
        env.axil.vif.arready !== 1'b0 || env.axil.vif.bvalid !== 1'b0 ||
        env.axil.vif.rvalid !== 1'b0 || env.mem.vif.rready !== 1'b0 ||
        env.mem.vif.bready !== 1'b0 || env.mem.vif.awvalid !== 1'b0 ||
        env.mem.vif.wvalid !== 1'b0 || env.mem.vif.arvalid !== 1'b0 || cif.irq !== 1'b0) begin
      tb_error($sformatf({"%s: outputs one step after rst_ni falls: AWREADY %0b WREADY %0b",
                          " ARREADY %0b BVALID %0b RVALID %0b, RREADY %0b BREADY %0b",
                          " AWVALID %0b WVALID %0b ARVALID %0b, irq_o %0b"}, what,
                         env.axil.vif.awready, env.axil.vif.wready, env.axil.vif.arready,
                         env.axil.vif.bvalid, env.axil.vif.rvalid, env.mem.vif.rready,
                         env.mem.vif.bready, env.mem.vif.awvalid, env.mem.vif.wvalid,
                         env.mem.vif.arvalid, cif.irq));
    end
  endtask

  task hold_low(int edges, string what);
    repeat (edges) begin
      @(posedge cif.clk_i);
      if (any_transfer()) tb_error($sformatf("%s: bus transfer taken while rst_ni is low", what));
    end
  endtask

  task rise();
    @(negedge cif.clk_i);
    cif.rst_n = 1'b1;
  endtask

  // The abandoned jobs and rings leave the memory map, so that a late
  // access to them fails the test.
  function void abandon();
    env.sb.abandon_all();
    foreach (env.ring_region[r]) begin
      if (env.ring_region[r] != null) env.mem.remove_region(env.ring_region[r]);
      env.ring_region[r] = null;
    end
    if (env.cring_region != null) env.mem.remove_region(env.cring_region);
    env.cring_region = null;
    foreach (env.prof_enabled[p]) env.prof_enabled[p] = 1'b0;
  endfunction

  // AR reads ID, AW and W write value to WDOG_LIMIT.
  function void offer_first(first_e first, logic [31:0] value);
    if (first != FIRST_W) begin
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.awaddr  <= ALC_REG_WDOG_LIMIT;
      env.axil.vif.awprot  <= 3'd0;
    end
    if (first != FIRST_AW) begin
      env.axil.vif.wvalid <= 1'b1;
      env.axil.vif.wdata  <= value;
      env.axil.vif.wstrb  <= 4'hF;
    end
    if (first == FIRST_ALL || first == FIRST_HELD) begin
      env.axil.vif.arvalid <= 1'b1;
      env.axil.vif.araddr  <= ALC_REG_ID;
      env.axil.vif.arprot  <= 3'd0;
    end
  endfunction

  // Every offered request must be taken at the edge after the ready outputs
  // rise, counted from the last rise of rst_ni. The channel held back is
  // offered two cycles later, and the responses are taken.
  task finish_first(first_e first, logic [31:0] value, string what);
    bit          offered_ar;
    bit          offered_aw;
    bit          offered_w;
    int          edge_ar;
    int          edge_aw;
    int          edge_w;
    int          resp;
    int          hold;
    logic [31:0] data;
    offered_ar = first == FIRST_ALL || first == FIRST_HELD;
    offered_aw = first != FIRST_W;
    offered_w  = first != FIRST_AW;
    edge_ar    = 0;
    edge_aw    = 0;
    edge_w     = 0;
    for (int edge_index = 1; edge_index <= RELEASE_EDGE + 1; edge_index++) begin
      @(posedge cif.clk_i);
      check_release_edge(edge_index, 1'b1, what);
      if (env.axil.vif.arvalid && env.axil.vif.arready && edge_ar == 0) begin
        edge_ar = edge_index;
        env.axil.vif.arvalid <= 1'b0;
      end
      if (env.axil.vif.awvalid && env.axil.vif.awready && edge_aw == 0) begin
        edge_aw = edge_index;
        env.axil.vif.awvalid <= 1'b0;
      end
      if (env.axil.vif.wvalid && env.axil.vif.wready && edge_w == 0) begin
        edge_w = edge_index;
        env.axil.vif.wvalid <= 1'b0;
      end
    end
    if ((offered_ar && edge_ar != RELEASE_EDGE + 1) ||
        (offered_aw && edge_aw != RELEASE_EDGE + 1) ||
        (offered_w && edge_w != RELEASE_EDGE + 1)) begin
      tb_error($sformatf({"%s: requests offered from the first cycle (AR %0b, AW %0b, W %0b)",
                          " taken at edges AR %0d, AW %0d and W %0d (0 not taken),",
                          " expected %0d"}, what, offered_ar, offered_aw, offered_w, edge_ar,
                         edge_aw, edge_w, RELEASE_EDGE + 1));
      env.axil.vif.arvalid <= 1'b0;
      env.axil.vif.awvalid <= 1'b0;
      env.axil.vif.wvalid  <= 1'b0;
      return;
    end

    if (!offered_aw) env.axil.send_aw(ALC_REG_WDOG_LIMIT, 2);
    if (!offered_w) env.axil.send_w(value, 4'hF, 2);
    hold = (first == FIRST_HELD) ? HELD_CYCLES : 0;
    if (offered_ar) begin
      env.axil.take_r(data, resp, hold);
      if (resp != 0 || data != ID_VALUE) begin
        tb_error($sformatf("%s: ID read in the first cycle returns %h, RRESP %0d", what, data,
                           resp));
      end
    end
    env.axil.take_b(resp, hold);
    if (resp != 0) tb_error($sformatf("%s: first write after reset, BRESP %0d", what, resp));
  endtask

  // Requests are offered at the first rise and held through a later fall.
  task pulse(pulse_e shape, first_e first, logic [31:0] value, bit falls, string what);
    int again;
    case (shape)
      PULSE_AGAIN_1: again = 1;
      PULSE_AGAIN_2: again = 2;
      PULSE_AGAIN_3: again = 3;
      default: again = 0;
    endcase
    if (falls) begin
      fall(what);
      hold_low(1, what);
    end
    abandon();
    rise();
    offer_first(first, value);
    if (again > 0) begin
      for (int edge_index = 1; edge_index <= again; edge_index++) begin
        @(posedge cif.clk_i);
        check_release_edge(edge_index, 1'b1, {what, ", first release"});
        if (any_transfer()) tb_error($sformatf("%s: bus transfer taken before the second fall",
                                               what));
      end

      // the ready outputs rose at the third edge and must drop at once
      @(negedge cif.clk_i);
      if (again == RELEASE_EDGE &&
          (env.axil.vif.awready !== 1'b1 || env.mem.vif.rready !== 1'b1)) begin
        tb_error($sformatf("%s: AWREADY %0b and RREADY %0b after edge %0d of the release", what,
                           env.axil.vif.awready, env.mem.vif.rready, RELEASE_EDGE));
      end
      fall({what, ", second fall"}, 1'b0);
      hold_low(1, {what, ", second fall"});
      rise();
    end
    finish_first(first, value, what);
  endtask

  // ==========================================================================
  // Cut points
  // ==========================================================================

  function bit cut_point(cut_e cut);
    case (cut)
      CUT_READ_BEAT:
        return env.mem.vif.rvalid && env.mem.vif.rready && !env.mem.vif.rlast &&
               env.mem.vif.rid != 0;
      CUT_WRITE_BEAT:
        return env.mem.vif.wvalid && env.mem.vif.wready && !env.mem.vif.wlast;
      CUT_RECORD_WRITE:
        return env.mem.vif.awvalid && env.mem.vif.awready && env.mem.vif.awid == 0;
      CUT_DESC_READ:
        return env.mem.vif.arvalid && env.mem.vif.arready && env.mem.vif.arid == 0;
      default:
        return 1'b0;
    endcase
  endfunction

  task wait_cut_point(cut_e cut, int max_cycles, output bit seen);
    seen = 1'b0;
    for (int i = 0; i < max_cycles && !seen; i++) begin
      @(posedge cif.clk_i);
      seen = cut_point(cut);
    end
  endtask

  // Doorbells written with the port held, ring by ring, until a descriptor
  // read is taken.
  task doorbells_until_read(output bit seen);
    int resp;
    seen = 1'b0;
    for (int r = 0; r < ALC_NUM_RINGS && !seen; r++) begin
      fork
        env.axil.send_aw(ring_reg(r, ALC_RING_PROD));
        env.axil.send_w(32'(env.ring_prod[r]));
      join
      env.axil.take_b(resp);
      if (resp != 0) tb_error($sformatf("ring %0d doorbell: BRESP %0d", r, resp));
      wait_cut_point(CUT_DESC_READ, 400, seen);
    end
  endtask

  task wait_reads(int max_cycles);
    int waited;
    waited = 0;
    while (env.mem.rd_outstanding == 0 && waited < max_cycles) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // A register transfer is left half done with the port held, while the
  // memory traffic runs on.
  task lite_cut(cut_e cut, output bit seen);
    int waited;
    seen = 1'b1;
    case (cut)
      CUT_LITE_AW: env.axil.send_aw(ALC_REG_IRQ_ENABLE);
      CUT_LITE_W: env.axil.send_w(CUT_WRITE_VALUE);
      CUT_LITE_B: begin
        fork
          env.axil.send_aw(ALC_REG_IRQ_ENABLE);
          env.axil.send_w(CUT_WRITE_VALUE);
        join
      end
      CUT_LITE_R: env.axil.send_ar(ALC_REG_CONFIG);
      default: ;
    endcase

    // a response held with its ready low, or none without the other channel
    waited = 0;
    repeat (2) @(posedge cif.clk_i);
    if (cut == CUT_LITE_B || cut == CUT_LITE_R) begin
      while (!(env.axil.vif.bvalid || env.axil.vif.rvalid) && waited < 200) begin
        @(posedge cif.clk_i);
        waited++;
      end
      seen = env.axil.vif.bvalid || env.axil.vif.rvalid;
    end else if (env.axil.vif.bvalid) begin
      tb_error($sformatf("%s: write response with only one channel given", cut.name()));
    end
  endtask

  // ==========================================================================
  // Rounds
  // ==========================================================================

  task reset_round(int round, cut_e cut, pulse_e shape, first_e first);
    string       what;
    logic [31:0] value;
    bit          seen;
    longint      requests;
    what  = $sformatf("round %0d (%s, %s, %s)", round, cut.name(), shape.name(), first.name());
    value = 32'h0005_0000 + 32'(round);

    if (cut != CUT_POWER_ON) begin
      stop_consumer();
      traffic(cut != CUT_DESC_READ);
      if (cut == CUT_DESC_READ) begin
        env.axil.lock.get();
        doorbells_until_read(seen);
      end else if (cut >= CUT_LITE_AW) begin
        wait_reads(CUT_WAIT);
        env.axil.lock.get();
        lite_cut(cut, seen);
      end else begin
        wait_cut_point(cut, CUT_WAIT, seen);
        env.axil.lock.get();
      end
      if (!seen) tb_error($sformatf("%s: cut point not reached", what));
      env.drain_lock.get();
      reset_expected = 1'b1;
      tb_info($sformatf("%s: reset with %0d read and %0d write bursts outstanding, %0d jobs", what,
                        env.mem.rd_outstanding, env.mem.wr_outstanding, env.sb.pending()));
    end else begin
      env.axil.lock.get();
      env.drain_lock.get();
      tb_info($sformatf("%s: rst_ni low since power-up", what));
    end

    pulse(shape, first, value, cut != CUT_POWER_ON, what);
    reset_expected = 1'b0;
    env.drain_lock.put();
    env.axil.lock.put();

    // nothing of the abandoned traffic comes back
    requests = env.mem.order_count;
    env.wait_cycles(1000);
    if (env.mem.order_count != requests) begin
      tb_error($sformatf("%s: %0d memory requests after the reset", what,
                         env.mem.order_count - requests));
    end
    if (cif.irq !== 1'b0) tb_error($sformatf("%s: irq_o high after the reset", what));
    env.axil.read_check(ALC_REG_WDOG_LIMIT, value);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    check_every_reset_value(what);

    service(round);
  endtask

  task test_spec_reset_mem();
    load_trace_profiles();
    reset_round(0, CUT_READ_BEAT, PULSE_ONE_EDGE, FIRST_ALL);
    reset_round(1, CUT_WRITE_BEAT, PULSE_AGAIN_1, FIRST_W);
    reset_round(2, CUT_RECORD_WRITE, PULSE_AGAIN_2, FIRST_AW);
    reset_round(3, CUT_DESC_READ, PULSE_AGAIN_3, FIRST_HELD);
    reset_round(4, CUT_RECORD_WRITE, PULSE_ONE_EDGE, FIRST_HELD);
  endtask

  // The first round is the power-on reset, low across the first clock edge
  // only, from random initial state.
  task test_spec_reset_lite();
    reset_round(0, CUT_POWER_ON, PULSE_ONE_EDGE, FIRST_ALL);
    reset_round(1, CUT_LITE_AW, PULSE_ONE_EDGE, FIRST_W);
    reset_round(2, CUT_LITE_W, PULSE_AGAIN_2, FIRST_AW);
    reset_round(3, CUT_LITE_B, PULSE_AGAIN_3, FIRST_HELD);
    reset_round(4, CUT_LITE_R, PULSE_AGAIN_1, FIRST_ALL);
  endtask

  task run(string name);
    case (name)
      "spec_reset_mem": begin
        start();
        test_spec_reset_mem();
        stop();
      end
      "spec_reset_lite": begin
        test_spec_reset_lite();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
