// ============================================================================
// tb_tests.svh : top-level test sequences
// ============================================================================

class tb_tests;

  tb_env            env;
  virtual tb_clk_if cif;

  function new(tb_env env, virtual tb_clk_if cif);
    this.env = env;
    this.cif = cif;
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task start(int cring_log2 = 6);
    env.reset();
    env.check_identity();
    env.setup_rings(4, cring_log2);
    fork
      env.consumer();
    join_none
  endtask

  task stop();
    env.wait_idle();
    env.consumer_run = 1'b0;
    env.wait_cycles(300);
  endtask

  function int random_n();
    case ($urandom_range(5, 0))
      0: return ALC_MIN_COUPLES;
      1: return env.max_couples;
      2: return $urandom_range(63, ALC_MIN_COUPLES);
      default: return $urandom_range(env.max_couples, ALC_MIN_COUPLES);
    endcase
  endfunction

  // DVB-RCS at N = 48 in profile 0, random legal codes elsewhere
  task load_random_profiles(ref int profile_n[ALC_NUM_PROFILES], input int count,
                            input bit any_rows = 1'b0);
    for (int p = 0; p < count; p++) begin
      tb_profile prof;
      prof = new();
      if (p == 0) begin
        prof.set_dvb_rcs(48);
        profile_n[p] = 48;
      end else begin
        prof.set_random(random_n(), env.max_couples, any_rows);
        profile_n[p] = prof.n_couples;
      end
      env.program_profile(p, prof);
    end
  endtask

  function void check_cores_used(int first_job);
    bit used[int];
    for (int i = first_job; i < env.sb.done.size(); i++) begin
      if (env.sb.done[i].core >= 0) used[env.sb.done[i].core] = 1'b1;
    end
    for (int c = 0; c < env.num_cores; c++) begin
      if (!used.exists(c)) tb_error($sformatf("core %0d decoded no job", c));
    end
  endfunction

  // Every drawn tap set must reach validation, and decode where it has a
  // circulation row.
  function void check_taps_drawn(int first_job);
    int decoded[int];
    int rejected[int];
    for (int i = first_job; i < env.sb.done.size(); i++) begin
      tb_job job;
      job = env.sb.done[i];
      if (job.accepted()) decoded[job.prof.fb_taps] = 1;
      else if (job.exp_status == ALC_ST_BAD_CIRCULATION) rejected[job.prof.fb_taps] = 1;
    end
    foreach (tb_profile::tap_sets[i]) begin
      int taps;
      taps = tb_profile::tap_sets[i];
      if (tb_profile::tap_drawn[taps] == 0) begin
        tb_error($sformatf("feedback taps %03b never drawn", taps));
      end else if (tb_profile::tap_rows[taps] != 0 && !decoded.exists(taps)) begin
        tb_error($sformatf("feedback taps %03b decoded no job", taps));
      end else if (tb_profile::tap_rows[taps] == 0 && !rejected.exists(taps)) begin
        tb_error($sformatf("feedback taps %03b, without a circulation row, reached no validation",
                           taps));
      end else begin
        tb_info($sformatf("feedback taps %03b, period %0d, rows %02h: drawn %0d times", taps,
                          tb_profile::tap_period[taps], tb_profile::tap_rows[taps],
                          tb_profile::tap_drawn[taps]));
      end
    end
  endfunction

  task random_batches(int batches, int jobs_per_batch, int profile_count, bit any_rows = 1'b0);
    int profile_n[ALC_NUM_PROFILES];
    int first_job;
    first_job = env.sb.done.size();
    for (int b = 0; b < batches; b++) begin
      load_random_profiles(profile_n, profile_count, any_rows);
      for (int j = 0; j < jobs_per_batch; j++) begin
        tb_job job;
        int    p;
        p   = (j < profile_count) ? j : $urandom_range(profile_count - 1, 0);
        job = env.new_job(p, profile_n[p]);
        env.randomize_job(job);
        env.prepare(job);
        env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
      end
      env.wait_idle();
      tb_info($sformatf("batch %0d done, %0d records, %0d extrinsic and %0d decisions checked", b,
                        env.sb.records, env.sb.ext_checked, env.sb.dec_checked));
    end
    check_cores_used(first_job);
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  task test_smoke();
    tb_profile prof;
    tb_job     job;
    prof = new();
    prof.set_dvb_rcs(752);
    env.program_profile(0, prof);
    job            = env.new_job(0, 752);
    job.mask       = 0;
    job.iterations = 4;
    job.llr_width  = 8;
    job.lsb_scale  = 2;
    job.reenc_mode = ALC_REENC_MOTHER;
    job.stim       = TB_STIM_NOISY;
    env.prepare(job);
    env.submit(job, 0);
    env.wait_idle(400_000);
  endtask

  task test_random();
    int first_job;
    first_job = env.sb.done.size();
    random_batches(3, 4 * env.num_cores, ALC_NUM_PROFILES, 1'b1);
    check_taps_drawn(first_job);
  endtask

  task test_noiseless();
    int profile_n[ALC_NUM_PROFILES];
    load_random_profiles(profile_n, 4);
    for (int j = 0; j < 12; j++) begin
      tb_job job;
      int    p;
      p              = j % 4;
      job            = env.new_job(p, profile_n[p]);
      job.mask       = $urandom_range(2, 0);
      job.iterations = 1;
      job.es_mode    = ALC_ES_OFF;
      job.llr_width  = $urandom_range(8, 4);
      job.lsb_scale  = 63;
      job.replicas   = $urandom_range(2, 1);
      job.reenc_mode = (j % 2 == 0) ? ALC_REENC_MOTHER : ALC_REENC_PUNCTURE;
      job.stim       = TB_STIM_NOISELESS;
      env.prepare(job);
      check_noiseless_model(job);
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_idle();
  endtask

  // The model itself must decode a clean codeword and re-encode it exactly.
  function void check_noiseless_model(tb_job job);
    int errors;
    int code_errors;
    errors      = 0;
    code_errors = 0;
    if (!job.codeword_ok) begin
      tb_error($sformatf("tag %0h: encoder found no circulation state", job.tag));
      return;
    end
    for (int k = 0; k < job.n_couples; k++) begin
      if (alc_dpi_dec(job.h, 2, k) != job.info[k]) errors++;
      for (int s = 0; s < ALC_NUM_STREAMS; s++) begin
        if (alc_dpi_code(job.h, k, s) != alc_dpi_cw(job.h, k, s)) code_errors++;
      end
    end
    if (errors != 0 || code_errors != 0 || job.exp_rec[2][9] || job.exp_rec[2][31:16] != 0 ||
        job.exp_status != ALC_ST_OK) begin
      tb_error($sformatf({"noiseless %s: %0d couple errors, %0d re-encoded errors,",
                          " end-state flag %0d, channel errors %0d, status %0d"},
                         job.describe(), errors, code_errors, job.exp_rec[2][9],
                         job.exp_rec[2][31:16], job.exp_status));
    end
  endfunction

  // One descriptor per validation cause, each followed by a valid job.
  task test_reject();
    tb_profile prof[6];
    tb_job     job;
    int        cause;
    int        expect_status[$];
    foreach (prof[i]) prof[i] = new();
    prof[0].set_dvb_rcs(48);
    prof[1].set_dvb_rcs(48);
    prof[1].circ_valid &= ~(1 << (48 % 7));
    prof[2].set_dvb_rcs(48);
    prof[2].p0 = 12;
    prof[3].set_dvb_rcs(48);
    prof[4].set_dvb_rcs(752);
    prof[5].set_dvb_rcs(48);
    prof[5].prologue = 100;
    for (int p = 0; p < 6; p++) env.program_profile(p, prof[p], p != 3);

    for (cause = 0; cause < 18; cause++) begin
      int p;
      int n;
      p = 0;
      n = 48;
      case (cause)
        5: p = 1;
        6: p = 2;
        7: p = 3;
        8: begin
          p = 4;
          n = 200;
        end
        9: p = 5;
        default: ;
      endcase
      job = env.new_job(p, n);
      env.randomize_job(job);
      job.es_mode = ALC_ES_OFF;
      case (cause)
        0: begin
          job.n_couples = 47;
          expect_status.push_back(ALC_ST_BAD_LENGTH);
        end
        1: begin
          job.n_couples = env.max_couples + 1;
          expect_status.push_back(ALC_ST_BAD_LENGTH);
        end
        2: begin
          job.mask = 6;
          expect_status.push_back(ALC_ST_BAD_MASK);
        end
        3: begin
          job.iterations = 0;
          expect_status.push_back(ALC_ST_BAD_ITER);
        end
        4: begin
          job.iterations = 17;
          expect_status.push_back(ALC_ST_BAD_ITER);
        end
        5: expect_status.push_back(ALC_ST_BAD_CIRCULATION);
        6: expect_status.push_back(ALC_ST_BAD_PERMUTATION);
        7: expect_status.push_back(ALC_ST_PROFILE_DISABLED);
        8: expect_status.push_back(ALC_ST_BAD_PERMUTATION);
        9: expect_status.push_back(ALC_ST_BAD_CODE);
        10: begin
          job.replicas = 0;
          expect_status.push_back(ALC_ST_BAD_REPLICA);
        end
        11: begin
          job.replicas = 5;
          expect_status.push_back(ALC_ST_BAD_REPLICA);
        end
        12: begin
          job.llr_width = 3;
          expect_status.push_back(ALC_ST_BAD_LLR_FORMAT);
        end
        13: begin
          job.llr_width = 9;
          expect_status.push_back(ALC_ST_BAD_LLR_FORMAT);
        end
        14: begin
          job.reenc_mode = 3;
          expect_status.push_back(ALC_ST_BAD_MODE);
        end
        15: begin
          job.es_mode = ALC_ES_CRC;
          expect_status.push_back(ALC_ST_BAD_MODE);
        end
        default: expect_status.push_back(ALC_ST_BAD_ADDRESS);
      endcase
      if (cause == 16) job.dec_offset = 4;
      if (cause == 17) job.llr_offset = 64'd1 << env.address_width;
      env.prepare(job);
      if (job.exp_status != expect_status[$]) begin
        tb_error($sformatf("model gives status %02h for rejection case %0d, expected %02h",
                           job.exp_status, cause, expect_status[$]));
      end
      env.submit(job, cause % ALC_NUM_RINGS);

      job = env.new_job(0, 48);
      env.randomize_job(job);
      env.prepare(job);
      env.submit(job, cause % ALC_NUM_RINGS);
    end
    env.wait_idle();

    // a disabled profile without references takes table writes
    env.axil.write(ALC_REG_PROFILE_BASE + 3 * ALC_REG_PROFILE_STRIDE + ALC_PROF_P0, 32'd11);
    env.axil.read_check(ALC_REG_PROFILE_BASE + 3 * ALC_REG_PROFILE_STRIDE + ALC_PROF_STATUS, 0,
                        32'h0000_FF03);
  endtask

  // Registers that section 5 gives a reset value, and the enables that a
  // reset clears
  task check_reset_values();
    logic [15:0] zero_regs[$];
    zero_regs = '{ALC_REG_CTRL, ALC_REG_STATUS, ALC_REG_IRQ_ENABLE, ALC_REG_IRQ_STATUS,
                  ALC_REG_ERR_STATUS, ALC_REG_ERR_INFO, ALC_REG_ERR_TAG, ALC_REG_CWERR_SLOT,
                  ALC_REG_CWERR_TAG, ALC_REG_CORE_BUSY};
    env.check_identity();
    foreach (zero_regs[i]) env.axil.read_check(zero_regs[i], 32'd0);
    for (int r = 0; r < ALC_NUM_RINGS; r++) begin
      logic [15:0] block;
      block = ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
      env.axil.read_check(block + ALC_RING_CONS, 32'd0);
      env.axil.read_check(block + ALC_RING_CTRL, 32'd0);
      env.axil.read_check(block + ALC_RING_STATUS, 32'd0);
    end
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'd0);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_CTRL, 32'd0);
    for (int p = 0; p < ALC_NUM_PROFILES; p++) begin
      env.axil.read_check(ALC_REG_PROFILE_BASE + 16'(p) * ALC_REG_PROFILE_STRIDE +
                          ALC_PROF_STATUS, 32'd0);
    end
  endtask

  task test_reset();
    int          profile_n[ALC_NUM_PROFILES];
    logic [31:0] data;
    int          resp;
    int          waited;
    longint      requests;
    load_random_profiles(profile_n, 4);
    for (int j = 0; j < 3 * env.num_cores; j++) begin
      tb_job job;
      int    p;
      p   = j % 4;
      job = env.new_job(p, profile_n[p]);
      env.randomize_job(job);
      env.prepare(job);
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_cycles(300);
    waited = 0;
    while (env.mem.rd_outstanding == 0 && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    tb_info($sformatf("%0d read and %0d write bursts outstanding at reset",
                      env.mem.rd_outstanding, env.mem.wr_outstanding));
    if (env.mem.rd_outstanding == 0) begin
      tb_error("no read burst outstanding when reset is asserted");
    end

    // reset with a register read in flight and the memory ready at once
    env.mem.aw_ready_pct = 100;
    env.mem.w_ready_pct  = 100;
    env.mem.ar_ready_pct = 100;
    env.consumer_run = 1'b0;
    env.drain_lock.get();
    reset_expected   = 1'b1;
    fork
      env.axil.read_raw(ALC_REG_STATUS, data, resp);
    join_none
    env.wait_cycles(1);
    cif.rst_n <= 1'b0;
    env.wait_cycles(6);
    env.sb.abandon_all();
    tb_info("reset asserted in mid-traffic");

    // access presented in the first cycle after reset
    env.axil.delay_pct = 0;
    requests           = env.mem.order_count;
    cif.rst_n <= 1'b1;
    fork
      env.axil.read(ALC_REG_ID, data);
      env.axil.write(ALC_REG_WDOG_LIMIT, 32'h0001_2345);
    join
    if (data != ALC_ID_VALUE) tb_error($sformatf("ID reads %h after reset", data));
    env.axil.delay_pct = 30;
    reset_expected     = 1'b0;
    env.drain_lock.put();
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'h0001_2345);
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
    check_reset_values();
    env.mem.aw_ready_pct = 70;
    env.mem.w_ready_pct  = 70;
    env.mem.ar_ready_pct = 70;

    // the abandoned jobs issue nothing more
    env.wait_cycles(300);
    if (env.mem.order_count != requests) begin
      tb_error($sformatf("%0d memory requests after reset with every ring disabled",
                         env.mem.order_count - requests));
    end
    if (cif.irq) tb_error("interrupt high after reset");

    // traffic after reset must run as from power-up
    env.setup_rings();
    fork
      env.consumer();
    join_none
    random_batches(1, 2 * env.num_cores, 4);
  endtask

  // Several jobs per core, so that one half loads while the other decodes.
  task test_pingpong();
    tb_profile prof;
    int        overlaps[int];
    int        large_n;
    prof = new();
    prof.set_dvb_rcs(48);
    prof.prologue = 16;
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(512, 512);
    prof.window64 = 1;
    env.program_profile(1, prof);
    large_n = prof.n_couples;
    for (int j = 0; j < 4 * env.num_cores; j++) begin
      tb_job job;
      job            = (j % 4 == 3) ? env.new_job(0, 48) : env.new_job(1, large_n);
      job.mask       = 0;
      job.iterations = 3;
      job.reenc_mode = j % 3;
      job.lsb_scale  = 2;
      env.prepare(job);
      env.submit(job, 0, 1'b0);
    end
    env.ring_doorbell(0);
    env.wait_idle();

    foreach (env.sb.done[a]) begin
      foreach (env.sb.done[b]) begin
        tb_job first;
        tb_job second;
        first  = env.sb.done[a];
        second = env.sb.done[b];
        if (a == b || first.core < 0 || first.core != second.core) continue;
        if (second.first_mon > first.last_mon &&
            second.llr_region[0].last_read < first.last_mon) begin
          overlaps[first.core] = 1;
        end
      end
    end
    for (int c = 0; c < env.num_cores; c++) begin
      if (!overlaps.exists(c)) tb_error($sformatf("core %0d never loaded while decoding", c));
    end
  endtask

  task test_memstress();
    env.mem.set_random(25, 60, 400);
    env.axil.delay_pct = 60;
    random_batches(2, 3 * env.num_cores, 6);
  endtask

  // SLVERR on one replica stream, one decision buffer and one re-encoded
  // buffer. Profile 1 carries a CRC, so a write error record has CRC fields
  // to check.
  task test_errors();
    tb_profile prof;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    do prof.set_random(random_n(), env.max_couples); while (prof.crc_len == 0);
    env.program_profile(1, prof);
    for (int j = 0; j < 8; j++) begin
      tb_job job;
      int    p;
      p   = j / 4;
      job = env.new_job(p, env.profiles[p].n_couples);
      env.randomize_job(job);
      if (p == 0) job.es_mode = ALC_ES_OFF;
      if (j % 4 == 3 && job.reenc_mode == ALC_REENC_OFF) job.reenc_mode = ALC_REENC_MOTHER;
      // A mask that transmits nothing leaves no LLR beat, nor punctured codeword beat, to fail.
      while ((j % 4 == 1 || (j % 4 == 3 && job.reenc_mode == ALC_REENC_PUNCTURE)) &&
             job.sends_nothing()) job.mask = $urandom_range(ALC_NUM_MASKS - 1, 0);
      env.prepare(job);
      case (j % 4)
        1: begin
          job.inject = ALC_ST_LLR_READ_ERR;
          env.mem.err_read.push_back(job.llr_region[job.replicas-1]);
        end
        2: begin
          job.inject     = ALC_ST_WRITE_ERR;
          job.err_region = job.dec_region;
          env.mem.err_write.push_back(job.dec_region);
        end
        3: begin
          job.inject     = ALC_ST_WRITE_ERR;
          job.err_region = job.code_region;
          env.mem.err_write.push_back(job.code_region);
        end
        default: ;
      endcase
      env.submit(job, j % ALC_NUM_RINGS);
    end
    env.wait_idle();
    env.mem.err_read.delete();
    env.mem.err_write.delete();
  endtask

  task stop_consumer();
    env.consumer_run = 1'b0;
    env.wait_cycles(300);
  endtask

  task poll(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
            input int max_polls, output logic [31:0] data);
    int polls;
    polls = 0;
    do begin
      env.wait_cycles(16);
      env.axil.read(addr, data);
      polls++;
    end while ((data & mask) != value && polls < max_polls);
    if ((data & mask) != value) begin
      tb_error($sformatf("register %h stays %h, waiting for %h under mask %h", addr, data, value,
                         mask));
    end
  endtask

  // A failed record write holds PROD until software clears the error.
  task test_cwerr();
    tb_profile   prof;
    tb_job       job;
    logic [31:0] data;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    stop_consumer();
    env.axil.read(ALC_REG_IRQ_STATUS, data);
    env.axil.write(ALC_REG_IRQ_STATUS, data);
    env.mem.err_write.push_back(env.cring_region);

    job = env.new_job(0, 48);
    env.randomize_job(job);
    job.es_mode = ALC_ES_OFF;
    env.prepare(job);
    env.submit(job, 1);
    poll(ALC_REG_CWERR_SLOT, 32'h8000_0000, 32'h8000_0000, 2000, data);
    if (data[15:0] != 16'(env.cring_cons)) begin
      tb_error($sformatf("CWERR_SLOT reads %h, expected slot %0d", data, env.cring_cons));
    end
    env.axil.read_check(ALC_REG_CWERR_TAG, job.tag);
    env.axil.read_check(ALC_REG_STATUS, 32'h4, 32'h4);
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h8, 32'h8);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));
    if (!env.cif.irq) tb_error("interrupt low with CWRITE_ERR pending and enabled");
    env.wait_cycles(500);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(env.cring_cons));

    // clearing the error retries the same record at the same slot
    env.mem.err_write.delete();
    env.axil.write(ALC_REG_CWERR_SLOT, 32'h8000_0000);
    fork
      env.consumer();
    join_none
    env.wait_idle();
    env.axil.read_check(ALC_REG_STATUS, 32'h0, 32'h4);
    env.axil.read_check(ALC_REG_CWERR_SLOT, 32'h0, 32'h8000_0000);
  endtask

  // A descriptor read error completes its slot with TAG zero and halts the ring.
  task test_desc_err();
    tb_profile   prof;
    tb_job       job;
    logic [15:0] block;
    logic [31:0] data;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    block = ALC_REG_RING_BASE + 2 * ALC_REG_RING_STRIDE;

    job = env.new_job(0, 48);
    env.randomize_job(job);
    env.prepare(job);
    job.inject = ALC_ST_DESC_READ_ERR;
    env.mem.err_read.push_back(env.ring_region[2]);
    env.submit(job, 2);
    for (int j = 0; j < 3; j++) begin
      tb_job other;
      other = env.new_job(0, 48);
      env.randomize_job(other);
      env.prepare(other);
      env.submit(other, j % 2);
    end
    env.wait_idle();
    env.axil.read_check(block + ALC_RING_STATUS, 32'h2, 32'h3);
    env.axil.read_check(block + ALC_RING_CONS, 32'd1);

    // disabling clears HALTED, and the ring runs again once re-enabled
    env.mem.err_read.delete();
    env.axil.write(block + ALC_RING_CTRL, 32'd0);
    poll(block + ALC_RING_STATUS, 32'hF, 32'h0, 200, data);
    env.axil.write(block + ALC_RING_CTRL, 32'd1);
    job = env.new_job(0, 48);
    env.randomize_job(job);
    env.prepare(job);
    env.submit(job, 2);
    env.wait_idle();
  endtask

  function tb_job long_job(int p, int n, int iterations = 8);
    tb_job job;
    job            = env.new_job(p, n);
    job.mask       = 0;
    job.iterations = iterations;
    job.es_mode    = ALC_ES_OFF;
    job.lsb_scale  = 2;
    job.reenc_mode = ALC_REENC_MOTHER;
    env.prepare(job);
    return job;
  endfunction

  // Abort of ring 1 while its jobs decode beside jobs of ring 0
  task test_abort();
    tb_profile   prof;
    tb_job       aborted[$];
    logic [15:0] block;
    logic [31:0] data;
    int          large_n;
    longint      abort_start;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(env.max_couples / 2, env.max_couples);
    env.program_profile(1, prof);
    large_n = prof.n_couples;
    block   = ALC_REG_RING_BASE + ALC_REG_RING_STRIDE;

    for (int j = 0; j < 10; j++) begin
      tb_job job;
      job           = long_job(1, large_n);
      job.may_abort = 1'b1;
      aborted.push_back(job);
      env.submit(job, 1);
    end
    for (int j = 0; j < 4; j++) env.submit(long_job(j % 2, (j % 2 == 0) ? 48 : large_n), 0);
    env.wait_cycles(3000);

    // Jobs stop at their next step boundary, so the abort must finish well
    // inside one half-iteration plus the memory round trips.
    stop_consumer();
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    abort_start = cif.cycle;
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 4000, data);
    if (cif.cycle - abort_start > 4000) begin
      tb_error($sformatf("ring abort took %0d cycles", cif.cycle - abort_start));
    end
    env.axil.read_check(ALC_REG_IRQ_STATUS, 32'h20, 32'h20);
    env.axil.read(block + ALC_RING_CONS, data);
    tb_info($sformatf("ring 1 aborted with CONS %0d of %0d", data[15:0], env.ring_prod[1]));
    foreach (aborted[j]) begin
      if (aborted[j].slot >= int'(data[15:0])) env.sb.forget(aborted[j]);
    end
    fork
      env.consumer();
    join_none
    env.wait_idle();

    // PROD is wound back to CONS first, or the ring would fetch the
    // descriptors that the abort skipped as soon as it is enabled
    env.ring_prod[1] = int'(data[15:0]);
    env.ring_doorbell(1);
    env.axil.write(block + ALC_RING_CTRL, 32'h1);
    env.submit(long_job(0, 48), 1);
    env.wait_idle();

    // Ring 1 is aborted again while every core decodes one of its jobs and
    // holds a job of ring 0 in the other half. The ring 0 jobs must complete
    // as the model predicts.
    aborted.delete();
    for (int c = 0; c < env.num_cores; c++) begin
      tb_job job;
      job           = long_job(1, large_n);
      job.may_abort = 1'b1;
      aborted.push_back(job);
      env.submit(job, 1);
    end
    env.wait_cycles(1000);
    for (int c = 0; c < env.num_cores; c++) env.submit(long_job(0, large_n), 0);
    env.wait_cycles(2000);
    stop_consumer();
    env.axil.write(block + ALC_RING_CTRL, 32'h3);
    poll(block + ALC_RING_CTRL, 32'h3, 32'h0, 4000, data);
    env.axil.read(block + ALC_RING_CONS, data);
    foreach (aborted[j]) begin
      if (aborted[j].slot >= int'(data[15:0])) env.sb.forget(aborted[j]);
    end
    fork
      env.consumer();
    join_none
    env.wait_idle();

    // A test that never meets the combination fails.
    if (env.sb.successor_kept == 0) begin
      tb_error("no abort met a decoding half beside a waiting job of another ring");
    end
  endtask

  // The watchdog ends a long job and leaves a short one alone.
  task test_watchdog();
    tb_profile prof;
    int        large_n;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(env.max_couples, env.max_couples);
    env.program_profile(1, prof);
    large_n = prof.n_couples;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd6000);
    env.axil.read_check(ALC_REG_WDOG_LIMIT, 32'd6000);
    for (int j = 0; j < 4; j++) begin
      tb_job job;
      if (j % 2 == 0) begin
        job            = env.new_job(0, 48);
        env.randomize_job(job);
        job.iterations = 1;
        job.replicas   = 1;
        env.prepare(job);
      end else begin
        job        = long_job(1, large_n);
        job.inject = ALC_ST_TIMEOUT;
      end
      env.submit(job, 0);
    end
    env.wait_idle();
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
  endtask

  // Software that sees ABORT_DONE reads the completion ring up to PROD, so
  // every record of the aborted ring must be below PROD by then. Write
  // responses are slowed so that a record still in flight would show.
  task test_abort_done();
    tb_profile   prof;
    logic [31:0] data;
    int          large_n;
    env.mem.set_random(70, 20, 120);
    env.mem.b_lat_min = 150;
    env.mem.b_lat_max = 900;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(env.max_couples / 2, env.max_couples);
    env.program_profile(1, prof);
    large_n = prof.n_couples;

    for (int round = 0; round < 4; round++) begin
      tb_job       ring_jobs[$];
      logic [15:0] block;
      int          r;
      int          first_slot;
      int          passed;
      int          prod;
      int          cons;
      int          found[int unsigned];
      longint      seen_cycle;
      r     = 1 + round % 3;
      block = ALC_REG_RING_BASE + 16'(r) * ALC_REG_RING_STRIDE;
      first_slot = env.ring_prod[r];
      for (int j = 0; j < 2 * env.num_cores + 2; j++) begin
        tb_job job;
        job            = (j % 3 == 2) ? env.new_job(0, 48) : env.new_job(1, large_n);
        env.randomize_job(job);
        job.iterations = $urandom_range(4, 1);
        job.may_abort  = 1'b1;
        env.prepare(job);
        ring_jobs.push_back(job);
        env.submit(job, r);
      end
      for (int j = 0; j < 2; j++) begin
        tb_job job;
        job = env.new_job(0, 48);
        env.randomize_job(job);
        env.prepare(job);
        env.submit(job, 0);
      end
      env.wait_cycles($urandom_range(6000, 1500));

      // only this ring's ABORT_DONE drives the interrupt
      stop_consumer();
      env.drain_lock.get();
      env.axil.delay_pct = 0;
      env.axil.write(ALC_REG_IRQ_ENABLE, 32'h1 << (4 + r));
      env.axil.read(ALC_REG_IRQ_STATUS, data);
      env.axil.write(ALC_REG_IRQ_STATUS, data);
      env.axil.write(block + ALC_RING_CTRL, 32'h3);
      seen_cycle = cif.cycle;
      while (!cif.irq && cif.cycle - seen_cycle < 20000) @(posedge cif.clk_i);
      if (!cif.irq) tb_error($sformatf("ring %0d: no ABORT_DONE interrupt", r));
      seen_cycle = cif.cycle;

      env.axil.read(ALC_REG_CRING_BASE + ALC_RING_PROD, data);
      prod = int'(data[15:0]);
      for (int i = 0; i < ((prod - env.cring_cons) & ((1 << env.cring_log2) - 1)); i++) begin
        int slot;
        slot        = (env.cring_cons + i) & ((1 << env.cring_log2) - 1);
        found[env.mem.peek32(env.cring_base + 16 * slot)] = 1;
      end
      env.axil.read_check(block + ALC_RING_CTRL, 32'h0, 32'h3);
      env.axil.read(block + ALC_RING_CONS, data);
      cons   = int'(data[15:0]);
      passed = (cons - first_slot) & ((1 << env.ring_log2[r]) - 1);
      tb_info($sformatf("ring %0d aborted after %0d of %0d descriptors, PROD %0d at ABORT_DONE", r,
                        passed, ring_jobs.size(), prod));

      foreach (ring_jobs[j]) begin
        tb_job job;
        job = ring_jobs[j];
        if (j >= passed) env.sb.forget(job);
        else if (env.sb.jobs.exists(job.tag) && !found.exists(job.tag)) begin
          tb_error($sformatf({"ring %0d slot %0d (tag %0h): no record below completion PROD %0d",
                              " when ABORT_DONE was seen at cycle %0d"}, r, job.slot, job.tag,
                             prod, seen_cycle));
        end
      end

      // back to normal service, with PROD wound back to CONS
      env.axil.write(ALC_REG_IRQ_ENABLE, 32'h0000_00FF);
      env.axil.delay_pct = 30;
      env.drain_lock.put();
      fork
        env.consumer();
      join_none
      env.wait_idle();
      env.ring_prod[r] = cons;
      env.ring_doorbell(r);
      env.axil.write(block + ALC_RING_CTRL, 32'h1);
    end
  endtask

  // Each pause state is held past WDOG_LIMIT and the job still completes
  // with its own status. A job in READY cannot wait longer than the decode
  // ahead of it, which is counted, so there the dispatch-to-record time
  // exceeds the limit instead.
  task test_watchdog_pause();
    tb_profile   prof;
    tb_job       jobs[$];
    logic [31:0] data;
    int          limit;
    int          large_n;
    int          full_prod;
    int          held;
    longint      start_cycle;
    prof = new();
    prof.set_dvb_rcs(48);
    env.program_profile(0, prof);
    prof = new();
    prof.set_random(env.max_couples, env.max_couples);
    env.program_profile(1, prof);
    large_n = prof.n_couples;

    // READY behind the decode of the other half
    limit = 26 * large_n;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    for (int j = 0; j < 2 * env.num_cores; j++) begin
      tb_job job;
      job            = env.new_job(1, large_n);
      job.mask       = 0;
      job.iterations = 8;
      job.es_mode    = ALC_ES_OFF;
      job.lsb_scale  = 2;
      job.reenc_mode = ALC_REENC_MOTHER;
      env.prepare(job);
      jobs.push_back(job);
      env.submit(job, 0);
    end
    env.wait_idle();
    foreach (jobs[j]) begin
      longint ready_wait;
      longint elapsed;
      bit     behind;
      behind = 1'b0;
      foreach (jobs[i]) begin
        if (i != j && jobs[i].core == jobs[j].core && jobs[i].first_mon < jobs[j].first_mon) begin
          behind = 1'b1;
        end
      end
      if (!behind) continue;
      ready_wait = jobs[j].first_mon - jobs[j].llr_region[0].last_read;
      elapsed    = jobs[j].code_region.last_write - jobs[j].llr_region[0].first_read;
      tb_info($sformatf("tag %0h: %0d cycles in READY, at least %0d from dispatch to record",
                        jobs[j].tag, ready_wait, elapsed));
      if (ready_wait < limit / 2 || elapsed <= limit) begin
        tb_error($sformatf("tag %0h was not held in READY long enough (limit %0d)", jobs[j].tag,
                           limit));
      end
    end
    jobs.delete();

    // Decoded behind a half whose record waits for ring space. The ring is
    // filled first, then jobs are queued until the job queue takes no more
    // records and a decoded job on every core cannot start its output.
    limit = 14 * large_n;
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'(limit));
    stop_consumer();
    for (int j = 0; j < (1 << env.cring_log2) - 1; j++) begin
      tb_job job;
      job = env.new_job(0, 48);
      env.randomize_job(job);
      job.iterations = 1;
      env.prepare(job);
      env.submit(job, 1);
    end
    poll(ALC_REG_CRING_BASE + ALC_RING_STATUS, 32'h1, 32'h1, 4000, data);
    for (int j = 0; j < 8 * env.num_cores; j++) begin
      tb_job job;
      job            = env.new_job(1, large_n);
      job.mask       = 0;
      job.iterations = 2;
      job.es_mode    = ALC_ES_OFF;
      job.lsb_scale  = 2;
      job.reenc_mode = ALC_REENC_MOTHER;
      env.prepare(job);
      jobs.push_back(job);
      env.submit(job, 2 * (j % 2));
    end

    start_cycle = cif.cycle;
    do begin
      int held_cores[int];
      env.wait_cycles(256);
      foreach (jobs[j]) begin
        if (jobs[j].dec_writes.exists(4) && jobs[j].dec_writes[4] == large_n &&
            jobs[j].dec_region.write_bytes == 0 && jobs[j].code_region.write_bytes == 0 &&
            cif.cycle - jobs[j].last_mon > limit + 2000) begin
          held_cores[jobs[j].core] = 1;
        end
      end
      held = held_cores.size();
    end while (held < env.num_cores && cif.cycle - start_cycle < 200 * large_n);
    if (held < env.num_cores) begin
      tb_error($sformatf("%0d of %0d cores held a decoded job past the limit", held,
                         env.num_cores));
    end
    full_prod = (env.cring_cons + (1 << env.cring_log2) - 1) & ((1 << env.cring_log2) - 1);
    env.axil.read_check(ALC_REG_CRING_BASE + ALC_RING_PROD, 32'(full_prod));
    foreach (jobs[j]) begin
      if (jobs[j].code_region.write_bytes == jobs[j].code_bytes) begin
        tb_info($sformatf("tag %0h on core %0d drained, record held %0d cycles so far",
                          jobs[j].tag, jobs[j].core, cif.cycle - jobs[j].code_region.last_write));
      end else if (jobs[j].last_mon >= 0) begin
        tb_info($sformatf("tag %0h on core %0d decoded, %0d cycles so far without its output",
                          jobs[j].tag, jobs[j].core, cif.cycle - jobs[j].last_mon));
      end
    end
    fork
      env.consumer();
    join_none
    env.wait_idle();
    env.axil.write(ALC_REG_WDOG_LIMIT, 32'd0);
  endtask

  function bit profile_pending(int p);
    foreach (env.sb.jobs[tag]) if (env.sb.jobs[tag].profile == p) return 1'b1;
    return 1'b0;
  endfunction

  // Profile 1 is disabled while jobs of it are queued, so each of them
  // decodes with the old tables or is rejected as disabled. The new tables
  // go in only once every old job has its record, because a descriptor still
  // waiting for validation would legally pick them up.
  task test_profile_swap();
    int profile_n[ALC_NUM_PROFILES];
    load_random_profiles(profile_n, 2);
    for (int round = 0; round < 3; round++) begin
      tb_profile prof;
      for (int j = 0; j < 10; j++) begin
        tb_job job;
        int    p;
        p   = (j % 3 == 0) ? 0 : 1;
        job = env.new_job(p, profile_n[p]);
        env.randomize_job(job);
        job.iterations  = $urandom_range(3, 1);
        job.may_disable = (p == 1);
        env.prepare(job);
        env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
      end
      env.wait_cycles($urandom_range(1500, 200));
      env.disable_profile(1);
      while (profile_pending(1)) env.wait_cycles(64);
      prof = new();
      prof.set_random(random_n(), env.max_couples);
      profile_n[1] = prof.n_couples;
      env.program_profile(1, prof);
    end
    env.wait_idle();
  endtask

  task test_full();
    random_batches(1, 2 * env.num_cores + 4, ALC_NUM_PROFILES);
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================

  function tb_job perf_job(int iterations, int replicas = 1);
    tb_job job;
    job            = env.new_job(0, 752);
    job.mask       = 0;
    job.iterations = iterations;
    job.es_mode    = ALC_ES_OFF;
    job.llr_width  = 8;
    job.lsb_scale  = 2;
    job.replicas   = replicas;
    job.reenc_mode = ALC_REENC_MOTHER;
    job.stim       = TB_STIM_NOISY;
    env.prepare(job);
    return job;
  endfunction

  // Only the single-replica point has a target. Every point reports how
  // busy the read port was.
  task test_perf_tput(int replicas = 1);
    tb_profile prof;
    tb_job     jobs[$];
    longint    done_cycles[$];
    longint    sample_cycle[$];
    longint    sample_beats[$];
    longint    sample_bursts[$];
    longint    sample_pending[$];
    bit        sampling;
    int        total;
    int        skip;
    int        first;
    int        last;
    longint    start;
    longint    stop_cycle;
    longint    loads_end;
    real       mbps;
    real       window;
    string     plural;
    env.mem.set_fixed(200);
    env.axil.delay_pct = 0;
    prof = new();
    prof.set_dvb_rcs(752);
    env.program_profile(0, prof);
    total = 4 * env.num_cores;
    skip  = env.num_cores;

    // read port counters every 64 cycles
    sampling = 1'b1;
    fork
      while (sampling) begin
        sample_cycle.push_back(cif.cycle);
        sample_beats.push_back(env.mem.rd_beats);
        sample_bursts.push_back(env.mem.rd_bursts);
        sample_pending.push_back(env.mem.rd_pending_sum);
        env.wait_cycles(64);
      end
    join_none

    for (int j = 0; j < total; j++) begin
      jobs.push_back(perf_job(8, replicas));
      env.submit(jobs[$], j % ALC_NUM_RINGS);
    end
    env.wait_idle();
    sampling = 1'b0;
    foreach (jobs[j]) done_cycles.push_back(jobs[j].done_cycle);
    done_cycles.sort();
    start      = done_cycles[skip-1];
    stop_cycle = done_cycles[total-1];
    mbps       = real'(2 * 752 * (total - skip)) * 533.0 / real'(stop_cycle - start);
    if (replicas == 1) begin
      tb_info($sformatf("PERF throughput: %0d jobs in %0d cycles, %.1f Mbit/s (target 850)",
                        total - skip, stop_cycle - start, mbps));
      if (mbps < 850.0) tb_error("PERF throughput misses its target");
    end else begin
      tb_info($sformatf("PERF throughput, %0d replicas: %0d jobs in %0d cycles, %.1f Mbit/s%s",
                        replicas, total - skip, stop_cycle - start, mbps, " (no target)"));
    end

    // port figures from the window start to the last LLR beat, because the
    // final decodes leave the port idle
    loads_end = start;
    foreach (jobs[j]) begin
      for (int r = 0; r < replicas; r++) begin
        longint last_read;
        last_read = jobs[j].llr_region[r].last_read;
        if (last_read > loads_end) loads_end = last_read;
      end
    end
    first = 0;
    last  = sample_cycle.size() - 1;
    foreach (sample_cycle[i]) begin
      if (sample_cycle[i] <= start) first = i;
      if (sample_cycle[i] >= loads_end && i < last) last = i;
    end
    window = real'(sample_cycle[last] - sample_cycle[first]);
    if (window <= 0.0 || sample_bursts[last] == sample_bursts[first]) begin
      tb_error("PERF read port: no LLR read after the first records");
      return;
    end
    plural = (replicas == 1) ? "" : "s";
    tb_info($sformatf({"PERF read port, %0d replica%s, %0d cycles to the last LLR beat: %.2f",
                       " beats per clock, %.1f bursts outstanding, %.1f beats per burst"}, replicas,
                      plural, sample_cycle[last] - sample_cycle[first],
                      real'(sample_beats[last] - sample_beats[first]) / window,
                      real'(sample_pending[last] - sample_pending[first]) / window,
                      real'(sample_beats[last] - sample_beats[first]) /
                      real'(sample_bursts[last] - sample_bursts[first])));
  endtask

  task test_perf_latency();
    tb_profile prof;
    tb_job     job;
    longint    latency;
    env.mem.set_fixed(200);
    env.axil.delay_pct = 0;
    prof = new();
    prof.set_dvb_rcs(752);
    env.program_profile(0, prof);
    job = perf_job(6);
    env.submit(job, 0);
    env.wait_idle();
    latency = env.cring_region.last_write - job.llr_region[0].last_read;
    tb_info($sformatf("PERF latency: %0d cycles from last LLR beat to record (target 11500)",
                      latency));
    if (latency > 11500) tb_error("PERF latency misses its target");
  endtask

  // Same measurement on a punctured mask, a narrower LLR, the long window,
  // an early stop that is never met or the re-encoder off
  task perf_latency_at(int mask, int llr_width, int lsb_scale, int window64,
                       int es_mode = ALC_ES_OFF, int reenc_mode = ALC_REENC_MOTHER);
    tb_profile   prof;
    tb_job       job;
    longint      latency;
    logic [31:0] words[4];
    int          slot;
    int          exp_status;
    env.mem.set_fixed(200);
    env.axil.delay_pct = 0;
    prof = new();
    prof.set_dvb_rcs(752);
    prof.window64 = window64;
    if (es_mode >= ALC_ES_CRC) begin
      prof.crc_len  = 16;
      prof.crc_poly = 'h1021;
      prof.crc_init = 'hFFFF;
    end
    env.program_profile(0, prof);
    job            = env.new_job(0, 752);
    job.mask       = mask;
    job.iterations = 6;
    job.es_mode    = es_mode;
    job.llr_width  = llr_width;
    job.lsb_scale  = lsb_scale;
    job.replicas   = 1;
    job.reenc_mode = reenc_mode;

    // The opposed stimulus of a single replica gives every value full scale
    // towards bit 0, so the decisions stay zero. Their CRC register is then
    // INIT times a power of x, never zero, and the CRC never passes. The
    // stable rule needs decisions that keep changing, which random LLRs give
    // with this seed, and the record check below fails any run that stops.
    case (es_mode)
      ALC_ES_CRC: job.stim = TB_STIM_OPPOSED;
      ALC_ES_STABLE, ALC_ES_EITHER: job.stim = TB_STIM_RANDOM;
      default: job.stim = TB_STIM_NOISY;
    endcase
    env.prepare(job);
    env.submit(job, 0);
    env.wait_idle();
    latency = env.cring_region.last_write - job.llr_region[0].last_read;
    tb_info($sformatf({"PERF latency: mask %0d, %0d-bit, W %0d, early stop %0d, re-encoder %0d:",
                       " %0d cycles from last LLR beat to record (target 11500)"}, mask,
                      llr_width, window64 ? 64 : 32, es_mode, reenc_mode, latency));
    tb_info($sformatf("PERF stream of %0d beats, first extrinsic write %0d cycles after its last",
                      job.llr_region[0].read_bytes / 16,
                      job.first_mon - job.llr_region[0].last_read));

    // the record itself, so that an early stop cannot pass
    slot = (env.cring_cons - 1) & ((1 << env.cring_log2) - 1);
    for (int i = 0; i < 4; i++) words[i] = env.mem.peek32(env.cring_base + 16 * slot + 4 * i);
    tb_info($sformatf({"PERF record: status %02h, %0d half-iterations, CRC_CHECKED %0d,",
                       " CRC_PASS %0d"}, words[1][7:0], words[2][5:0], words[2][10],
                      words[2][8]));
    exp_status = (es_mode == ALC_ES_OFF) ? ALC_ST_OK : ALC_ST_NOT_CONVERGED;
    if (words[0] != job.tag || words[1][7:0] != 8'(exp_status) || words[2][5:0] != 6'd12 ||
        words[2][8] != 1'b0 || words[2][10] != 1'(es_mode >= ALC_ES_CRC)) begin
      tb_error($sformatf({"PERF latency record %h %h %h %h, expected tag %h, status %02h,",
                          " 12 half-iterations, CRC_PASS 0 and CRC_CHECKED %0d"}, words[0],
                         words[1], words[2], words[3], job.tag, exp_status,
                         es_mode >= ALC_ES_CRC));
    end
    if (latency > 11500) tb_error("PERF latency misses its target");
  endtask

  `include "tb_tests_regs.svh"
  `include "tb_tests_axi.svh"

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  // A seed case of the list, NAME_seedN, runs the sequence NAME on the seed
  // that the list gives it.
  function string sequence_name(string name);
    for (int i = name.len() - 5; i > 0; i--) begin
      if (name.substr(i, i + 4) == "_seed") return name.substr(0, i - 1);
    end
    return name;
  endfunction

  // The pause test fills the completion ring with three records.
  task run(string name);
    name = sequence_name(name);
    start((name == "watchdog_pause") ? 2 : 6);
    case (name)
      "smoke": test_smoke();
      "random": test_random();
      "noiseless": test_noiseless();
      "reject": test_reject();
      "reset": test_reset();
      "pingpong": test_pingpong();
      "memstress": test_memstress();
      "errors": test_errors();
      "cwerr": test_cwerr();
      "desc_err": test_desc_err();
      "abort": test_abort();
      "watchdog": test_watchdog();
      "watchdog_pause": test_watchdog_pause();
      "abort_done": test_abort_done();
      "profile_swap": test_profile_swap();
      "regs_map": test_regs_map();
      "regs_axil": test_regs_axil();
      "regs_irq": test_regs_irq();
      "regs_ring": test_regs_ring();
      "regs_reset": test_regs_reset();
      "regs_tables": test_regs_tables();
      "regs_wdog": test_regs_wdog();
      "regs_small_rings": test_regs_small_rings();
      "regs_doorbell": test_regs_doorbell();
      "regs_desc_halt": test_regs_desc_halt();
      "regs_reject_order": test_regs_reject_order();
      "full": test_full();
      "perf_tput": test_perf_tput();
      "perf_tput_rep2": test_perf_tput(2);
      "perf_tput_rep4": test_perf_tput(4);
      "perf_latency": test_perf_latency();
      "perf_latency_r45": perf_latency_at(1, 6, 8, 0);
      "perf_latency_r67": perf_latency_at(2, 6, 8, 0);
      "perf_latency_r67_w4": perf_latency_at(2, 4, 8, 0);
      "perf_latency_w64": perf_latency_at(0, 8, 2, 1);
      "perf_latency_4b_r45": perf_latency_at(1, 4, 8, 1);
      "perf_latency_4b_r67": perf_latency_at(2, 4, 8, 1);
      "perf_latency_crc_r67": perf_latency_at(2, 4, 8, 0, ALC_ES_CRC);
      "perf_latency_crc_w64": perf_latency_at(0, 8, 2, 1, ALC_ES_CRC);
      "perf_latency_worst": perf_latency_at(2, 4, 8, 1, ALC_ES_CRC);
      "perf_latency_noreenc": perf_latency_at(2, 4, 8, 1, ALC_ES_CRC, ALC_REENC_OFF);
      "perf_latency_stable": perf_latency_at(2, 4, 8, 1, ALC_ES_STABLE);
      "perf_latency_either": perf_latency_at(2, 4, 8, 1, ALC_ES_EITHER);
      "axi_desc_err": test_axi_desc_err();
      "axi_llr_err": test_axi_llr_err();
      "axi_wr_err": test_axi_wr_err();
      "axi_cwerr_wrap": test_axi_cwerr_wrap();
      "axi_stall": test_axi_stall();
      "axi_rings_small": test_axi_rings_small();
      "axi_rings_large": test_axi_rings_large();
      "axi_desc_drop": test_axi_desc_drop();
      "axi_fast": test_axi_fast();
      "axi_cring_hold": test_axi_cring_hold();
      "axi_desc_fields": test_axi_desc_fields();
      "axi_abort_slow": test_axi_abort_slow();
      "axi_exokay": test_axi_exokay();
      "axi_err_soak": test_axi_err_soak();
      default: tb_error($sformatf("unknown test %s", name));
    endcase
    stop();
  endtask

endclass
