// ============================================================================
// tb_tests_rules.svh : register rules, dispatch waits and stream ends
// ============================================================================

class tb_tests_rules extends tb_tests_cov;

  // IRQ_ENABLE and IRQ_STATUS bits, and CWERR_SLOT.PENDING
  localparam logic [31:0] IRQ_RECORD     = 32'h0000_0001;
  localparam logic [31:0] IRQ_JOB_ERR    = 32'h0000_0002;
  localparam logic [31:0] IRQ_CWRITE_ERR = 32'h0000_0008;
  localparam logic [31:0] CWERR_PENDING  = 32'h8000_0000;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  function tb_job rule_job(int p, int status = ALC_ST_OK);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    env.randomize_job(job);
    job.es_mode    = ALC_ES_OFF;
    job.iterations = 1;
    job.replicas   = 1;
    if (status == ALC_ST_BAD_LENGTH) job.n_couples = ALC_MIN_COUPLES - 1;
    if (status == ALC_ST_BAD_ITER) job.iterations = 0;
    env.prepare(job);
    if (job.exp_status != status) begin
      tb_error($sformatf("model gives status %02h, expected %02h", job.exp_status, status));
    end
    return job;
  endfunction

  task program_dvb(int p);
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(ALC_MIN_COUPLES);
    env.program_profile(p, prof);
  endtask

  task program_large(int p);
    tb_profile prof;
    prof = new();
    prof.set_random(env.max_couples, env.max_couples);
    env.program_profile(p, prof);
  endtask

  task restart_consumer();
    fork
      env.consumer();
    join_none
  endtask

  task clear_irq_status();
    logic [31:0] data;
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    if (data != 0) env.axil.write(ALC_REG_IRQ_STATUS, data);
  endtask

  // only the given interrupt enables, with every status bit cleared between
  task enable_only(logic [31:0] bits);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    clear_irq_status();
    env.axil.write(ALC_REG_IRQ_ENABLE, bits);
  endtask

  // ==========================================================================
  // Reserved bits after writes of all ones
  // ==========================================================================

  // Writes all ones, checks the response, and reads back the expected value
  // under the mask of every bit that the rule fixes.
  task ones_check(logic [15:0] addr, int resp, logic [31:0] value, logic [31:0] mask = '1);
    logic [31:0] data;
    env.axil.write(addr, 32'hFFFF_FFFF, resp);
    env.axil.read(addr, data);
    if ((data & mask) !== (value & mask)) begin
      tb_error($sformatf("%h reads %h after a write of all ones, expected %h (mask %h)", addr,
                         data, value, mask));
    end
  endtask

  task test_regs_reserved();
    tb_job       first_error;
    logic [31:0] data;
    logic [31:0] config_word;
    program_dvb(0);

    // two errors and a record, so that the capture registers hold values
    first_error = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(first_error, 2);
    env.wait_idle();
    env.submit(rule_job(0, ALC_ST_BAD_ITER), 1);
    env.submit(rule_job(0), 3);
    env.wait_idle();
    stop_consumer();
    clear_irq_status();

    // global registers
    ones_check(ALC_REG_ID, 2, ALC_ID_VALUE);
    config_word = {4'h0, 8'(env.address_width), 12'(env.max_couples), 8'(env.num_cores)};
    ones_check(ALC_REG_CONFIG, 2, config_word);
    ones_check(ALC_REG_CTRL, 0, 32'h1);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    ones_check(ALC_REG_STATUS, 2, 32'h0, 32'hFFFF_FFF8);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_1003);
    ones_check(ALC_REG_ERR_STATUS, 0, 32'h0000_1000);
    ones_check(ALC_REG_ERR_INFO, 2, (32'(first_error.ring) << 16) | 32'(first_error.slot));
    ones_check(ALC_REG_ERR_TAG, 2, first_error.tag);
    ones_check(ALC_REG_IRQ_ENABLE, 0, 32'h0000_00FF);
    ones_check(ALC_REG_IRQ_STATUS, 0, 32'h0);
    ones_check(ALC_REG_WDOG_LIMIT, 0, 32'hFFFF_FFFF);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0);
    ones_check(ALC_REG_CWERR_SLOT, 0, 32'h0);
    ones_check(ALC_REG_CWERR_TAG, 2, 32'h0);
    ones_check(ALC_REG_CORE_BUSY, 2, 32'h0);

    // Descriptor rings, disabled. SIZE is written again before CTRL so that
    // the ring is empty when the write of all ones enables and aborts it.
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      block = ring_reg(r, 0);
      env.axil.write(block + ALC_RING_CTRL, 32'h0);
      ones_check(block + ALC_RING_BASE_LO, 0, 32'hFFFF_FFC0);
      ones_check(block + ALC_RING_BASE_HI, 0, 32'h0000_FFFF);
      ones_check(block + ALC_RING_SIZE, 0, 32'h0000_000F);
      ones_check(block + ALC_RING_PROD, 0, 32'h0000_FFFF);
      ones_check(block + ALC_RING_CONS, 2, 32'h0);
      ones_check(block + ALC_RING_STATUS, 2, 32'h0);
      env.axil.write(block + ALC_RING_SIZE, 32'h0000_000F);
      env.axil.read_check(block + ALC_RING_PROD, 32'h0);
      env.axil.write(block + ALC_RING_CTRL, 32'hFFFF_FFFF);
      poll(block + ALC_RING_CTRL, 32'hFFFF_FFFF, 32'h0, 100, data);
      env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r);
      env.axil.read_check(block + ALC_RING_STATUS, 32'h0);
      env.axil.write(ALC_REG_IRQ_STATUS, 32'h10 << r);
    end

    // completion ring, empty, so the enable writes nothing
    begin
      logic [15:0] block;
      block = ALC_REG_CRING_BASE;
      env.axil.write(block + ALC_RING_CTRL, 32'h0);
      ones_check(block + ALC_RING_BASE_LO, 0, 32'hFFFF_FFF0);
      ones_check(block + ALC_RING_BASE_HI, 0, 32'h0000_FFFF);
      ones_check(block + ALC_RING_SIZE, 0, 32'h0000_000F);
      ones_check(block + ALC_RING_CONS, 0, 32'h0000_FFFF);
      ones_check(block + ALC_RING_PROD, 2, 32'h0);
      ones_check(block + ALC_RING_STATUS, 2, 32'h0);
      ones_check(block + ALC_RING_CTRL, 0, 32'h1);
      env.axil.write(block + ALC_RING_CTRL, 32'h0);
    end

    // Profiles. Profile 0 is enabled and idle, the others are disabled and
    // their table words are RAM that return every bit as written.
    for (int p = 0; p < ALC_NUM_PROFILES; p++) begin
      ones_check(prof_reg(p, ALC_PROF_CTRL), 0, 32'h1);
      ones_check(prof_reg(p, ALC_PROF_STATUS), 2, 32'h3);
      if (p == 0) continue;
      env.axil.write(prof_reg(p, ALC_PROF_CTRL), 32'h0);
      env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0);
      for (int offset = ALC_PROF_CODE; offset < ALC_PROF_TABLE_END; offset += 4) begin
        if (!spec_mapped(prof_reg(p, 16'(offset)))) continue;
        ones_check(prof_reg(p, 16'(offset)), 0, 32'hFFFF_FFFF);
      end
    end

    // back to service
    for (int r = 0; r < ALC_NUM_RINGS; r++) set_ring(r, env.ring_base[r], env.ring_log2[r]);
    set_cring(env.cring_base, env.cring_log2);
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    restart_consumer();
    for (int j = 0; j < 4; j++) env.submit(rule_job(0), j);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Ring indices written at 2^SIZE or above
  // ==========================================================================

  // Bits of PROD above SIZE, and a random multiple of 2^SIZE on top of the
  // index the block uses
  function logic [15:0] index_alias(int index, int log2_entries);
    logic [15:0] high;
    high = 16'($urandom_range(16'hFFFF, 1)) << log2_entries;
    if (high == 0) high = 16'h1 << log2_entries;
    return high | 16'(index & ((1 << log2_entries) - 1));
  endfunction

  task doorbell_alias(int r, int count);
    logic [15:0] block;
    logic [15:0] value;
    logic [31:0] data;
    int          cons;
    int          size_mask;
    block     = ring_reg(r, 0);
    size_mask = (1 << env.ring_log2[r]) - 1;
    env.axil.read(block + ALC_RING_CONS, data);
    cons = int'(data[15:0]);
    for (int j = 0; j < count; j++) env.submit(rule_job(0), r, 1'b0);
    value = index_alias(env.ring_prod[r], env.ring_log2[r]);
    env.axil.write(block + ALC_RING_PROD, 32'hFFFF_0000 | 32'(value));
    env.axil.read_check(block + ALC_RING_PROD, 32'(value));
    env.wait_idle();
    env.axil.read_check(block + ALC_RING_CONS, 32'((cons + count) & size_mask));
    env.axil.read_check(block + ALC_RING_PROD, 32'(value));
  endtask

  task test_regs_index_wrap();
    logic [15:0] block;
    logic [15:0] value;
    logic [31:0] data;
    int          reads;
    int          cons;
    program_dvb(0);

    // PROD above 2^SIZE is used modulo 2^SIZE
    for (int r = 0; r < ALC_NUM_RINGS; r++) doorbell_alias(r, 1 + r);

    // PROD equal to CONS modulo 2^SIZE leaves the ring empty
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      block = ring_reg(r, 0);
      env.axil.read(block + ALC_RING_CONS, data);
      cons  = int'(data[15:0]);
      reads = env.ring_region[r].read_bytes;
      value = index_alias(cons, env.ring_log2[r]);
      env.axil.write(block + ALC_RING_PROD, 32'(value));
      env.wait_cycles(1500);
      if (env.ring_region[r].read_bytes != reads) begin
        tb_error($sformatf("ring %0d read a descriptor after PROD %h with CONS %0d", r, value,
                           cons));
      end
      env.axil.read_check(block + ALC_RING_CONS, 32'(cons));
      env.axil.read_check(block + ALC_RING_PROD, 32'(value));
    end

    // rings of two entries, CONS wrapping below 2
    set_ring(3, env.ring_base[3], 1);
    for (int j = 0; j < 5; j++) doorbell_alias(3, 1);
    set_ring(3, env.ring_base[3], 4);

    // Completion ring CONS above 2^SIZE. A full ring holds the record until
    // CONS moves modulo 2^SIZE, and PROD wraps below 2^SIZE.
    stop_consumer();
    set_cring(env.alloc(16 * 4), 2);
    block = ALC_REG_CRING_BASE;
    value = index_alias(1, 2);
    env.axil.write(block + ALC_RING_CONS, 32'hFFFF_0000 | 32'(value));
    env.axil.read_check(block + ALC_RING_CONS, 32'(value));
    env.axil.read_check(block + ALC_RING_STATUS, 32'h1);
    reads = env.cring_region.write_bytes;
    env.submit(rule_job(0), 0);
    env.wait_cycles(3000);
    env.axil.read_check(block + ALC_RING_PROD, 32'h0);
    if (env.cring_region.write_bytes != reads) tb_error("record written into a full ring");
    value = index_alias(0, 2);
    env.axil.write(block + ALC_RING_CONS, 32'(value));
    wait_records(1);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h0);
    env.drain_records();
    value = index_alias(1, 2);
    env.axil.write(block + ALC_RING_CONS, 32'(value));
    for (int j = 0; j < 3; j++) env.submit(rule_job(0), j);
    wait_records(3);
    env.wait_cycles(2000);
    env.axil.read_check(block + ALC_RING_PROD, 32'h0);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h1);
    env.axil.read_check(block + ALC_RING_CONS, 32'(value));
    env.drain_records();
    env.axil.read_check(block + ALC_RING_STATUS, 32'h0);
    set_cring(env.alloc(16 * 64), 6);
    restart_consumer();
  endtask

  // ==========================================================================
  // Interrupt latencies
  // ==========================================================================

  bit          trace_run;
  bit          irq_at[longint];
  longint      record_b_cycle[$];
  int          record_b_resp[$];
  longint      lite_b_rise[$];

  // Samples at every clock edge the values that the DUT sees at that edge.
  task trace_edges();
    bit lite_bvalid_q;
    lite_bvalid_q = 1'b0;
    trace_run     = 1'b1;
    while (trace_run) begin
      @(posedge cif.clk_i);
      irq_at[cif.cycle] = cif.irq;
      if (env.mem.vif.bvalid && env.mem.vif.bready && env.mem.vif.bid == 0) begin
        record_b_cycle.push_back(cif.cycle);
        record_b_resp.push_back(int'(env.mem.vif.bresp));
      end
      if (env.axil.vif.bvalid && !lite_bvalid_q) lite_b_rise.push_back(cif.cycle);
      lite_bvalid_q = env.axil.vif.bvalid;
    end
  endtask

  function logic irq_sample(longint cycle);
    if (!irq_at.exists(cycle)) begin
      tb_error($sformatf("no irq_o sample at cycle %0d", cycle));
      return 1'bx;
    end
    return irq_at[cycle];
  endfunction

  // irq_o low up to the cycle before the given one and high from it on
  function void check_rise(longint event_cycle, int latency, string what);
    bit old_level;
    bit new_level;
    old_level = irq_sample(event_cycle + latency - 1);
    new_level = irq_sample(event_cycle + latency);
    if (old_level !== 1'b0 || new_level !== 1'b1) begin
      tb_error($sformatf({"%s: event at cycle %0d, irq_o %0b at t + %0d and %0b at t + %0d,",
                          " expected 0 then 1"}, what, event_cycle, old_level, latency - 1,
                         new_level, latency));
      for (longint c = event_cycle; c <= event_cycle + latency + 3; c++) begin
        if (irq_at.exists(c) && irq_at[c]) begin
          tb_info($sformatf("%s: irq_o first high at t + %0d", what, c - event_cycle));
          break;
        end
      end
    end
  endfunction

  // Register write through the single channels, with BREADY held low for
  // five cycles, so that BVALID rises before it is taken. Returns the cycle
  // in which BVALID rose.
  //
  // The response of the previous write can rise and be taken in the edge at
  // which this task starts, and trace_edges may record that rise only after
  // the mark is taken. The rise is therefore the first one after the cycle in
  // which the address and data were accepted.
  task timed_write(input logic [15:0] addr, input logic [31:0] data, output longint rise,
                   input logic [3:0] strb = 4'hF, input int expect_resp = 0);
    int     resp;
    int     mark;
    longint accepted;
    env.axil.lock.get();
    mark = lite_b_rise.size();
    fork
      env.axil.send_aw(addr);
      env.axil.send_w(data, strb);
    join
    accepted = cif.cycle;
    env.axil.take_b(resp, 5);
    env.axil.lock.put();
    if (resp != expect_resp) begin
      tb_error($sformatf("write %h = %h strobe %b: BRESP %0d, expected %0d", addr, data, strb,
                         resp, expect_resp));
    end
    rise = -1;
    for (int i = mark; i < lite_b_rise.size(); i++) begin
      if (lite_b_rise[i] > accepted) begin
        rise = lite_b_rise[i];
        break;
      end
    end
    if (rise < 0) tb_error($sformatf("write %h: no BVALID rise seen", addr));
  endtask

  // irq_o changes in the cycle in which the write response rises
  task check_write_edge(logic [15:0] addr, logic [31:0] data, bit old_level, bit new_level,
                        string what);
    longint rise;
    timed_write(addr, data, rise);
    if (rise < 0) return;
    env.wait_cycles(2);
    if (irq_sample(rise - 1) !== old_level || irq_sample(rise) !== new_level) begin
      tb_error($sformatf({"%s: irq_o %0b before and %0b in the cycle BVALID rises,",
                          " expected %0b and %0b"}, what, irq_sample(rise - 1), irq_sample(rise),
                         old_level, new_level));
    end
  endtask

  // Waits for the next record write response and returns its cycle.
  task next_record_b(input int mark, input int max_cycles, output longint cycle,
                     output int resp);
    int waited;
    waited = 0;
    while (record_b_cycle.size() <= mark && waited < max_cycles) begin
      @(posedge cif.clk_i);
      waited++;
    end
    cycle = -1;
    resp  = -1;
    if (record_b_cycle.size() <= mark) begin
      tb_error("no record write response");
      return;
    end
    cycle = record_b_cycle[mark];
    resp  = record_b_resp[mark];
    env.wait_cycles(8);
  endtask

  task record_latency(tb_job job, logic [31:0] enable, bit expect_error, string what);
    longint t;
    int     resp;
    int     mark;
    enable_only(enable);
    mark = record_b_cycle.size();
    env.submit(job, 0);
    next_record_b(mark, 20000, t, resp);
    if (t < 0) return;
    if ((resp != 0) != expect_error) tb_error($sformatf("%s: record BRESP %0d", what, resp));
    if (irq_sample(t) !== 1'b0) tb_error($sformatf("%s: irq_o high before the event", what));
    check_rise(t, 5, what);
  endtask

  // Reads one register back to back with RREADY high until stream_run is
  // cleared. Each value is paired with the cycle of its address handshake.
  bit          stream_run;
  bit          stream_done;
  longint      stream_ar[$];
  logic [31:0] stream_data[$];

  task read_stream(logic [15:0] addr);
    env.axil.lock.get();
    stream_ar.delete();
    stream_data.delete();
    stream_done          = 1'b0;
    env.axil.vif.araddr  <= addr;
    env.axil.vif.arvalid <= 1'b1;
    env.axil.vif.rready  <= 1'b1;
    forever begin
      @(posedge cif.clk_i);
      if (env.axil.vif.arvalid && env.axil.vif.arready) stream_ar.push_back(cif.cycle);
      if (env.axil.vif.rvalid && env.axil.vif.rready) stream_data.push_back(env.axil.vif.rdata);
      if (!env.axil.vif.arvalid && stream_data.size() == stream_ar.size()) break;
      if (!stream_run && env.axil.vif.arvalid && env.axil.vif.arready) begin
        env.axil.vif.arvalid <= 1'b0;
      end
    end
    env.axil.vif.rready <= 1'b0;
    env.axil.lock.put();
    stream_done = 1'b1;
  endtask

  task start_stream(logic [15:0] addr);
    stream_run  = 1'b1;
    stream_done = 1'b0;
    fork
      read_stream(addr);
    join_none
    @(posedge cif.clk_i);
  endtask

  task end_stream();
    stream_run = 1'b0;
    wait (stream_done);
  endtask

  // A register read returns the value of cycle a + d, where a is the cycle
  // of its address handshake and d is a delay the specification leaves
  // open. Given the cycle in which the streamed value changed, the first
  // read that shows the change and the read before it bound d.
  function void delay_window(logic [31:0] mask, logic [31:0] value, longint change,
                             string what, output longint low, output longint high);
    int first;
    first = -1;
    foreach (stream_data[i]) begin
      if ((stream_data[i] & mask) == value) begin
        first = i;
        break;
      end
    end
    low  = 1;
    high = 0;
    if (first < 0) begin
      tb_error($sformatf("%s: no read of %0d shows the change", what, stream_data.size()));
    end else if (first == 0) begin
      tb_error($sformatf("%s: the first read already shows the change", what));
    end else begin
      low  = change - stream_ar[first];
      high = change - stream_ar[first-1] - 1;
      tb_info($sformatf("%s: change at cycle %0d, reads at %0d and %0d, read delay %0d to %0d",
                        what, change, stream_ar[first-1], stream_ar[first], low, high));
    end
  endfunction

  function longint first_irq_high(longint from, longint to);
    for (longint c = from; c <= to; c++) if (irq_at.exists(c) && irq_at[c]) return c;
    return -1;
  endfunction

  task wait_irq_high(int max_cycles);
    int waited;
    waited = 0;
    while (!cif.irq && waited < max_cycles) begin
      @(posedge cif.clk_i);
      waited++;
    end
    env.wait_cycles(8);
  endtask

  // RING_HALT one cycle after HALTED, and PROD three cycles after the
  // record's write response. Both show only through reads, so the read delay
  // is first bounded on IRQ_STATUS, whose RECORD bit reaches irq_o through
  // one flop, and every register read is taken to have the same delay.
  task read_latencies();
    longint cal_low;
    longint cal_high;
    longint low;
    longint high;
    longint rise;
    longint t;
    int     mark;
    int     resp;
    tb_job  job;

    // read delay on IRQ_STATUS.RECORD
    enable_only(IRQ_RECORD);
    env.submit(rule_job(0), 0);
    start_stream(ALC_REG_IRQ_STATUS);
    wait_irq_high(20000);
    end_stream();
    rise = first_irq_high(stream_ar[0], cif.cycle);
    if (rise < 0) tb_error("read delay: no RECORD interrupt");
    delay_window(IRQ_RECORD, IRQ_RECORD, rise - 1, "IRQ_STATUS.RECORD", cal_low, cal_high);
    env.drain_records();

    // completion ring PROD in cycle t + 3
    enable_only(IRQ_RECORD);
    mark = record_b_cycle.size();
    env.submit(rule_job(0), 0);
    start_stream(ALC_REG_CRING_BASE + ALC_RING_PROD);
    next_record_b(mark, 20000, t, resp);
    end_stream();
    if (t >= 0) begin
      delay_window(32'hFFFF, 32'((env.cring_cons + 1) & ((1 << env.cring_log2) - 1)), t + 3,
                   "completion PROD at t + 3", low, high);
      if (low > high || high < cal_low || low > cal_high) begin
        tb_error($sformatf({"completion PROD does not advance at t + 3 under the read delay",
                            " %0d to %0d found on IRQ_STATUS"}, cal_low, cal_high));
      end
    end
    env.drain_records();

    // HALTED in cycle r - 2 when irq_o rises with RING_HALT in cycle r
    enable_only(32'h4);
    env.mem.set_fixed(200);
    job        = rule_job(0);
    job.inject = ALC_ST_DESC_READ_ERR;
    env.mem.err_read.push_back(env.ring_region[3]);
    env.submit(job, 3);
    start_stream(ring_reg(3, ALC_RING_STATUS));
    wait_irq_high(20000);
    end_stream();
    env.mem.err_read.delete();
    restore_memory();
    rise = first_irq_high(stream_ar[0], cif.cycle);
    if (rise < 0) begin
      tb_error("no RING_HALT interrupt");
    end else begin
      delay_window(32'h2, 32'h2, rise - 2, "ring 3 HALTED at r - 2", low, high);
      if (low > high || high < cal_low || low > cal_high) begin
        tb_error($sformatf({"RING_HALT does not rise one cycle after HALTED under the read",
                            " delay %0d to %0d found on IRQ_STATUS"}, cal_low, cal_high));
      end
    end
    wait_records(1);
    env.drain_records();
    env.axil.write(ALC_REG_ERR_STATUS, 32'h1);
    env.axil.write(ring_reg(3, ALC_RING_CTRL), 32'h0);
    env.axil.write(ring_reg(3, ALC_RING_CTRL), 32'h1);
  endtask

  task test_regs_irq_latency();
    tb_job       job;
    logic [31:0] data;
    longint      t;
    int          resp;
    int          mark;
    logic [15:0] block;
    program_dvb(0);
    program_large(1);
    stop_consumer();
    fork
      trace_edges();
    join_none

    // RECORD and JOB_ERR on irq_o five cycles after the record's write response
    record_latency(rule_job(0), IRQ_RECORD, 1'b0, "RECORD");
    env.drain_records();
    record_latency(rule_job(0, ALC_ST_BAD_LENGTH), IRQ_JOB_ERR, 1'b0, "JOB_ERR");
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h3);
    env.drain_records();

    // enable and status writes act in the cycle BVALID rises
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0);
    clear_irq_status();
    record_latency(rule_job(0), IRQ_RECORD, 1'b0, "RECORD again");
    check_write_edge(ALC_REG_IRQ_ENABLE, 32'h0, 1'b1, 1'b0, "IRQ_ENABLE cleared");
    check_write_edge(ALC_REG_IRQ_ENABLE, IRQ_RECORD, 1'b0, 1'b1, "IRQ_ENABLE set");
    check_write_edge(ALC_REG_IRQ_STATUS, IRQ_RECORD, 1'b1, 1'b0,
                     "IRQ_STATUS cleared");
    env.drain_records();

    // CWRITE_ERR on irq_o five cycles after the failed response, cleared by W1C
    job = rule_job(0);
    env.mem.err_write.push_back(env.cring_region);
    record_latency(job, IRQ_CWRITE_ERR, 1'b1, "CWRITE_ERR");
    env.mem.err_write.delete();
    env.axil.read_check(ALC_REG_IRQ_STATUS, IRQ_CWRITE_ERR);
    check_write_edge(ALC_REG_IRQ_STATUS, IRQ_CWRITE_ERR, 1'b1, 1'b0,
                     "CWRITE_ERR cleared");
    env.axil.write(ALC_REG_IRQ_ENABLE, IRQ_RECORD);
    mark = record_b_cycle.size();
    env.axil.write(ALC_REG_CWERR_SLOT, CWERR_PENDING);
    next_record_b(mark, 4000, t, resp);
    if (t >= 0) check_rise(t, 5, "RECORD after the retry");
    env.drain_records();

    // ABORT_DONE on irq_o six cycles after the last record of a decoding job
    block = ring_reg(1, 0);
    enable_only(32'h10 << 1);
    job           = long_job(1, env.profiles[1].n_couples);
    job.may_abort = 1'b1;
    env.submit(job, 1);
    poll(ALC_REG_STATUS, 32'h2, 32'h2, 400, data);
    env.wait_cycles(500);
    mark = record_b_cycle.size();
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    next_record_b(mark, 200000, t, resp);
    env.wait_cycles(20);
    if (t >= 0) begin
      if (record_b_cycle.size() != mark + 1) begin
        tb_error($sformatf("%0d record writes after the abort, expected one",
                           record_b_cycle.size() - mark));
      end
      check_rise(t, 6, "ABORT_DONE after the last record");
    end
    env.axil.read_check(block + ALC_RING_CTRL, 32'h0);
    env.drain_records();
    env.axil.write(block + ALC_RING_CTRL, 32'h1);

    read_latencies();

    trace_run = 1'b0;
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
    env.submit(rule_job(0), 3);
  endtask

  // ABORT_DONE on irq_o two cycles after the CTRL write of a ring with no read
  // outstanding and every record written: rings never used, then rings
  // whose jobs have all completed
  task test_regs_abort_idle();
    logic [15:0] block;
    longint      rise;
    program_dvb(0);
    stop_consumer();
    fork
      trace_edges();
    join_none
    for (int round = 0; round < 2; round++) begin
      if (round == 1) begin
        for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
        wait_records(ALC_NUM_RINGS);
        env.drain_records();
      end
      for (int r = 0; r < ALC_NUM_RINGS; r++) begin
        block = ring_reg(r, 0);
        enable_only(32'h10 << r);
        timed_write(block + ALC_RING_CTRL, 32'h3, rise);
        env.wait_cycles(8);
        if (rise >= 0) begin
          check_rise(rise, 2, $sformatf("ABORT_DONE of idle ring %0d, round %0d", r, round));
        end
        env.axil.read_check(block + ALC_RING_CTRL, 32'h0);
        env.axil.write(block + ALC_RING_CTRL, 32'h1);
      end
    end
    trace_run = 1'b0;
    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    restart_consumer();
  endtask

  // ==========================================================================
  // Two wait places for dispatch
  // ==========================================================================

  function void check_not_started(tb_job job, string what);
    if (job.start_cycle >= 0 || job.llr_region[0].read_bytes != 0) begin
      tb_error($sformatf("%s: tag %0h started", what, job.tag));
    end
  endfunction

  function void check_no_record(tb_job job, string what);
    if (!env.sb.jobs.exists(job.tag)) begin
      tb_error($sformatf("%s: tag %0h (ring %0d slot %0d) has a record", what, job.tag,
                         job.ring, job.slot));
    end
  endfunction

  function int done_index(tb_job job);
    foreach (env.sb.done[i]) if (env.sb.done[i] == job) return i;
    return -1;
  endfunction

  function int ring_passed(int r, int first_slot, logic [31:0] cons);
    return (int'(cons[15:0]) - first_slot) & ((1 << env.ring_log2[r]) - 1);
  endfunction

  // A descriptor that is validated only after its profile was disabled
  function void expect_disabled(tb_job job);
    job.exp_status      = ALC_ST_PROFILE_DISABLED;
    job.exp_rec[1][7:0] = ALC_ST_PROFILE_DISABLED;
    job.exp_rec[2]      = '0;
    job.exp_rec[3]      = '0;
  endfunction

  task set_profile_enable(int p, bit enable);
    env.axil.write(prof_reg(p, ALC_PROF_CTRL), 32'(enable));
    env.prof_enabled[p] = enable;
  endtask

  task test_dispatch_wait();
    tb_job       jobs[$];
    tb_job       third;
    tb_job       late;
    tb_job       reject;
    logic [31:0] data;
    logic [31:0] prod;
    logic [15:0] block;
    int          first_slot;
    int          passed;
    for (int p = 0; p < 3; p++) program_dvb(p);
    program_large(3);

    // Under DISPATCH_HOLD two jobs are validated and wait. The rejection
    // between them gets its record, the descriptors behind them stay
    // unvalidated and see the profile disabled once the hold is cleared.
    stop_consumer();
    env.axil.write(ALC_REG_CTRL, 32'h1);
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    jobs.push_back(rule_job(0));
    jobs.push_back(rule_job(0, ALC_ST_BAD_LENGTH));
    jobs.push_back(rule_job(0));
    jobs.push_back(rule_job(0));
    jobs.push_back(rule_job(0, ALC_ST_BAD_LENGTH));
    foreach (jobs[j]) env.submit(jobs[j], 1);
    env.wait_cycles(3000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD,
                        (prod + 1) & ((1 << env.cring_log2) - 1));
    env.drain_records();
    if (env.sb.jobs.exists(jobs[1].tag)) tb_error("rejection between the waiting jobs: no record");
    foreach (jobs[j]) begin
      if (j != 1) check_no_record(jobs[j], "two jobs wait");
      check_not_started(jobs[j], "under DISPATCH_HOLD");
    end
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);
    set_profile_enable(0, 1'b0);
    expect_disabled(jobs[3]);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    restart_consumer();
    env.wait_idle();
    set_profile_enable(0, 1'b1);
    jobs.delete();

    // A descriptor of ring 0 fetched behind two waiting jobs of ring 3 is
    // dispatched after them, and ahead of the third job of ring 3.
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int j = 0; j < 3; j++) begin
      jobs.push_back(rule_job(j % 2));
      env.submit(jobs[$], 3);
    end
    env.wait_cycles(2000);
    late = rule_job(2);
    env.submit(late, 0);
    env.wait_cycles(2000);
    env.axil.read_check(ring_reg(0, ALC_RING_CONS), 32'(env.ring_prod[0]));
    env.axil.write(ALC_REG_CTRL, 32'h0);
    env.wait_idle();
    if (late.start_cycle < 0 || jobs[2].start_cycle < 0) begin
      tb_error("dispatch order: a job was never dispatched");
    end else if (late.start_cycle > jobs[2].start_cycle) begin
      tb_error($sformatf({"ring 0 tag %0h dispatched at cycle %0d after the third ring 3 job",
                          " (cycle %0d)"}, late.tag, late.start_cycle, jobs[2].start_cycle));
    end
    jobs.delete();

    // An abort behind two waiting jobs of another ring completes only once
    // DISPATCH_HOLD is cleared. Its descriptors were never validated, so the
    // rejected one also completes with ABORTED.
    stop_consumer();
    clear_irq_status();
    env.axil.write(ALC_REG_CTRL, 32'h1);
    for (int j = 0; j < 2; j++) begin
      jobs.push_back(rule_job(j));
      env.submit(jobs[$], 0);
    end
    env.wait_cycles(2000);
    block        = ring_reg(2, 0);
    first_slot   = env.ring_prod[2];
    third        = rule_job(2, ALC_ST_BAD_LENGTH);
    third.inject = ALC_ST_ABORTED;
    env.submit(third, 2);
    late         = rule_job(2);
    late.inject  = ALC_ST_ABORTED;
    env.submit(late, 2);
    env.wait_cycles(2000);
    env.axil.read(block + ALC_RING_CONS, data);
    passed = ring_passed(2, first_slot, data);
    if (passed == 0) tb_error("ring 2 fetched no descriptor behind the waiting jobs");
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    env.wait_cycles(5000);
    env.axil.read_check(block + ALC_RING_CTRL, 32'h2, 32'h2);
    env.axil.read_check(block + ALC_RING_STATUS, 32'h4, 32'h4);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h40);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, prod);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 2000, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h40, 32'h40);
    env.axil.read(block + ALC_RING_CONS, data);
    passed = ring_passed(2, first_slot, data);
    if (passed < 1) env.sb.forget(third);
    if (passed < 2) env.sb.forget(late);
    tb_info($sformatf("ring 2 aborted behind two waiting jobs with %0d of 2 fetched", passed));
    restart_consumer();
    env.wait_idle();
    env.ring_prod[2] = int'(data[15:0]);
    env.ring_doorbell(2);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    jobs.delete();

    // With only jobs of its own ring in the wait places the abort completes
    // under DISPATCH_HOLD.
    stop_consumer();
    clear_irq_status();
    env.axil.write(ALC_REG_CTRL, 32'h1);
    block      = ring_reg(1, 0);
    first_slot = env.ring_prod[1];
    for (int j = 0; j < 3; j++) begin
      jobs.push_back(rule_job(j % 2, (j == 2) ? ALC_ST_BAD_LENGTH : ALC_ST_OK));
      jobs[$].inject = ALC_ST_ABORTED;
      env.submit(jobs[$], 1);
    end
    env.wait_cycles(2000);
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 1000, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h20, 32'h20);
    env.axil.read(block + ALC_RING_CONS, data);
    passed = ring_passed(1, first_slot, data);
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    env.drain_records();
    foreach (jobs[j]) begin
      if (j < passed && env.sb.jobs.exists(jobs[j].tag)) begin
        tb_error($sformatf("ring 1 slot %0d has no record at ABORT_DONE under DISPATCH_HOLD",
                           jobs[j].slot));
      end
      if (j < passed) check_not_started(jobs[j], "aborted under DISPATCH_HOLD");
    end
    env.axil.write(ALC_REG_CTRL, 32'h0);
    env.ring_prod[1] = int'(data[15:0]);
    env.ring_doorbell(1);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    restart_consumer();
    env.wait_idle();
    jobs.delete();

    // Without the hold, every half of every core busy gives the same two
    // waits. The rejected descriptor behind them gets its record only after
    // a core half has freed, and the job behind it sees its profile disabled.
    for (int j = 0; j < 2 * env.num_cores; j++) begin
      jobs.push_back(long_job(3, env.profiles[3].n_couples));
      env.submit(jobs[$], 0);
    end
    poll(ALC_REG_CORE_BUSY, 32'hFFFF, 32'((1 << env.num_cores) - 1), 400, data);
    env.wait_cycles(1000);
    for (int j = 0; j < 2; j++) begin
      jobs.push_back(rule_job(j));
      env.submit(jobs[$], 0);
    end
    reject = rule_job(2, ALC_ST_BAD_LENGTH);
    env.submit(reject, 0);
    third = rule_job(0);
    env.submit(third, 0);
    env.wait_cycles(4000);
    foreach (jobs[j]) begin
      if (j < 2 * env.num_cores) begin
        if (!env.sb.jobs.exists(jobs[j].tag)) tb_error("long job done before the check");
      end else begin
        check_not_started(jobs[j], "every core half busy");
      end
    end
    check_no_record(reject, "every core half busy");
    check_not_started(third, "every core half busy");
    set_profile_enable(0, 1'b0);
    expect_disabled(third);
    env.wait_idle();
    set_profile_enable(0, 1'b1);
    begin
      int first_long;
      first_long = env.sb.done.size();
      for (int j = 0; j < 2 * env.num_cores; j++) begin
        if (done_index(jobs[j]) >= 0 && done_index(jobs[j]) < first_long) begin
          first_long = done_index(jobs[j]);
        end
      end
      if (done_index(reject) < first_long) begin
        tb_error($sformatf("rejected tag %0h recorded before any busy core half freed",
                           reject.tag));
      end
    end
  endtask

  // ==========================================================================
  // Stream ends at the top of the address space
  // ==========================================================================

  int top_stream_checked;

  function int transmitted_values(tb_job job);
    int count;
    count = 0;
    for (int k = 0; k < job.n_couples; k++) begin
      for (int s = 0; s < ALC_NUM_STREAMS; s++) count += job.prof.transmitted(job.mask, k, s);
    end
    return count;
  endfunction

  // Stream lengths of the data layouts, whole beats each
  function longint unsigned beats_bytes(int bits);
    return 16 * ((longint'(bits) + 127) / 128);
  endfunction

  function longint unsigned llr_bytes(tb_job job);
    return beats_bytes(transmitted_values(job) * job.llr_width);
  endfunction

  function longint unsigned code_bytes(tb_job job);
    if (job.reenc_mode == ALC_REENC_MOTHER) return beats_bytes(ALC_NUM_STREAMS * job.n_couples);
    return beats_bytes(transmitted_values(job));
  endfunction

  // One job with the chosen stream placed to end at the top (past clear) or
  // one beat past it (past set). Streams: 0 to 3 a replica, 4 the
  // decisions, 5 the codeword. Addresses of unused streams are kept.
  task top_case(string what, tb_job job, int stream, bit past);
    longint unsigned top;
    longint unsigned bytes;
    longint unsigned start;
    int              expect_status;
    top = longint'(1) << env.address_width;
    for (int r = 0; r < job.replicas; r++) job.llr_addr[r] = env.alloc(int'(llr_bytes(job)));
    job.dec_addr = env.alloc(int'(beats_bytes(2 * job.n_couples)));
    if (job.reenc_mode != ALC_REENC_OFF) job.code_addr = env.alloc(int'(code_bytes(job)));
    if (stream < ALC_MAX_REPLICAS) bytes = llr_bytes(job);
    else if (stream == ALC_MAX_REPLICAS) bytes = beats_bytes(2 * job.n_couples);
    else bytes = code_bytes(job);
    start = top - bytes + (past ? 16 : 0);
    if (stream < ALC_MAX_REPLICAS) job.llr_addr[stream] = start;
    else if (stream == ALC_MAX_REPLICAS) job.dec_addr = start;
    else job.code_addr = start;
    env.prepare(job, 1'b1);
    expect_status = past ? ALC_ST_BAD_ADDRESS : ALC_ST_OK;
    if (job.exp_status != expect_status) begin
      tb_error($sformatf("%s, %0d bytes from %h: model gives status %02h, expected %02h", what,
                         bytes, start, job.exp_status, expect_status));
    end
    tb_info($sformatf("%s, %0d bytes from %h: status %02h", what, bytes, start,
                      job.exp_status));
    env.submit(job, top_stream_checked % ALC_NUM_RINGS);
    env.wait_idle();
    top_stream_checked++;
  endtask

  function tb_job top_job(int p, int mask, int llr_width, int replicas, int reenc_mode);
    tb_job job;
    int    amplitude;
    job            = env.new_job(p, env.profiles[p].n_couples);
    job.mask       = mask;
    job.iterations = 1;
    job.es_mode    = ALC_ES_OFF;
    job.llr_width  = llr_width;
    amplitude      = (1 << (llr_width - 1)) - 1;
    job.lsb_scale  = (8 * 31) / amplitude;
    job.replicas   = replicas;
    job.reenc_mode = reenc_mode;
    job.stim       = TB_STIM_NOISY;
    return job;
  endfunction

  task test_addr_stream_end();
    longint unsigned top;
    tb_job           job;
    top = longint'(1) << env.address_width;
    program_dvb(0);
    program_large(1);
    top_stream_checked = 0;

    for (int past = 1; past >= 0; past--) begin
      // each replica of four, 5-bit LLRs at rate 4/5
      for (int r = 0; r < ALC_MAX_REPLICAS; r++) begin
        top_case($sformatf("replica %0d of 4", r), top_job(0, 1, 5, 4, ALC_REENC_OFF), r, past);
      end

      // the last used replica, with the unused ones past the top
      job = top_job(0, 0, 7, 2, ALC_REENC_PUNCTURE);
      job.llr_addr[2] = top - 16;
      job.llr_addr[3] = top;
      top_case("replica 1 of 2", job, 1, past);

      // decisions of one beat and of many
      top_case("decisions, N = 48", top_job(0, 0, 6, 1, ALC_REENC_MOTHER), ALC_MAX_REPLICAS,
               past);
      top_case($sformatf("decisions, N = %0d", env.profiles[1].n_couples),
               top_job(1, 2, 4, 1, ALC_REENC_OFF), ALC_MAX_REPLICAS, past);

      // codeword at mother rate and punctured
      top_case("mother rate codeword, N = 48", top_job(0, 1, 6, 1, ALC_REENC_MOTHER),
               ALC_MAX_REPLICAS + 1, past);
      top_case("punctured codeword, N = 48", top_job(0, 1, 6, 1, ALC_REENC_PUNCTURE),
               ALC_MAX_REPLICAS + 1, past);
      top_case($sformatf("punctured codeword, N = %0d", env.profiles[1].n_couples),
               top_job(1, 2, 5, 1, ALC_REENC_PUNCTURE), ALC_MAX_REPLICAS + 1, past);
    end

    // a codeword address past the top is ignored with REENC_MODE 0
    job           = top_job(0, 0, 8, 1, ALC_REENC_OFF);
    job.code_addr = top - 16;
    top_case("decisions at the top, codeword off past it", job, ALC_MAX_REPLICAS, 1'b0);
  endtask

  // ==========================================================================
  // Abort under DISPATCH_HOLD by the order of the two wait places
  // ==========================================================================

  // Validated jobs wait under DISPATCH_HOLD alone, with every core idle, so
  // that no core half frees and no job leaves a wait place until the hold
  // is cleared. Only the ABORT_DONE bit of the aborting ring is enabled, so
  // irq_o shows the cycle in which it rises, and the consumer is stopped so
  // that the completion ring is read only where the test says.

  int hold_quiet_cycles = 5000;

  // Two iterations, so that the scoreboard checks every extrinsic and
  // decision of two half-iteration pairs of a job that decodes.
  function tb_job hold_job(int p, bit aborted = 1'b0);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    env.randomize_job(job);
    job.es_mode    = ALC_ES_OFF;
    job.iterations = 2;
    job.replicas   = 1;
    env.prepare(job);
    if (job.exp_status != ALC_ST_OK) begin
      tb_error($sformatf("hold job: model gives status %02h, expected OK", job.exp_status));
    end
    if (aborted) job.inject = ALC_ST_ABORTED;
    return job;
  endfunction

  task hold_begin(int abort_ring);
    enable_only(32'h10 << abort_ring);
    env.axil.write(ALC_REG_CTRL, 32'h1);
  endtask

  // The job goes first in its ring with a rejected descriptor behind it.
  // Validation takes a ring's descriptors oldest first and a rejection
  // needs no wait place, so the rejection's record shows that the job has
  // been validated and holds the older wait place.
  task hold_older(tb_job job, int r, output tb_job marker);
    marker = rule_job(0, ALC_ST_BAD_LENGTH);
    env.submit(job, r, 1'b0);
    env.submit(marker, r);
    wait_records(1);
    env.drain_records();
    if (env.sb.jobs.exists(marker.tag)) begin
      tb_error($sformatf("ring %0d: rejection behind the older waiting job has no record", r));
    end
    check_no_record(job, "older waiting job");
  endtask

  // With one wait place free the job is validated once fetched. The
  // validation time is not specified, so the test waits well past it.
  task hold_newer(tb_job job, int r);
    logic [31:0] data;
    env.submit(job, r);
    poll(ring_reg(r, ALC_RING_CONS), 32'hFFFF, 32'(env.ring_prod[r]), 400, data);
    env.wait_cycles(2000);
  endtask

  // irq_o, which only the aborting ring's ABORT_DONE drives, up to max_cycles
  task hold_wait_irq(int max_cycles, output longint at);
    longint start;
    start = cif.cycle;
    while (!cif.irq && cif.cycle - start < max_cycles) @(posedge cif.clk_i);
    at = cif.irq ? cif.cycle : -1;
  endtask

  // irq_o must stay low for the given cycles.
  task hold_quiet(int cycles, string what);
    longint start;
    start = cif.cycle;
    while (cif.cycle - start < cycles) begin
      @(posedge cif.clk_i);
      if (cif.irq) begin
        tb_error($sformatf("%s: ABORT_DONE at cycle %0d, %0d cycles after the abort under %s",
                           what, cif.cycle, cif.cycle - start, "DISPATCH_HOLD"));
        break;
      end
    end
  endtask

  task hold_wait_record(tb_job job, int max_cycles, string what, int step = 256);
    int waited;
    waited = 0;
    while (env.sb.jobs.exists(job.tag) && waited < max_cycles) begin
      env.wait_cycles(step);
      waited += step;
      env.drain_records();
    end
    if (env.sb.jobs.exists(job.tag)) begin
      tb_error($sformatf("%s: tag %0h (ring %0d slot %0d) has no record after %0d cycles", what,
                         job.tag, job.ring, job.slot, max_cycles));
    end
  endtask

  // The abort under the hold has not finished: ABORT still reads 1, the
  // ring is busy aborting, no ABORT_DONE and no record written.
  task hold_check_busy(int r, string what);
    env.axil.read_check(ALC_REG_CTRL, 32'h1);
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h2, 32'h2);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h4, 32'h4);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h0, 32'h10 << r);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons), 32'hFFFF);
  endtask

  // At ABORT_DONE every descriptor of the ring that CONS has passed has its
  // record below PROD, which is read first, and the ring is disabled with
  // ABORT and HALTED clear. Descriptors never fetched get no record.
  task hold_check_done(int r, tb_job ring_jobs[$], int first_slot, int expect_passed,
                       string what);
    logic [31:0] data;
    int          passed;
    int          below;
    bit          found[int unsigned];
    env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, data);
    below = (int'(data[15:0]) - env.cring_cons) & ((1 << env.cring_log2) - 1);
    for (int i = 0; i < below; i++) begin
      int slot;
      slot = (env.cring_cons + i) & ((1 << env.cring_log2) - 1);
      found[env.mem.peek32(env.cring_base + 16 * slot)] = 1'b1;
    end
    env.axil.read_check(ring_reg(r, ALC_RING_CTRL), 32'h0);
    env.axil.read_check(ring_reg(r, ALC_RING_STATUS), 32'h0, 32'hF);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r, 32'hF0);
    env.axil.read(ring_reg(r, ALC_RING_CONS), data);
    passed = ring_passed(r, first_slot, data);
    if (expect_passed >= 0 && passed != expect_passed) begin
      tb_error($sformatf("%s: CONS passed %0d descriptors of ring %0d, expected %0d", what,
                         passed, r, expect_passed));
    end
    foreach (ring_jobs[j]) begin
      if (j >= passed) env.sb.forget(ring_jobs[j]);
      else if (env.sb.jobs.exists(ring_jobs[j].tag) && !found.exists(ring_jobs[j].tag)) begin
        tb_error($sformatf("%s: ring %0d slot %0d (tag %0h) has no record below PROD %0d %s",
                           what, r, ring_jobs[j].slot, ring_jobs[j].tag,
                           (env.cring_cons + below) & ((1 << env.cring_log2) - 1),
                           "at ABORT_DONE"));
      end
    end
    env.drain_records();
    tb_info($sformatf("%s: ABORT_DONE with %0d of %0d descriptors of ring %0d passed, %0d %s",
                      what, passed, ring_jobs.size(), r, below, "new records below PROD"));
  endtask

  task hold_reenable(int r);
    logic [31:0] data;
    env.axil.read(ring_reg(r, ALC_RING_CONS), data);
    env.ring_prod[r] = int'(data[15:0]);
    env.ring_doorbell(r);
    env.axil.write(ring_reg(r, ALC_RING_CTRL), 32'h1);
  endtask

  // (a) The older waiting job is of the aborting ring and the newer of
  // another ring. The aborting ring's job completes with ABORTED and
  // ABORT_DONE rises while the hold is still set. The newer job waits on
  // and decodes once the hold is cleared.
  task hold_case_older(int abort_ring, int other_ring);
    string       what;
    tb_job       older;
    tb_job       newer;
    tb_job       marker;
    tb_job       ring_jobs[$];
    longint      at;
    longint      start;
    int          first_slot;
    what       = $sformatf("(a) ring %0d older, ring %0d newer, ring %0d aborted", abort_ring,
                           other_ring, abort_ring);
    first_slot = env.ring_prod[abort_ring];
    hold_begin(abort_ring);
    older = hold_job(0, 1'b1);
    hold_older(older, abort_ring, marker);
    ring_jobs.push_back(older);
    ring_jobs.push_back(marker);
    newer = hold_job(1);
    hold_newer(newer, other_ring);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons), 32'hFFFF);
    check_no_record(older, what);
    check_no_record(newer, what);
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);

    env.axil.write(ring_reg(abort_ring, ALC_RING_CTRL), 32'h3);
    start = cif.cycle;
    hold_wait_irq(hold_quiet_cycles, at);
    if (at < 0) begin
      tb_error($sformatf("%s: no ABORT_DONE within %0d cycles under DISPATCH_HOLD", what,
                         hold_quiet_cycles));
    end else begin
      tb_info($sformatf("%s: ABORT_DONE %0d cycles after the abort, hold set", what,
                        at - start));
    end
    env.axil.read_check(ALC_REG_CTRL, 32'h1);
    hold_check_done(abort_ring, ring_jobs, first_slot, 2, what);
    check_not_started(older, what);
    check_no_record(newer, $sformatf("%s, newer job under the hold", what));
    check_not_started(newer, $sformatf("%s, newer job under the hold", what));

    env.axil.write(ALC_REG_CTRL, 32'h0);
    hold_wait_record(newer, 200_000, what);
    hold_reenable(abort_ring);
  endtask

  // (b) The older waiting job is of another ring and the newer of the
  // aborting ring. Nothing of the aborting ring completes under the hold.
  // Once it is cleared the older job is dispatched and decodes, and the
  // aborting ring's job completes with ABORTED.
  task hold_case_newer(int other_ring, int abort_ring);
    string       what;
    tb_job       older;
    tb_job       newer;
    tb_job       marker;
    tb_job       ring_jobs[$];
    longint      at;
    longint      start;
    int          first_slot;
    what  = $sformatf("(b) ring %0d older, ring %0d newer, ring %0d aborted", other_ring,
                      abort_ring, abort_ring);
    hold_begin(abort_ring);
    older = hold_job(1);
    hold_older(older, other_ring, marker);
    first_slot = env.ring_prod[abort_ring];
    newer      = hold_job(0, 1'b1);
    ring_jobs.push_back(newer);
    hold_newer(newer, abort_ring);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons), 32'hFFFF);
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);

    env.axil.write(ring_reg(abort_ring, ALC_RING_CTRL), 32'h3);
    hold_quiet(hold_quiet_cycles, what);
    hold_check_busy(abort_ring, what);
    check_no_record(older, what);
    check_no_record(newer, what);
    check_not_started(older, what);
    check_not_started(newer, what);

    env.axil.write(ALC_REG_CTRL, 32'h0);
    start = cif.cycle;
    hold_wait_irq(20_000, at);
    if (at < 0) begin
      tb_error($sformatf("%s: no ABORT_DONE within 20000 cycles of clearing DISPATCH_HOLD",
                         what));
    end else begin
      tb_info($sformatf("%s: ABORT_DONE %0d cycles after the hold was cleared", what,
                        at - start));
    end
    if (older.start_cycle < 0) begin
      tb_error($sformatf("%s: ABORT_DONE before a core took the older job", what));
    end
    hold_check_done(abort_ring, ring_jobs, first_slot, 1, what);
    if (newer.start_cycle >= 0) begin
      tb_info($sformatf("%s: the aborting ring's job was dispatched at cycle %0d", what,
                        newer.start_cycle));
    end
    hold_wait_record(older, 200_000, what);
    hold_reenable(abort_ring);
  endtask

  // (c) Both wait places hold jobs of other rings, and descriptors of the
  // aborting ring, one valid and one that validation would reject, are
  // fetched behind them. They complete with ABORTED only after the hold is
  // cleared and the cores have taken both waiting jobs.
  task hold_case_behind(int older_ring, int newer_ring, int abort_ring);
    string       what;
    tb_job       older;
    tb_job       newer;
    tb_job       marker;
    tb_job       ring_jobs[$];
    tb_job       job;
    logic [31:0] data;
    longint      at;
    longint      start;
    int          first_slot;
    what  = $sformatf("(c) ring %0d older, ring %0d newer, ring %0d behind and aborted",
                      older_ring, newer_ring, abort_ring);
    hold_begin(abort_ring);
    older = hold_job(1);
    hold_older(older, older_ring, marker);
    newer = hold_job(0);
    hold_newer(newer, newer_ring);
    first_slot = env.ring_prod[abort_ring];
    job        = hold_job(0, 1'b1);
    ring_jobs.push_back(job);
    env.submit(job, abort_ring, 1'b0);
    job        = rule_job(0, ALC_ST_BAD_LENGTH);
    job.inject = ALC_ST_ABORTED;
    ring_jobs.push_back(job);
    env.submit(job, abort_ring);
    env.wait_cycles(2000);
    env.axil.read(ring_reg(abort_ring, ALC_RING_CONS), data);
    if (ring_passed(abort_ring, first_slot, data) == 0) begin
      tb_error($sformatf("%s: ring %0d fetched nothing behind the two waiting jobs", what,
                         abort_ring));
    end
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons), 32'hFFFF);
    env.axil.read_check(ALC_REG_CORE_BUSY, 32'h0);

    env.axil.write(ring_reg(abort_ring, ALC_RING_CTRL), 32'h3);
    hold_quiet(hold_quiet_cycles, what);
    hold_check_busy(abort_ring, what);
    check_no_record(older, what);
    check_no_record(newer, what);
    foreach (ring_jobs[j]) check_no_record(ring_jobs[j], what);
    check_not_started(older, what);
    check_not_started(newer, what);

    env.axil.write(ALC_REG_CTRL, 32'h0);
    start = cif.cycle;
    hold_wait_irq(20_000, at);
    if (at < 0) begin
      tb_error($sformatf("%s: no ABORT_DONE within 20000 cycles of clearing DISPATCH_HOLD",
                         what));
    end else begin
      tb_info($sformatf("%s: ABORT_DONE %0d cycles after the hold was cleared", what,
                        at - start));
    end
    if (older.start_cycle < 0 || newer.start_cycle < 0) begin
      tb_error($sformatf("%s: ABORT_DONE before the cores took both waiting jobs", what));
    end
    hold_check_done(abort_ring, ring_jobs, first_slot, -1, what);
    if (ring_jobs[0].start_cycle >= 0) begin
      tb_info($sformatf("%s: the aborting ring's job was dispatched at cycle %0d", what,
                        ring_jobs[0].start_cycle));
    end
    hold_wait_record(older, 200_000, what);
    hold_wait_record(newer, 200_000, what);
    hold_reenable(abort_ring);
  endtask

  task test_abort_hold_order();
    program_dvb(0);
    program_large(1);
    stop_consumer();

    hold_case_older(2, 0);
    hold_case_older(1, 3);
    hold_case_newer(0, 2);
    hold_case_newer(3, 1);
    hold_case_behind(0, 1, 3);
    hold_case_behind(3, 0, 1);

    env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
    env.drain_records();
    restart_consumer();

    // every ring serves again
    for (int r = 0; r < ALC_NUM_RINGS; r++) env.submit(rule_job(0), r);
    env.wait_idle();
  endtask

  // ==========================================================================
  // Profile references end with validation
  // ==========================================================================

  // A job of the profile that decodes over several iterations
  function tb_job refs_job(int p);
    tb_job job;
    job            = env.new_job(p, env.profiles[p].n_couples);
    env.randomize_job(job);
    job.es_mode    = ALC_ES_OFF;
    job.iterations = 3;
    job.replicas   = 1;
    job.stim       = TB_STIM_NOISY;
    env.prepare(job);
    if (job.exp_status != ALC_ST_OK) begin
      tb_error($sformatf("refs job: model gives status %02h, expected OK", job.exp_status));
    end
    return job;
  endfunction

  function void refs_model_addr(chandle h, string field, longint unsigned addr);
    alc_dpi_desc_set(h, field, int'(addr[31:0]));
    alc_dpi_desc_set(h, {field, "_hi"}, int'(addr[63:32]));
  endfunction

  string refs_fields[$] = '{"status", "half_iters", "crc_pass", "enc_end_err", "chan_errors",
                           "crc_value"};

  // A second model context of the job under the given profile, with the
  // received values unpacked from the job's LLR stream (section 7.1), so
  // that the job decoded with another table can be compared.
  function chandle refs_model(tb_job job, tb_profile prof);
    chandle h;
    int     pos;
    h = alc_dpi_new();
    prof.apply(h, 1'b1);
    alc_dpi_desc_set(h, "n", job.n_couples);
    alc_dpi_desc_set(h, "profile", job.profile);
    alc_dpi_desc_set(h, "mask", job.mask);
    alc_dpi_desc_set(h, "iterations", job.iterations);
    alc_dpi_desc_set(h, "es_mode", job.es_mode);
    alc_dpi_desc_set(h, "llr_width", job.llr_width);
    alc_dpi_desc_set(h, "lsb_scale", job.lsb_scale);
    alc_dpi_desc_set(h, "replicas", job.replicas);
    alc_dpi_desc_set(h, "reenc_mode", job.reenc_mode);
    alc_dpi_desc_set(h, "tag", int'(job.tag));
    alc_dpi_desc_set(h, "addr_width", env.address_width);
    foreach (job.llr_addr[r]) refs_model_addr(h, $sformatf("llr_addr%0d", r), job.llr_addr[r]);
    refs_model_addr(h, "dec_addr", job.dec_addr);
    refs_model_addr(h, "code_addr", job.code_addr);
    if (alc_dpi_validate(h, env.max_couples) != ALC_ST_OK) begin
      tb_error($sformatf("tag %0h: the changed profile fails validation", job.tag));
      return h;
    end
    for (int r = 0; r < job.replicas; r++) begin
      pos = 0;
      for (int k = 0; k < job.n_couples; k++) begin
        for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
          int value;
          value = 0;
          if (prof.transmitted(job.mask, k, s)) begin
            for (int b = 0; b < job.llr_width; b++) begin
              int byte_value;
              byte_value = alc_dpi_stream_byte(job.h, r, (pos + b) / 8);
              value |= ((byte_value >> ((pos + b) % 8)) & 1) << b;
            end
            if (value >= (1 << (job.llr_width - 1))) value -= 1 << job.llr_width;
            pos += job.llr_width;
          end
          alc_dpi_llr_set(h, r, k, s, value);
        end
      end
    end
    alc_dpi_derm(h);
    void'(alc_dpi_decode(h));
    return h;
  endfunction

  // Extrinsics, decisions and record fields that differ between two
  // model contexts of one job
  function int refs_differences(tb_job job, chandle a, chandle b);
    int count;
    count = 0;
    for (int hi = 1; hi <= 2 * job.iterations; hi++) begin
      for (int k = 0; k < job.n_couples; k++) begin
        if (alc_dpi_dec(a, hi, k) != alc_dpi_dec(b, hi, k)) count++;
        for (int l = 0; l < 3; l++) begin
          if (alc_dpi_ext(a, hi, k, l) != alc_dpi_ext(b, hi, k, l)) count++;
        end
      end
    end
    foreach (refs_fields[i]) begin
      if (alc_dpi_result(a, refs_fields[i]) != alc_dpi_result(b, refs_fields[i])) count++;
    end
    return count;
  endfunction

  // The first table word whose change alters the job's decode in the model:
  // SCALE0 (iterations 0 to 3), then the Y taps in CODE.
  task refs_pick_word(input tb_job job, input int p, output tb_profile prof_new,
                      output logic [15:0] offset, output logic [31:0] old_value,
                      output logic [31:0] new_value);
    chandle      h_old;
    tb_profile   base;
    logic [15:0] offsets_old[$];
    logic [15:0] offsets_new[$];
    logic [31:0] values_old[$];
    logic [31:0] values_new[$];
    base  = env.profiles[p];
    h_old = refs_model(job, base);
    if (refs_differences(job, h_old, job.h) != 0) begin
      tb_error($sformatf("tag %0h: the model rebuilt from the LLR stream differs", job.tag));
    end
    for (int candidate = 0; candidate < 2; candidate++) begin
      chandle h_new;
      int     diffs;
      prof_new = new base;
      if (candidate == 0) begin
        for (int i = 0; i < 4; i++) prof_new.scale[i] = (env.profiles[p].scale[i] == 6) ? 20 : 6;
      end else begin
        prof_new.y_taps = env.profiles[p].y_taps ^ 'b0110;
      end
      h_new = refs_model(job, prof_new);
      diffs = refs_differences(job, h_old, h_new);
      alc_dpi_free(h_new);
      tb_info($sformatf("tag %0h: table change %0d alters %0d model values", job.tag, candidate,
                        diffs));
      if (diffs > 0) break;
      if (candidate == 1) tb_error("no table change alters the decode of the job");
    end
    alc_dpi_free(h_old);
    env.profiles[p].table_words(offsets_old, values_old);
    prof_new.table_words(offsets_new, values_new);
    offset = 16'hFFFF;
    foreach (values_old[i]) begin
      if (values_old[i] != values_new[i]) begin
        offset    = offsets_old[i];
        old_value = values_old[i];
        new_value = values_new[i];
        break;
      end
    end
    if (offset == 16'hFFFF) tb_error("the changed profile has the same table words");
    tb_info($sformatf("profile %0d word %h: %h to %h", p, offset, old_value, new_value));
  endtask

  // Reads STATUS of the profile back to back from the doorbell on, until
  // REFS shows the validation's reference. If it does, the profile is
  // disabled and a table word written at once. When STATUS still shows
  // the reference after the write, the write fell inside it and must be
  // refused with SLVERR.
  task refs_window(int p, logic [15:0] offset, logic [31:0] old_value,
                   logic [31:0] new_value, output bit caught);
    tb_job       job;
    logic [31:0] status;
    logic [31:0] after;
    int          reads;
    int          resp;
    bit          seen;
    longint      seen_cycle;
    caught = 1'b0;
    env.axil.delay_pct = 0;
    for (int attempt = 0; attempt < 6 && !caught; attempt++) begin
      job = refs_job(p);
      env.submit(job, 2);
      seen  = 1'b0;
      reads = 0;
      while (!seen && reads < 400) begin
        env.axil.read(prof_reg(p, ALC_PROF_STATUS), status);
        reads++;
        if (status[15:8] != 0) seen = 1'b1;
      end
      if (!seen) begin
        tb_info($sformatf("attempt %0d: REFS of profile %0d never read non-zero in %0d reads",
                          attempt, p, reads));
      end else begin
        seen_cycle = cif.cycle;
        if (status != 32'h0000_0103) begin
          tb_error($sformatf({"profile %0d STATUS reads %h during one validation, expected",
                              " 00000103"}, p, status));
        end
        env.axil.write(prof_reg(p, ALC_PROF_CTRL), 32'h0);
        env.prof_enabled[p] = 1'b0;
        env.axil.write_raw(prof_reg(p, offset), new_value, 4'hF, resp);
        env.axil.read(prof_reg(p, ALC_PROF_STATUS), after);
        tb_info($sformatf({"attempt %0d: REFS seen at cycle %0d after %0d reads, table write",
                           " BRESP %0d, STATUS %h at cycle %0d"}, attempt, seen_cycle, reads,
                          resp, after, cif.cycle));
        if (after[15:8] != 0) begin
          caught = 1'b1;
          if (after[1:0] != 2'b10) begin
            tb_error($sformatf("profile %0d STATUS %h: disabled and referenced, expected LOCKED",
                               p, after));
          end
          if (resp != 2) begin
            tb_error($sformatf("table write while REFS reads %0d: BRESP %0d, expected SLVERR",
                               after[15:8], resp));
          end
          env.axil.read_check(prof_reg(p, offset), old_value);
        end
        poll(prof_reg(p, ALC_PROF_STATUS), 32'hFFFF_FFFF, 32'h0, 400, status);
        if (resp == 0) env.axil.write(prof_reg(p, offset), old_value);
        env.axil.read_check(prof_reg(p, offset), old_value);
        set_profile_enable(p, 1'b1);
      end
      // the job took the profile while it was enabled and decodes with it
      hold_wait_record(job, 200_000, "REFS window");
    end
    env.axil.delay_pct = 30;
  endtask

  task test_profile_refs_wait();
    int          p;
    tb_profile   prof_new;
    tb_job       waiting;
    tb_job       marker;
    tb_job       late;
    logic [15:0] offset;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] status;
    int          reads;
    int          max_refs;
    int          held_reads;
    bit          released;
    bit          caught;
    string       seen_text;
    p = 2;
    program_dvb(0);
    program_dvb(p);
    stop_consumer();

    // the table word to change, and a model check that it alters the decode
    waiting = refs_job(p);
    refs_pick_word(waiting, p, prof_new, offset, old_value, new_value);

    // A write while a validation holds the reference is refused.
    refs_window(p, offset, old_value, new_value, caught);
    if (!caught) begin
      tb_info({"the reference of a validation was not caught through register reads, so the",
               " SLVERR of a table write while REFS is not zero is not checked"});
    end

    // Under DISPATCH_HOLD the job is validated and waits. A rejection behind
    // it in its ring shows that its validation has ended.
    env.axil.write(ALC_REG_CTRL, 32'h1);
    marker = rule_job(0, ALC_ST_BAD_LENGTH);
    env.axil.delay_pct = 0;
    env.submit(waiting, 1, 1'b0);
    env.submit(marker, 1);
    reads      = 0;
    held_reads = 0;
    max_refs   = 0;
    released   = 1'b0;
    while (!released && reads < 400) begin
      env.axil.read(prof_reg(p, ALC_PROF_STATUS), status);
      reads++;
      if (int'(status[15:8]) > max_refs) max_refs = int'(status[15:8]);
      if (status[15:8] != 0) held_reads++;
      if (max_refs > 0 && status[15:8] == 0) released = 1'b1;
    end
    env.axil.delay_pct = 30;
    seen_text = released ? "released" : "no release seen";
    tb_info($sformatf({"validation under DISPATCH_HOLD: REFS up to %0d in %0d reads, %s",
                       " after %0d reads"}, max_refs, held_reads, seen_text, reads));
    if (max_refs > 1) tb_error($sformatf("REFS reached %0d with one descriptor", max_refs));
    wait_records(1);
    env.drain_records();
    if (env.sb.jobs.exists(marker.tag)) tb_error("rejection behind the waiting job: no record");
    check_no_record(waiting, "validated under DISPATCH_HOLD");
    check_not_started(waiting, "validated under DISPATCH_HOLD");

    // a waiting job holds no reference
    env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0000_0003);

    // disabled and unreferenced, so the tables unlock
    set_profile_enable(p, 1'b0);
    env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0000_0000);

    // a descriptor validated after the disable is rejected, under the hold
    late = rule_job(p, ALC_ST_PROFILE_DISABLED);
    env.submit(late, 2);
    wait_records(1);
    env.drain_records();
    if (env.sb.jobs.exists(late.tag)) tb_error("descriptor after the disable: no record");
    env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0000_0000);

    // the table write is taken and changes only later jobs
    env.axil.write(prof_reg(p, offset), new_value);
    env.axil.read_check(prof_reg(p, offset), new_value);
    env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0000_0000);
    check_no_record(waiting, "after the table write");
    check_not_started(waiting, "after the table write");

    // The waiting job decodes as the model does with the old profile, and a
    // descriptor submitted now is rejected too.
    env.axil.write(ALC_REG_CTRL, 32'h0);
    late = rule_job(p, ALC_ST_PROFILE_DISABLED);
    env.submit(late, 0);
    hold_wait_record(waiting, 200_000, "waiting job after the table write");
    hold_wait_record(late, 20_000, "descriptor after the hold");
    if (waiting.start_cycle < 0) tb_error("the waiting job was never dispatched");

    // The new word is in use: a job of the re-enabled profile decodes as
    // the model does with the changed table.
    env.profiles[p] = prof_new;
    set_profile_enable(p, 1'b1);
    env.axil.read_check(prof_reg(p, ALC_PROF_STATUS), 32'h0000_0003);
    late = refs_job(p);
    env.submit(late, 3);
    hold_wait_record(late, 200_000, "job of the changed profile");
    restart_consumer();
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "regs_reserved": begin
        start();
        test_regs_reserved();
        stop();
      end
      "regs_index_wrap": begin
        start();
        test_regs_index_wrap();
        stop();
      end
      "regs_irq_latency": begin
        start();
        test_regs_irq_latency();
        stop();
      end
      "regs_abort_idle": begin
        start();
        test_regs_abort_idle();
        stop();
      end
      "dispatch_wait": begin
        start();
        test_dispatch_wait();
        stop();
      end
      "addr_stream_end": begin
        start();
        test_addr_stream_end();
        stop();
      end
      "abort_hold_order": begin
        start();
        test_abort_hold_order();
        stop();
      end
      "profile_refs_wait": begin
        start();
        test_profile_refs_wait();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
