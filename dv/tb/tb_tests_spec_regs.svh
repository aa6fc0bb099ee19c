// ============================================================================
// tb_tests_spec_regs.svh : reset, same-cycle and live register rule tests
// ============================================================================

class tb_tests_spec_regs extends tb_tests_spec_jobs;

  // ready outputs rise at this clock edge after rst_ni rises
  localparam int RELEASE_EDGE = 3;

  localparam logic [31:0] ID_VALUE = 32'h414C_4331;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // Checks and consumes the records below PROD without touching IRQ_STATUS.
  task drain_keep();
    logic [31:0] prod;
    logic [31:0] words[4];
    env.drain_lock.get();
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    while (env.cring_cons != int'(prod[15:0])) begin
      for (int i = 0; i < 4; i++) begin
        words[i] = env.mem.peek32(env.cring_base + 16 * env.cring_cons + 4 * i);
      end
      env.sb.check_record(words);
      env.cring_cons = (env.cring_cons + 1) & ((1 << env.cring_log2) - 1);
    end
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(env.cring_cons));
    env.drain_lock.put();
  endtask

  task desc_error_job(int r, output tb_job job);
    job        = rule_job(0);
    job.inject = ALC_ST_DESC_READ_ERR;
    env.mem.err_read.push_back(env.ring_region[r]);
    env.submit(job, r);
    wait_records(1);
    env.mem.err_read.delete();
  endtask

  task check_capture(int code, bit overflow, tb_job job, string what);
    logic [31:0] data;
    logic [31:0] tag;
    tag = (job.inject == ALC_ST_DESC_READ_ERR) ? 32'h0 : job.tag;
    env.axil.read(ALC_REG_ERR_STATUS, data);
    if (data != ((32'(code) << 8) | (overflow ? 32'h3 : 32'h1))) begin
      tb_error($sformatf("%s: ERR_STATUS reads %h, expected code %02h, VALID and OVERFLOW %0b",
                         what, data, code, overflow));
    end
    env.axil.read_check(ALC_REG_ERR_INFO, (32'(job.ring) << 16) | 32'(job.slot));
    env.axil.read_check(ALC_REG_ERR_TAG, tag);
  endtask

  // ==========================================================================
  // Reset values and the release of reset
  // ==========================================================================

  // Every register that section 5 gives a reset value, with that value
  task check_every_reset_value(string what);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    logic [31:0] data;
    int          resp;
    int          wrong;
    addrs  = '{ALC_REG_ID, ALC_REG_CONFIG, ALC_REG_CTRL, ALC_REG_STATUS, ALC_REG_IRQ_ENABLE,
               ALC_REG_IRQ_STATUS, ALC_REG_ERR_STATUS, ALC_REG_ERR_INFO, ALC_REG_ERR_TAG,
               ALC_REG_WDOG_LIMIT, ALC_REG_CWERR_SLOT, ALC_REG_CWERR_TAG, ALC_REG_CORE_BUSY};
    values = '{ID_VALUE, {4'h0, 8'(env.address_width), 12'(env.max_couples), 8'(env.num_cores)},
               0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    for (int r = 0; r <= ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      block = (r == ALC_NUM_RINGS) ? ALC_REG_CRING_BASE : ring_reg(r, 0);
      addrs.push_back(block + ALC_RING_BASE_LO);
      addrs.push_back(block + ALC_RING_BASE_HI);
      addrs.push_back(block + ALC_RING_SIZE);
      addrs.push_back(block + ALC_RING_PROD);
      addrs.push_back(block + ALC_RING_CONS);
      addrs.push_back(block + ALC_RING_CTRL);
      addrs.push_back(block + ALC_RING_STATUS);
      repeat (6) values.push_back(32'h0);

      // the completion ring reads FULL while SIZE is 0
      values.push_back((r == ALC_NUM_RINGS) ? 32'h1 : 32'h0);
    end
    for (int p = 0; p < ALC_NUM_PROFILES; p++) begin
      addrs.push_back(prof_reg(p, ALC_PROF_CTRL));
      addrs.push_back(prof_reg(p, ALC_PROF_STATUS));
      values.push_back(32'h0);
      values.push_back(32'h0);
    end

    wrong = 0;
    foreach (addrs[i]) begin
      env.axil.read_raw(addrs[i], data, resp);
      if (resp != 0 || data !== values[i]) begin
        tb_error($sformatf("%s: %h reads %h (RRESP %0d), reset value %h", what, addrs[i], data,
                           resp, values[i]));
        wrong++;
      end
    end
    tb_info($sformatf("%s: %0d registers read, %0d away from their reset value", what,
                      addrs.size(), wrong));
  endtask

  // Ready and valid outputs of both bus ports and irq_o at clock edge
  // edge_index after rst_ni rises, counting the first edge as 1.
  function void check_release_edge(int edge_index, bit lite_checked, string what);
    bit ready;
    ready = edge_index > RELEASE_EDGE;
    if (env.mem.vif.rready !== ready || env.mem.vif.bready !== ready) begin
      tb_error($sformatf("%s: edge %0d after reset, RREADY %0b and BREADY %0b, expected %0b",
                         what, edge_index, env.mem.vif.rready, env.mem.vif.bready, ready));
    end
    if (lite_checked && (env.axil.vif.awready !== ready || env.axil.vif.wready !== ready ||
                         env.axil.vif.arready !== ready)) begin
      tb_error($sformatf("%s: edge %0d after reset, AWREADY %0b WREADY %0b ARREADY %0b, %s %0b",
                         what, edge_index, env.axil.vif.awready, env.axil.vif.wready,
                         env.axil.vif.arready, "expected", ready));
    end
    if ((lite_checked && (env.axil.vif.bvalid !== 1'b0 || env.axil.vif.rvalid !== 1'b0)) ||
        env.mem.vif.awvalid !== 1'b0 || env.mem.vif.wvalid !== 1'b0 ||
        env.mem.vif.arvalid !== 1'b0 || cif.irq !== 1'b0) begin
      tb_error($sformatf("%s: edge %0d after reset, a valid output or irq_o is not low", what,
                         edge_index));
    end
  endfunction

  // Asserts rst_ni between clock edges. The outputs must fall at once,
  // before any clock edge.
  task assert_reset(string what);
    @(negedge cif.clk_i);
    cif.rst_n = 1'b0;
    #1;
    if (env.axil.vif.awready !== 1'b0 || env.axil.vif.wready !== 1'b0 ||
        env.axil.vif.arready !== 1'b0 || env.axil.vif.bvalid !== 1'b0 ||
        env.axil.vif.rvalid !== 1'b0 || env.mem.vif.rready !== 1'b0 ||
        env.mem.vif.bready !== 1'b0 || env.mem.vif.awvalid !== 1'b0 ||
        env.mem.vif.wvalid !== 1'b0 || env.mem.vif.arvalid !== 1'b0 || cif.irq !== 1'b0) begin
      tb_error($sformatf({"%s: outputs before the next clock edge after rst_ni falls:",
                          " AWREADY %0b WREADY %0b ARREADY %0b BVALID %0b RVALID %0b,",
                          " RREADY %0b BREADY %0b AWVALID %0b WVALID %0b ARVALID %0b, irq_o %0b"},
                         what, env.axil.vif.awready, env.axil.vif.wready, env.axil.vif.arready,
                         env.axil.vif.bvalid, env.axil.vif.rvalid, env.mem.vif.rready,
                         env.mem.vif.bready, env.mem.vif.awvalid, env.mem.vif.wvalid,
                         env.mem.vif.arvalid, cif.irq));
    end
    repeat (8) @(posedge cif.clk_i);
    env.sb.abandon_all();
    foreach (env.prof_enabled[p]) env.prof_enabled[p] = 1'b0;
  endtask

  // Releases rst_ni between clock edges. With requests set, a read of ID and
  // a write of WDOG_LIMIT are presented in the first cycle and held until
  // taken, which must be at the edge after the ready outputs rise.
  task release_reset(bit requests, logic [31:0] wdog_value, string what);
    int          edge_ar;
    int          edge_aw;
    int          edge_w;
    int          edge_index;
    int          resp;
    logic [31:0] data;
    env.axil.lock.get();
    @(negedge cif.clk_i);
    cif.rst_n = 1'b1;
    if (requests) begin
      env.axil.vif.arvalid <= 1'b1;
      env.axil.vif.araddr  <= ALC_REG_ID;
      env.axil.vif.awvalid <= 1'b1;
      env.axil.vif.awaddr  <= ALC_REG_WDOG_LIMIT;
      env.axil.vif.wvalid  <= 1'b1;
      env.axil.vif.wdata   <= wdog_value;
      env.axil.vif.wstrb   <= 4'hF;
    end
    edge_ar = 0;
    edge_aw = 0;
    edge_w  = 0;
    for (edge_index = 1; edge_index <= RELEASE_EDGE + 3; edge_index++) begin
      @(posedge cif.clk_i);
      check_release_edge(edge_index, edge_index <= RELEASE_EDGE + 1, what);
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

    if (requests) begin
      if (edge_ar != RELEASE_EDGE + 1 || edge_aw != RELEASE_EDGE + 1 ||
          edge_w != RELEASE_EDGE + 1) begin
        tb_error($sformatf({"%s: requests held from the first cycle taken at edges AR %0d,",
                            " AW %0d and W %0d (0 not taken), expected %0d"}, what, edge_ar,
                           edge_aw, edge_w, RELEASE_EDGE + 1));
      end

      // requests not yet taken stay offered, and the responses are taken
      while (env.axil.vif.arvalid || env.axil.vif.awvalid || env.axil.vif.wvalid) begin
        @(posedge cif.clk_i);
        if (env.axil.vif.arready) env.axil.vif.arvalid <= 1'b0;
        if (env.axil.vif.awready) env.axil.vif.awvalid <= 1'b0;
        if (env.axil.vif.wready) env.axil.vif.wvalid <= 1'b0;
        if (++edge_index > 200) break;
      end
      env.axil.take_r(data, resp);
      if (resp != 0 || data != ID_VALUE) begin
        tb_error($sformatf("%s: ID read in the first cycle returns %h, RRESP %0d", what, data,
                           resp));
      end
      env.axil.take_b(resp);
      if (resp != 0) tb_error($sformatf("%s: write in the first cycle: BRESP %0d", what, resp));
    end
    env.axil.lock.put();
  endtask

  task test_regs_reset_values();
    tb_job       job;
    tb_job       running;
    logic [31:0] data;
    longint      requests;

    // power-on, with rst_ni low since time zero and every flop random
    env.wait_cycles(8);
    release_reset(1'b0, 32'h0, "power-on");
    check_every_reset_value("power-on");

    // Every writable register away from its reset value, and every status
    // register set: a halted ring, an error capture with OVERFLOW, a
    // pending record write error, an abort held by it, a decoding job and a
    // validated job under DISPATCH_HOLD.
    env.setup_rings();
    program_dvb(0);
    program_large(1);
    program_dvb(5);
    desc_error_job(3, job);
    drain_keep();
    env.submit(rule_job(0, ALC_ST_BAD_ITER), 0);
    wait_records(1);
    drain_keep();
    env.mem.err_write.push_back(env.cring_region);
    env.submit(rule_job(0), 1);
    poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 2000, data);
    env.mem.err_write.delete();
    env.axil.write(ring_reg(1, ALC_RING_CTRL), 32'h3);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h00FF_FFFF);
    running = long_job(1, env.profiles[1].n_couples);
    env.submit(running, 2);
    poll(ALC_REG_STATUS, 32'h2, 32'h2, 2000, data);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    env.submit(rule_job(0), 0);
    env.wait_cycles(500);

    env.axil.read_check(ALC_REG_STATUS, 32'h7);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_2003);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'hF, 32'hF);
    env.axil.read_check(ring_reg(1, ALC_RING_CTRL), 32'h3);
    env.axil.read_check(ring_reg(1, ALC_RING_STATUS), 32'h4, 32'h4);
    env.axil.read_check(ring_reg(3, ALC_RING_STATUS), 32'h2, 32'h2);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0);
    env.axil.read_check(prof_reg(5, ALC_PROF_STATUS), 32'h3, 32'h3);
    env.axil.read(ALC_REG_CORE_BUSY, data);
    if (data == 0) tb_error("CORE_BUSY reads 0 with a job decoding");
    if (cif.irq !== 1'b1) tb_error("irq_o low with every status bit enabled before the reset");

    // reset with the outputs high, and requests in the first cycle after it
    assert_reset("after traffic");
    requests = env.mem.order_count;
    release_reset(1'b1, 32'h0BAD_F00D, "after traffic");
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'h0BAD_F00D);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    check_every_reset_value("after traffic");

    // every job abandoned, every ring disabled and every profile unlocked
    env.wait_cycles(1000);
    if (env.mem.order_count != requests) begin
      tb_error($sformatf("%0d memory requests after the reset", env.mem.order_count - requests));
    end
    if (cif.irq !== 1'b0) tb_error("irq_o high after the reset");
    env.axil.write(prof_reg(5, ALC_PROF_CODE), 32'h0);
    env.axil.write(prof_reg(1, ALC_PROF_P0), 32'h1);

    // service from the reset state
    env.setup_rings();
    program_dvb(0);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Register writes in the cycle of a block event
  // ==========================================================================

  // The job queue issues only record writes, on ID 0.
  task wait_record_aw(int max_cycles, output longint at);
    int waited;
    at     = -1;
    waited = 0;
    while (waited < max_cycles) begin
      @(posedge cif.clk_i);
      waited++;
      if (env.mem.vif.awvalid && env.mem.vif.awready && env.mem.vif.awid == 0) begin
        at = cif.cycle;
        return;
      end
    end
    tb_error("no record write address");
  endtask

  // Issues a register write a given number of cycles after the AW of the
  // next record write, and returns the cycle of that record's write
  // response and of the register write's BVALID rise.
  task race_write(input int mark, input int delay, input logic [15:0] addr,
                  input logic [31:0] data, output longint t, output longint rise);
    longint aw_cycle;
    int     resp;
    t    = -1;
    rise = -1;
    wait_record_aw(20000, aw_cycle);
    if (aw_cycle < 0) return;
    repeat (delay) @(posedge cif.clk_i);
    timed_write(addr, data, rise);
    next_record_b(mark, 4000, t, resp);
    if (resp != 0) tb_error($sformatf("record write response %0d", resp));
  endtask

  typedef enum int {
    RACE_IRQ_CLEAR,
    RACE_ERR_CLEAR,
    RACE_RING_CTRL,
    RACE_RETRY_CAPTURE
  } race_e;

  // IRQ_STATUS.RECORD and JOB_ERR, set at t + 4, cleared by a write of
  // both bits that acts in the cycle before its BVALID rises. Only RECORD
  // is enabled, and irq_o follows IRQ_STATUS one cycle later.
  task race_irq_clear(input int delay, output longint delta);
    tb_job       job;
    longint      t;
    longint      rise;
    longint      set_cycle;
    logic [31:0] data;
    int          mark;
    delta = 1 << 30;
    enable_only(IRQ_RECORD);
    job  = rule_job(0, ALC_ST_BAD_LENGTH);
    mark = record_b_cycle.size();
    env.submit(job, 0);
    race_write(mark, delay, ALC_REG_IRQ_STATUS, IRQ_RECORD | IRQ_JOB_ERR, t, rise);
    if (t < 0 || rise < 0) return;
    set_cycle = t + 4;
    delta     = rise - 1 - set_cycle;
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    if (data[1:0] != ((delta <= 0) ? 2'b11 : 2'b00)) begin
      tb_error($sformatf({"IRQ_STATUS clear %0d cycles after the RECORD event (BVALID at %0d,",
                          " set at t + 4 = %0d): RECORD and JOB_ERR read %02b"}, delta, rise,
                         set_cycle, data[1:0]));
    end
    if (irq_sample(set_cycle) !== 1'b0 || irq_sample(set_cycle + 1) !== 1'b1) begin
      tb_error($sformatf("IRQ_STATUS clear %0d cycles after the event: irq_o %0b then %0b at t + 5",
                         delta, irq_sample(set_cycle), irq_sample(set_cycle + 1)));
    end
    if (delta > 0 && (irq_sample(rise - 1) !== 1'b1 || irq_sample(rise) !== 1'b0)) begin
      tb_error($sformatf("IRQ_STATUS clear %0d cycles after the event: irq_o stays high",
                         delta));
    end
    if (delta <= 0 && irq_sample(set_cycle + 3) !== 1'b1) begin
      tb_error($sformatf("IRQ_STATUS clear %0d cycles after the event: irq_o low after it", delta));
    end
    env.drain_records();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
  endtask

  // ERR_STATUS cleared near the capture of a second error record. The
  // capture held before is a BAD_ITER record of ring 1, and the racing
  // record is a BAD_LENGTH record of ring 2.
  tb_job err_held;

  task race_err_clear(input int delay, output longint delta);
    tb_job       job;
    longint      t;
    longint      rise;
    logic [31:0] data;
    int          mark;
    delta = 1 << 30;
    env.axil.read(ALC_REG_ERR_STATUS, data);
    if (data[1:0] != 2'b01 || err_held == null) begin
      env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
      err_held = rule_job(0, ALC_ST_BAD_ITER);
      env.submit(err_held, 1);
      wait_records(1);
      env.drain_records();
    end
    check_capture(err_held.exp_status, 1'b0, err_held, "capture before the race");
    job  = rule_job(0, ALC_ST_BAD_LENGTH);
    mark = record_b_cycle.size();
    env.submit(job, 2);
    race_write(mark, delay, ALC_REG_ERR_STATUS, 32'h1, t, rise);
    if (t < 0 || rise < 0) return;
    delta = rise - 1 - (t + 4);
    if (delta <= 0) begin
      check_capture(ALC_ST_BAD_LENGTH, 1'b0, job,
                    $sformatf("ERR_STATUS cleared %0d cycles after the capture", delta));
      err_held = job;
    end else begin
      env.axil.read(ALC_REG_ERR_STATUS, data);
      if (data != (32'(err_held.exp_status) << 8)) begin
        tb_error($sformatf({"ERR_STATUS cleared %0d cycles after the capture reads %h,",
                            " expected VALID and OVERFLOW clear with the older code"}, delta,
                           data));
      end
      env.axil.read_check(ALC_REG_ERR_INFO, (32'(err_held.ring) << 16) | 32'(err_held.slot));
      env.axil.read_check(ALC_REG_ERR_TAG, err_held.tag);
      err_held = null;
    end
    env.drain_records();
  endtask

  // Ring 3 CTRL written near the end of its abort. The abort waits for the
  // record of a rejected descriptor, held by a disabled completion ring,
  // and ends at t + 5 of that record's write response, with irq_o at t + 6.
  task race_ring_ctrl(input int delay, output longint delta);
    tb_job       job;
    longint      t;
    longint      rise;
    logic [31:0] data;
    logic [15:0] block;
    int          mark;
    delta = 1 << 30;
    block = ring_reg(3, 0);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    enable_only(32'h80);
    env.drain_lock.get();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    job = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(job, 3);
    poll(block + ALC_RING_CONS, 32'hFFFF, 32'(env.ring_prod[3]), 400, data);
    env.wait_cycles(200);
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    env.wait_cycles(200);
    env.axil.read_check(block + ALC_RING_CTRL, 32'h3);
    mark = record_b_cycle.size();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    env.drain_lock.put();
    race_write(mark, delay, block + ALC_RING_CTRL, 32'h1, t, rise);
    if (t < 0 || rise < 0) return;
    delta = rise - 1 - (t + 5);
    env.wait_cycles(8);
    check_rise(t, 6, $sformatf("ABORT_DONE with CTRL written %0d cycles after it", delta));
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h80, 32'hF0);
    env.axil.read(block + ALC_RING_CTRL, data);
    if (data != ((delta <= 0) ? 32'h0 : 32'h1)) begin
      tb_error($sformatf({"ring 3 CTRL written with 0x1 %0d cycles after the abort ends",
                          " (BVALID at %0d, end at t + 5 = %0d) reads %h"}, delta, rise, t + 5,
                         data));
    end
    env.drain_records();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
  endtask

  // The retry capture race lives with its test in tb_tests_spec_host,
  // which extends this task.
  virtual task race_trial(race_e kind, int delay, output longint delta);
    case (kind)
      RACE_IRQ_CLEAR: race_irq_clear(delay, delta);
      RACE_ERR_CLEAR: race_err_clear(delay, delta);
      RACE_RING_CTRL: race_ring_ctrl(delay, delta);
      default: tb_error($sformatf("race kind %s has no trial here", kind.name()));
    endcase
  endtask

  // A first trial finds the offset of the write at no delay, and the
  // trials after it aim at offsets -3 to 3. Every trial is checked at the
  // offset it reached. done stays clear when a trial could not run.
  task race_offsets(race_e kind, output longint base, output int reached[longint],
                    output bit done);
    longint delta;
    done = 1'b0;
    race_trial(kind, 0, base);
    if (base > 1000) return;
    reached[base] = 1;
    for (int target = -3; target <= 3; target++) begin
      if (target - base < 0) continue;
      race_trial(kind, int'(target - base), delta);
      if (delta > 1000) return;
      reached[delta] = 1;
    end
    done = 1'b1;
  endtask

  function string offsets_text(int reached[longint]);
    string text;
    text = "";
    foreach (reached[d]) text = {text, $sformatf(" %0d", d)};
    return text;
  endfunction

  // Offset 0 must be among the offsets reached, with one more trial aimed
  // at it when the sweep missed it.
  task race_sweep(race_e kind, string what);
    longint base;
    longint delta;
    int     reached[longint];
    bit     done;
    race_offsets(kind, base, reached, done);
    if (!done) return;
    if (!reached.exists(0)) begin
      race_trial(kind, int'(-base), delta);
      if (delta < 1000) reached[delta] = 1;
    end
    tb_info($sformatf("%s: write offsets reached%s", what, offsets_text(reached)));
    if (!reached.exists(0)) tb_error($sformatf("%s: the write never met the event cycle", what));
  endtask

  // Ring 1 CTRL written twice back to back, an abort of the idle ring and
  // then 0x1, with the given gap between the two requests. With BREADY held
  // high each response is valid for exactly the cycle of its handshake. The
  // abort ends at t + 1 of the first response, and each write acts in the
  // cycle before its response.
  task race_idle_abort(input int gap, output longint delta);
    logic [15:0] block;
    logic [31:0] data;
    longint      response[2];
    int          seen;
    int          waited;
    delta = 1 << 30;
    block = ring_reg(1, 0);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    enable_only(32'h20);
    env.axil.lock.get();
    env.axil.vif.bready <= 1'b1;
    seen = 0;
    fork
      begin
        env.axil.send_aw(block + ALC_RING_CTRL);
        env.axil.send_aw(block + ALC_RING_CTRL, gap);
      end
      begin
        env.axil.send_w(32'h3);
        env.axil.send_w(32'h1, 4'hF, gap);
      end
      begin
        waited = 0;
        while (seen < 2 && waited < 200) begin
          @(posedge cif.clk_i);
          waited++;
          if (env.axil.vif.bvalid && env.axil.vif.bready) begin
            if (env.axil.vif.bresp != 0) tb_error("ring CTRL write refused");
            response[seen] = cif.cycle;
            seen++;
          end
        end
      end
    join
    env.axil.vif.bready <= 1'b0;
    env.axil.lock.put();
    if (seen < 2) begin
      tb_error("two ring CTRL writes: responses missing");
      return;
    end
    delta = response[1] - 1 - (response[0] + 1);
    env.wait_cycles(8);
    check_rise(response[0], 2, $sformatf("ABORT_DONE of idle ring 1, CTRL %0d after", delta));
    env.axil.read(block + ALC_RING_CTRL, data);
    if (data != ((delta <= 0) ? 32'h0 : 32'h1)) begin
      tb_error($sformatf({"ring 1 CTRL written with 0x1 %0d cycles after its idle abort ends",
                          " (responses at %0d and %0d) reads %h"}, delta, response[0],
                         response[1], data));
    end
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
  endtask

  // Register writes are acted on one at a time, each after the response of
  // the one before has been taken at the port, so two write responses come
  // at least four cycles apart and offsets below 2 are out of reach here.
  // The sweep must reach offset 2, which shows that CTRL has changed by
  // then. The race itself is reached at offset 0 by the abort that ends on a
  // record response.
  task idle_abort_sweep();
    longint delta;
    int     reached[longint];
    for (int gap = 0; gap <= 5; gap++) begin
      race_idle_abort(gap, delta);
      if (delta > 1000) return;
      reached[delta] = 1;
    end
    tb_info($sformatf("ring CTRL written as its idle abort ends: write offsets reached%s",
                      offsets_text(reached)));
    if (!reached.exists(2)) begin
      tb_error("ring CTRL written as its idle abort ends: no write two cycles after the end");
    end
  endtask

  task test_regs_same_cycle();
    program_dvb(0);
    stop_consumer();
    env.mem.set_fixed(16);
    fork
      trace_edges();
    join_none
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    race_sweep(RACE_IRQ_CLEAR, "IRQ_STATUS cleared at the RECORD event");
    race_sweep(RACE_ERR_CLEAR, "ERR_STATUS cleared at an error capture");
    race_sweep(RACE_RING_CTRL, "ring CTRL written as its abort ends");
    idle_abort_sweep();
    trace_run = 1'b0;
    restore_memory();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // WDOG_LIMIT written while a job runs
  // ==========================================================================

  // Sixteen iterations at the build's largest N, so that the job runs for
  // far longer than every limit and wait below.
  function tb_job wdog_job(bit timeout);
    tb_job job;
    job            = env.new_job(1, env.profiles[1].n_couples);
    job.mask       = 0;
    job.iterations = 16;
    job.es_mode    = ALC_ES_OFF;
    job.lsb_scale  = 2;
    job.reenc_mode = ALC_REENC_MOTHER;
    env.prepare(job);
    if (timeout) job.inject = ALC_ST_TIMEOUT;
    return job;
  endfunction

  task wait_dispatch(tb_job job);
    int waited;
    waited = 0;
    while (job.start_cycle < 0 && waited < 20000) begin
      @(posedge cif.clk_i);
      waited++;
    end
    if (job.start_cycle < 0) tb_error($sformatf("tag %0h never dispatched", job.tag));
  endtask

  task wait_count(tb_job job, int count);
    while (cif.cycle - job.start_cycle < count) @(posedge cif.clk_i);
  endtask

  // The record's write response must fall between the expected expiry
  // (less a small slack for the dispatch cycle) and the abort latency
  // bound after it.
  localparam int WDOG_SLACK       = 32;
  localparam int WDOG_ABORT_BOUND = 1000;

  task wdog_record(tb_job job, int mark, longint expiry, string what);
    longint t;
    int     resp;
    next_record_b(mark, 200000, t, resp);
    if (t < 0) return;
    tb_info($sformatf("%s: expiry expected at cycle %0d, record response at %0d (%0d after)",
                      what, expiry, t, t - expiry));
    if (t < expiry - WDOG_SLACK || t > expiry + WDOG_ABORT_BOUND) begin
      tb_error($sformatf("%s: record response at cycle %0d, expected %0d to %0d", what, t,
                         expiry - WDOG_SLACK, expiry + WDOG_ABORT_BOUND));
    end
    drain_keep();
    if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("%s: the job has no record", what));
  endtask

  task test_regs_wdog_live();
    tb_job  job;
    longint rise;
    longint held;
    longint length;
    int     mark;
    longint unit;
    program_large(1);
    stop_consumer();
    fork
      trace_edges();
    join_none

    // length of the job without a watchdog
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    job  = wdog_job(1'b0);
    mark = record_b_cycle.size();
    env.submit(job, 0);
    wait_dispatch(job);
    wait_records(1);
    drain_keep();
    length = record_b_cycle[mark] - job.start_cycle;
    tb_info($sformatf("job of %0d couples and 16 iterations: %0d cycles from dispatch to record",
                      job.n_couples, length));

    // Counts are in units of 1000 cycles, or of a twentieth of a shorter
    // job, as in the 512-couple netlist build.
    unit = (length < 20000) ? length / 20 : 1000;
    if (unit < 100) tb_error("the job is too short for the watchdog cases");

    // raised from 5 to 9 units at a count of 3, expiring at 9
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(5 * unit));
    job  = wdog_job(1'b1);
    mark = record_b_cycle.size();
    env.submit(job, 1);
    wait_dispatch(job);
    wait_count(job, 3 * unit);
    timed_write(ALC_REG_WDOG_LIMIT, 32'(9 * unit), rise);
    wdog_record(job, mark, job.start_cycle + 9 * unit, $sformatf("limit raised to %0d at a count of %0d", 9 * unit, 3 * unit));

    // lowered to 6 units at a count of 8, expiring at once
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'hFFFF_FFFF);
    job  = wdog_job(1'b1);
    mark = record_b_cycle.size();
    env.submit(job, 2);
    wait_dispatch(job);
    wait_count(job, 8 * unit);
    timed_write(ALC_REG_WDOG_LIMIT, 32'(6 * unit), rise);
    wdog_record(job, mark, rise, $sformatf("limit lowered to %0d at a count of %0d", 6 * unit, 8 * unit));

    // 0 from a count of 3 units for 6 units, then 7
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'hFFFF_FFFF);
    job  = wdog_job(1'b1);
    mark = record_b_cycle.size();
    env.submit(job, 3);
    wait_dispatch(job);
    wait_count(job, 3 * unit);
    timed_write(ALC_REG_WDOG_LIMIT, 32'h0, rise);
    held = rise - job.start_cycle;
    env.wait_cycles(6 * unit);
    if (record_b_cycle.size() > mark) begin
      tb_error("record written while WDOG_LIMIT was 0");
    end
    timed_write(ALC_REG_WDOG_LIMIT, 32'(7 * unit), rise);
    wdog_record(job, mark, rise + 7 * unit - held,
                $sformatf("limit 0 from a count of %0d for %0d cycles, then %0d", held, 6 * unit, 7 * unit));

    trace_run = 1'b0;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    program_dvb(0);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Interrupt masks, write-one-to-clear and writes with no effect
  // ==========================================================================

  task check_status_active(bit active, string what);
    logic [31:0] data;
    env.axil.read(ALC_REG_STATUS, data);
    if (data[0] != active) begin
      tb_error($sformatf("%s: STATUS.RINGS_ACTIVE reads %0b", what, data[0]));
    end
  endtask

  task test_regs_irq_mask();
    tb_job       first;
    tb_job       second;
    tb_job       failed;
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] cwerr_slot;
    logic [31:0] cwerr_tag;
    logic [31:0] prod;
    longint      quiet_from;
    int          written;
    int          order[8];
    program_dvb(0);
    stop_consumer();
    fork
      trace_edges();
    join_none
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    clear_irq_status();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    quiet_from = cif.cycle;

    // RECORD, JOB_ERR and RING_HALT from a descriptor read error
    desc_error_job(3, first);
    drain_keep();
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h07);
    env.axil.read_check(ring_reg(3, ALC_RING_STATUS), 32'h2, 32'h2);
    check_status_active(1'b1, "rings 0 to 2 enabled, ring 3 halted");

    // Only ERR_STATUS.VALID acts on a write. OVERFLOW and CODE keep their
    // values whatever is written to them.
    second = rule_job(0, ALC_ST_BAD_ITER);
    env.submit(second, 1);
    wait_records(1);
    drain_keep();
    check_capture(ALC_ST_DESC_READ_ERR, 1'b1, first, "two errors");
    env.axil.write(ALC_REG_ERR_STATUS, 32'h0000_0002);
    check_capture(ALC_ST_DESC_READ_ERR, 1'b1, first, "write of OVERFLOW");
    env.axil.write(ALC_REG_ERR_STATUS, 32'h0000_FF00);
    check_capture(ALC_ST_DESC_READ_ERR, 1'b1, first, "write of CODE");
    env.axil.write(ALC_REG_ERR_STATUS, 32'hFFFF_FFFE);
    check_capture(ALC_ST_DESC_READ_ERR, 1'b1, first, "write of every bit but VALID");

    // ABORT_DONE of every ring, with ENABLE cleared by the same write on
    // rings 1 and 3
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      env.axil.write(ring_reg(r, ALC_RING_CTRL), r[0] ? 32'h2 : 32'h3);
      poll(ring_reg(r, ALC_RING_CTRL), 32'hFFFF_FFFF, 32'h0, 100, data);
      env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0);
    end
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'hF7);
    check_status_active(1'b0, "every ring aborted");
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
      check_status_active(1'b1, $sformatf("ring %0d enabled alone", r));
      env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h0);
      check_status_active(1'b0, $sformatf("ring %0d disabled again", r));
    end
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);

    // CWRITE_ERR from a failed record write, left pending
    written = env.cring_region.write_bytes;
    env.mem.err_write.push_back(env.cring_region);
    failed = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(failed, 0);
    poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 2000, cwerr_slot);
    env.mem.err_write.delete();
    env.axil.read(ALC_REG_CWERR_TAG, cwerr_tag);
    if (cwerr_slot[15:0] != 16'(env.cring_cons) || cwerr_tag != failed.tag) begin
      tb_error($sformatf("CWERR_SLOT %h and CWERR_TAG %h, expected slot %0d and tag %h",
                         cwerr_slot, cwerr_tag, env.cring_cons, failed.tag));
    end
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'hFF);
    env.axil.read_check(ALC_REG_STATUS, 32'h5, 32'h5);
    for (longint c = quiet_from + 1; c < cif.cycle; c++) begin
      if (irq_sample(c) !== 1'b0) begin
        tb_error($sformatf("irq_o high at cycle %0d with IRQ_ENABLE 0", c));
        break;
      end
    end

    // CWERR_SLOT writes other than a retry with PENDING set change nothing
    written = env.cring_region.write_bytes;
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h0000_0000);
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h7FFF_FFFF);
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h0000_FFFF);
    env.axil.write_strb(ALC_REG_CWERR_SLOT, 32'h8000_0000, 4'b0111, 0);
    env.axil.write_strb(ALC_REG_CWERR_SLOT, 32'hFFFF_FFFF, 4'b0000, 0);
    env.wait_cycles(500);
    env.axil.read_check(ALC_REG_CWERR_SLOT, cwerr_slot);
    env.axil.read_check(ALC_REG_CWERR_TAG, cwerr_tag);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
    if (env.cring_region.write_bytes != written) tb_error("record written without a retry");

    // each enable alone raises irq_o with every status bit set
    status = 32'hFF;
    for (int b = 0; b < 8; b++) begin
      check_write_edge(ALC_REG_IRQ_ENABLE, 32'h1 << b, 1'b0, 1'b1,
                       $sformatf("IRQ_ENABLE bit %0d alone", b));
      check_write_edge(ALC_REG_IRQ_ENABLE, 32'hFF & ~(32'h1 << b), 1'b1, 1'b1,
                       $sformatf("IRQ_ENABLE without bit %0d", b));
      check_write_edge(ALC_REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b0,
                       $sformatf("IRQ_ENABLE cleared after bit %0d", b));
    end

    // Each status bit cleared on its own in a random order, every bit
    // enabled. irq_o falls with the last one.
    check_write_edge(ALC_REG_IRQ_ENABLE, 32'hFF, 1'b0, 1'b1, "every IRQ_ENABLE bit");
    foreach (order[i]) order[i] = i;
    order.shuffle();
    foreach (order[i]) begin
      logic [31:0] bit_mask;
      bit_mask = 32'h1 << order[i];
      check_write_edge(ALC_REG_IRQ_STATUS, bit_mask, 1'b1, (status & ~bit_mask) != 0,
                       $sformatf("IRQ_STATUS bit %0d cleared", order[i]));
      status &= ~bit_mask;
      env.axil.read_check(ALC_REG_IRQ_STATUS, status);
      check_write_edge(ALC_REG_IRQ_STATUS, bit_mask, status != 0, status != 0,
                       $sformatf("IRQ_STATUS bit %0d cleared again", order[i]));
    end
    env.axil.read_check(ALC_REG_CWERR_SLOT, cwerr_slot);
    env.axil.read_check(ALC_REG_STATUS, 32'h4, 32'h4);

    // the retry, then a retry write with nothing pending
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    wait_records(1);
    wait_irq(1'b1, "RECORD after the retry");
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h03);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h4);
    drain_keep();
    clear_irq_status();
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    written = env.cring_region.write_bytes;
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    env.wait_cycles(500);
    if (env.cring_region.write_bytes != written) begin
      tb_error("record written by a retry with nothing pending");
    end
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0);
    wait_irq(1'b0, "nothing pending");

    trace_run = 1'b0;
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Ring indices at every SIZE
  // ==========================================================================

  // For SIZE 1 to 15, ring 2 and the completion ring take index values
  // above 2^SIZE and use them modulo 2^SIZE. A descriptor is submitted
  // into a completion ring made full by such a CONS, and its record goes
  // out once CONS moves on.
  task test_regs_ring_sizes();
    logic [15:0] block;
    logic [15:0] value;
    logic [31:0] data;
    tb_job       job;
    int          reads;
    int          written;
    program_dvb(0);
    stop_consumer();
    block = ring_reg(2, 0);
    for (int size = 1; size <= 15; size++) begin
      set_cring(env.alloc(16 * (1 << size)), size);
      set_ring(2, (env.alloc(64 * (1 << size) + 64) + 64) & ~64'd63, size);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0);

      // completion CONS one ahead of PROD modulo 2^SIZE
      value = index_alias(1, size);
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'hFFFF_0000 | 32'(value));
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(value));
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);

      // descriptor PROD equal to CONS modulo 2^SIZE
      reads = env.ring_region[2].read_bytes;
      value = index_alias(0, size);
      env.axil.write(block + ALC_RING_PROD, 32'(value));
      env.axil.read_check(block + ALC_RING_PROD, 32'(value));
      env.wait_cycles(400);
      if (env.ring_region[2].read_bytes != reads) begin
        tb_error($sformatf("SIZE %0d: PROD %h with CONS 0 read a descriptor", size, value));
      end
      env.axil.read_check(block + ALC_RING_CONS, 32'h0);

      // one descriptor, its record held by the full completion ring
      job = rule_job(0, ALC_ST_BAD_LENGTH);
      env.submit(job, 2, 1'b0);
      value = index_alias(1, size);
      written = env.cring_region.write_bytes;
      env.axil.write(block + ALC_RING_PROD, 32'(value));
      poll(block + ALC_RING_CONS, 32'hFFFF_FFFF, 32'h1, 400, data);
      env.wait_cycles(1000);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h0);
      if (env.cring_region.write_bytes != written) begin
        tb_error($sformatf("SIZE %0d: record written into a full completion ring", size));
      end

      // CONS back to 0 modulo 2^SIZE lets the record out
      value = index_alias(0, size);
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(value));
      poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'h1, 400, data);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, (size == 1) ? 32'h1 : 32'h0);
      env.drain_records();
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0);
      if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("SIZE %0d: no record", size));
    end

    set_cring(env.alloc(16 * 64), 6);
    set_ring(2, (env.alloc(64 * 17) + 64) & ~64'd63, 4);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "regs_reset_values": begin
        test_regs_reset_values();
        stop();
      end
      "regs_same_cycle": begin
        start();
        test_regs_same_cycle();
        stop();
      end
      "regs_wdog_live": begin
        start();
        test_regs_wdog_live();
        stop();
      end
      "regs_irq_mask": begin
        start();
        test_regs_irq_mask();
        stop();
      end
      "regs_ring_sizes": begin
        start();
        test_regs_ring_sizes();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
