// ============================================================================
// tb_tests_spec_race.svh : dispatch to a busy core beside an idle one
// ============================================================================

// ============================================================================
// Dispatch probe at the slice ports
// ============================================================================

typedef struct {
  longint      cycle;
  int          slice;
  int          core;
  int unsigned tag;
  bit          to_idle;
  bit          to_busy;
  int          idle_core;
  int          idle_age;
} tb_dispatch_t;

class tb_dispatch_probe;

  int           num_slices;
  int           slice_core[];
  longint       cycle;
  bit           held;
  bit           evaluated;
  bit           valid[];
  bit           ready[];
  bit           busy[];
  int unsigned  tag[];

  // bit 0 is the held cycle, bits 1 and 2 the two cycles before it
  logic [2:0]   idle_hist[];
  logic [2:0]   took_hist[];

  tb_dispatch_t dispatches[$];
  tb_dispatch_t races[$];
  longint       idle_rises[int][$];
  int           unpromised;

  function new(int num_slices);
    this.num_slices = num_slices;
    slice_core      = new[num_slices];
    valid           = new[num_slices];
    ready           = new[num_slices];
    busy            = new[num_slices];
    tag             = new[num_slices];
    idle_hist       = new[num_slices];
    took_hist       = new[num_slices];
    foreach (slice_core[s]) begin
      slice_core[s] = -1;
      valid[s]      = 1'b0;
      idle_hist[s]  = '0;
      took_hist[s]  = '0;
    end
    held       = 1'b0;
    evaluated  = 1'b0;
    unpromised = 0;
  endfunction

  // The core monitor inside a slice carries the slice's own path.
  function int core_of(int slice);
    string prefix;
    int    found;
    if (slice_core[slice] != -1) return slice_core[slice];
    prefix = slice_names[slice];
    for (int i = prefix.len() - 1; i > 0; i--) begin
      if (prefix[i] == ".") begin
        prefix = prefix.substr(0, i);
        break;
      end
    end
    found = 0;
    foreach (core_names[c]) begin
      if (core_names[c].len() > prefix.len() &&
          core_names[c].substr(0, prefix.len() - 1) == prefix) begin
        slice_core[slice] = c;
        found++;
      end
    end
    if (found != 1) begin
      tb_error($sformatf("%s holds %0d core monitors", slice_names[slice], found));
      slice_core[slice] = -2;
    end
    return slice_core[slice];
  endfunction

  // Samples of one edge arrive from every slice before the first sample of
  // the next edge, so the held edge is complete when a later one begins.
  function void sample(int slice, longint at, bit valid_now, bit ready_now, bit idle_now,
                       bit busy_now, int unsigned tag_now);
    if (held && at != cycle) begin
      if (!evaluated) evaluate();
      evaluated = 1'b0;
      foreach (idle_hist[s]) begin
        longint shift;
        shift        = (at - cycle > 3) ? 3 : at - cycle;
        idle_hist[s] = idle_hist[s] << shift;
        took_hist[s] = took_hist[s] << shift;
        valid[s]     = 1'b0;
      end
    end
    cycle               = at;
    held                = 1'b1;
    valid[slice]        = valid_now;
    ready[slice]        = ready_now;
    busy[slice]         = busy_now;
    tag[slice]          = tag_now;
    idle_hist[slice][0] = idle_now;
    took_hist[slice][0] = valid_now;
  endfunction

  // A core counts as idle for a dispatch if it was idle in that cycle or
  // one of the two before and took no job of its own from then on.
  function void evaluate();
    evaluated = 1'b1;
    for (int s = 0; s < num_slices; s++) begin
      tb_dispatch_t item;
      if (idle_hist[s][0] && !idle_hist[s][1]) idle_rises[core_of(s)].push_back(cycle);
      if (!valid[s]) continue;
      if (!ready[s]) unpromised++;
      item.cycle     = cycle;
      item.slice     = s;
      item.core      = core_of(s);
      item.tag       = tag[s];
      item.to_idle   = idle_hist[s][0];
      item.to_busy   = busy[s];
      item.idle_core = -1;
      item.idle_age  = -1;
      for (int age = 0; age < 3 && item.to_busy && item.idle_core < 0; age++) begin
        for (int other = 0; other < num_slices; other++) begin
          if (other == s || !idle_hist[other][age]) continue;
          if ((took_hist[other] & 3'((2 << age) - 1)) != 0) continue;
          item.idle_core = core_of(other);
          item.idle_age  = age;
          break;
        end
      end
      dispatches.push_back(item);
      if (item.idle_core >= 0) races.push_back(item);
    end
  endfunction

  function void flush();
    if (held && !evaluated) evaluate();
  endfunction

  function longint dispatch_cycle(int unsigned tag);
    foreach (dispatches[i]) if (dispatches[i].tag == tag) return dispatches[i].cycle;
    return -1;
  endfunction

  function longint idle_after(int core, longint at);
    if (!idle_rises.exists(core)) return -1;
    foreach (idle_rises[core][i]) if (idle_rises[core][i] > at) return idle_rises[core][i];
    return -1;
  endfunction

endclass

// reached by the bound slice monitors, set only while a test reads it
tb_dispatch_probe dispatch_probe;

// ============================================================================
// Test
// ============================================================================

class tb_tests_spec_race extends tb_tests_spec_flow;

  function new(tb_env env, virtual tb_clk_if cif);
    super.new(env, cif);
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // for use while the consumer is stopped
  task wait_record(tb_job job);
    longint start;
    start = cif.cycle;
    while (env.sb.jobs.exists(job.tag) && cif.cycle - start < 200_000) begin
      env.wait_cycles(128);
      env.drain_records();
    end
    if (env.sb.jobs.exists(job.tag)) tb_error($sformatf("tag %0h has no record", job.tag));
  endtask

  // Checks that every dispatch seen at a slice reached its core and ended in
  // a record, and reports each raced job against the job ahead of it in its
  // core. The extra wait of a raced job is the time its loaded half stayed
  // READY beyond the least READY time of a job sent to an idle core.
  function void report_probe(tb_dispatch_probe probe, int first_done, int first_starts,
                             string what);
    tb_job  by_tag      [int unsigned];
    tb_job  last_on_core[int];
    tb_job  blocker     [int unsigned];
    int     to_idle;
    int     to_busy;
    longint idle_wait_min;
    longint idle_wait_max;
    longint extra_sum;
    longint extra_max;

    foreach (env.sb.done[i]) if (i >= first_done) by_tag[env.sb.done[i].tag] = env.sb.done[i];
    if (probe.dispatches.size() == 0) tb_error($sformatf("%s: no dispatch at the slices", what));
    if (probe.dispatches.size() != env.sb.starts - first_starts) begin
      tb_error($sformatf("%s: %0d dispatches seen at the slices, %0d jobs taken by the cores",
                         what, probe.dispatches.size(), env.sb.starts - first_starts));
    end
    if (probe.unpromised != 0) begin
      tb_error($sformatf("%s: %0d dispatches without disp_ready_o", what, probe.unpromised));
    end

    to_idle       = 0;
    to_busy       = 0;
    idle_wait_min = -1;
    idle_wait_max = -1;
    foreach (probe.dispatches[i]) begin
      tb_dispatch_t item;
      tb_job        job;
      longint       ready_wait;
      item = probe.dispatches[i];
      if (!by_tag.exists(item.tag)) begin
        tb_error($sformatf("%s: tag %0h dispatched at cycle %0d has no record", what, item.tag,
                           item.cycle));
        continue;
      end
      job = by_tag[item.tag];
      if (job.core != item.core) begin
        tb_error($sformatf("%s: tag %0h seen at %s but taken by core %0d", what, item.tag,
                           slice_names[item.slice], job.core));
      end
      if (job.ready_cycle < 0 || job.decode_cycle < 0) begin
        tb_error($sformatf("%s: tag %0h without a load end or decode start", what, item.tag));
        continue;
      end
      if (last_on_core.exists(item.core)) blocker[item.tag] = last_on_core[item.core];
      last_on_core[item.core] = job;
      ready_wait = job.decode_cycle - job.ready_cycle;
      if (item.to_busy) to_busy++;
      if (item.to_idle) begin
        to_idle++;
        if (idle_wait_min < 0 || ready_wait < idle_wait_min) idle_wait_min = ready_wait;
        if (ready_wait > idle_wait_max) idle_wait_max = ready_wait;
      end
    end
    if (idle_wait_min < 0) tb_error($sformatf("%s: no job sent to an idle core", what));
    tb_info($sformatf({"%s: %0d dispatches, %0d to an idle core (READY for %0d to %0d",
                       " cycles), %0d to a busy core"}, what, probe.dispatches.size(), to_idle,
                      idle_wait_min, idle_wait_max, to_busy));

    extra_sum = 0;
    extra_max = 0;
    foreach (probe.races[r]) begin
      tb_dispatch_t item;
      tb_job        job;
      longint       extra;
      string        ahead;
      item = probe.races[r];
      if (!by_tag.exists(item.tag) || by_tag[item.tag].decode_cycle < 0) continue;
      job   = by_tag[item.tag];
      extra = job.decode_cycle - job.ready_cycle - idle_wait_min;
      extra_sum += extra;
      if (extra > extra_max) extra_max = extra;
      ahead = "no job ahead seen";
      if (blocker.exists(item.tag)) begin
        ahead = $sformatf("job ahead: tag %0h, N = %0d, %0d iterations, decoded %0d to %0d",
                          blocker[item.tag].tag, blocker[item.tag].n_couples,
                          blocker[item.tag].iterations, blocker[item.tag].decode_cycle,
                          blocker[item.tag].last_mon);
      end
      tb_info($sformatf({"%s: race %0d at cycle %0d, tag %0h (N = %0d, %0d iterations) to",
                         " busy core %0d while core %0d was idle %0d cycles before, READY %0d",
                         " to %0d, dispatch to decode %0d cycles, extra wait %0d cycles, %s"},
                        what, r, item.cycle, item.tag, job.n_couples, job.iterations, item.core,
                        item.idle_core, item.idle_age, job.ready_cycle, job.decode_cycle,
                        job.decode_cycle - item.cycle, extra, ahead));
    end
    tb_info($sformatf({"PERF dispatch race, %s: %0d of %0d dispatches to a busy core beside an",
                       " idle one, extra wait %0d cycles in all, %0d at most"}, what,
                      probe.races.size(), probe.dispatches.size(), extra_sum, extra_max));
  endfunction

  // ==========================================================================
  // Random traffic
  // ==========================================================================

  // Jobs are drawn as in the random test and go to random rings. Three
  // submissions in four are followed by a gap of up to 6,000 cycles, so the
  // cores pass between idle, half busy and full.
  task race_traffic(int batches, int jobs_per_batch);
    int profile_n[ALC_NUM_PROFILES];
    for (int b = 0; b < batches; b++) begin
      load_random_profiles(profile_n, ALC_NUM_PROFILES);
      for (int j = 0; j < jobs_per_batch; j++) begin
        tb_job job;
        int    p;
        p   = (j < ALC_NUM_PROFILES) ? j : $urandom_range(ALC_NUM_PROFILES - 1, 0);
        job = env.new_job(p, profile_n[p]);
        env.randomize_job(job);
        env.prepare(job);
        env.submit(job, $urandom_range(ALC_NUM_RINGS - 1, 0));
        if ($urandom_range(3, 0) != 0) env.wait_cycles($urandom_range(6000, 0));
      end
      env.wait_idle();
      tb_info($sformatf("batch %0d done, %0d records, %0d extrinsic and %0d decisions checked", b,
                        env.sb.records, env.sb.ext_checked, env.sb.dec_checked));
    end
  endtask

  // ==========================================================================
  // Release against the free of a core
  // ==========================================================================

  // A long job on the lower core keeps it busy. A short job runs on the
  // other core, and a second short job waits under DISPATCH_HOLD until the
  // hold is cleared at a swept offset from the first one's dispatch. Memory
  // and register timing are fixed and the consumer is stopped, so each trial
  // repeats the calibrated timing.
  task release_trial(input int offset, inout tb_job ahead, output tb_job first,
                    output tb_job second);
    longint target;
    if (ahead == null || !env.sb.jobs.exists(ahead.tag) ||
        cif.cycle - ahead.start_cycle > 2 * ahead.iterations * ahead.n_couples - 6000) begin
      if (ahead != null) wait_record(ahead);
      ahead = long_job(1, env.profiles[1].n_couples);
      env.submit(ahead, 0);
      wait_dispatch(ahead);
    end

    // the long job's LLR reads would slow the short jobs
    while (ahead.decode_cycle < 0 && env.sb.jobs.exists(ahead.tag)) env.wait_cycles(16);
    first = long_job(0, ALC_MIN_COUPLES, 1);
    env.submit(first, 0);
    wait_dispatch(first);
    env.axil.write(ALC_REG_CTRL, 32'h1);
    second = long_job(0, ALC_MIN_COUPLES, 1);
    env.submit(second, 0);
    target = first.start_cycle + offset;
    if (cif.cycle >= target) begin
      tb_error($sformatf("release offset %0d passed before the second job was queued", offset));
    end
    while (cif.cycle < target) env.wait_cycles(1);
    env.axil.write(ALC_REG_CTRL, 32'h0);
    wait_dispatch(second);
    wait_record(first);
    if (second.core == ahead.core) begin
      wait_record(ahead);
      ahead = null;
    end
    wait_record(second);
  endtask

  task release_sweep(tb_dispatch_probe probe);
    tb_job        ahead;
    tb_job        first;
    tb_job        second;
    longint       arrival;
    longint       delay;
    longint       free_at;
    longint       reached;
    int           center;
    int           busy_seen;
    string        outcome;

    program_dvb(0);
    program_large(1);
    env.mem.set_fixed(30);
    env.axil.delay_pct = 0;
    stop_consumer();

    // The first trial releases the second job long after the first one has
    // freed its core, and places the offsets where the release meets it.
    ahead = null;
    release_trial(2000, ahead, first, second);
    arrival = probe.dispatch_cycle(first.tag);
    delay   = probe.dispatch_cycle(second.tag) - arrival - 2000;
    free_at = probe.idle_after(first.core, arrival) - arrival;
    if (arrival < 0 || delay < 0 || free_at < 0) begin
      tb_error("release sweep: the calibration trial saw no dispatch or no idle core");
      free_at = 0;
    end
    center = int'(free_at - delay);
    tb_info($sformatf({"release sweep: core %0d idle %0d cycles after the short job reached it, a",
                       " released job reaches a slice %0d cycles after the release offset"},
                      first.core, free_at, delay));

    // offsets from late to early, until a released job finds no idle core
    busy_seen = 0;
    for (int offset = center + 4; offset > center - 8 && busy_seen == 0; offset--) begin
      tb_dispatch_t item;
      release_trial(offset, ahead, first, second);
      item.core      = -1;
      item.idle_core = -1;
      item.to_idle   = 1'b0;
      foreach (probe.dispatches[i]) begin
        if (probe.dispatches[i].tag == second.tag) item = probe.dispatches[i];
      end
      if (item.idle_core < 0 && !item.to_idle) busy_seen = 1;
      if (item.idle_core >= 0) outcome = "a race";
      else if (item.to_idle) outcome = "an idle core";
      else outcome = "no idle core";
      reached = probe.dispatch_cycle(second.tag) -
                probe.idle_after(first.core, probe.dispatch_cycle(first.tag));
      tb_info($sformatf({"release sweep: release offset %0d, released job at the slices %0d cycles",
                         " after core %0d became idle, taken by core %0d, %s"}, offset, reached,
                        first.core, item.core, outcome));
    end
    if (ahead != null) wait_record(ahead);
    env.drain_records();
    restart_consumer();
    env.mem.set_random(70, 20, 120);
    env.axil.delay_pct = 30;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task test_spec_dispatch_race();
    tb_dispatch_probe probe;
    int               first_done;
    int               first_starts;
    if (slice_names.size() != env.num_cores) begin
      tb_error($sformatf("%0d slice monitors bound, %0d cores built", slice_names.size(),
                         env.num_cores));
    end

    probe          = new(slice_names.size());
    dispatch_probe = probe;
    first_done     = env.sb.done.size();
    first_starts   = env.sb.starts;
    race_traffic(6, 8 * env.num_cores);
    probe.flush();
    dispatch_probe = null;
    report_probe(probe, first_done, first_starts, "random traffic");

    // Two cores only, because any further idle core would take the job.
    if (env.num_cores != 2) begin
      tb_info($sformatf("release sweep not run on %0d cores", env.num_cores));
      return;
    end
    probe          = new(slice_names.size());
    dispatch_probe = probe;
    first_done     = env.sb.done.size();
    first_starts   = env.sb.starts;
    release_sweep(probe);
    probe.flush();
    dispatch_probe = null;
    report_probe(probe, first_done, first_starts, "release sweep");
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run(string name);
    case (name)
      "spec_dispatch_race": begin
        start();
        test_spec_dispatch_race();
        stop();
      end
      default: super.run(name);
    endcase
  endtask

endclass
