// ============================================================================
// tb_tests_spec_flow.svh : completion backlog, dispatch choice, cuts in traffic
// ============================================================================

class tb_tests_spec_flow extends tb_tests_spec_regs;

  // record writes seen on the AXI4 manager port
  int record_slot;
  int record_writes;
  bit record_watch;
  bit cring_held;
  int cores_checked;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // Each record write must go to the slot after the one before it, and none
  // may go out while the test holds the completion ring full.
  task watch_record_writes();
    longint unsigned addr;
    record_slot   = 0;
    record_writes = 0;
    record_watch  = 1'b1;
    while (record_watch) begin
      @(posedge cif.clk_i);
      if (!cif.rst_n) begin
        record_slot = 0;
        continue;
      end
      if (!(env.mem.vif.awvalid && env.mem.vif.awready)) continue;
      addr = longint'(env.mem.vif.awaddr);
      if (!env.cring_region.holds(addr)) continue;
      record_writes++;
      if (cring_held) tb_error($sformatf("record written at %h into a full completion ring", addr));
      if (addr != env.cring_base + 16 * record_slot) begin
        tb_error($sformatf("record written at slot %0d, expected slot %0d",
                           (addr - env.cring_base) / 16, record_slot));
      end
      record_slot = (int'((addr - env.cring_base) / 16) + 1) & ((1 << env.cring_log2) - 1);
    end
  endtask

  task start_record_watch();
    fork
      watch_record_writes();
    join_none
    env.wait_cycles(1);
  endtask

  // every usable slot has its record write issued
  function bit cring_filled();
    return record_slot == ((env.cring_cons + (1 << env.cring_log2) - 1) &
                           ((1 << env.cring_log2) - 1));
  endfunction

  // Consumes exactly one record, waiting for PROD to pass CONS, and leaves
  // IRQ_STATUS alone.
  task drain_one();
    logic [31:0] prod;
    logic [31:0] words[4];
    int          polls;
    env.drain_lock.get();
    polls = 0;
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    while (int'(prod[15:0]) == env.cring_cons && polls < 4000) begin
      env.wait_cycles(16);
      env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
      polls++;
    end
    if (int'(prod[15:0]) == env.cring_cons) begin
      tb_error($sformatf("completion PROD stays at CONS %0d", env.cring_cons));
    end else begin
      for (int i = 0; i < 4; i++) begin
        words[i] = env.mem.peek32(env.cring_base + 16 * env.cring_cons + 4 * i);
      end
      env.sb.check_record(words);
      env.cring_cons = (env.cring_cons + 1) & ((1 << env.cring_log2) - 1);
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(env.cring_cons));
    end
    env.drain_lock.put();
  endtask

  function tb_job short_job(int p);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    env.randomize_job(job);
    job.iterations = 1;
    env.prepare(job);
    return job;
  endfunction

  // Old records stay in memory after they are consumed, but their jobs are
  // gone from the scoreboard, so every slot may be searched.
  function bit record_in_ring(tb_job job);
    for (int i = 0; i < (1 << env.cring_log2); i++) begin
      if (env.mem.peek32(env.cring_base + 16 * i) == job.tag) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit outputs_written(tb_job job);
    if (!job.accepted() || job.dec_region == null) return 1'b0;
    if (job.dec_region.write_bytes != job.dec_bytes) return 1'b0;
    return job.reenc_mode == ALC_REENC_OFF || job.code_region.write_bytes == job.code_bytes;
  endfunction

  // jobs with every output written and no record in the completion ring
  function int records_waiting();
    int count;
    count = 0;
    foreach (env.sb.jobs[tag]) begin
      if (outputs_written(env.sb.jobs[tag]) && !record_in_ring(env.sb.jobs[tag])) count++;
    end
    return count;
  endfunction

  // Each core drains its halves in the order it decodes them, and decodes
  // them in the order it took them (doc/units.rst section 5), so the records
  // of one core follow its dispatches.
  function void check_core_order(int first_done, string what);
    longint last_start[int];
    int     checked;
    checked = 0;
    for (int i = first_done; i < env.sb.done.size(); i++) begin
      tb_job job;
      job = env.sb.done[i];
      if (job.core < 0) continue;
      if (last_start.exists(job.core) && job.start_cycle < last_start[job.core]) begin
        tb_error($sformatf("%s: tag %0h of %s dispatched at cycle %0d recorded after a job %s %0d",
                           what, job.tag, core_names[job.core], job.start_cycle,
                           "dispatched at cycle", last_start[job.core]));
      end
      last_start[job.core] = job.start_cycle;
      checked++;
    end
    tb_info($sformatf("%s: %0d records in dispatch order per core", what, checked));
  endfunction

  // ==========================================================================
  // Completion ring held full
  // ==========================================================================

  task test_spec_cring_backlog();
    tb_job       jobs[$];
    tb_job       rejects[$];
    logic [31:0] data;
    longint      span;
    longint      hold_start;
    int          limit;
    int          hold;
    int          first_done;
    int          first_records;
    int          in_flight[int];
    int          held_cores[int];
    int          dispatched_in_hold;
    int          last_index;
    program_dvb(0);

    // The counted time of a short job, from dispatch to its record taken by
    // software, bounds the watchdog count when nothing waits.
    for (int j = 0; j < 2 * env.num_cores; j++) begin
      jobs.push_back(short_job(0));
      env.submit(jobs[$], j % 2);
    end
    env.wait_idle();
    span = 0;
    foreach (jobs[j]) if (jobs[j].done_cycle - jobs[j].start_cycle > span) begin
      span = jobs[j].done_cycle - jobs[j].start_cycle;
    end
    limit = 2 * int'(span) + 1000;
    hold  = (10 * limit > 30_000) ? 10 * limit : 30_000;
    tb_info($sformatf("short jobs take up to %0d cycles from dispatch to record, limit %0d, %s %0d",
                      span, limit, "hold", hold));
    jobs.delete();

    // four entries, three usable
    stop_consumer();
    set_cring(env.alloc(16 * 4), 2);
    start_record_watch();
    first_done    = env.sb.done.size();
    first_records = env.sb.records;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));

    // Short jobs on rings 0 to 2 and rejected descriptors on ring 3, whose
    // records come from the job queue itself
    for (int j = 0; j < 12 * env.num_cores; j++) begin
      jobs.push_back(short_job(0));
      env.submit(jobs[$], j % 3);
      if (j % 6 == 5) begin
        rejects.push_back(rule_job(0, ALC_ST_BAD_ITER));
        env.submit(rejects[$], 3);
      end
    end
    poll(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1, 4000, data);
    cring_held = 1'b1;
    hold_start = cif.cycle;
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h3);
    for (int t = 0; t < hold; t += 2000) begin
      env.wait_cycles(2000);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h3);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);
    end

    // Jobs past the limit since their dispatch, with no record written
    dispatched_in_hold = 0;
    foreach (jobs[j]) begin
      if (jobs[j].start_cycle < 0 || !env.sb.jobs.exists(jobs[j].tag) ||
          record_in_ring(jobs[j])) continue;
      if (!in_flight.exists(jobs[j].core)) in_flight[jobs[j].core] = 0;
      in_flight[jobs[j].core]++;
      if (jobs[j].start_cycle > hold_start) dispatched_in_hold++;
      if (cif.cycle - jobs[j].start_cycle > limit) held_cores[jobs[j].core] = 1;
    end
    foreach (in_flight[c]) begin
      tb_info($sformatf("%s: %0d jobs dispatched without a record written at the end of the hold",
                        core_names[c], in_flight[c]));
    end
    tb_info($sformatf("%0d jobs dispatched during the hold", dispatched_in_hold));
    if (held_cores.size() < env.num_cores) begin
      tb_error($sformatf("%0d of %0d cores held a job past the limit without its record",
                         held_cores.size(), env.num_cores));
    end
    cring_held = 1'b0;

    // Space comes back one slot at a time and then all at once.
    for (int j = 0; j < 4 * (1 << env.cring_log2); j++) begin
      env.wait_cycles($urandom_range(300, 0));
      drain_one();
    end
    restart_consumer();
    env.wait_idle();
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);

    check_core_order(first_done, "backlog");
    last_index = -1;
    foreach (rejects[j]) begin
      if (done_index(rejects[j]) < last_index) begin
        tb_error($sformatf("rejected ring 3 slot %0d recorded ahead of the slot before it",
                           rejects[j].slot));
      end
      last_index = done_index(rejects[j]);
    end
    if (record_writes != env.sb.records - first_records) begin
      tb_error($sformatf("%0d record writes for %0d records", record_writes,
                         env.sb.records - first_records));
    end
    tb_info($sformatf("%0d records written once each, in slot order", record_writes));
    record_watch = 1'b0;
  endtask

  // ==========================================================================
  // Dispatch to an idle core first
  // ==========================================================================

  // The core that took a job is the AXI ID of its LLR reads less one.
  task expect_core(tb_job job, int core, string what);
    longint start;
    start = cif.cycle;
    while (job.llr_region[0].read_id < 0 && cif.cycle - start < 20_000) env.wait_cycles(1);
    if (job.llr_region[0].read_id < 0) begin
      tb_error($sformatf("%s: tag %0h read no LLR", what, job.tag));
    end else if (job.llr_region[0].read_id != core + 1) begin
      tb_error($sformatf("%s: tag %0h read its LLRs with ID %0d, expected %0d for core %0d", what,
                         job.tag, job.llr_region[0].read_id, core + 1, core));
    end else begin
      cores_checked++;
      if (verbose) tb_info($sformatf("%s: tag %0h on core %0d", what, job.tag, core));
    end
  endtask

  function void report_release(tb_job first, tb_job second, string what);
    tb_info($sformatf("%s: the two waiting jobs reached their cores %0d cycles apart", what,
                      second.start_cycle - first.start_cycle));
  endfunction

  task expect_no_read(tb_job jobs[$], string what);
    foreach (jobs[j]) begin
      if (jobs[j].llr_region[0].read_id >= 0) begin
        tb_error($sformatf("%s: tag %0h read its LLRs", what, jobs[j].tag));
      end
    end
  endtask

  task test_spec_idle_first();
    tb_profile   prof;
    tb_job       jobs[$];
    tb_job       waiting[$];
    logic [31:0] data;
    logic [31:0] odd_cores;
    int          n;
    prof = new();
    prof.set_dvb_rcs(env.max_couples);
    env.program_profile(0, prof);
    program_dvb(1);
    n = env.max_couples;

    // one doorbell, every core idle
    for (int c = 0; c < env.num_cores; c++) begin
      jobs.push_back(long_job(0, n));
      env.submit(jobs[$], 0, 1'b0);
    end
    env.ring_doorbell(0);
    foreach (jobs[c]) expect_core(jobs[c], c, "idle cores, one doorbell");
    env.wait_idle();
    jobs.delete();

    // The first two jobs wait under DISPATCH_HOLD and leave it together.
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int c = 0; c < env.num_cores; c++) begin
      jobs.push_back(long_job(0, n));
      env.submit(jobs[$], 0);
    end
    env.wait_cycles(2000);
    expect_no_read(jobs, "under DISPATCH_HOLD");
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    foreach (jobs[c]) expect_core(jobs[c], c, "idle cores after DISPATCH_HOLD");
    report_release(jobs[0], jobs[1], "idle cores");

    // With one job in every core none is idle, and the lowest index with a
    // free half takes the next job.
    poll(ALC_REG_CORE_BUSY, 32'hFFFF, 32'((1 << env.num_cores) - 1), 400, data);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int j = 0; j < 2; j++) begin
      waiting.push_back(long_job(0, n));
      env.submit(waiting[$], 0);
    end
    env.wait_cycles(2000);
    expect_no_read(waiting, "under DISPATCH_HOLD, every core busy");
    env.axil.write(ALC_REG_CTRL, 32'h0);
    foreach (waiting[j]) expect_core(waiting[j], j, "no idle core after DISPATCH_HOLD");
    report_release(waiting[0], waiting[1], "no idle core");
    for (int c = 2; c < env.num_cores; c++) begin
      waiting.push_back(long_job(0, n));
      env.submit(waiting[$], 0);
      expect_core(waiting[$], c, "no idle core, one job at a time");
    end
    env.wait_idle();
    jobs.delete();
    waiting.delete();

    // Short jobs on the odd cores leave them idle beside busy even cores.
    // One doorbell sends all of them before the first short job ends.
    odd_cores = 0;
    for (int c = 0; c < env.num_cores; c++) begin
      if (c % 2 == 1) begin
        jobs.push_back(env.new_job(1, ALC_MIN_COUPLES));
        env.randomize_job(jobs[$]);
        jobs[$].iterations = 2;
        env.prepare(jobs[$]);
        odd_cores |= 32'h1 << c;
      end else begin
        jobs.push_back(long_job(0, n));
      end
      env.submit(jobs[$], 0, 1'b0);
    end
    env.ring_doorbell(0);
    foreach (jobs[c]) expect_core(jobs[c], c, "idle cores, short jobs on odd cores");
    foreach (jobs[c]) begin
      while (c % 2 == 1 && env.sb.jobs.exists(jobs[c].tag)) env.wait_cycles(64);
    end
    env.wait_cycles(500);
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'((1 << env.num_cores) - 1) & ~odd_cores);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int c = 1; c < env.num_cores; c += 2) begin
      waiting.push_back(long_job(0, n));
      env.submit(waiting[$], 0);
    end
    env.wait_cycles(2000);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    foreach (waiting[j]) expect_core(waiting[j], 2 * j + 1, "idle cores beside busy ones");

    // A two-core build has one odd core, so one job waits there.
    if (waiting.size() > 1) report_release(waiting[0], waiting[1], "idle cores beside busy ones");

    // then the lowest index with a free half, twice
    for (int c = 0; c < 2; c++) begin
      waiting.push_back(long_job(0, n));
      env.submit(waiting[$], 0);
      expect_core(waiting[$], c, "no idle core left");
    end
    env.wait_idle();
    tb_info($sformatf("%0d dispatches on the expected core", cores_checked));
  endtask

  // ==========================================================================
  // Reset and abort with records and read data in the port buffers
  // ==========================================================================

  // Waits with the completion ring full for a cycle in which a core takes an
  // LLR beat while records wait. More records than both halves of every core
  // can hold are asked for first, and one per core after half the time.
  task wait_cut(input int max_cycles, output int waiting);
    longint start;
    start   = cif.cycle;
    waiting = 0;
    forever begin
      @(posedge cif.clk_i);
      if (cring_filled() && env.mem.vif.rvalid && env.mem.vif.rready &&
          env.mem.vif.rid != 0 && int'(env.mem.vif.rid) <= env.num_cores) begin
        waiting = records_waiting();
        if (waiting > 2 * env.num_cores) return;
        if (waiting >= env.num_cores && cif.cycle - start > max_cycles / 2) return;
      end
      if (cif.cycle - start > max_cycles) begin
        tb_error($sformatf("no LLR beat with %0d records waiting in %0d cycles", env.num_cores,
                           max_cycles));
        return;
      end
    end
  endtask

  // No transfer of either bus port may complete while rst_ni is low.
  task watch_reset_transfers(output int transfers);
    transfers = 0;
    while (!cif.rst_n) begin
      @(posedge cif.clk_i);
      if ((env.mem.vif.awvalid && env.mem.vif.awready) ||
          (env.mem.vif.wvalid && env.mem.vif.wready) ||
          (env.mem.vif.bvalid && env.mem.vif.bready) ||
          (env.mem.vif.arvalid && env.mem.vif.arready) ||
          (env.mem.vif.rvalid && env.mem.vif.rready) ||
          (env.axil.vif.awvalid && env.axil.vif.awready) ||
          (env.axil.vif.wvalid && env.axil.vif.wready) ||
          (env.axil.vif.arvalid && env.axil.vif.arready)) begin
        transfers++;
      end
    end
  endtask

  task test_spec_backlog_cut();
    tb_job       jobs[$];
    tb_job       ring1[$];
    logic [31:0] data;
    logic [31:0] prod;
    longint      requests;
    int          waiting;
    int          transfers;
    int          first_slot;
    int          passed;
    int          found[int unsigned];
    program_dvb(0);
    program_large(1);
    stop_consumer();
    set_cring(env.alloc(16 * 4), 2);
    start_record_watch();

    // reset
    for (int j = 0; j < 8 * env.num_cores; j++) begin
      jobs.push_back(short_job((j % 4 == 1) ? 1 : 0));
      env.submit(jobs[$], j % 3);
    end
    wait_cut(100_000, waiting);
    tb_info($sformatf("reset with %0d records waiting, %0d read bursts outstanding", waiting,
                      env.mem.rd_outstanding));
    env.drain_lock.get();
    reset_expected = 1'b1;
    cif.rst_n <= 1'b0;
    env.wait_cycles(1);
    fork
      begin
        env.wait_cycles(6);
        cif.rst_n <= 1'b1;
      end
      watch_reset_transfers(transfers);
    join
    if (transfers != 0) tb_error($sformatf("%0d bus transfers taken during reset", transfers));
    env.sb.abandon_all();
    env.mem.remove_region(env.cring_region);
    foreach (env.prof_enabled[p]) env.prof_enabled[p] = 1'b0;
    jobs.delete();
    reset_expected = 1'b0;
    env.drain_lock.put();

    // The abandoned jobs and the waiting records leave nothing behind.
    requests = env.mem.order_count;
    env.wait_cycles(1000);
    if (env.mem.order_count != requests) begin
      tb_error($sformatf("%0d memory requests after the reset", env.mem.order_count - requests));
    end
    if (cif.irq) tb_error("irq_o high after the reset");
    check_reset_values();
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);

    // abort of ring 1 after the reset, with the completion ring full again
    env.setup_rings(4, 2);
    program_dvb(0);
    program_large(1);
    first_slot = env.ring_prod[1];
    for (int j = 0; j < 6 * env.num_cores; j++) begin
      tb_job job;
      job = short_job((j % 3 == 1) ? 1 : 0);
      if (j % 2 == 0) begin
        job.may_abort = 1'b1;
        ring1.push_back(job);
        env.submit(job, 1);
      end else begin
        env.submit(job, 0);
      end
    end
    wait_cut(100_000, waiting);
    env.axil.write(ring_reg(1, ALC_RING_CTRL), 32'h3);
    cring_held = 1'b1;
    tb_info($sformatf("ring 1 aborted with %0d records waiting, %0d read bursts outstanding",
                      waiting, env.mem.rd_outstanding));
    env.axil.read(ring_reg(1, ALC_RING_CONS), data);
    passed = ring_passed(1, first_slot, data);
    begin
      int unrecorded;
      unrecorded = 0;
      for (int j = 0; j < passed; j++) if (!record_in_ring(ring1[j])) unrecorded++;
      env.wait_cycles(3000);
      if (unrecorded != 0) begin
        env.axil.read_check(ring_reg(1, ALC_RING_CTRL), 32'h3);
        env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h20);
      end
      tb_info($sformatf("ring 1: %0d of %0d descriptors passed, %0d without a record held %s",
                        passed, ring1.size(), unrecorded, "by the full completion ring"));
    end
    cring_held = 1'b0;

    // Records are taken one at a time until the abort ends. Every passed
    // descriptor must then have its record below PROD.
    for (int j = 0; j < 40 * env.num_cores; j++) begin
      env.wait_cycles($urandom_range(200, 0));
      drain_one();
      env.axil.read(ring_reg(1, ALC_RING_CTRL), data);
      if (data[1] == 1'b0) break;
    end
    if (data[1] != 1'b0) tb_error("ring 1 abort never ended");
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h20, 32'h20);
    env.axil.read_check(ring_reg(1, ALC_RING_CTRL), 32'h0);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    for (int s = env.cring_cons; s != int'(prod[15:0]);
         s = (s + 1) & ((1 << env.cring_log2) - 1)) begin
      found[env.mem.peek32(env.cring_base + 16 * s)] = 1;
    end
    env.axil.read(ring_reg(1, ALC_RING_CONS), data);
    if (ring_passed(1, first_slot, data) != passed) begin
      tb_error($sformatf("ring 1 CONS moved from %0d to %0d passed after the abort", passed,
                         ring_passed(1, first_slot, data)));
    end
    foreach (ring1[j]) begin
      if (j >= passed) env.sb.forget(ring1[j]);
      else if (env.sb.jobs.exists(ring1[j].tag) && !found.exists(ring1[j].tag)) begin
        tb_error($sformatf("ring 1 slot %0d (tag %0h): no record below PROD %0d at ABORT_DONE",
                           ring1[j].slot, ring1[j].tag, prod[15:0]));
      end
    end
    restart_consumer();
    env.wait_idle();

    // the ring runs again once PROD is wound back
    env.ring_prod[1] = int'(data[15:0]);
    env.ring_doorbell(1);
    env.axil.write(ring_reg(1, ALC_RING_CTRL), 32'h1);
    for (int j = 0; j < 2 * env.num_cores; j++) env.submit(short_job(j % 2), 1);
    env.wait_idle();
    record_watch = 1'b0;
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_cring_backlog": begin
        start();
        test_spec_cring_backlog();
        stop();
      end
      "spec_idle_first": begin
        start();
        test_spec_idle_first();
        stop();
      end
      "spec_backlog_cut": begin
        start();
        test_spec_backlog_cut();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
