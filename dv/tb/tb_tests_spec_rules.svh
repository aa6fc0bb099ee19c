// ============================================================================
// tb_tests_spec_rules.svh : abort, record write error and strobe rule tests
// ============================================================================

class tb_tests_spec_rules extends tb_tests_spec_host;

  localparam logic [31:0] CRING_WRITING = 32'h0000_0002;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  longint record_aw_cycle[$];
  bit     record_aw_run;

  task record_aw_watch();
    record_aw_run = 1'b1;
    while (record_aw_run) begin
      @(posedge cif.clk_i);
      if (env.mem.vif.awvalid && env.mem.vif.awready && env.mem.vif.awid == 0) begin
        record_aw_cycle.push_back(cif.cycle);
      end
    end
  endtask

  task start_traces();
    fork
      trace_edges();
      record_aw_watch();
    join_none
    @(posedge cif.clk_i);
  endtask

  task stop_traces();
    trace_run     = 1'b0;
    record_aw_run = 1'b0;
    env.wait_cycles(2);
  endtask

  // irq_o low in every cycle from first to last
  function void check_low(longint first, longint last, string what);
    for (longint c = first; c <= last; c++) begin
      if (irq_sample(c) !== 1'b0) begin
        tb_error($sformatf("%s: irq_o high at cycle %0d, expected low from %0d to %0d", what, c,
                           first, last));
        return;
      end
    end
  endfunction

  // first cycle of irq_o high at or after the event, as an offset
  function void report_offset(longint event_cycle, string what);
    longint high;
    high = first_irq_high(event_cycle, event_cycle + 16);
    if (high < 0) tb_info($sformatf("%s: irq_o low up to t + 16", what));
    else tb_info($sformatf("%s: irq_o high from t + %0d", what, high - event_cycle));
  endfunction

  task wait_traced_record_aw(input int mark, input int max_cycles, output longint at);
    int waited;
    waited = 0;
    while (record_aw_cycle.size() <= mark && waited < max_cycles) begin
      @(posedge cif.clk_i);
      waited++;
    end
    at = -1;
    if (record_aw_cycle.size() <= mark) tb_error($sformatf("no record write in %0d cycles",
                                                           max_cycles));
    else at = record_aw_cycle[mark];
  endtask

  task wait_started(tb_job job, int max_cycles);
    int waited;
    waited = 0;
    while (job.start_cycle < 0 && waited < max_cycles) begin
      env.wait_cycles(16);
      waited += 16;
    end
    if (job.start_cycle < 0) tb_error($sformatf("tag %0h not dispatched", job.tag));
  endtask

  function int cring_next(int steps = 1);
    return (env.cring_cons + steps) & ((1 << env.cring_log2) - 1);
  endfunction

  function logic [15:0] cring_reg(logic [15:0] offset);
    return ALC_REG_CRING_BASE + offset;
  endfunction

  // ==========================================================================
  // Abort of a ring beside records of other rings
  // ==========================================================================

  // The ring has every record written and no read outstanding, so irq_o
  // rises at t + 2 of the CTRL write whatever holds other rings.
  task apart_case(int r, string what);
    longint rise;
    enable_only(32'h10 << r);
    timed_write(ring_reg(r, ALC_RING_CTRL), 32'h3, rise);
    env.wait_cycles(8);
    if (rise >= 0) begin
      check_rise(rise, 2, what);
      report_offset(rise, what);
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r, 32'hF0);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  task test_spec_abort_apart();
    tb_job       held;
    tb_job       busy;
    tb_job       waiting;
    logic [31:0] data;
    program_dvb(0);
    program_large(1);
    stop_consumer();
    start_traces();

    // one recorded job on every ring
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    wait_records(ALC_NUM_RINGS);
    drain_keep();

    // completion ring disabled
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h0);
    held = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(held, 0);
    env.wait_cycles(1000);
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(env.cring_cons));
    apart_case(1, "ring 1 aborted beside a record held by a disabled completion ring");
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(env.cring_cons));
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h1);
    wait_records(1);
    drain_keep();

    // completion ring full
    env.axil.write(cring_reg(ALC_RING_CONS), 32'(cring_next()));
    env.axil.read_check(cring_reg(ALC_RING_STATUS), 32'h1, 32'h1);
    held = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(held, 0);
    env.wait_cycles(1000);
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(env.cring_cons));
    apart_case(2, "ring 2 aborted beside a record held by a full completion ring");
    env.axil.write(cring_reg(ALC_RING_CONS), 32'(env.cring_cons));
    wait_records(1);
    drain_keep();

    // record write error pending
    env.mem.err_write.push_back(beat_region("completion slot",
                                            env.cring_base + 16 * env.cring_cons));
    held = rule_job(0);
    env.submit(held, 0);
    poll(ALC_REG_CWERR_SLOT, CWERR_PENDING, CWERR_PENDING, 2000, data);
    env.mem.err_write.delete();
    apart_case(3, "ring 3 aborted beside a pending CWERR");
    env.axil.read_check(ALC_REG_CWERR_SLOT, CWERR_PENDING | 32'(env.cring_cons));
    env.axil.read_check(ALC_REG_CWERR_TAG, held.tag);
    env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
    wait_records(1);
    drain_keep();

    // ring 0 decoding, another waiting under DISPATCH_HOLD
    busy = long_job(1, env.profiles[1].n_couples, 4);
    env.submit(busy, 0);
    wait_started(busy, 4000);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    waiting = rule_job(0);
    env.submit(waiting, 0);
    env.wait_cycles(2000);
    if (waiting.start_cycle >= 0) tb_error("job dispatched under DISPATCH_HOLD");
    apart_case(1, "ring 1 aborted beside a decoding and a waiting job of ring 0");
    env.axil.write(ALC_REG_CTRL, 32'h0);
    hold_wait_record(busy, 100_000, "decoding job of ring 0", 128);
    hold_wait_record(waiting, 20_000, "waiting job of ring 0", 128);

    // descriptor read of ring 0 outstanding
    env.mem.set_fixed(1500);
    held = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(held, 0);
    poll(ring_reg(0, ALC_RING_STATUS), 32'h8, 32'h8, 100, data);
    apart_case(2, "ring 2 aborted beside a descriptor read of ring 0");
    env.axil.read_check(ring_reg(0, ALC_RING_STATUS), 32'h8, 32'h8);
    hold_wait_record(held, 20_000, "descriptor of ring 0 read slowly", 128);
    restore_memory();

    stop_traces();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Abort held by a failed record write
  // ==========================================================================

  // The ring's one passed descriptor has its record handed over, and the
  // record's write fails before the abort. A failed response must not end
  // the abort. The retry's OKAY response at t ends it at t + 5, so irq_o
  // rises at t + 6, and the record keeps its status.
  task retry_case(int r, tb_job job, int resp_code, bit fail_twice, string what);
    tb_region    failing;
    logic [31:0] data;
    longint      rise;
    longint      t;
    int          resp;
    int          mark;
    failing = beat_region("completion slot", env.cring_base + 16 * env.cring_cons);
    env.mem.err_write.push_back(failing);
    env.mem.err_resp = resp_code;
    enable_only(32'h10 << r);
    env.submit(job, r);
    poll(ALC_REG_CWERR_SLOT, CWERR_PENDING, CWERR_PENDING, 2000, data);
    env.axil.read_check(ALC_REG_CWERR_SLOT, CWERR_PENDING | 32'(env.cring_cons));
    env.axil.read_check(ALC_REG_CWERR_TAG, job.tag);

    timed_write(ring_reg(r, ALC_RING_CTRL), 32'h3, rise);
    env.wait_cycles(1000);
    if (rise >= 0) check_low(rise, cif.cycle - 1, $sformatf("%s, CWERR pending", what));
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(env.cring_cons));

    // a retry that fails again
    if (fail_twice) begin
      mark = record_b_cycle.size();
      env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
      next_record_b(mark, 4000, t, resp);
      if (t >= 0 && resp == 0) tb_error($sformatf("%s: retry answered OKAY", what));
      env.wait_cycles(500);
      if (rise >= 0) check_low(rise, cif.cycle - 1, $sformatf("%s, retry failed", what));
      env.axil.read_check(ALC_REG_CWERR_SLOT, CWERR_PENDING | 32'(env.cring_cons));
      env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
    end

    // the retry that lands
    env.mem.err_write.delete();
    env.mem.err_resp = 2;
    mark = record_b_cycle.size();
    env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
    next_record_b(mark, 4000, t, resp);
    if (t >= 0) begin
      if (resp != 0) tb_error($sformatf("%s: record BRESP %0d on the last retry", what, resp));
      if (rise >= 0) check_low(rise, t + 5, what);
      check_rise(t, 6, what);
      report_offset(t, $sformatf("%s, CTRL BVALID at t - %0d", what, t - rise));
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, IRQ_RECORD | IRQ_CWRITE_ERR | (32'h10 << r),
                        IRQ_RECORD | IRQ_CWRITE_ERR | 32'hF0);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, CWERR_PENDING);
    drain_keep();
    if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("%s: no record", what));
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  // The failed record belongs to ring 0, and the aborting ring's rejected
  // descriptor waits behind it. The abort ends at t + 5 of the second
  // response after the retry, which is its own ring's record, and irq_o
  // rises at t + 6.
  task retry_behind_case(int r, string what);
    tb_job       first;
    tb_job       own;
    logic [31:0] data;
    longint      rise;
    longint      t;
    longint      t_first;
    int          resp;
    int          mark;
    env.mem.err_write.push_back(beat_region("completion slot",
                                            env.cring_base + 16 * env.cring_cons));
    enable_only(32'h10 << r);
    first = rule_job(0);
    env.submit(first, 0);
    poll(ALC_REG_CWERR_SLOT, CWERR_PENDING, CWERR_PENDING, 2000, data);
    own = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(own, r);
    poll(ring_reg(r, ALC_RING_CONS), 32'hFFFF, 32'(env.ring_prod[r]), 400, data);
    env.wait_cycles(2000);

    timed_write(ring_reg(r, ALC_RING_CTRL), 32'h3, rise);
    env.wait_cycles(1000);
    if (rise >= 0) check_low(rise, cif.cycle - 1, $sformatf("%s, CWERR pending", what));
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);

    env.mem.err_write.delete();
    mark = record_b_cycle.size();
    env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
    next_record_b(mark, 4000, t_first, resp);
    next_record_b(mark + 1, 4000, t, resp);
    if (t_first >= 0 && t >= 0) begin
      if (rise >= 0) check_low(rise, t + 5, what);
      check_rise(t, 6, what);
      report_offset(t, $sformatf("%s, first response at t - %0d", what, t - t_first));
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    drain_keep();
    if (env.sb.jobs.exists(first.tag) || env.sb.jobs.exists(own.tag)) begin
      tb_error($sformatf("%s: a record is missing", what));
    end
    if (env.mem.peek32(env.cring_base + 16 * ((env.cring_cons - 1) & ((1 << env.cring_log2) - 1)))
        != own.tag) begin
      tb_error($sformatf("%s: the aborting ring's record is not the last one", what));
    end
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  task test_spec_abort_retry();
    program_dvb(0);
    stop_consumer();
    start_traces();
    env.submit(rule_job(0), 0);
    wait_records(1);
    drain_keep();

    retry_case(1, rule_job(0), 3, 1'b1, "ring 1, decoded job, DECERR twice");
    retry_case(3, rule_job(0, ALC_ST_BAD_LENGTH), 2, 1'b0, "ring 3, rejected job, SLVERR");
    retry_case(2, rule_job(0, ALC_ST_BAD_LENGTH), 2, 1'b1, "ring 2, rejected job, SLVERR twice");
    retry_behind_case(2, "ring 2 behind a failed record of ring 0");

    stop_traces();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Abort and disable while a record write is in flight
  // ==========================================================================

  // Write responses take 2,000 cycles. Once the record's AW is taken, the
  // ring is aborted, the completion ring disabled, or both. The record
  // keeps its status, PROD advances with its response, and irq_o rises at
  // t + 6 of that response for the abort or at t + 5 for RECORD.
  task flight_case(int r, tb_job job, bit abort, bit cring_off, string what);
    longint rise;
    longint aw;
    longint t;
    int     resp;
    int     aw_mark;
    int     b_mark;
    env.mem.b_lat_min = 2000;
    env.mem.b_lat_max = 2000;
    enable_only(abort ? (32'h10 << r) : IRQ_RECORD);
    aw_mark = record_aw_cycle.size();
    b_mark  = record_b_cycle.size();
    env.submit(job, r);
    wait_traced_record_aw(aw_mark, 40_000, aw);
    rise = -1;
    if (aw >= 0) begin
      if (cring_off) env.axil.write(cring_reg(ALC_RING_CTRL), 32'h0);
      if (abort) begin
        timed_write(ring_reg(r, ALC_RING_CTRL), 32'h3, rise);
        env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
        env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);
      end
      env.axil.read_check(cring_reg(ALC_RING_STATUS), CRING_WRITING, CRING_WRITING);
      env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(env.cring_cons));
      if (record_b_cycle.size() != b_mark) tb_error($sformatf("%s: response too early", what));
      next_record_b(b_mark, 4000, t, resp);
      if (t >= 0) begin
        if (resp != 0) tb_error($sformatf("%s: record BRESP %0d", what, resp));
        if (abort) begin
          if (rise >= 0) check_low(rise, t + 5, what);
          check_rise(t, 6, what);
        end else begin
          check_low(aw, t + 4, what);
          check_rise(t, 5, what);
        end
        report_offset(t, $sformatf("%s, AW at t - %0d", what, t - aw));
      end
    end
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(cring_next()));
    env.axil.read_check(cring_reg(ALC_RING_STATUS), 32'h0, CRING_WRITING);
    if (abort) begin
      env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
      env.axil.read_check(ALC_REG_IRQ_STATUS, IRQ_RECORD | (32'h10 << r),
                          IRQ_RECORD | 32'hF0);
    end
    drain_keep();
    if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("%s: no record", what));
    if (cring_off) env.axil.write(cring_reg(ALC_RING_CTRL), 32'h1);
    if (abort) env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  task test_spec_abort_flight();
    program_dvb(0);
    stop_consumer();
    env.mem.set_fixed(8);
    env.axil.delay_pct = 0;
    start_traces();

    flight_case(1, rule_job(0, ALC_ST_BAD_LENGTH), 1'b1, 1'b0, "ring 1 aborted, rejected job");
    flight_case(2, rule_job(0), 1'b1, 1'b0, "ring 2 aborted, decoded job");
    flight_case(3, rule_job(0), 1'b1, 1'b1, "ring 3 aborted and completion ring disabled");
    flight_case(0, rule_job(0, ALC_ST_BAD_LENGTH), 1'b0, 1'b1, "completion ring disabled");

    stop_traces();
    restore_memory();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Strobes on ring CTRL and SIZE
  // ==========================================================================

  // A CTRL write with WSTRB[0] clear changes nothing, and one with lane 0
  // alone aborts. SIZE written with no strobe is refused while the ring is
  // enabled or writing, with PROD and CONS kept, and once accepted clears
  // both and keeps SIZE.
  task ctrl_lane_case(int r);
    string       what;
    int          reads;
    longint      rise;
    longint      from;
    what = $sformatf("ring %0d CTRL", r);
    enable_only(32'h10 << r);
    from = cif.cycle;
    timed_write(ring_reg(r, ALC_RING_CTRL), 32'hFFFF_FF02, rise, 4'b1110, 0);
    timed_write(ring_reg(r, ALC_RING_CTRL), 32'h0000_0000, rise, 4'b1110, 0);
    env.wait_cycles(200);
    check_low(from, cif.cycle - 1, $sformatf("%s without lane 0", what));
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h1);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h1, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'hF0);
    reads = env.ring_region[r].read_bytes;
    env.submit(rule_job(0, ALC_ST_BAD_LENGTH), r);
    wait_records(1);
    drain_keep();
    if (env.ring_region[r].read_bytes == reads) tb_error($sformatf("%s: ring stopped", what));

    // lane 0 alone
    enable_only(32'h10 << r);
    timed_write(ring_reg(r, ALC_RING_CTRL), 32'hFFFF_FF03, rise, 4'b0001, 0);
    env.wait_cycles(8);
    if (rise >= 0) begin
      check_rise(rise, 2, $sformatf("%s lane 0 alone", what));
      report_offset(rise, $sformatf("%s lane 0 alone", what));
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  task size_refused(logic [15:0] block, logic [31:0] size, logic [31:0] prod, logic [31:0] cons,
                    string what);
    env.axil.write_strb(block + ALC_RING_SIZE, 32'(size) ^ 32'h5, 4'b0000, 2);
    env.axil.write(block + ALC_RING_SIZE, 32'(size) ^ 32'h3, 2);
    env.axil.write_strb(block + ALC_RING_BASE_HI, 32'h0000_5A00, 4'b0010, 2);
    env.axil.read_check(block + ALC_RING_SIZE, size);
    env.axil.read_check(block + ALC_RING_PROD, prod);
    env.axil.read_check(block + ALC_RING_CONS, cons);
    env.axil.read_check(block + ALC_RING_BASE_HI, 32'h0, 32'hFF00);
    if (verbose) tb_info($sformatf("%s: refused", what));
  endtask

  task size_taken(logic [15:0] block, logic [31:0] size, string what);
    env.axil.write_strb(block + ALC_RING_SIZE, 32'(size) ^ 32'h5, 4'b0000, 0);
    env.axil.read_check(block + ALC_RING_SIZE, size);
    env.axil.read_check(block + ALC_RING_PROD, 32'h0);
    env.axil.read_check(block + ALC_RING_CONS, 32'h0);
    if (verbose) tb_info($sformatf("%s: taken", what));
  endtask

  task test_spec_rules_strobes();
    logic [31:0] data;
    longint      aw;
    int          aw_mark;
    int          b_mark;
    tb_job       job;
    program_dvb(0);
    stop_consumer();
    start_traces();
    for (int j = 0; j < 3; j++) begin
      for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0, ALC_ST_BAD_LENGTH), r);
    end
    wait_records(3 * ALC_NUM_RINGS);
    drain_keep();

    for (int r = 0; r < ALC_NUM_RINGS; r++) ctrl_lane_case(r);

    // enabled rings
    size_refused(ring_reg(2, 0), 32'(env.ring_log2[2]), 32'(env.ring_prod[2]),
                 32'(env.ring_prod[2]), "ring 2 enabled");
    size_refused(ALC_REG_CRING_BASE, 32'(env.cring_log2), 32'(env.cring_cons),
                 32'(env.cring_cons), "completion ring enabled");

    // disabled rings
    ring_off(2);
    size_taken(ring_reg(2, 0), 32'(env.ring_log2[2]), "ring 2 disabled");
    env.ring_prod[2] = 0;
    env.axil.write(ring_reg(2, ALC_RING_CTRL), 32'h1);
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h0);
    size_taken(ALC_REG_CRING_BASE, 32'(env.cring_log2), "completion ring disabled");
    env.cring_cons = 0;
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h1);
    job = rule_job(0);
    env.submit(job, 2);
    wait_records(1);
    if (env.mem.peek32(env.cring_base) != job.tag) begin
      tb_error($sformatf("completion slot 0 holds tag %h, expected %h",
                         env.mem.peek32(env.cring_base), job.tag));
    end
    drain_keep();
    env.axil.read_check(ring_reg(2, ALC_RING_CONS), 32'h1);

    // completion ring writing
    env.mem.b_lat_min = 2000;
    env.mem.b_lat_max = 2000;
    aw_mark = record_aw_cycle.size();
    b_mark  = record_b_cycle.size();
    env.submit(rule_job(0, ALC_ST_BAD_LENGTH), 1);
    wait_traced_record_aw(aw_mark, 20_000, aw);
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h0);
    env.axil.read_check(cring_reg(ALC_RING_STATUS), CRING_WRITING, CRING_WRITING);
    size_refused(ALC_REG_CRING_BASE, 32'(env.cring_log2), 32'(env.cring_cons),
                 32'(env.cring_cons), "completion ring writing");
    if (record_b_cycle.size() != b_mark) tb_error("record write answered before the checks");
    poll(cring_reg(ALC_RING_STATUS), CRING_WRITING, 32'h0, 400, data);
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;
    env.axil.read_check(cring_reg(ALC_RING_PROD), 32'(cring_next()));
    drain_keep();
    size_taken(ALC_REG_CRING_BASE, 32'(env.cring_log2), "completion ring after its write");
    env.cring_cons = 0;
    env.axil.write(cring_reg(ALC_RING_CTRL), 32'h1);

    stop_traces();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_abort_apart": begin
        start();
        test_spec_abort_apart();
        stop();
      end
      "spec_abort_retry": begin
        start();
        test_spec_abort_retry();
        stop();
      end
      "spec_abort_flight": begin
        start();
        test_spec_abort_flight();
        stop();
      end
      "spec_rules_strobes": begin
        start();
        test_spec_rules_strobes();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
