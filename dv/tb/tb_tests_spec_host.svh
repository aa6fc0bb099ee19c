// ============================================================================
// tb_tests_spec_host.svh : ring, watchdog and register port host rule tests
// ============================================================================

class tb_tests_spec_host extends tb_tests_spec_codec;

  // largest ring SIZE
  localparam int LARGEST_LOG2 = 15;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // A descriptor that fails the length check, written without buffers or a
  // model run. Words 3 to 15 keep the memory's fill pattern, which
  // validation never reaches after the length check.
  function tb_job length_reject(int n);
    tb_job job;
    job            = env.new_job(0, n);
    job.exp_status = ALC_ST_BAD_LENGTH;
    foreach (job.exp_rec[i]) job.exp_rec[i] = '0;
    job.exp_rec[0]      = job.tag;
    job.exp_rec[1][7:0] = 8'(ALC_ST_BAD_LENGTH);
    return job;
  endfunction

  function void place(tb_job job, int r, int slot);
    logic [31:0] words[16];
    job.set_place(r, slot);
    job.descriptor(words);
    for (int i = 0; i < 3; i++) env.mem.poke32(env.ring_base[r] + 64 * slot + 4 * i, words[i]);
    job.submit_cycle = cif.cycle;
    env.sb.add(job);
  endfunction

  // Checks the records from the software index up to PROD and leaves the
  // block's CONS as it is.
  task peek_records();
    logic [31:0] prod;
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.check_records(int'(prod[15:0]));
  endtask

  // ==========================================================================
  // Ring bases that carry into BASE_HI
  // ==========================================================================

  bit     carry_run;
  longint carry_line[ALC_NUM_RINGS + 1];
  int     carry_count[ALC_NUM_RINGS + 1];

  // Every descriptor read and record write of the job queue must land in
  // its own ring, and the accesses above each 4 GB line are counted.
  task carry_monitor();
    longint unsigned addr;
    int              ring;
    carry_run = 1'b1;
    while (carry_run) begin
      @(posedge cif.clk_i);
      if (!cif.rst_n) continue;
      if (env.mem.vif.arvalid && env.mem.vif.arready && env.mem.vif.arid == 0) begin
        addr = longint'(env.mem.vif.araddr);
        ring = -1;
        foreach (env.ring_region[r]) if (env.ring_region[r].holds(addr)) ring = r;
        if (ring < 0) begin
          tb_error($sformatf("descriptor read at %h outside every ring", addr));
        end else if (addr >= carry_line[ring]) begin
          carry_count[ring]++;
        end
      end
      if (env.mem.vif.awvalid && env.mem.vif.awready && env.mem.vif.awid == 0) begin
        addr = longint'(env.mem.vif.awaddr);
        if (!env.cring_region.holds(addr) || addr[3:0] != 0) begin
          tb_error($sformatf("record write at %h, completion ring at %h", addr, env.cring_base));
        end else if (addr >= carry_line[ALC_NUM_RINGS]) begin
          carry_count[ALC_NUM_RINGS]++;
        end
      end
    end
  endtask

  // Each ring and the completion ring start a few entries below a 4 GB
  // line, so BASE + 64 i and BASE + 16 i carry from BASE_LO into BASE_HI.
  // Every ring wraps three times.
  task test_spec_host_base_carry();
    longint unsigned bases[ALC_NUM_RINGS];
    int              sizes[ALC_NUM_RINGS];
    longint unsigned cring_base;
    program_dvb(0);
    stop_consumer();
    bases      = '{64'h00_FFFF_FF80, 64'h3F_FFFF_FF00, 64'hFE_FFFF_FFC0, 64'h01_FFFF_FF40};
    sizes      = '{2, 3, 1, 2};
    cring_base = 64'h02_FFFF_FFE0;
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      set_ring(r, bases[r], sizes[r]);
      carry_line[r] = longint'(((bases[r] >> 32) + 1) << 32);
    end
    set_cring(cring_base, 2);
    carry_line[ALC_NUM_RINGS] = longint'(((cring_base >> 32) + 1) << 32);
    foreach (carry_count[i]) carry_count[i] = 0;
    fork
      carry_monitor();
    join_none
    restart_consumer();

    for (int round = 0; round < 3; round++) begin
      for (int r = 0; r < ALC_NUM_RINGS; r++) begin
        for (int j = 0; j < (1 << sizes[r]); j++) begin
          tb_job job;
          job = ((round + r + j) % 3 == 0) ? rule_job(0) : rule_job(0, ALC_ST_BAD_LENGTH);
          env.submit(job, r);
        end
      end
    end
    env.wait_idle();
    carry_run = 1'b0;

    for (int r = 0; r <= ALC_NUM_RINGS; r++) begin
      string what;
      what = (r == ALC_NUM_RINGS) ? "completion ring" : $sformatf("ring %0d", r);
      tb_info($sformatf("%s: %0d accesses at or above %h", what, carry_count[r], carry_line[r]));
      if (carry_count[r] == 0) tb_error($sformatf("%s: no access above its 4 GB line", what));
    end
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'(env.ring_prod[r]));
    end
  endtask

  // ==========================================================================
  // Largest rings through their wrap
  // ==========================================================================

  // Ring 3 and the completion ring at SIZE 15 take 32,767 rejected
  // descriptors, which fill the completion ring. The descriptor in slot
  // 32,767 is rung with PROD at 2^15, and its record waits for space,
  // fails at completion slot 32,767 with nothing captured, and is retried
  // there, where the retry captures it. Two more descriptors follow the
  // wrap of both rings.
  task test_spec_host_ring_max();
    int          entries;
    int          batch;
    int          written;
    int          lengths[4];
    longint      start_cycle;
    logic [31:0] data;
    tb_job       last;
    tb_job       after[2];
    tb_region    failing;
    entries = 1 << LARGEST_LOG2;
    batch   = 2048;
    lengths = '{0, ALC_MIN_COUPLES - 1, env.max_couples + 1, 4095};
    program_dvb(0);
    stop_consumer();
    env.mem.set_fixed(2);
    env.axil.delay_pct = 0;
    set_cring(env.alloc(16 * entries), LARGEST_LOG2);
    set_ring(3, (env.alloc(64 * entries + 64) + 64) & ~64'd63, LARGEST_LOG2);

    // fill both rings, CONS of the completion ring left at 0
    start_cycle = cif.cycle;
    for (int slot = 0; slot < entries - 1; slot++) begin
      place(length_reject(lengths[slot % 4]), 3, slot);
      if ((slot + 1) % batch == 0 || slot == entries - 2) begin
        env.axil.write(ring_reg(3, ALC_RING_PROD), 32'(slot + 1));
        poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'(slot + 1), 20000, data);
        peek_records();
      end
    end
    tb_info($sformatf("%0d records in %0d cycles", entries - 1, cif.cycle - start_cycle));
    env.axil.read_check(ring_reg(3, ALC_RING_PROD), 32'(entries - 1));
    env.axil.read_check(ring_reg(3, ALC_RING_CONS), 32'(entries - 1));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_1003);
    env.axil.read_check(ALC_REG_ERR_INFO, 32'h0003_0000);
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_1000);
    clear_irq_status();

    // slot 32,767, rung with PROD at 2^15, held by the full completion ring
    last = length_reject(0);
    place(last, 3, entries - 1);
    written = env.cring_region.write_bytes;
    env.axil.write(ring_reg(3, ALC_RING_PROD), 32'(entries));
    env.axil.read_check(ring_reg(3, ALC_RING_PROD), 32'(entries));
    poll(ring_reg(3, ALC_RING_CONS), 32'hFFFF_FFFF, 32'h0, 400, data);
    env.wait_cycles(2000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(entries - 1));
    if (env.cring_region.write_bytes != written) begin
      tb_error("record written into a full completion ring of 2^15 entries");
    end

    // one slot freed by a CONS above 2^15, and the record write there fails
    failing = beat_region("completion slot 32767", env.cring_base + 16 * (entries - 1));
    env.mem.err_write.push_back(failing);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'(entries + 1));
    poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 400, data);
    env.mem.err_write.delete();
    if (data != (32'h8000_0000 | 32'(entries - 1))) begin
      tb_error($sformatf("CWERR_SLOT reads %h, expected PENDING and slot %0d", data, entries - 1));
    end
    env.axil.read_check(ALC_REG_CWERR_TAG, last.tag);
    env.axil.read_check(ALC_REG_STATUS, 32'h4, 32'h4);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h8);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(entries - 1));
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_1000);
    env.axil.read_check(ALC_REG_ERR_INFO, 32'h0003_0000);

    // the retry lands in slot 32,767, is captured there, and PROD wraps to 0
    env.axil.write(ALC_REG_IRQ_STATUS, 32'h8);
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'h0, 400, data);
    peek_records();
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h4);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_1001);
    env.axil.read_check(ALC_REG_ERR_INFO, 32'h0003_7FFF);
    env.axil.read_check(ALC_REG_ERR_TAG, last.tag);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);

    // slots 0 and 1 after the wrap of both rings
    foreach (after[i]) begin
      after[i] = length_reject(i == 0 ? 4095 : 0);
      place(after[i], 3, i);
    end
    env.axil.write(ring_reg(3, ALC_RING_PROD), 32'(entries + 2));
    poll(ring_reg(3, ALC_RING_CONS), 32'hFFFF_FFFF, 32'h2, 400, data);
    env.wait_cycles(1000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h0);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'h0);
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'h2, 400, data);
    peek_records();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'h2);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0);
    if (env.sb.pending() != 0) tb_error($sformatf("%0d descriptors without a record",
                                                  env.sb.pending()));
    clear_irq_status();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
  endtask

  // ==========================================================================
  // Watchdog limits with high bits set
  // ==========================================================================

  function tb_job wdog_job(int p, int iterations);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    job.mask       = 0;
    job.iterations = iterations;
    job.es_mode    = ALC_ES_OFF;
    job.llr_width  = 8;
    job.lsb_scale  = 8;
    job.replicas   = 1;
    job.reenc_mode = ALC_REENC_MOTHER;
    job.stim       = TB_STIM_NOISY;
    env.prepare(job);
    return job;
  endfunction

  // One job alone on the block. Returns the cycles from its dispatch to
  // its record write.
  task wdog_run(input int p, input int iterations, input logic [31:0] limit,
                input bit timeout, output longint span);
    tb_job job;
    job = wdog_job(p, iterations);
    if (timeout) job.inject = ALC_ST_TIMEOUT;
    env.axil.write(ALC_REG_WDOG_LIMIT, limit);
    env.submit(job, 0);
    hold_wait_record(job, 400_000, $sformatf("WDOG_LIMIT %h", limit), 128);
    span = env.cring_region.last_write - job.start_cycle;
    if (timeout && span < longint'(limit)) begin
      tb_error($sformatf("WDOG_LIMIT %h: TIMEOUT record written %0d cycles after dispatch",
                         limit, span));
    end
  endtask

  // Limits of 2^k + 3 for k = 4 to 31, 2^31, 0xFFFF0000 and all ones run
  // on a short job, and 2^15 + 3 and 2^16 + 3 on a job that runs between
  // them. A job ends with TIMEOUT when its limit lies well below its time
  // and with its own status when the limit lies above it. Limits near the
  // time are skipped.
  //
  // The long job fills the largest frame of the build, with fewer than 16
  // iterations where 16 would run past 2^16. On a build of 512 couples even
  // 16 iterations end near 20,000 cycles, so the LLR reads of the long job
  // are then given a fixed latency, which the watchdog counts in LOADING. The
  // latency is sized from what a trial latency adds to the job.
  task test_spec_host_wdog_wide();
    localparam longint LONG_LOW      = 64'h8003 + 400;
    localparam longint LONG_HIGH     = 64'h1_0003 - 64;
    localparam longint LONG_TARGET   = 3 * 64'h4000;
    localparam int     TRIAL_LATENCY = 4096;
    logic [31:0] limits[$];
    longint      short_span;
    longint      long_span;
    longint      span;
    int          checked[2];
    int          iterations;
    int          half_bound;
    int          read_latency;
    real         gain;
    program_dvb(0);
    program_large(1);
    env.mem.set_fixed(8);
    env.axil.delay_pct = 0;

    wdog_run(0, 2, 32'h0, 1'b0, short_span);
    tb_info($sformatf("short job: %0d cycles from dispatch to record", short_span));
    for (int k = 4; k < 32; k++) limits.push_back((32'h1 << k) | 32'h3);
    limits.push_back(32'h8000_0000);
    limits.push_back(32'hFFFF_0000);
    limits.push_back(32'hFFFF_FFFF);
    checked = '{0, 0};
    foreach (limits[i]) begin
      if (longint'(limits[i]) + 400 < short_span) begin
        wdog_run(0, 2, limits[i], 1'b1, span);
        checked[0]++;
      end else if (longint'(limits[i]) > short_span + 64) begin
        wdog_run(0, 2, limits[i], 1'b0, span);
        checked[1]++;
      end
    end

    // iterations from the half-iteration bound N + W + 24
    half_bound = env.profiles[1].n_couples + (env.profiles[1].window64 ? 64 : 32) + 24;
    iterations = int'(LONG_TARGET / (2 * half_bound));
    if (iterations > ALC_MAX_ITER) iterations = ALC_MAX_ITER;
    if (iterations < 1) iterations = 1;
    wdog_run(1, iterations, 32'h0, 1'b0, long_span);
    tb_info($sformatf("long job of %0d couples and %0d iterations: %0d cycles",
                      env.profiles[1].n_couples, iterations, long_span));

    // LLR read latency for a job that ends short of 2^15
    if (long_span < LONG_LOW) begin
      env.mem.b_lat_min = 8;
      env.mem.b_lat_max = 8;
      env.mem.fixed_lat = TRIAL_LATENCY;
      wdog_run(1, iterations, 32'h0, 1'b0, span);
      gain = real'(span - long_span) / real'(TRIAL_LATENCY);
      if (gain <= 0.0) begin
        tb_error($sformatf("a read latency of %0d cycles leaves the job at %0d cycles",
                           TRIAL_LATENCY, span));
      end else begin
        read_latency      = int'(real'(LONG_TARGET - long_span) / gain);
        env.mem.fixed_lat = read_latency;
        wdog_run(1, iterations, 32'h0, 1'b0, long_span);
        tb_info($sformatf("long job with a read latency of %0d cycles: %0d cycles",
                          read_latency, long_span));
      end
    end

    if (long_span < LONG_LOW || long_span > LONG_HIGH) begin
      tb_error($sformatf("long job of %0d cycles does not lie between 2^15 and 2^16", long_span));
    end else begin
      wdog_run(1, iterations, 32'h0000_8003, 1'b1, span);
      wdog_run(1, iterations, 32'h0001_0003, 1'b0, span);
      checked[0]++;
      checked[1]++;
    end
    tb_info($sformatf("%0d limits ended with TIMEOUT and %0d with the job's own status",
                      checked[0], checked[1]));
    if (checked[0] < 4 || checked[1] < 20) tb_error("too few limits on either side of the job");
    env.mem.set_fixed(8);
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
  endtask

  // ==========================================================================
  // Byte strobes on ring indices and bases
  // ==========================================================================

  // PROD of ring 1 (SIZE 12) and CONS of the completion ring (SIZE 4) are
  // written one byte lane at a time. Only the strobed lanes change, and the
  // block fetches and writes records by the value that results.
  task test_spec_host_strobes();
    logic [15:0] prod;
    logic [15:0] cons;
    logic [31:0] data;
    tb_job       jobs[$];
    tb_job       held;
    int          reads;
    int          written;
    int          base;
    program_dvb(0);
    stop_consumer();
    set_ring(1, (env.alloc(64 * 4096 + 64) + 64) & ~64'd63, 12);
    set_cring(env.alloc(16 * 16), 4);
    prod = ring_reg(1, ALC_RING_PROD);
    cons = ALC_REG_CRING_BASE + ALC_RING_CONS;
    for (int j = 0; j < 5; j++) begin
      jobs.push_back(rule_job(0, ALC_ST_BAD_LENGTH));
      env.submit(jobs[j], 1, 1'b0);
    end

    // lane 0 alone rings three descriptors
    env.axil.write_strb(prod, 32'hFFFF_0A03, 4'b0001);
    env.axil.read_check(prod, 32'h0000_0003);
    poll(ring_reg(1, ALC_RING_CONS), 32'hFFFF_FFFF, 32'h3, 400, data);
    env.wait_cycles(500);
    env.axil.read_check(ring_reg(1, ALC_RING_CONS), 32'h3);

    // lanes 2 and 3 hold reserved bits only
    reads = env.ring_region[1].read_bytes;
    env.axil.write_strb(prod, 32'hFFFF_FFFF, 4'b1100);
    env.axil.read_check(prod, 32'h0000_0003);

    // lane 1 alone gives 0x1003, which is 3 modulo 2^12
    env.axil.write_strb(prod, 32'h0000_1000, 4'b0010);
    env.axil.read_check(prod, 32'h0000_1003);
    env.wait_cycles(500);
    env.axil.read_check(ring_reg(1, ALC_RING_CONS), 32'h3);
    if (env.ring_region[1].read_bytes != reads) begin
      tb_error("descriptor read after PROD writes that leave it at CONS modulo 2^SIZE");
    end

    // lane 0 alone again rings the last two
    env.axil.write_strb(prod, 32'hAAAA_AA05, 4'b0001);
    env.axil.read_check(prod, 32'h0000_1005);
    poll(ring_reg(1, ALC_RING_CONS), 32'hFFFF_FFFF, 32'h5, 400, data);
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'h5, 400, data);
    env.drain_records();
    env.ring_prod[1] = 5;

    // completion CONS lane 1 alone keeps the index modulo 16
    base = env.cring_cons;
    env.axil.write_strb(cons, 32'h0000_AB7F, 4'b0010);
    env.axil.read_check(cons, 32'h0000_AB00 | 32'(base));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0);

    // lane 0 alone moves it one ahead of PROD, so the ring is full
    env.axil.write_strb(cons, 32'h5555_5530 | 32'((base + 1) & 15), 4'b0001);
    env.axil.read_check(cons, 32'h0000_AB30 | 32'((base + 1) & 15));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1);
    held    = rule_job(0, ALC_ST_BAD_LENGTH);
    written = env.cring_region.write_bytes;
    env.submit(held, 0);
    env.wait_cycles(1000);
    env.axil.write_strb(cons, 32'h0, 4'b0000);
    env.axil.read_check(cons, 32'h0000_AB30 | 32'((base + 1) & 15));
    env.wait_cycles(500);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(base));
    if (env.cring_region.write_bytes != written) tb_error("record written into a full ring");

    // lane 0 back to PROD lets the record out
    env.axil.write_strb(cons, 32'h0000_0040 | 32'(base), 4'b0001);
    env.axil.read_check(cons, 32'h0000_AB40 | 32'(base));
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'((base + 1) & 15), 400, data);
    env.drain_records();
    if (env.sb.jobs.exists(held.tag)) tb_error("held record not written");

    // BASE_HI and SIZE of a disabled ring by lanes
    env.axil.write(ring_reg(2, ALC_RING_CTRL), 32'h0);
    poll(ring_reg(2, ALC_RING_STATUS), 32'h8, 32'h0, 400, data);
    env.axil.write(ring_reg(2, ALC_RING_BASE_HI), 32'h0000_0012);
    env.axil.write_strb(ring_reg(2, ALC_RING_BASE_HI), 32'hFFFF_34FF, 4'b0010);
    env.axil.read_check(ring_reg(2, ALC_RING_BASE_HI), 32'h0000_3412);
    env.axil.write_strb(ring_reg(2, ALC_RING_BASE_HI), 32'hFFFF_FFFF, 4'b1100);
    env.axil.read_check(ring_reg(2, ALC_RING_BASE_HI), 32'h0000_3412);
    env.axil.write(ring_reg(2, ALC_RING_SIZE), 32'h5);
    env.axil.write_strb(ring_reg(2, ALC_RING_SIZE), 32'hFFFF_FF00, 4'b1110);
    env.axil.read_check(ring_reg(2, ALC_RING_SIZE), 32'h5);
    set_ring(2, env.ring_base[2], env.ring_log2[2]);

    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Abort of a halted ring
  // ==========================================================================

  // A descriptor read error halts the ring with one job decoded before it
  // and two descriptors behind it. With every record written and no read
  // outstanding, an abort raises irq_o at t + 2 of its write response,
  // disables the ring and clears HALTED. The descriptors behind get no record, and the ring
  // runs again once PROD is wound back.
  task halt_abort_case(int r, logic [31:0] ctrl_value);
    string       what;
    tb_job       good;
    tb_job       bad;
    tb_job       behind[2];
    tb_region    failing;
    logic [31:0] data;
    longint      rise;
    int          written;
    int          bad_slot;
    int          size_mask;
    what      = $sformatf("ring %0d aborted by %h while halted", r, ctrl_value);
    size_mask = (1 << env.ring_log2[r]) - 1;

    good = rule_job(0);
    env.submit(good, r, 1'b0);
    bad_slot   = env.ring_prod[r];
    bad        = rule_job(0);
    bad.inject = ALC_ST_DESC_READ_ERR;
    failing    = beat_region("failing descriptor", env.ring_base[r] + 64 * bad_slot + 16);
    env.mem.err_read_beat.push_back(failing);
    env.submit(bad, r, 1'b0);
    foreach (behind[i]) begin
      behind[i] = rule_job(0, ALC_ST_BAD_LENGTH);
      env.submit(behind[i], r, 1'b0);
    end
    clear_irq_status();
    env.ring_doorbell(r);

    poll(ring_reg(r, ALC_RING_STATUS), 32'h2, 32'h2, 400, data);
    poll(ALC_REG_IRQ_STATUS, 32'h4, 32'h4, 400, data);
    poll(ring_reg(r, ALC_RING_STATUS), 32'h8, 32'h0, 400, data);
    env.mem.err_read_beat.delete();
    hold_wait_record(bad, 20000, what, 128);
    hold_wait_record(good, 100000, what, 128);
    env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'((bad_slot + 1) & size_mask));
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h2, 32'hE);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h1);
    env.wait_cycles(500);
    env.drain_records();

    // the abort
    enable_only(32'h10 << r);
    written = env.cring_region.write_bytes;
    timed_write(ring_reg(r, ALC_RING_CTRL), ctrl_value, rise);
    env.wait_cycles(8);
    if (rise >= 0) check_rise(rise, 2, what);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r);
    env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'((bad_slot + 1) & size_mask));
    env.wait_cycles(1000);
    if (env.cring_region.write_bytes != written) begin
      tb_error($sformatf("%s: record written after the abort", what));
    end
    foreach (behind[i]) env.sb.forget(behind[i]);

    // wound back and enabled again
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    clear_irq_status();
    env.ring_prod[r] = (bad_slot + 1) & size_mask;
    env.ring_doorbell(r);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
    good = rule_job(0);
    env.submit(good, r);
    hold_wait_record(good, 100000, $sformatf("%s, then enabled", what), 128);
  endtask

  task test_spec_host_halt_abort();
    program_dvb(0);
    stop_consumer();
    fork
      trace_edges();
    join_none
    halt_abort_case(2, 32'h3);
    halt_abort_case(1, 32'h2);
    halt_abort_case(2, 32'h2);
    trace_run = 1'b0;
    restart_consumer();
  endtask

  // ==========================================================================
  // Ring CTRL written while its abort runs
  // ==========================================================================

  // The completion ring is disabled, so the records of two descriptors that
  // CONS passed hold the abort of ring 1 open. Writes of 0x1, 0x0 and 0x1
  // set ENABLE and leave ABORT reading 1, and a doorbell rung meanwhile
  // fetches nothing. Once the records are out the ring ends disabled with
  // ABORT clear and ABORT_DONE set.
  task test_spec_host_abort_ctrl();
    tb_job       held[$];
    tb_job       late;
    logic [31:0] data;
    int          reads;
    int          cons;
    int          r;
    r = 1;
    program_dvb(0);
    stop_consumer();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      job           = rule_job(0, ALC_ST_BAD_LENGTH);
      job.may_abort = 1'b1;
      env.submit(job, r, 1'b0);
      held.push_back(job);
    end
    env.ring_doorbell(r);
    poll(ring_reg(r, ALC_RING_CONS), 32'hFFFF_FFFF, 32'(env.ring_prod[r]), 400, data);
    poll(ring_reg(r, ALC_RING_STATUS), 32'h8, 32'h0, 400, data);
    cons = env.ring_prod[r];
    clear_irq_status();

    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h3);
    env.wait_cycles(200);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);

    // ENABLE follows bit 0, ABORT stays
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);

    // a doorbell while aborting
    late  = rule_job(0, ALC_ST_BAD_LENGTH);
    reads = env.ring_region[r].read_bytes;
    env.submit(late, r);
    env.wait_cycles(1000);
    if (env.ring_region[r].read_bytes != reads) begin
      tb_error("descriptor fetched from a ring that is aborting");
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'(cons));

    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h2);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h3);
    env.wait_cycles(500);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h10 << r);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);

    // records out, abort done, ring disabled
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    poll(ring_reg(r, ALC_RING_CTRL), 32'h2, 32'h0, 400, data);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r, 32'h10 << r);
    env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'(cons));
    env.wait_cycles(500);
    env.drain_records();
    foreach (held[j]) begin
      if (env.sb.jobs.exists(held[j].tag)) tb_error($sformatf("slot %0d has no record",
                                                              held[j].slot));
    end
    env.sb.forget(late);

    // wound back and enabled again
    env.ring_prod[r] = cons;
    env.ring_doorbell(r);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
    restart_consumer();
    env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Rings set up again and records retried while disabled
  // ==========================================================================

  task settle(int max_cycles = 200_000);
    int waited;
    waited = 0;
    while (env.sb.pending() > 0 && waited < max_cycles) begin
      env.wait_cycles(128);
      waited += 128;
      env.drain_records();
    end
    if (env.sb.pending() > 0) begin
      tb_error($sformatf("%0d descriptors without a record after %0d cycles", env.sb.pending(),
                         max_cycles));
    end
  endtask

  task ring_off(int r);
    logic [31:0] data;
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h0);
    poll(ring_reg(r, ALC_RING_STATUS), 32'h8, 32'h0, 400, data);
  endtask

  function void replace_ring_region(int r);
    if (env.ring_region[r] != null) env.mem.remove_region(env.ring_region[r]);
    env.ring_region[r] = new($sformatf("ring %0d", r), env.ring_base[r],
                             64 * (longint'(1) << env.ring_log2[r]), 1'b1, 1'b0);
    env.mem.add_region(env.ring_region[r]);
  endfunction

  function void replace_cring_region();
    if (env.cring_region != null) env.mem.remove_region(env.cring_region);
    env.cring_region = new("completion ring", env.cring_base,
                           16 * (longint'(1) << env.cring_log2), 1'b0, 1'b1);
    env.mem.add_region(env.cring_region);
  endfunction

  // Ring 1 moves to a new base after three descriptors, the completion ring
  // moves to a new base and then takes a new SIZE while records wait for
  // it, and ring 2 takes a new SIZE after three descriptors. Every access of
  // the job queue must fall at BASE + 64 CONS or BASE + 16 PROD of the
  // present set-up. Failed records are then retried into the disabled
  // completion ring.
  task test_spec_host_ring_off();
    tb_region        old_region;
    longint unsigned base;
    logic [31:0]     data;
    int              written;
    program_dvb(0);
    stop_consumer();
    foreach (carry_line[i]) carry_line[i] = 64'h7FFF_FFFF_FFFF_FFFF;
    fork
      carry_monitor();
    join_none

    // descriptor ring 1 moved after slot 2
    for (int j = 0; j < 3; j++) begin
      env.submit(rule_job(0, (j == 1) ? ALC_ST_OK : ALC_ST_BAD_LENGTH), 1);
    end
    settle();
    ring_off(1);
    base = (env.alloc(64 * 16 + 64) + 64) & ~64'd63;
    env.axil.write(ring_reg(1, ALC_RING_BASE_LO), base[31:0]);
    env.axil.write(ring_reg(1, ALC_RING_BASE_HI), 32'(base[47:32]));
    env.axil.read_check(ring_reg(1, ALC_RING_BASE_LO), base[31:0]);
    env.axil.read_check(ring_reg(1, ALC_RING_BASE_HI), 32'(base[47:32]));
    env.axil.read_check(ring_reg(1, ALC_RING_PROD), 32'h3);
    env.axil.read_check(ring_reg(1, ALC_RING_CONS), 32'h3);
    env.ring_base[1] = base;
    replace_ring_region(1);
    env.axil.write(ring_reg(1, ALC_RING_CTRL), 32'h1);
    for (int j = 0; j < 3; j++) begin
      env.submit(rule_job(0, (j == 0) ? ALC_ST_OK : ALC_ST_BAD_LENGTH), 1);
    end
    settle();

    // completion ring moved with two records waiting
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    for (int j = 0; j < 2; j++) env.submit(rule_job(0, ALC_ST_BAD_LENGTH), 0);
    env.wait_cycles(1000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
    old_region = env.cring_region;
    written    = old_region.write_bytes;
    base       = env.alloc(16 * 64);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, base[31:0]);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(base[47:32]));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
    env.cring_base = base;
    replace_cring_region();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    settle(20000);
    if (old_region.write_bytes != written) tb_error("record written at the old completion base");

    // completion ring resized with three records waiting
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    for (int j = 0; j < 3; j++) env.submit(rule_job(0, ALC_ST_BAD_LENGTH), 2);
    env.wait_cycles(1000);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'h3);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h0);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'h0);
    env.cring_log2 = 3;
    env.cring_cons = 0;
    replace_cring_region();
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF, 32'h3, 400, data);
    settle(20000);

    // descriptor ring 2 resized after three descriptors
    ring_off(2);
    env.axil.write(ring_reg(2, ALC_RING_SIZE), 32'h3);
    env.axil.read_check(ring_reg(2, ALC_RING_PROD), 32'h0);
    env.axil.read_check(ring_reg(2, ALC_RING_CONS), 32'h0);
    env.ring_log2[2] = 3;
    env.ring_prod[2] = 0;
    replace_ring_region(2);
    env.axil.write(ring_reg(2, ALC_RING_CTRL), 32'h1);
    for (int j = 0; j < 2; j++) begin
      env.submit(rule_job(0, (j == 1) ? ALC_ST_OK : ALC_ST_BAD_LENGTH), 2);
    end
    settle();
    env.axil.read_check(ring_reg(2, ALC_RING_CONS), 32'h2);

    carry_run = 1'b0;
    retry_while_off();
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // A failed record write is retried while the completion ring is
  // disabled. The retry clears PENDING, and the record waits with the one
  // behind it until the ring is enabled, then both land from the failed
  // slot on in order.
  task retry_while_off();
    tb_job       first;
    tb_job       second;
    tb_region    failing;
    logic [31:0] data;
    int          slot;
    int          written;
    for (int round = 0; round < 2; round++) begin
      slot    = env.cring_cons;
      failing = beat_region("completion slot", env.cring_base + 16 * slot);
      env.mem.err_write.push_back(failing);
      first = rule_job(0, ALC_ST_BAD_LENGTH);
      env.submit(first, round);
      poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 400, data);
      env.mem.err_write.delete();
      if (data[15:0] != 16'(slot)) begin
        tb_error($sformatf("CWERR_SLOT reads %h at slot %0d", data, slot));
      end
      env.axil.read_check(ALC_REG_CWERR_TAG, first.tag);
      second = (round == 0) ? rule_job(0, ALC_ST_BAD_LENGTH) : rule_job(0);
      env.submit(second, 2 + round);
      env.wait_cycles((round == 0) ? 500 : 20000);

      // retry with the ring disabled
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
      clear_irq_status();
      written = env.cring_region.write_bytes;
      env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
      env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
      env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h4);
      env.wait_cycles(2000);
      if (env.cring_region.write_bytes != written) begin
        tb_error($sformatf("round %0d: record written while the completion ring is disabled",
                           round));
      end
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(slot));
      env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0);

      // enabled again
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
      poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF_FFFF,
           32'((slot + 2) & ((1 << env.cring_log2) - 1)), 400, data);
      if (env.mem.peek32(env.cring_base + 16 * slot) != first.tag ||
          env.mem.peek32(env.cring_base + 16 * ((slot + 1) & ((1 << env.cring_log2) - 1))) !=
          second.tag) begin
        tb_error($sformatf("round %0d: slots %0d and %0d hold tags %h and %h", round, slot,
                           slot + 1, env.mem.peek32(env.cring_base + 16 * slot),
                           env.mem.peek32(env.cring_base + 16 * (slot + 1))));
      end
      env.drain_records();
    end
  endtask

  // ==========================================================================
  // Writes behind a held write response
  // ==========================================================================

  // Issues a write, then presents a second one while the first response is
  // held for hold cycles, and takes both responses. Returns the cycle in
  // which the second response is first seen valid.
  task held_pair(input logic [15:0] first_addr, input logic [15:0] second_addr,
                 input logic [31:0] second_data, input bit data_first, input int hold,
                 output longint second_rise);
    virtual tb_axil_if vif;
    int                taken;
    int                waited;
    longint            second_taken;
    longint            first_taken;
    vif = env.axil.vif;
    env.axil.lock.get();
    fork
      env.axil.send_aw(first_addr);
      env.axil.send_w(32'h0);
    join
    second_rise = -1;
    fork
      begin
        if (data_first) repeat (2) @(posedge cif.clk_i);
        vif.awvalid <= 1'b1;
        vif.awaddr  <= second_addr;
        do @(posedge cif.clk_i); while (!vif.awready);
        second_taken = cif.cycle;
        vif.awvalid <= 1'b0;
      end
      begin
        if (!data_first) repeat (2) @(posedge cif.clk_i);
        vif.wvalid <= 1'b1;
        vif.wdata  <= second_data;
        vif.wstrb  <= 4'hF;
        do @(posedge cif.clk_i); while (!vif.wready);
        vif.wvalid <= 1'b0;
      end
      begin
        repeat (hold) @(posedge cif.clk_i);
        vif.bready <= 1'b1;
        taken  = 0;
        waited = 0;
        while (taken < 2 && waited < 2000) begin
          @(posedge cif.clk_i);
          waited++;
          if (taken == 1 && vif.bvalid && second_rise < 0) second_rise = cif.cycle;
          if (vif.bvalid && vif.bready) begin
            if (vif.bresp != 0) tb_error($sformatf("held pair: BRESP %0d", vif.bresp));
            taken++;
            if (taken == 1) first_taken = cif.cycle;
          end
        end
        vif.bready <= 1'b0;
        if (taken < 2) tb_error($sformatf("held pair: %0d of 2 write responses", taken));
      end
    join
    env.axil.lock.put();
    if (verbose) begin
      tb_info($sformatf("held pair: second address taken at %0d, first response at %0d",
                        second_taken, first_taken));
    end
  endtask

  longint ring0_ar_cycle[$];
  bit     ar_watch_run;

  task ar_watch();
    bit presented_q;
    presented_q  = 1'b0;
    ar_watch_run = 1'b1;
    while (ar_watch_run) begin
      bit presented;
      @(posedge cif.clk_i);
      presented = env.mem.vif.arvalid && env.mem.vif.arid == 0 &&
                  env.ring_region[0].holds(longint'(env.mem.vif.araddr));
      if (presented && !presented_q) ring0_ar_cycle.push_back(cif.cycle);
      presented_q = presented && !env.mem.vif.arready;
    end
  endtask

  // A write presented while the response of the write before it is held
  // must not act before the cycle ahead of its own BVALID rise. The second
  // write in turn enables an interrupt, rings a doorbell and clears
  // DISPATCH_HOLD, with its address and its data first.
  task test_spec_host_b_held();
    tb_job       job;
    longint      rise;
    int          mark;
    program_dvb(0);
    stop_consumer();
    fork
      trace_edges();
      ar_watch();
    join_none

    // irq_o follows IRQ_ENABLE with the second response
    env.submit(rule_job(0, ALC_ST_BAD_LENGTH), 0);
    wait_records(1);
    drain_keep();
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3, 32'h3);
    for (int order = 0; order < 2; order++) begin
      env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
      env.wait_cycles(4);
      held_pair(ALC_REG_WDOG_LIMIT, ALC_REG_IRQ_ENABLE, 32'h1, order, 40, rise);
      env.wait_cycles(4);
      if (rise >= 0 && (irq_sample(rise - 1) !== 1'b0 || irq_sample(rise) !== 1'b1)) begin
        tb_error($sformatf({"IRQ_ENABLE behind a held response, order %0d: irq_o %0b before",
                            " and %0b in the cycle BVALID rises, expected 0 and 1"}, order,
                           irq_sample(rise - 1), irq_sample(rise)));
      end
      held_pair(ALC_REG_WDOG_LIMIT, ALC_REG_IRQ_ENABLE, 32'h0, order, 40, rise);
      env.wait_cycles(4);
      if (rise >= 0 && (irq_sample(rise - 1) !== 1'b1 || irq_sample(rise) !== 1'b0)) begin
        tb_error($sformatf({"IRQ_ENABLE cleared behind a held response, order %0d: irq_o %0b",
                            " before and %0b in the cycle BVALID rises, expected 1 and 0"}, order,
                           irq_sample(rise - 1), irq_sample(rise)));
      end
    end
    clear_irq_status();

    // the doorbell
    for (int order = 0; order < 2; order++) begin
      job = rule_job(0, ALC_ST_BAD_LENGTH);
      env.submit(job, 0, 1'b0);
      env.wait_cycles(100);
      mark = ring0_ar_cycle.size();
      held_pair(ALC_REG_WDOG_LIMIT, ring_reg(0, ALC_RING_PROD), 32'(env.ring_prod[0]), order, 40,
                rise);
      wait_records(1);
      drain_keep();
      if (ring0_ar_cycle.size() <= mark) begin
        tb_error("no descriptor read after the doorbell");
      end else if (rise >= 0 && ring0_ar_cycle[mark] < rise) begin
        tb_error($sformatf({"doorbell behind a held response, order %0d: descriptor read at",
                            " cycle %0d, BVALID of the doorbell at %0d"}, order,
                           ring0_ar_cycle[mark], rise));
      end
    end

    // DISPATCH_HOLD cleared
    for (int order = 0; order < 2; order++) begin
      env.axil.write(ALC_REG_CTRL, 32'h1);
      job = rule_job(0);
      env.submit(job, 0);
      env.wait_cycles(2000);
      if (job.start_cycle >= 0) tb_error("job dispatched under DISPATCH_HOLD");
      held_pair(ALC_REG_WDOG_LIMIT, ALC_REG_CTRL, 32'h0, order, 40, rise);
      settle(100000);
      if (rise >= 0 && job.start_cycle + 1 < rise) begin
        tb_error($sformatf({"DISPATCH_HOLD cleared behind a held response, order %0d: dispatch",
                            " at cycle %0d, BVALID at %0d"}, order, job.start_cycle, rise));
      end
    end

    trace_run    = 1'b0;
    ar_watch_run = 1'b0;
    clear_irq_status();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
  endtask

  // ==========================================================================
  // Completion ring set-up under a record write
  // ==========================================================================

  // The completion ring is disabled while a record write waits for its
  // response. BASE and SIZE must be refused until the response, the record
  // must land at the old PROD, and SIZE must be taken once the write ends.
  task test_spec_cring_writing();
    logic [31:0] data;
    logic [31:0] prod;
    logic [31:0] size_mask;
    int          written;
    int          waited;
    program_dvb(0);
    stop_consumer();
    size_mask = (32'h1 << env.cring_log2) - 1;
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0, 32'h2);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.mem.b_lat_min = 3000;
    env.mem.b_lat_max = 3000;
    written           = env.cring_region.write_bytes;
    env.submit(rule_job(0, ALC_ST_BAD_LENGTH), 0);
    waited = 0;
    while (env.cring_region.write_bytes == written && waited < 2000) begin
      env.wait_cycles(16);
      waited += 16;
    end
    if (env.cring_region.write_bytes == written) tb_error("no record write in 2,000 cycles");

    // ring disabled under the write
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'(env.cring_log2 + 1), 2);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, 32'h3FFF_FFF0, 2);
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'h1, 2);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'(env.cring_log2));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, env.cring_base[31:0]);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(env.cring_base[47:32]));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h2, 32'h2);

    // write response, record at the old PROD
    poll(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h2, 32'h0, 400, data);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, (prod + 1) & size_mask);
    if (env.cring_region.write_bytes != written + 16) begin
      tb_error($sformatf("%0d bytes written to the completion ring, expected 16",
                         env.cring_region.write_bytes - written));
    end
    peek_records();
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;

    // taken once the write has ended
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'(env.cring_log2));
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'h0);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'h0);
    env.cring_cons = 0;
    env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
    restart_consumer();
    env.submit(rule_job(0), 0);
  endtask

  // ==========================================================================
  // Abort ended by a descriptor read
  // ==========================================================================

  // IRQ_STATUS set and irq_o high after a record write response, and after
  // the last beat of the descriptor read that ends an abort
  localparam int RECORD_STATUS   = 4;
  localparam int RECORD_IRQ      = 5;
  localparam int READ_END_STATUS = 8;
  localparam int READ_END_IRQ    = 9;

  // read latency that keeps a descriptor read out past the abort
  localparam int SLOW_READ = 3000;

  longint desc_last_cycle[$];
  bit     desc_watch_run;

  // The job queue reads nothing but descriptors, so every last beat on ID 0
  // ends a descriptor read.
  task desc_last_watch();
    desc_watch_run = 1'b1;
    while (desc_watch_run) begin
      @(posedge cif.clk_i);
      if (env.mem.vif.rvalid && env.mem.vif.rready && env.mem.vif.rlast &&
          env.mem.vif.rid == 0) begin
        desc_last_cycle.push_back(cif.cycle);
      end
    end
  endtask

  // irq_o low in every cycle from first to last
  function void check_quiet(longint first, longint last, string what);
    for (longint c = first; c <= last; c++) begin
      if (irq_sample(c) !== 1'b0) begin
        tb_error($sformatf("%s: irq_o high at cycle %0d, expected low from %0d to %0d", what, c,
                           first, last));
        return;
      end
    end
  endfunction

  // The abort of ring r is requested by ctrl_value while a read of count
  // descriptors is out. With held set, a rejected descriptor that CONS
  // passed earlier waits for the disabled completion ring, and its record
  // is written before the read returns. The last beat of the read in cycle
  // t ends the abort, and the descriptors read get no record. IRQ_STATUS is
  // set at t + 8 and shows as irq_o at t + 9, the only place where a single
  // cycle can be told.
  task read_end_case(int r, logic [31:0] ctrl_value, int count, bit held, string what);
    tb_job       waiting;
    tb_job       slow[$];
    logic [31:0] data;
    longint      rise;
    longint      t;
    longint      t_record;
    int          mark;
    int          record_mark;
    int          resp;
    int          cons;
    int          written;
    env.mem.set_fixed(8);
    env.mem.b_lat_min = 4;
    env.mem.b_lat_max = 4;
    enable_only(32'h10 << r);

    // rejected descriptor with its record held
    t_record = -1;
    if (held) begin
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h0);
      waiting = rule_job(0, ALC_ST_BAD_LENGTH);
      env.submit(waiting, r);
      poll(ring_reg(r, ALC_RING_CONS), 32'hFFFF, 32'(env.ring_prod[r]), 400, data);
      env.wait_cycles(500);
      env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
    end
    cons = env.ring_prod[r];

    // slow read, then the abort
    env.mem.fixed_lat = SLOW_READ;
    mark              = desc_last_cycle.size();
    for (int j = 0; j < count; j++) begin
      slow.push_back(rule_job(0, ALC_ST_BAD_LENGTH));
      env.submit(slow[j], r, 1'b0);
    end
    env.ring_doorbell(r);
    poll(ring_reg(r, ALC_RING_STATUS), 32'h8, 32'h8, 100, data);
    env.wait_cycles(200);
    timed_write(ring_reg(r, ALC_RING_CTRL), ctrl_value, rise);
    env.wait_cycles(200);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), (ctrl_value & 32'h1) | 32'h2);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'hC, 32'hC);

    // the held record lands first
    if (held) begin
      record_mark = record_b_cycle.size();
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'h1);
      next_record_b(record_mark, 2000, t_record, resp);
      if (resp != 0) tb_error($sformatf("%s: held record BRESP %0d", what, resp));
      drain_keep();
      if (env.sb.jobs.exists(waiting.tag)) tb_error($sformatf("%s: held record missing", what));
    end
    written = env.cring_region.write_bytes;

    // the read returns and ends the abort
    poll(ring_reg(r, ALC_RING_STATUS), 32'h8, 32'h0, 400, data);
    env.wait_cycles(READ_END_IRQ + 16);
    if (desc_last_cycle.size() <= mark) begin
      tb_error($sformatf("%s: no descriptor read returned", what));
    end else begin
      t = desc_last_cycle[$];
      if (rise >= 0 && t <= rise) begin
        tb_error($sformatf("%s: the read returned at %0d, before the abort at %0d", what, t,
                           rise));
      end
      if (held && t_record >= t) begin
        tb_error($sformatf("%s: the held record was written after the read returned", what));
      end
      if (rise >= 0) check_quiet(rise, t + READ_END_IRQ - 1, what);
      check_rise(t, READ_END_IRQ, $sformatf("%s, IRQ_STATUS due at t + %0d", what,
                                            READ_END_STATUS));
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r, 32'hF0);
    env.axil.read_check(ring_reg(r, ALC_RING_CONS), 32'(cons));
    env.wait_cycles(1000);
    if (env.cring_region.write_bytes != written) begin
      tb_error($sformatf("%s: record written for a descriptor read after the abort", what));
    end
    foreach (slow[j]) env.sb.forget(slow[j]);

    // wound back and enabled again
    restore_memory();
    env.mem.b_lat_min = 0;
    env.mem.b_lat_max = 0;
    env.ring_prod[r]  = cons;
    env.ring_doorbell(r);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  task test_spec_host_abort_read();
    program_dvb(0);
    stop_consumer();
    fork
      trace_edges();
      desc_last_watch();
    join_none
    for (int r = 1; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    wait_records(ALC_NUM_RINGS - 1);
    drain_keep();

    read_end_case(1, 32'h3, 1, 1'b0, "ring 1, one descriptor out");
    read_end_case(2, 32'h2, 3, 1'b1, "ring 2, three descriptors out behind a held record");
    read_end_case(3, 32'h3, 2, 1'b1, "ring 3, two descriptors out behind a held record");

    trace_run      = 1'b0;
    desc_watch_run = 1'b0;
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Error capture of a failed record write
  // ==========================================================================

  // ERR_STATUS, ERR_INFO and ERR_TAG
  task read_capture(output logic [31:0] regs[3]);
    env.axil.read(ALC_REG_ERR_STATUS, regs[0]);
    env.axil.read(ALC_REG_ERR_INFO, regs[1]);
    env.axil.read(ALC_REG_ERR_TAG, regs[2]);
  endtask

  task check_error_regs(logic [31:0] expected[3], string what);
    logic [31:0] now[3];
    read_capture(now);
    for (int i = 0; i < 3; i++) begin
      if (now[i] != expected[i]) begin
        tb_error($sformatf({"%s: ERR_STATUS, ERR_INFO and ERR_TAG read %h %h %h,",
                            " expected %h %h %h"}, what, now[0], now[1], now[2], expected[0],
                           expected[1], expected[2]));
        return;
      end
    end
  endtask

  // The record of a job on ring r fails with resp_code, once or twice. A
  // failed write captures nothing, and the retry that lands captures an
  // error record in the cycle of its RECORD and JOB_ERR, as OVERFLOW when
  // VALID is still set. With clear_first set, VALID is cleared between the
  // last failure and the retry that lands.
  task capture_case(int r, int status, int resp_code, bit fail_twice, bit clear_first,
                    string what);
    tb_job       job;
    logic [31:0] prior[3];
    logic [31:0] expected[3];
    logic [31:0] data;
    longint      t;
    int          resp;
    int          mark;
    int          slot;
    slot = env.cring_cons;
    read_capture(prior);
    enable_only(IRQ_CWRITE_ERR);
    env.mem.err_write.push_back(beat_region("completion slot", env.cring_base + 16 * slot));
    env.mem.err_resp = resp_code;
    job  = rule_job(0, status);
    mark = record_b_cycle.size();
    env.submit(job, r);
    next_record_b(mark, 40000, t, resp);
    if (t >= 0) begin
      if (resp == 0) tb_error($sformatf("%s: record answered OKAY", what));
      check_rise(t, RECORD_IRQ, $sformatf("%s, CWRITE_ERR", what));
    end

    // nothing captured at the failure
    check_error_regs(prior, $sformatf("%s, after the failed write", what));
    env.axil.read_check(ALC_REG_CWERR_SLOT, CWERR_PENDING | 32'(slot));
    env.axil.read_check(ALC_REG_CWERR_TAG, job.tag);
    env.axil.read_check(ALC_REG_IRQ_STATUS, IRQ_CWRITE_ERR);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(slot));

    // a retry that fails again
    if (fail_twice) begin
      enable_only(IRQ_CWRITE_ERR);
      mark = record_b_cycle.size();
      env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
      next_record_b(mark, 4000, t, resp);
      if (t >= 0) begin
        if (resp == 0) tb_error($sformatf("%s: retry answered OKAY", what));
        check_rise(t, RECORD_IRQ, $sformatf("%s, CWRITE_ERR of the retry", what));
      end
      check_error_regs(prior, $sformatf("%s, after a failed retry", what));
      env.axil.read_check(ALC_REG_CWERR_SLOT, CWERR_PENDING | 32'(slot));
      env.axil.read_check(ALC_REG_IRQ_STATUS, IRQ_CWRITE_ERR);
    end

    if (clear_first) begin
      env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
      prior[0] &= ~32'h3;
      check_error_regs(prior, $sformatf("%s, VALID cleared before the retry", what));
    end

    // the retry that lands
    env.mem.err_write.delete();
    env.mem.err_resp = 2;
    enable_only((job.exp_status >= 'h10) ? IRQ_JOB_ERR : IRQ_RECORD);
    mark = record_b_cycle.size();
    env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
    next_record_b(mark, 4000, t, resp);
    if (t >= 0) begin
      if (resp != 0) tb_error($sformatf("%s: retry BRESP %0d", what, resp));
      check_rise(t, RECORD_IRQ, $sformatf("%s, interrupt of the retry", what));
    end
    env.axil.read_check(ALC_REG_IRQ_STATUS,
                        IRQ_RECORD | ((job.exp_status >= 'h10) ? IRQ_JOB_ERR : 32'h0));
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, CWERR_PENDING);

    // captured by the retry
    expected = prior;
    if (job.exp_status >= 'h10) begin
      if (prior[0][0]) begin
        expected[0] = prior[0] | 32'h2;
      end else begin
        expected[0] = (32'(job.exp_status) << 8) | 32'h1;
        expected[1] = (32'(job.ring) << 16) | 32'(job.slot);
        expected[2] = job.tag;
      end
    end
    check_error_regs(expected, $sformatf("%s, after the retry lands", what));
    drain_keep();
    if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("%s: no record", what));
  endtask

  // ERR_STATUS is cleared near the capture by a retry that lands. The
  // capture held before is a BAD_ITER record of ring 1, and the record
  // retried is a BAD_LENGTH record of ring 2 whose first write fails.
  // Returns the offset of the clear from the capture cycle t + 4 of the
  // retry's response, the clear acting in the cycle before its BVALID
  // rises.
  tb_job capture_held;

  task capture_race(input int delay, output longint delta);
    tb_job       job;
    longint      aw_cycle;
    longint      t;
    longint      rise;
    logic [31:0] data;
    logic [31:0] held[3];
    int          resp;
    int          mark;
    delta = 1 << 30;
    env.axil.read(ALC_REG_ERR_STATUS, data);
    if (data[1:0] != 2'b01 || capture_held == null) begin
      env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
      capture_held = rule_job(0, ALC_ST_BAD_ITER);
      env.submit(capture_held, 1);
      wait_records(1);
      drain_keep();
    end
    check_capture(capture_held.exp_status, 1'b0, capture_held, "capture before the race");
    read_capture(held);

    // first write fails and captures nothing
    enable_only(IRQ_CWRITE_ERR);
    env.mem.err_write.push_back(beat_region("completion slot",
                                            env.cring_base + 16 * env.cring_cons));
    job  = rule_job(0, ALC_ST_BAD_LENGTH);
    mark = record_b_cycle.size();
    env.submit(job, 2);
    next_record_b(mark, 20000, t, resp);
    env.mem.err_write.delete();
    if (t < 0) return;
    if (resp == 0) tb_error("failing record answered OKAY");
    check_error_regs(held, "failed record before the race");

    // retry, with the clear a given number of cycles after its AW
    enable_only(IRQ_JOB_ERR);
    mark = record_b_cycle.size();
    fork
      env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
      wait_record_aw(4000, aw_cycle);
    join
    if (aw_cycle < 0) return;
    while (cif.cycle < aw_cycle + delay) @(posedge cif.clk_i);
    timed_write(ALC_REG_ERR_STATUS, 32'h1, rise);
    next_record_b(mark, 4000, t, resp);
    if (t < 0 || rise < 0) return;
    if (resp != 0) tb_error($sformatf("retry BRESP %0d", resp));
    delta = rise - 1 - (t + RECORD_STATUS);
    check_rise(t, RECORD_IRQ, $sformatf("JOB_ERR of the retry, ERR_STATUS cleared at offset %0d",
                                        delta));
    if (delta <= 0) begin
      check_capture(ALC_ST_BAD_LENGTH, 1'b0, job,
                    $sformatf("ERR_STATUS cleared %0d cycles after the capture by a retry",
                              delta));
      capture_held = job;
    end else begin
      env.axil.read(ALC_REG_ERR_STATUS, data);
      if (data != (32'(capture_held.exp_status) << 8)) begin
        tb_error($sformatf({"ERR_STATUS cleared %0d cycles after the capture by a retry",
                            " reads %h, expected VALID and OVERFLOW clear with the older code"},
                           delta, data));
      end
      env.axil.read_check(ALC_REG_ERR_INFO,
                          (32'(capture_held.ring) << 16) | 32'(capture_held.slot));
      env.axil.read_check(ALC_REG_ERR_TAG, capture_held.tag);
      capture_held = null;
    end
    drain_keep();
    if (env.sb.jobs.exists(job.tag)) tb_error("retried record missing");
  endtask

  virtual task race_trial(race_e kind, int delay, output longint delta);
    if (kind == RACE_RETRY_CAPTURE) begin
      capture_race(delay, delta);
    end else begin
      super.race_trial(kind, delay, delta);
    end
  endtask

  // Offsets 0 and 1 must both be reached, because together they place the
  // capture in one cycle.
  task capture_sweep();
    longint base;
    int     reached[longint];
    bit     done;
    race_offsets(RACE_RETRY_CAPTURE, base, reached, done);
    if (!done) return;
    tb_info($sformatf("ERR_STATUS cleared near the capture by a retry: offsets reached%s",
                      offsets_text(reached)));
    if (!reached.exists(0) || !reached.exists(1)) begin
      tb_error("ERR_STATUS clear did not reach offsets 0 and 1 of the capture");
    end
  endtask

  task test_spec_host_err_capture();
    program_dvb(0);
    stop_consumer();
    env.mem.set_fixed(16);
    fork
      trace_edges();
    join_none
    env.submit(rule_job(0), 0);
    wait_records(1);
    drain_keep();

    capture_case(2, ALC_ST_BAD_LENGTH, 2, 1'b0, 1'b0, "ring 2, BAD_LENGTH, SLVERR");
    capture_case(3, ALC_ST_BAD_ITER, 3, 1'b1, 1'b0, "ring 3, BAD_ITER, DECERR twice, VALID set");
    capture_case(1, ALC_ST_BAD_LENGTH, 2, 1'b1, 1'b1,
                 "ring 1, BAD_LENGTH, SLVERR twice, VALID cleared before the retry");
    capture_case(0, ALC_ST_OK, 2, 1'b0, 1'b0, "ring 0, decoded job, SLVERR");
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    capture_sweep();

    trace_run = 1'b0;
    restore_memory();
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    restart_consumer();
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_cring_writing": begin
        start();
        test_spec_cring_writing();
        stop();
      end
      "spec_host_base_carry": begin
        start();
        test_spec_host_base_carry();
        stop();
      end
      "spec_host_ring_max": begin
        start();
        test_spec_host_ring_max();
        stop();
      end
      "spec_host_wdog_wide": begin
        start();
        test_spec_host_wdog_wide();
        stop();
      end
      "spec_host_strobes": begin
        start();
        test_spec_host_strobes();
        stop();
      end
      "spec_host_halt_abort": begin
        start();
        test_spec_host_halt_abort();
        stop();
      end
      "spec_host_abort_ctrl": begin
        start();
        test_spec_host_abort_ctrl();
        stop();
      end
      "spec_host_ring_off": begin
        start();
        test_spec_host_ring_off();
        stop();
      end
      "spec_host_b_held": begin
        start();
        test_spec_host_b_held();
        stop();
      end
      "spec_host_abort_read": begin
        start();
        test_spec_host_abort_read();
        stop();
      end
      "spec_host_err_capture": begin
        start();
        test_spec_host_err_capture();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
