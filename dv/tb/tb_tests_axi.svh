// ============================================================================
// tb_tests_axi.svh : memory port, bus error and ring edge tests
// ============================================================================

// ============================================================================
// Ring and placement helpers
// ============================================================================

function logic [15:0] ring_block(int r);
  return ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
endfunction

// The ring is disabled first, because base and size writes to an enabled
// ring are refused. The base goes in with random low bits, which must read
// as zero and never reach an address.
task set_ring(int r, longint unsigned base, int log2_entries);
  logic [31:0] data;
  env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'd0);
  poll(ring_block(r) + ALC_RING_STATUS, 32'h8, 32'h0, 400, data);
  env.ring_base[r] = base;
  env.ring_log2[r] = log2_entries;
  env.ring_prod[r] = 0;
  if (env.ring_region[r] != null) env.mem.remove_region(env.ring_region[r]);
  env.ring_region[r] = new($sformatf("ring %0d", r), base, 64 * (longint'(1) << log2_entries),
                           1'b1, 1'b0);
  env.mem.add_region(env.ring_region[r]);
  env.axil.write(ring_block(r) + ALC_RING_BASE_LO, base[31:0] | 32'($urandom_range(63, 0)));
  env.axil.write(ring_block(r) + ALC_RING_BASE_HI, 32'(base[47:32]));
  env.axil.write(ring_block(r) + ALC_RING_SIZE, 32'(log2_entries));
  env.axil.read_check(ring_block(r) + ALC_RING_BASE_LO, base[31:0] & 32'hFFFF_FFC0);
  env.axil.read_check(ring_block(r) + ALC_RING_BASE_HI, 32'(base[47:32]));
  env.axil.read_check(ring_block(r) + ALC_RING_PROD, 32'd0);
  env.axil.read_check(ring_block(r) + ALC_RING_CONS, 32'd0);
  env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'd1);
endtask

// Only called with every record consumed. Low base bits as for set_ring.
task set_cring(longint unsigned base, int log2_entries);
  env.drain_lock.get();
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd0);
  env.cring_base = base;
  env.cring_log2 = log2_entries;
  env.cring_cons = 0;
  if (env.cring_region != null) env.mem.remove_region(env.cring_region);
  env.cring_region = new("completion ring", base, 16 * (longint'(1) << log2_entries), 1'b0,
                         1'b1);
  env.mem.add_region(env.cring_region);
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, base[31:0] | 32'($urandom_range(15, 0)));
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(base[47:32]));
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'(log2_entries));
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, base[31:0] & 32'hFFFF_FFF0);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd0);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_CONS, 32'd0);
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd1);
  env.drain_lock.put();
endtask

// Start of a buffer that begins the given number of beats before a 4 KB
// boundary above the allocation cursor.
function longint unsigned place_before_page(int bytes, int beats_before);
  longint unsigned page;
  longint unsigned addr;
  page       = ((env.cursor + 64'hFFF) & ~64'hFFF) + 64'h1000;
  addr       = page - 16 * beats_before;
  env.cursor = addr + ((bytes + 15) / 16) * 16 + 64;
  return addr;
endfunction

// Output buffers straddle a 4 KB boundary, so each output takes at least
// two bursts.
function void prepare_straddled(tb_job job, int dec_before, int code_before);
  int stream_guess;
  stream_guess = (6 * job.n_couples * 8 + 127) / 128 * 16;
  foreach (job.llr_addr[r]) job.llr_addr[r] = (r < job.replicas) ? env.alloc(stream_guess) : 0;
  job.dec_addr  = place_before_page((2 * job.n_couples + 127) / 128 * 16, dec_before);
  job.code_addr = (job.reenc_mode != ALC_REENC_OFF) ?
                  place_before_page((6 * job.n_couples + 127) / 128 * 16, code_before) : 0;
  env.prepare(job, 1'b1);
endfunction

function tb_region beat_region(string name, longint unsigned addr);
  tb_region region;
  region = new(name, addr, 16, 1'b0, 1'b0);
  return region;
endfunction

function bit is_queue_region(tb_region region);
  if (region == env.cring_region) return 1'b1;
  foreach (env.ring_region[r]) if (region == env.ring_region[r]) return 1'b1;
  return 1'b0;
endfunction

// ============================================================================
// Client ID monitor
// ============================================================================

int ring_ar_count[ALC_NUM_RINGS][ALC_MAX_BEATS];

// Descriptor reads and record writes carry ID 0, every core burst 1 + c.
task id_monitor();
  tb_region region;
  forever begin
    @(posedge cif.clk_i);
    if (!cif.rst_n) continue;
    if (env.mem.vif.arvalid && env.mem.vif.arready) begin
      region = env.mem.find_region(longint'(env.mem.vif.araddr));
      if (region != null && is_queue_region(region) != (env.mem.vif.arid == 0)) begin
        tb_error($sformatf("AR id %0d reads %s", env.mem.vif.arid, region.name));
      end
      foreach (env.ring_region[r]) begin
        if (region == env.ring_region[r]) ring_ar_count[r][env.mem.vif.arlen[3:0]]++;
      end
      if (env.mem.vif.arid > env.num_cores) begin
        tb_error($sformatf("AR id %0d with %0d cores", env.mem.vif.arid, env.num_cores));
      end
    end
    if (env.mem.vif.awvalid && env.mem.vif.awready) begin
      region = env.mem.find_region(longint'(env.mem.vif.awaddr));
      if (region != null && is_queue_region(region) != (env.mem.vif.awid == 0)) begin
        tb_error($sformatf("AW id %0d writes %s", env.mem.vif.awid, region.name));
      end
      if (env.mem.vif.awid > env.num_cores) begin
        tb_error($sformatf("AW id %0d with %0d cores", env.mem.vif.awid, env.num_cores));
      end
    end
  end
endtask

function void report_descriptor_bursts();
  for (int r = 0; r < ALC_NUM_RINGS; r++) begin
    string line;
    line = "";
    for (int b = 0; b < ALC_MAX_BEATS; b++) begin
      if (ring_ar_count[r][b] == 0) continue;
      line = {line, $sformatf(" %0dx%0d", ring_ar_count[r][b], b + 1)};
    end
    tb_info($sformatf("ring %0d descriptor bursts (count x beats):%s", r, line));
  end
endfunction

// Every descriptor burst of the ring must have returned in full.
function void check_ring_reads_done(int r, string when);
  if (env.ring_region[r].read_bytes != env.ring_region[r].requested_bytes) begin
    tb_error($sformatf("ring %0d %s with %0d of %0d descriptor bytes returned", r, when,
                       env.ring_region[r].read_bytes, env.ring_region[r].requested_bytes));
  end
endfunction

function tb_job axi_short_job(int p, int n);
  tb_job job;
  job = env.new_job(p, n);
  env.randomize_job(job);
  job.iterations = $urandom_range(2, 1);
  if (job.es_mode >= ALC_ES_CRC && job.prof.crc_len == 0) job.es_mode = ALC_ES_OFF;
  return job;
endfunction

// ============================================================================
// Descriptor read errors by beat
// ============================================================================

// Each case queues several descriptors on one ring behind a single doorbell
// and fails one beat of one of them. Descriptors before it complete, the
// failed one completes with TAG zero, and those after it get no record.
// With refetch set, the descriptors after the failed one stay in the ring
// and are fetched again once the ring is disabled and enabled.
task desc_err_case(int r, int count, int failed, int beat, int resp, bit refetch);
  tb_job       jobs[$];
  logic [31:0] data;
  int          slot;
  int          entries;
  entries = 1 << env.ring_log2[r];
  env.mem.err_resp = resp;
  env.axil.write(ALC_REG_ERR_STATUS, 32'h1);

  for (int j = 0; j < count; j++) begin
    tb_job job;
    job            = axi_short_job(0, 48);
    job.iterations = 1;
    env.prepare(job);
    jobs.push_back(job);
    env.submit(job, r, 1'b0);
  end
  slot = jobs[failed].slot;
  env.mem.err_read_beat.push_back(beat_region($sformatf("ring %0d slot %0d beat %0d", r, slot,
                                                        beat),
                                              env.ring_base[r] + 64 * slot + 16 * beat));
  jobs[failed].inject = ALC_ST_DESC_READ_ERR;
  if (!refetch) for (int j = failed + 1; j < jobs.size(); j++) env.sb.forget(jobs[j]);
  for (int j = 0; j < 2; j++) begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, (r + 1) % ALC_NUM_RINGS);
  end
  env.ring_doorbell(r);
  if (refetch) begin
    poll(ALC_REG_ERR_STATUS, 32'h1, 32'h1, 4000, data);
    poll(ring_block(r) + ALC_RING_STATUS, 32'hB, 32'h2, 400, data);
    env.wait_cycles(1000);
  end else begin
    env.wait_idle(200_000);
  end

  env.axil.read_check(ring_block(r) + ALC_RING_STATUS, 32'h2, 32'h3);
  env.axil.read_check(ring_block(r) + ALC_RING_CONS, 32'((slot + 1) % entries));
  env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_2001, 32'h0000_FF01);
  env.axil.read_check(ALC_REG_ERR_INFO, {14'd0, 2'(r), 16'(slot)});
  env.axil.read_check(ALC_REG_ERR_TAG, 32'd0);
  tb_info($sformatf("ring %0d slot %0d beat %0d response %0d: halted after %0d of %0d", r, slot,
                    beat, resp, failed + 1, count));

  // disabled, wound back past the dropped descriptors unless they are to
  // be fetched again, and enabled
  env.mem.err_read_beat.delete();
  env.mem.err_resp = 2;
  env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'd0);
  poll(ring_block(r) + ALC_RING_STATUS, 32'hF, 32'h0, 400, data);
  env.axil.read_check(ring_block(r) + ALC_RING_CONS, 32'((slot + 1) % entries));
  if (!refetch) begin
    env.ring_prod[r] = (slot + 1) % entries;
    env.ring_doorbell(r);
  end
  env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'd1);
  if (refetch) env.wait_idle(200_000);
endtask

task test_axi_desc_err();
  tb_profile prof;
  int        cases[8][5];
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  fork
    id_monitor();
  join_none

  // ring, descriptors, failed one, beat, response
  cases = '{'{0, 1, 0, 0, 2}, '{1, 4, 1, 1, 3}, '{2, 4, 3, 3, 2}, '{3, 3, 1, 2, 3},
            '{1, 6, 5, 3, 2}, '{0, 5, 2, 0, 3}, '{2, 7, 0, 2, 3}, '{3, 8, 6, 1, 2}};
  foreach (cases[c]) desc_err_case(cases[c][0], cases[c][1], cases[c][2], cases[c][3],
                                   cases[c][4], c % 2);

  // failures at the last slot of the ring and at slot 0 after its wrap
  for (int k = 0; k < 4; k++) begin
    int r;
    int left;
    r = k;
    while (((1 << env.ring_log2[r]) - env.ring_prod[r]) > 6) begin
      tb_job job;
      job = axi_short_job(0, 48);
      env.prepare(job);
      env.submit(job, r);
    end
    env.wait_idle();
    left = (1 << env.ring_log2[r]) - env.ring_prod[r];
    desc_err_case(r, left + 2, left - 1 + k % 2, k, 2 + k / 2, k < 2);
  end

  for (int j = 0; j < 8; j++) begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, j % ALC_NUM_RINGS);
  end
  env.wait_idle();
  report_descriptor_bursts();
endtask

// ============================================================================
// LLR read errors by beat
// ============================================================================

// One failed beat in a stream of many bursts, at its first, a middle or its
// last beat, on any replica. A clean job follows each on the same ring.
task test_axi_llr_err();
  tb_profile prof;
  int        large_n;
  int        cases[8][4];
  tb_job     first_failed;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  prof = new();
  prof.set_random(env.max_couples, env.max_couples);
  env.program_profile(1, prof);
  large_n = prof.n_couples;
  fork
    id_monitor();
  join_none

  // replicas, failed replica (replicas for all), position 0 first 1 middle 2 last, response
  cases = '{'{1, 0, 0, 2}, '{1, 0, 1, 3}, '{1, 0, 2, 2}, '{3, 2, 2, 3}, '{2, 1, 0, 2},
            '{4, 3, 1, 2}, '{4, 4, 2, 3}, '{2, 0, 2, 3}};
  foreach (cases[c]) begin
    tb_job job;
    int    beats;
    int    p;
    p              = (c % 2 == 0) ? 1 : 0;
    job            = axi_short_job(p, (p == 1) ? large_n : 48);
    job.replicas   = cases[c][0];
    job.llr_width  = 8;
    job.lsb_scale  = 2;
    // A mask that transmits nothing gives a stream of zero beats, with no beat to fail.
    while (job.sends_nothing()) job.mask = $urandom_range(ALC_NUM_MASKS - 1, 0);
    env.prepare(job);
    beats = (job.stream_bytes + 15) / 16;
    for (int r = 0; r < job.replicas; r++) begin
      int beat;
      if (cases[c][1] != job.replicas && cases[c][1] != r) continue;
      case (cases[c][2])
        0: beat = 0;
        1: beat = beats / 2;
        default: beat = beats - 1;
      endcase
      env.mem.err_read_beat.push_back(beat_region($sformatf("tag %0h replica %0d beat %0d",
                                                            job.tag, r, beat),
                                                  job.llr_addr[r] + 16 * beat));
    end
    job.inject = ALC_ST_LLR_READ_ERR;
    env.mem.err_resp = cases[c][3];
    env.submit(job, c % ALC_NUM_RINGS);
    if (c == 0) first_failed = job;
    tb_info($sformatf("case %0d: %0d beats per replica, %s", c, beats, job.describe()));

    job = axi_short_job(p, (p == 1) ? large_n : 48);
    env.prepare(job);
    env.submit(job, c % ALC_NUM_RINGS);
    env.wait_idle(400_000);
    env.mem.err_read_beat.delete();
  end
  env.mem.err_resp = 2;
  if (env.mem.rd_err_beats == 0) tb_error("no read beat carried an error response");

  // the first error record stays captured, the later ones set OVERFLOW
  env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0000_2103, 32'h0000_FF03);
  env.axil.read_check(ALC_REG_ERR_INFO, {14'd0, 2'(first_failed.ring), 16'(first_failed.slot)});
  env.axil.read_check(ALC_REG_ERR_TAG, first_failed.tag);
endtask

// ============================================================================
// Output write errors by burst
// ============================================================================

// The memory keeps the data of a failed burst, so the scoreboard checks both
// outputs in full and counts every beat exactly once.
task test_axi_wr_err();
  tb_profile prof;
  int        large_n;
  int        cases[8][4];
  int        failed_before;
  prof = new();
  do prof.set_random(env.max_couples, env.max_couples); while (prof.crc_len == 0);
  env.program_profile(1, prof);
  large_n = prof.n_couples;
  env.mem.keep_failed = 1'b1;
  fork
    id_monitor();
  join_none

  // output 0 decisions 1 code 2 both, position 0 first 1 middle 2 last, response, re-encoding
  cases = '{'{0, 0, 2, 1}, '{0, 2, 3, 2}, '{1, 0, 3, 1}, '{1, 1, 2, 1}, '{1, 2, 2, 2},
            '{2, 1, 3, 1}, '{0, 1, 2, 0}, '{1, 2, 3, 1}};
  foreach (cases[c]) begin
    tb_job           job;
    longint unsigned bases[$];
    int              sizes[$];
    failed_before  = env.mem.w_failed.size();
    job            = axi_short_job(1, large_n);
    job.reenc_mode = cases[c][3];
    // A punctured codeword of a mask that transmits nothing has zero beats, none to fail.
    while (job.reenc_mode == ALC_REENC_PUNCTURE && job.sends_nothing()) begin
      job.mask = $urandom_range(ALC_NUM_MASKS - 1, 0);
    end
    env.mem.err_resp = cases[c][2];
    prepare_straddled(job, 1 + c % 5, 2 + c % 7);
    if (cases[c][0] != 1) begin
      bases.push_back(job.dec_addr);
      sizes.push_back(job.dec_bytes);
    end
    if (cases[c][0] != 0) begin
      bases.push_back(job.code_addr);
      sizes.push_back(job.code_bytes);
    end
    foreach (bases[i]) begin
      int beats;
      int beat;
      beats = sizes[i] / 16;
      case (cases[c][1])
        0: beat = 0;
        1: beat = beats / 2;
        default: beat = beats - 1;
      endcase
      env.mem.err_write.push_back(beat_region($sformatf("tag %0h output beat %0d", job.tag,
                                                        beat), bases[i] + 16 * beat));
    end
    job.inject = ALC_ST_WRITE_ERR;
    env.submit(job, c % ALC_NUM_RINGS);
    tb_info($sformatf("case %0d: %0d decision and %0d code bytes, %s", c, job.dec_bytes,
                      job.code_bytes, job.describe()));

    job = axi_short_job(1, large_n);
    env.prepare(job);
    env.submit(job, c % ALC_NUM_RINGS);
    env.wait_idle(400_000);
    if (env.mem.w_failed.size() - failed_before != bases.size()) begin
      tb_error($sformatf("case %0d: %0d write bursts failed, expected %0d", c,
                         env.mem.w_failed.size() - failed_before, bases.size()));
    end
    env.mem.err_write.delete();
  end
  env.mem.err_resp    = 2;
  env.mem.keep_failed = 1'b0;
endtask

// ============================================================================
// Record write errors across the completion ring wrap
// ============================================================================

// A four-entry completion ring fails the record at its last slot. A first
// retry fails again, the second lands at the same slot, and the records
// behind it follow in order until the ring is full.
task test_axi_cwerr_wrap();
  tb_profile       prof;
  tb_region        region;
  logic [31:0]     data;
  logic [31:0]     failed_tag;
  int              written;
  longint unsigned slot3;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  stop_consumer();
  set_cring(env.alloc(16 * 4), 2);
  fork
    id_monitor();
  join_none

  // two records consumed, so the next ones run over the wrap
  for (int j = 0; j < 2; j++) begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, 0);
  end
  poll(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'hFFFF, 32'd2, 4000, data);
  env.drain_records();

  slot3  = env.cring_base + 16 * 3;
  region = beat_region("completion slot 3", slot3);
  env.mem.err_write.push_back(region);
  env.mem.err_resp = 3;
  for (int j = 0; j < 4; j++) begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, j % 2);
  end
  poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 4000, data);
  if (data[15:0] != 16'd3) tb_error($sformatf("CWERR_SLOT reads %h, expected slot 3", data));
  env.axil.read(ALC_REG_CWERR_TAG, failed_tag);
  if (!env.sb.jobs.exists(failed_tag)) begin
    tb_error($sformatf("CWERR_TAG %h names no job in flight", failed_tag));
  end
  env.axil.read_check(ALC_REG_STATUS, 32'h4, 32'h4);
  env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h8, 32'h8);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd3);

  // nothing more is written while the error is pending
  written = env.cring_region.write_bytes;
  env.wait_cycles(3000);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd3);
  if (env.cring_region.write_bytes != written) begin
    tb_error($sformatf("%0d record bytes written with CWERR pending",
                       env.cring_region.write_bytes - written));
  end

  // the first retry fails again
  env.axil.write(ALC_REG_IRQ_STATUS, 32'h8);
  env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
  poll(ALC_REG_IRQ_STATUS, 32'h8, 32'h8, 4000, data);
  env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h8000_0003, 32'h8000_FFFF);
  env.axil.read_check(ALC_REG_CWERR_TAG, failed_tag);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd3);
  if (env.cring_region.write_bytes != written + 16) begin
    tb_error($sformatf("retry wrote %0d record bytes, expected 16",
                       env.cring_region.write_bytes - written));
  end

  // the second lands at slot 3, then one more fills the ring
  env.mem.err_write.delete();
  env.mem.err_resp = 2;
  env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
  poll(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1, 4000, data);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd1);
  env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
  env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h4);
  if (env.mem.peek32(slot3) != failed_tag) begin
    tb_error($sformatf("slot 3 holds tag %h after the retry, expected %h", env.mem.peek32(slot3),
                       failed_tag));
  end
  env.wait_cycles(2000);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd1);
  fork
    env.consumer();
  join_none
  env.wait_idle();
endtask

// ============================================================================
// Long stalls, held write responses and interleaved read data
// ============================================================================

// Written data appears only with its write response, so a record read
// before its own response, or handed over before those of its outputs,
// shows old memory.
task test_axi_stall();
  env.mem.set_random(60, 25, 300);
  env.mem.stall_max    = 600;
  env.mem.stall_permil = 4;
  env.mem.b_hold       = ALC_MAX_WR_OUT;
  env.mem.b_hold_max   = 3000;
  env.mem.interleave   = 1'b1;
  env.mem.commit_at_b  = 1'b1;
  env.axil.delay_pct   = 50;
  fork
    id_monitor();
  join_none
  random_batches(2, 3 * env.num_cores, 6);
  tb_info($sformatf("peak %0d reads and %0d writes outstanding, %0d beats inside other bursts",
                    env.mem.rd_peak, env.mem.wr_peak, env.mem.rd_mixed_beats));
  if (env.mem.rd_mixed_beats == 0) tb_error("no read beat was placed inside another burst");
endtask

// ============================================================================
// Smallest rings
// ============================================================================

// Every ring holds one descriptor and the completion ring one record, so
// every index wraps at each entry. The consumer then stops while the four
// rings keep their jobs queued, and the full completion ring must hold the
// rest back until it restarts.
task test_axi_rings_small();
  tb_profile   prof;
  logic [31:0] data;
  int          written;
  int          jobs_per_ring;
  int          submitted;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  prof = new();
  prof.set_random($urandom_range(200, 48), env.max_couples);
  env.program_profile(1, prof);
  stop_consumer();
  fork
    id_monitor();
  join_none
  for (int r = 0; r < ALC_NUM_RINGS; r++) set_ring(r, (env.alloc(64 * 3) + 64) & ~64'd63, 1);

  // Size 0 rings. Ring 0 fetches nothing after a doorbell, and the record of
  // a ring 1 job waits on a completion ring that reads full until it is
  // given one entry.
  set_ring(0, (env.alloc(64 * 2) + 64) & ~64'd63, 0);
  env.axil.write(ring_block(0) + ALC_RING_PROD, 32'd1);
  set_cring(env.alloc(16 * 2), 0);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1);
  begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, 1);
  end
  env.wait_cycles(4000);
  if (env.ring_region[0].requested_bytes != 0) tb_error("ring 0 of size 0 fetched a descriptor");
  if (env.cring_region.write_bytes != 0) tb_error("record written into a size 0 completion ring");
  set_cring(env.alloc(16 * 2), 1);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h0, 32'h1);
  fork
    env.consumer();
  join_none
  env.wait_idle();

  // base and size of the enabled completion ring are refused
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'd3, 2);
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, env.cring_base[31:0] ^ 32'h100, 2);
  env.axil.write(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(env.cring_base[47:32]) ^ 32'h1, 2);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_SIZE, 32'd1, 32'hF);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_BASE_LO, env.cring_base[31:0]);
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_BASE_HI, 32'(env.cring_base[47:32]));
  env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
  set_ring(0, (env.alloc(64 * 3) + 64) & ~64'd63, 1);

  jobs_per_ring = 6;
  for (int phase = 0; phase < 2; phase++) begin
    submitted = 0;
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      fork
        automatic int ring = r;
        automatic int round = phase;
        begin
          tb_seed_process($sformatf("submitter %0d phase %0d", ring, round));
          for (int j = 0; j < jobs_per_ring; j++) begin
            tb_job job;
            int    p;
            p   = (j % 3 == 2) ? 1 : 0;
            job = axi_short_job(p, env.profiles[p].n_couples);
            env.prepare(job);
            env.submit(job, ring);
          end
          submitted++;
        end
      join_none
    end
    if (phase == 0) begin
      wait (submitted == ALC_NUM_RINGS);
      env.wait_idle();
      continue;
    end

    // consumer stopped with the rings loaded
    env.wait_cycles(500);
    env.consumer_run = 1'b0;
    env.drain_lock.get();
    env.drain_lock.put();
    written = env.cring_region.write_bytes;
    poll(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1, 4000, data);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'((env.cring_cons + 1) % 2));
    env.wait_cycles(4000);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'((env.cring_cons + 1) % 2));
    if (env.cring_region.write_bytes > written + 16) begin
      tb_error($sformatf("%0d record bytes written into a full completion ring",
                         env.cring_region.write_bytes - written - 16));
    end
    fork
      env.consumer();
    join_none
    wait (submitted == ALC_NUM_RINGS);
    env.wait_idle();
  end
endtask

// ============================================================================
// Largest rings and buffers at the address edges
// ============================================================================

// Rings 1 and 3 and the completion ring take the largest size, placed just
// below the top of the 40-bit space. Rings 0 and 2 start just before a 4 KB
// boundary. Job buffers at N = 48 and N = MAX_COUPLES straddle page
// boundaries at every beat offset, and the last job ends at the top of the
// space.
task test_axi_rings_large();
  tb_profile       prof;
  longint unsigned top;
  top = longint'(1) << env.address_width;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  prof = new();
  prof.set_random(env.max_couples, env.max_couples);
  env.program_profile(1, prof);
  stop_consumer();
  set_ring(1, top - 64'h40_0000, 15);
  set_ring(3, top - 64'h60_0000, 15);
  set_cring(top - 64'h68_0000, 15);
  env.cursor = 64'h81_2345_6000;
  set_ring(0, place_before_page(64 * 16, 4), 4);
  set_ring(2, place_before_page(64 * 16, 12), 4);
  fork
    id_monitor();
    env.consumer();
  join_none

  for (int j = 0; j < 24; j++) begin
    tb_job           job;
    int              p;
    longint unsigned llr_bytes;
    p              = j % 2;
    job            = axi_short_job(p, env.profiles[p].n_couples);
    job.reenc_mode = (j % 3 == 0) ? ALC_REENC_MOTHER : job.reenc_mode;
    if (j == 23) begin
      // decisions end at the top of the space
      job.replicas    = 2;
      job.reenc_mode  = ALC_REENC_MOTHER;
      llr_bytes       = (6 * job.n_couples * 8 + 127) / 128 * 16;
      job.dec_addr    = top - (2 * job.n_couples + 127) / 128 * 16;
      job.code_addr   = job.dec_addr - (6 * job.n_couples + 127) / 128 * 16 - 64;
      job.llr_addr[0] = env.alloc(int'(llr_bytes));
      job.llr_addr[1] = job.code_addr - 64 - llr_bytes;
      job.llr_addr[2] = 0;
      job.llr_addr[3] = 0;
      env.prepare(job, 1'b1);
    end else begin
      for (int r = 0; r < ALC_MAX_REPLICAS; r++) begin
        job.llr_addr[r] = (r < job.replicas) ?
                          place_before_page(6 * job.n_couples, 1 + (j + 5 * r) % 16) : 0;
      end
      job.dec_addr  = place_before_page((2 * job.n_couples + 127) / 128 * 16, 1 + j % 16);
      job.code_addr = (job.reenc_mode != ALC_REENC_OFF) ?
                      place_before_page((6 * job.n_couples + 127) / 128 * 16, 16 - j % 16) : 0;
      env.prepare(job, 1'b1);
    end
    env.submit(job, j % ALC_NUM_RINGS);
  end
  env.wait_idle();
  report_descriptor_bursts();
endtask

// ============================================================================
// Descriptor reads outstanding at disable and abort
// ============================================================================

// A slow memory keeps the descriptor reads in flight while ring 1 is
// disabled and ring 2 is aborted. Their data is dropped, CONS stays, the
// base and size are refused until the reads are back, and the ring fetches
// the same descriptors again once it is enabled. One beat of the first
// dropped descriptor carries SLVERR, which must neither halt the ring nor
// give a record, because its data is dropped.
task test_axi_desc_drop();
  tb_profile   prof;
  logic [31:0] data;
  logic [31:0] base_lo;
  int          cons;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  env.mem.set_fixed(1500);
  env.axil.delay_pct = 0;
  fork
    id_monitor();
  join_none

  for (int round = 0; round < 4; round++) begin
    tb_job jobs[$];
    int    r;
    bit    abort;
    r     = 1 + round % 2;
    abort = (r == 2);
    env.axil.read(ring_block(r) + ALC_RING_CONS, data);
    cons = int'(data[15:0]);
    for (int j = 0; j < 2 + round; j++) begin
      tb_job job;
      job            = axi_short_job(0, 48);
      job.iterations = 1;
      env.prepare(job);
      jobs.push_back(job);
      env.submit(job, r);
    end
    env.mem.err_read_beat.push_back(beat_region("dropped descriptor",
                                                env.ring_base[r] + 64 * cons + 16 * round));
    poll(ring_block(r) + ALC_RING_STATUS, 32'h8, 32'h8, 200, data);
    env.axil.write(ring_block(r) + ALC_RING_CTRL, abort ? 32'h3 : 32'h0);
    env.axil.read(ring_block(r) + ALC_RING_STATUS, data);
    if (data[3] && env.ring_region[r].read_bytes == env.ring_region[r].requested_bytes) begin
      tb_error($sformatf("ring %0d reads pending with every descriptor byte returned", r));
    end
    if (!data[3]) begin
      tb_error($sformatf("ring %0d: descriptor data back before the %s", r,
                         abort ? "abort" : "disable"));
    end

    // base and size are refused while the reads are out
    env.axil.read(ring_block(r) + ALC_RING_BASE_LO, base_lo);
    env.axil.write(ring_block(r) + ALC_RING_BASE_LO, base_lo ^ 32'h0001_0000, 2);
    env.axil.write(ring_block(r) + ALC_RING_SIZE, 32'(env.ring_log2[r] + 1), 2);
    env.axil.read_check(ring_block(r) + ALC_RING_BASE_LO, base_lo);
    env.axil.read_check(ring_block(r) + ALC_RING_SIZE, 32'(env.ring_log2[r]), 32'hF);
    if (abort) begin
      env.axil.read_check(ring_block(r) + ALC_RING_CTRL, 32'h2, 32'h2);
      poll(ring_block(r) + ALC_RING_CTRL, 32'h3, 32'h0, 400, data);
      check_ring_reads_done(r, "finished its abort");
    end else begin
      poll(ring_block(r) + ALC_RING_STATUS, 32'hF, 32'h0, 400, data);
      check_ring_reads_done(r, "cleared READS_PENDING");
    end
    env.axil.read_check(ring_block(r) + ALC_RING_CONS, 32'(cons));
    env.axil.read_check(ring_block(r) + ALC_RING_STATUS, 32'h0, 32'h2);
    env.axil.read_check(ALC_REG_ERR_STATUS, 32'h0, 32'h1);
    env.mem.err_read_beat.delete();
    foreach (jobs[j]) begin
      if (jobs[j].llr_region[0].read_bytes != 0) begin
        tb_error($sformatf("tag %0h of a dropped descriptor had its LLRs read", jobs[j].tag));
      end
    end

    // Wound back after the abort, which gives no record to unfetched
    // descriptors. After a plain disable the ring fetches them again.
    if (abort) begin
      foreach (jobs[j]) env.sb.forget(jobs[j]);
      env.ring_prod[r] = cons;
      env.ring_doorbell(r);
    end
    env.axil.write(ring_block(r) + ALC_RING_BASE_LO, base_lo);
    env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'h1);
    env.wait_idle();
  end
  if (env.mem.rd_err_beats == 0) tb_error("no dropped descriptor beat carried an error");
  report_descriptor_bursts();
endtask

// ============================================================================
// Fastest memory
// ============================================================================

// Every channel ready and one cycle of latency, so responses arrive as
// early as the protocol allows. The second batch mixes the read beats of
// different IDs.
task test_axi_fast();
  env.mem.set_fixed(1);
  env.axil.delay_pct = 0;
  fork
    id_monitor();
  join_none
  random_batches(1, 3 * env.num_cores, 4);
  env.mem.interleave = 1'b1;
  random_batches(1, 3 * env.num_cores, 4);
  report_descriptor_bursts();
endtask

// ============================================================================
// Abort held back by the completion ring
// ============================================================================

// Checks that every record of ring r whose descriptor CONS passed is in the
// completion ring below PROD, forgets the others and winds PROD back.
task check_abort_records(int r, tb_job jobs[$], int first_slot);
  logic [31:0] data;
  int          prod;
  int          cons;
  int          passed;
  int          found[int unsigned];
  env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, data);
  prod = int'(data[15:0]);
  for (int i = 0; i < ((prod - env.cring_cons) & ((1 << env.cring_log2) - 1)); i++) begin
    int slot;
    slot = (env.cring_cons + i) & ((1 << env.cring_log2) - 1);
    found[env.mem.peek32(env.cring_base + 16 * slot)] = 1;
  end
  env.axil.read(ring_block(r) + ALC_RING_CONS, data);
  cons   = int'(data[15:0]);
  passed = (cons - first_slot) & ((1 << env.ring_log2[r]) - 1);
  tb_info($sformatf("ring %0d aborted after %0d of %0d descriptors", r, passed, jobs.size()));
  if (passed == 0) tb_error($sformatf("ring %0d: no descriptor passed before the abort", r));
  foreach (jobs[j]) begin
    if (j >= passed) env.sb.forget(jobs[j]);
    else if (env.sb.jobs.exists(jobs[j].tag) && !found.exists(jobs[j].tag)) begin
      tb_error($sformatf("ring %0d slot %0d (tag %0h): no record below PROD %0d at ABORT_DONE",
                         r, jobs[j].slot, jobs[j].tag, prod));
    end
  end
  env.drain_records();
  env.ring_prod[r] = cons;
  env.ring_doorbell(r);
  env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'h1);
endtask

// Ring 1 is aborted while the completion ring is disabled and ring 2 while
// a record write error is pending. Neither abort may finish before the
// records of its ring are written.
task test_axi_cring_hold();
  tb_profile   prof;
  logic [31:0] data;
  int          large_n;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  prof = new();
  prof.set_random(env.max_couples / 2, env.max_couples);
  env.program_profile(1, prof);
  large_n = prof.n_couples;
  stop_consumer();
  fork
    id_monitor();
  join_none

  for (int round = 0; round < 2; round++) begin
    tb_job  jobs[$];
    int     r;
    int     first_slot;
    int     written;
    r          = 1 + round;
    first_slot = env.ring_prod[r];
    env.drain_records();
    if (round == 0) begin
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd0);
    end else begin
      env.mem.err_write.push_back(beat_region("completion slot",
                                              env.cring_base + 16 * env.cring_cons));
    end
    written = env.cring_region.write_bytes;

    for (int j = 0; j < 2 * env.num_cores + 2; j++) begin
      tb_job job;
      job            = (j % 3 == 2) ? axi_short_job(0, 48) : axi_short_job(1, large_n);
      job.may_abort  = 1'b1;
      env.prepare(job);
      jobs.push_back(job);
      env.submit(job, r);
    end
    if (round == 1) begin
      poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 4000, data);
      written = env.cring_region.write_bytes;
    end else begin
      env.wait_cycles(4000);
    end
    env.axil.write(ring_block(r) + ALC_RING_CTRL, 32'h3);

    // the abort waits on the record writes
    env.wait_cycles(6000);
    env.axil.read_check(ring_block(r) + ALC_RING_CTRL, 32'h2, 32'h2);
    env.axil.read_check(ring_block(r) + ALC_RING_STATUS, 32'h4, 32'h4);
    if (env.cring_region.write_bytes != written) begin
      tb_error($sformatf("round %0d: %0d record bytes written while records must wait", round,
                         env.cring_region.write_bytes - written));
    end

    if (round == 0) begin
      env.axil.write(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd1);
    end else begin
      env.mem.err_write.delete();
      env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    end
    poll(ring_block(r) + ALC_RING_CTRL, 32'h3, 32'h0, 8000, data);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h10 << r, 32'h10 << r);
    check_abort_records(r, jobs, first_slot);
  end

  fork
    env.consumer();
  join_none
  for (int j = 0; j < 4; j++) begin
    tb_job job;
    job = axi_short_job(0, 48);
    env.prepare(job);
    env.submit(job, j % ALC_NUM_RINGS);
  end
  env.wait_idle();
endtask

// ============================================================================
// Reserved descriptor bits and unused addresses
// ============================================================================

// Reserved bits are set, and the replica addresses past REPLICAS and the
// code address of jobs without re-encoding hold unaligned values above the
// address range. None of them may change a result or be read.
task test_axi_desc_fields();
  int profile_n[ALC_NUM_PROFILES];
  load_random_profiles(profile_n, 4);
  fork
    id_monitor();
  join_none
  for (int j = 0; j < 6 * env.num_cores; j++) begin
    tb_job           job;
    int              p;
    int              r;
    longint unsigned desc;
    p   = j % 4;
    job = env.new_job(p, profile_n[p]);
    env.randomize_job(job);
    if (j % 2 == 0) job.reenc_mode = ALC_REENC_OFF;
    if (j % 3 == 0) job.replicas = 1;
    env.prepare(job);
    r = j % ALC_NUM_RINGS;
    env.submit(job, r, 1'b0);

    desc = env.ring_base[r] + 64 * ((env.ring_prod[r] - 1) & ((1 << env.ring_log2[r]) - 1));
    env.mem.poke32(desc, env.mem.peek32(desc) | ($urandom() & 32'hF808_8000));
    env.mem.poke32(desc + 4, env.mem.peek32(desc + 4) | ($urandom() & 32'hFFFF_8000));
    env.mem.poke32(desc + 12, $urandom());
    for (int k = job.replicas; k < ALC_MAX_REPLICAS; k++) begin
      env.mem.poke32(desc + 16 + 8 * k, $urandom() | 32'h1);
      env.mem.poke32(desc + 20 + 8 * k, $urandom() | 32'h0100_0000);
    end
    if (job.reenc_mode == ALC_REENC_OFF) begin
      env.mem.poke32(desc + 56, $urandom() | 32'h4);
      env.mem.poke32(desc + 60, $urandom() | 32'h8000_0000);
    end
    env.ring_doorbell(r);
  end
  env.wait_idle();
endtask

// ============================================================================
// Abort under a slow memory
// ============================================================================

// Reads and write responses take 800 to 1,500 cycles, so the aborted jobs
// have many transfers in flight. At ABORT_DONE each of them must have seen
// every read it issued return and every write answered. New jobs then reuse
// the same core IDs at once, and any late beat of an aborted load that
// reached them would show as a wrong extrinsic.
task test_axi_abort_slow();
  tb_profile   prof;
  logic [31:0] data;
  int          large_n;
  env.mem.set_random(100, 0, 1500);
  env.mem.lat_min = 800;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  prof = new();
  prof.set_random(env.max_couples, env.max_couples);
  env.program_profile(1, prof);
  large_n = prof.n_couples;
  fork
    id_monitor();
  join_none

  for (int round = 0; round < 3; round++) begin
    tb_job jobs[$];
    int    first_slot;
    int    cons;
    int    passed;
    first_slot = env.ring_prod[1];
    for (int j = 0; j < 2 * env.num_cores + 2; j++) begin
      tb_job job;
      job            = axi_short_job(1, large_n);
      job.replicas   = 1 + (j + round) % ALC_MAX_REPLICAS;
      job.reenc_mode = ALC_REENC_MOTHER;
      job.may_abort  = 1'b1;
      env.prepare(job);
      jobs.push_back(job);
      env.submit(job, 1);
    end
    for (int j = 0; j < 2; j++) begin
      tb_job job;
      job = axi_short_job(0, 48);
      env.prepare(job);
      env.submit(job, 0);
    end
    env.wait_cycles(3000 + 4000 * round);

    env.axil.write(ring_block(1) + ALC_RING_CTRL, 32'h3);
    poll(ring_block(1) + ALC_RING_CTRL, 32'h3, 32'h0, 4000, data);
    foreach (jobs[j]) begin
      for (int r = 0; r < jobs[j].replicas; r++) begin
        if (jobs[j].llr_region[r].read_bytes != jobs[j].llr_region[r].requested_bytes) begin
          tb_error($sformatf("tag %0h replica %0d: %0d of %0d bytes back at ABORT_DONE",
                             jobs[j].tag, r, jobs[j].llr_region[r].read_bytes,
                             jobs[j].llr_region[r].requested_bytes));
        end
      end
      if (jobs[j].dec_region.open_writes != 0 || jobs[j].code_region.open_writes != 0) begin
        tb_error($sformatf("tag %0h: writes unanswered at ABORT_DONE", jobs[j].tag));
      end
    end
    check_ring_reads_done(1, "finished its abort");

    env.axil.read(ring_block(1) + ALC_RING_CONS, data);
    cons   = int'(data[15:0]);
    passed = (cons - first_slot) & ((1 << env.ring_log2[1]) - 1);
    tb_info($sformatf("round %0d: ring 1 aborted after %0d of %0d descriptors", round, passed,
                      jobs.size()));
    foreach (jobs[j]) if (j >= passed) env.sb.forget(jobs[j]);
    env.ring_prod[1] = cons;
    env.ring_doorbell(1);
    env.axil.write(ring_block(1) + ALC_RING_CTRL, 32'h1);
    for (int j = 0; j < 2 * env.num_cores; j++) begin
      tb_job job;
      job = axi_short_job(1, large_n);
      env.prepare(job);
      env.submit(job, j % 2);
    end
    env.wait_idle();
  end
endtask

// ============================================================================
// EXOKAY responses
// ============================================================================

// EXOKAY is a response other than OKAY, so it fails the transfer that
// carries it like SLVERR does. It is returned here to ordinary accesses on
// one descriptor beat, one LLR beat, one output burst and one record.
task test_axi_exokay();
  tb_profile   prof;
  tb_job       job;
  logic [31:0] data;
  prof = new();
  prof.set_dvb_rcs(48);
  env.program_profile(0, prof);
  fork
    id_monitor();
  join_none

  // descriptor beat
  desc_err_case(1, 3, 1, 2, 1, 1'b0);

  // LLR beat
  job = axi_short_job(0, 48);
  env.prepare(job);
  env.mem.err_read_beat.push_back(beat_region("exokay LLR beat", job.llr_addr[0] + 16));
  env.mem.err_resp = 1;
  job.inject       = ALC_ST_LLR_READ_ERR;
  env.submit(job, 0);
  env.wait_idle(100_000);
  env.mem.err_read_beat.delete();

  // output burst, its data kept
  env.mem.keep_failed = 1'b1;
  job = axi_short_job(0, 48);
  env.prepare(job);
  env.mem.err_write.push_back(beat_region("exokay decisions", job.dec_addr));
  job.inject = ALC_ST_WRITE_ERR;
  env.submit(job, 2);
  env.wait_idle(100_000);
  env.mem.err_write.delete();
  env.mem.keep_failed = 1'b0;

  // record
  stop_consumer();
  env.mem.err_write.push_back(beat_region("exokay record", env.cring_base + 16 * env.cring_cons));
  job = axi_short_job(0, 48);
  env.prepare(job);
  env.submit(job, 3);
  poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 400, data);
  env.mem.err_write.delete();
  env.mem.err_resp = 2;
  if (data[31]) env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
  fork
    env.consumer();
  join_none
  env.wait_idle(100_000);
endtask

// ============================================================================
// Errors under random traffic
// ============================================================================

// Random jobs on four cores under stalls and mixed read beats, a third of
// them with one failed LLR beat and a third with one failed output burst,
// so that errors meet clean jobs on the other cores and halves.
task test_axi_err_soak();
  int profile_n[ALC_NUM_PROFILES];
  env.mem.set_random(70, 20, 250);
  env.mem.stall_max    = 200;
  env.mem.stall_permil = 2;
  env.mem.interleave   = 1'b1;
  env.mem.commit_at_b  = 1'b1;
  env.mem.keep_failed  = 1'b1;
  fork
    id_monitor();
  join_none
  for (int batch = 0; batch < 2; batch++) begin
    load_random_profiles(profile_n, 6);
    for (int j = 0; j < 5 * env.num_cores; j++) begin
      tb_job job;
      int    p;
      int    beats;
      p   = $urandom_range(5, 0);
      job = env.new_job(p, profile_n[p]);
      env.randomize_job(job);
      env.prepare(job);
      case (job.accepted() ? $urandom_range(2, 0) : 2)
        0: begin
          int r;
          int beat;
          r     = $urandom_range(job.replicas - 1, 0);
          beats = (job.stream_bytes + 15) / 16;
          beat  = $urandom_range(beats - 1, 0);
          // A mask that transmits nothing gives zero LLR beats, no read to fail: model outcome.
          if (beats != 0) begin
            env.mem.err_read_beat.push_back(beat_region($sformatf("tag %0h LLR", job.tag),
                                                        job.llr_addr[r] + 16 * beat));
            job.inject = ALC_ST_LLR_READ_ERR;
          end
        end
        1: begin
          longint unsigned base;
          base  = job.dec_addr;
          beats = job.dec_bytes / 16;
          // a punctured codeword of a mask that transmits nothing has no beat to fail
          if (job.reenc_mode != ALC_REENC_OFF && $urandom_range(1, 0) == 1 &&
              job.code_bytes != 0) begin
            base  = job.code_addr;
            beats = job.code_bytes / 16;
          end
          env.mem.err_write.push_back(beat_region($sformatf("tag %0h output", job.tag),
                                                  base + 16 * $urandom_range(beats - 1, 0)));
          job.inject = ALC_ST_WRITE_ERR;
        end
        default: ;
      endcase
      env.mem.err_resp = $urandom_range(3, 2);
      env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
    end
    env.wait_idle();
    env.mem.err_read_beat.delete();
    env.mem.err_write.delete();
    tb_info($sformatf("batch %0d done, %0d records, %0d read beats failed, %0d write bursts failed",
                      batch, env.sb.records, env.mem.rd_err_beats, env.mem.w_failed.size()));
  end
endtask
