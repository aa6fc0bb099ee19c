// ============================================================================
// tb_scoreboard.svh : record, output and monitor checks against the model
// ============================================================================

class tb_scoreboard;

  tb_axi_mem   mem;
  tb_job       jobs[int unsigned];
  tb_job       done[$];
  int          core_read_id[int];
  int          ext_checked;
  int          dec_checked;
  int          records;
  int          starts;
  int          successor_aborts;
  int          successor_kept;
  int          drain_load_cycles[int];
  int          mismatch_reports;
  bit          mon_enable;

  function new(tb_axi_mem mem);
    this.mem        = mem;
    this.mon_enable = 1'b1;
  endfunction

  function void add(tb_job job);
    if (jobs.exists(job.tag)) tb_error($sformatf("tag %0h used twice", job.tag));
    jobs[job.tag] = job;
  endfunction

  function void release_job(tb_job job);
    foreach (job.llr_region[r]) begin
      if (job.llr_region[r] != null) mem.remove_region(job.llr_region[r]);
    end
    if (job.dec_region != null) mem.remove_region(job.dec_region);
    if (job.code_region != null) mem.remove_region(job.code_region);
    job.release_model();
  endfunction

  // Drops every job without a record, as a reset does.
  function void abandon_all();
    foreach (jobs[tag]) release_job(jobs[tag]);
    jobs.delete();
  endfunction

  // A descriptor that was never fetched gets no record.
  function void forget(tb_job job);
    jobs.delete(job.tag);
    release_job(job);
  endfunction

  function int pending();
    return jobs.size();
  endfunction

  // ==========================================================================
  // Bound monitor checks
  // ==========================================================================

  // A rejected descriptor must never reach a core, whether its record has
  // been written yet or not.
  function void core_start(int core, int unsigned tag);
    tb_job job;
    if (!mon_enable) return;
    starts++;
    if (!jobs.exists(tag)) begin
      tb_error($sformatf("%s started tag %0h with no job in flight", core_names[core], tag));
      return;
    end
    job = jobs[tag];
    if (!job.accepted()) begin
      tb_error($sformatf("%s started rejected tag %0h (status %02h)", core_names[core], tag,
                         job.exp_status));
    end
    if (job.core >= 0) begin
      tb_error($sformatf("tag %0h started on cores %0d and %0d", tag, job.core, core));
    end
    job.core        = core;
    job.start_cycle = now_cycle();
  endfunction

  // load end and decode start of a job's half
  function void half_ready(int unsigned tag);
    if (!mon_enable || !jobs.exists(tag)) return;
    jobs[tag].ready_cycle = now_cycle();
  endfunction

  function void half_decoding(int unsigned tag);
    if (!mon_enable || !jobs.exists(tag)) return;
    jobs[tag].decode_cycle = now_cycle();
  endfunction

  // Counts the aborts of a decoding half while its successor waits in the
  // other half, and those in which the successor itself is not aborted.
  function void core_abort(int core, alc_half_state_e state, alc_half_state_e other_state,
                           bit other_abort);
    if (!mon_enable) return;
    if (verbose) begin
      tb_info($sformatf("%s abort of a %s half beside a %s half%s", core_names[core],
                        state.name(), other_state.name(), other_abort ? " also aborted" : ""));
    end
    if (state != ALC_HALF_DECODING) return;
    if (other_state inside {ALC_HALF_LOADING, ALC_HALF_READY}) begin
      successor_aborts++;
      if (!other_abort) successor_kept++;
    end
  endfunction

  // cycles in which one half of a core drains while its other half loads
  function void drain_beside_load(int core);
    if (!mon_enable) return;
    if (!drain_load_cycles.exists(core)) drain_load_cycles[core] = 0;
    drain_load_cycles[core]++;
  endfunction

  function tb_job monitor_job(int core, int unsigned tag, int half_iter, string what);
    tb_job job;
    if (!jobs.exists(tag)) begin
      tb_error($sformatf("%s %s write for tag %0h with no job in flight", core_names[core], what,
                         tag));
      return null;
    end
    job = jobs[tag];
    if (!job.accepted()) begin
      tb_error($sformatf("%s %s write for rejected tag %0h", core_names[core], what, tag));
      return null;
    end
    if (job.core < 0) job.core = core;
    else if (job.core != core) begin
      tb_error($sformatf("tag %0h written by cores %0d and %0d", tag, job.core, core));
    end
    if (half_iter < 1 || half_iter > 2 * job.iterations) begin
      tb_error($sformatf("%s %s write of tag %0h in half-iteration %0d", core_names[core], what,
                         tag, half_iter));
      return null;
    end
    if (job.first_mon < 0) job.first_mon = now_cycle();
    job.last_mon = now_cycle();
    return job;
  endfunction

  function void mismatch(string msg);
    mismatch_reports++;
    if (mismatch_reports <= 10) tb_error(msg);
    else tb_count_error();
  endfunction

  function void ext_write(int core, int unsigned tag, int half_iter, int addr, int data);
    tb_job job;
    int    key;
    if (!mon_enable) return;
    job = monitor_job(core, tag, half_iter, "extrinsic");
    if (job == null) return;
    key = half_iter * 4096 + addr;
    if (addr >= job.n_couples) begin
      mismatch($sformatf("tag %0h h %0d extrinsic address %0d beyond N", tag, half_iter, addr));
      return;
    end
    if (job.ext_seen.exists(key)) begin
      mismatch($sformatf("tag %0h h %0d extrinsic address %0d written twice", tag, half_iter,
                         addr));
    end
    job.ext_seen[key] = 1'b1;
    if (!job.ext_writes.exists(half_iter)) job.ext_writes[half_iter] = 0;
    job.ext_writes[half_iter]++;
    for (int l = 0; l < 3; l++) begin
      int expect_llr;
      expect_llr = alc_dpi_ext(job.h, half_iter, addr, l) & 8'hFF;
      if (((data >> (8 * l)) & 8'hFF) != expect_llr) begin
        mismatch($sformatf({"%s tag %0h h %0d addr %0d extrinsic word %06h,",
                            " model LLR %0d = %02h"}, core_names[core], tag, half_iter, addr,
                           data, l, expect_llr));
        break;
      end
    end
    ext_checked++;
  endfunction

  function void dec_write(int core, int unsigned tag, int half_iter, int addr, int bits);
    tb_job job;
    int    key;
    int    expect_bits;
    if (!mon_enable) return;
    job = monitor_job(core, tag, half_iter, "decision");
    if (job == null) return;
    key = half_iter * 4096 + addr;
    if (addr >= job.n_couples) begin
      mismatch($sformatf("tag %0h h %0d decision address %0d beyond N", tag, half_iter, addr));
      return;
    end
    if (job.dec_seen.exists(key)) begin
      mismatch($sformatf("tag %0h h %0d decision address %0d written twice", tag, half_iter,
                         addr));
    end
    job.dec_seen[key] = 1'b1;
    if (!job.dec_writes.exists(half_iter)) job.dec_writes[half_iter] = 0;
    job.dec_writes[half_iter]++;
    expect_bits = alc_dpi_dec(job.h, half_iter, addr);
    if (bits != expect_bits) begin
      mismatch($sformatf("%s tag %0h h %0d couple %0d decision %0d, model %0d", core_names[core],
                         tag, half_iter, addr, bits, expect_bits));
    end
    dec_checked++;
  endfunction

  // ==========================================================================
  // Completion record
  // ==========================================================================

  function void check_output(tb_job job, tb_region region, int which, longint unsigned base,
                             int bytes, string name);
    int bad;
    bad = 0;
    if (region.write_bytes != bytes) begin
      tb_error($sformatf("tag %0h %s: %0d bytes written, expected %0d", job.tag, name,
                         region.write_bytes, bytes));
    end
    for (int i = 0; i < bytes; i++) begin
      int expect_byte;
      expect_byte = alc_dpi_out_byte(job.h, which, i);
      if (mem.peek(base + i) != byte'(expect_byte)) begin
        if (bad < 4) begin
          tb_error($sformatf("tag %0h %s byte %0d is %02h, model %02h", job.tag, name, i,
                             mem.peek(base + i), byte'(expect_byte)));
        end
        bad++;
      end
    end
    if (bad > 4) tb_error($sformatf("tag %0h %s: %0d bytes differ in all", job.tag, name, bad));
  endfunction

  function void check_record(logic [31:0] words[4]);
    tb_job job;
    int    half_iters;
    records++;
    if (verbose) tb_info($sformatf("record %h %h %h %h", words[0], words[1], words[2], words[3]));
    if (words[0] == 0 && words[1][7:0] == ALC_ST_DESC_READ_ERR) begin
      foreach (jobs[tag]) begin
        if (jobs[tag].inject == ALC_ST_DESC_READ_ERR && jobs[tag].ring == int'(words[1][9:8]) &&
            jobs[tag].slot == int'(words[1][31:16])) begin
          words[0] = tag;
          jobs[tag].exp_rec[0] = '0;
        end
      end
    end
    if (!jobs.exists(words[0])) begin
      tb_error($sformatf("record %h %h %h %h for no job in flight", words[0], words[1], words[2],
                         words[3]));
      return;
    end
    job = jobs[words[0]];
    jobs.delete(words[0]);
    job.done_cycle = now_cycle();
    if (job.inject == ALC_ST_DESC_READ_ERR) words[0] = '0;
    if (job.may_abort && words[1][7:0] == ALC_ST_ABORTED) job.inject = ALC_ST_ABORTED;
    if (job.may_timeout && words[1][7:0] == ALC_ST_TIMEOUT) job.inject = ALC_ST_TIMEOUT;

    // validated after its profile was disabled
    if (job.may_disable && words[1][7:0] == ALC_ST_PROFILE_DISABLED) begin
      job.exp_status      = ALC_ST_PROFILE_DISABLED;
      job.exp_rec[1][7:0] = ALC_ST_PROFILE_DISABLED;
      job.exp_rec[2]      = '0;
      job.exp_rec[3]      = '0;
    end

    // An injected bus error replaces the status. A read error leaves words 2
    // and 3 zero, and a write error leaves them as the decode set them.
    if (job.inject != ALC_ST_OK) begin
      job.exp_rec[1][7:0] = 8'(job.inject);
      if (job.inject != ALC_ST_WRITE_ERR) begin
        job.exp_rec[2] = '0;
        job.exp_rec[3] = '0;
      end
    end

    for (int i = 0; i < 4; i++) begin
      if (words[i] !== job.exp_rec[i]) begin
        tb_error($sformatf("tag %0h record word %0d is %h, expected %h (%s)", job.tag, i,
                           words[i], job.exp_rec[i], job.describe()));
      end
    end

    // nothing of a rejected job may reach a core or memory
    if (!job.accepted()) begin
      if (job.first_mon >= 0) tb_error($sformatf("rejected tag %0h reached a core", job.tag));
      foreach (job.llr_region[r]) begin
        if (job.llr_region[r] != null && job.llr_region[r].read_bytes != 0) begin
          tb_error($sformatf("rejected tag %0h had its LLRs read", job.tag));
        end
      end
      done.push_back(job);
      release_job(job);
      return;
    end

    // an aborted or timed-out job stops anywhere, so only its own writes count
    if (job.inject == ALC_ST_ABORTED || job.inject == ALC_ST_TIMEOUT) begin
      done.push_back(job);
      release_job(job);
      return;
    end

    // a job with a read error decodes nothing and writes nothing
    if (job.inject == ALC_ST_LLR_READ_ERR || job.inject == ALC_ST_DESC_READ_ERR) begin
      if (job.first_mon >= 0) tb_error($sformatf("tag %0h decoded after a read error", job.tag));
      if (job.dec_region.write_bytes != 0 ||
          (job.code_region != null && job.code_region.write_bytes != 0)) begin
        tb_error($sformatf("tag %0h wrote output after a read error", job.tag));
      end
      done.push_back(job);
      release_job(job);
      return;
    end

    // every half-iteration writes every couple once
    half_iters = int'(job.exp_rec[2][5:0]);
    for (int hi = 1; hi <= half_iters; hi++) begin
      int ext_count;
      int dec_count;
      ext_count = job.ext_writes.exists(hi) ? job.ext_writes[hi] : 0;
      dec_count = job.dec_writes.exists(hi) ? job.dec_writes[hi] : 0;
      if (ext_count != job.n_couples || dec_count != job.n_couples) begin
        tb_error($sformatf("tag %0h h %0d: %0d extrinsic and %0d decision writes, N = %0d",
                           job.tag, hi, ext_count, dec_count, job.n_couples));
      end
    end
    foreach (job.dec_writes[hi]) begin
      if (hi > half_iters) begin
        tb_error($sformatf("tag %0h wrote decisions in half-iteration %0d after stopping at %0d",
                           job.tag, hi, half_iters));
      end
    end

    // stream reads and output writes
    for (int r = 0; r < job.replicas; r++) begin
      int beats;
      beats = (job.stream_bytes + 15) / 16;
      if (job.llr_region[r].read_bytes != 16 * beats) begin
        tb_error($sformatf("tag %0h replica %0d: %0d bytes read, expected %0d", job.tag, r,
                           job.llr_region[r].read_bytes, 16 * beats));
      end

      // Skip the ID check for a stream of zero beats. A mask that transmits
      // nothing gives one, and the block must issue no read for it.
      if (beats == 0) continue;
      if (job.core >= 0) begin
        if (!core_read_id.exists(job.core)) begin
          foreach (core_read_id[c]) begin
            if (core_read_id[c] == job.llr_region[r].read_id) begin
              tb_error($sformatf("cores %0d and %0d both read with id %0d", c, job.core,
                                 core_read_id[c]));
            end
          end
          core_read_id[job.core] = job.llr_region[r].read_id;
        end else if (core_read_id[job.core] != job.llr_region[r].read_id) begin
          tb_error($sformatf("tag %0h decoded by %s but read with id %0d, not %0d", job.tag,
                             core_names[job.core], job.llr_region[r].read_id,
                             core_read_id[job.core]));
        end
      end
    end
    if (job.inject == ALC_ST_OK || job.err_region != job.dec_region) begin
      check_output(job, job.dec_region, 0, job.dec_addr, job.dec_bytes, "decisions");
    end
    if (job.reenc_mode != ALC_REENC_OFF && job.err_region != job.code_region) begin
      check_output(job, job.code_region, 1, job.code_addr, job.code_bytes, "re-encoded output");
    end
    done.push_back(job);
    release_job(job);
  endfunction

endclass
