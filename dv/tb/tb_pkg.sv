// ============================================================================
// tb_pkg.sv : top-level testbench classes
// ============================================================================

package tb_pkg;

  import alc_pkg::*;
  import alc_dpi_pkg::*;

  localparam int unsigned TB_ADDR_WIDTH = 40;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int unsigned error_count;
  int unsigned error_limit = 1;
  event        error_limit_reached;
  longint      now_cycle;
  bit          reset_expected;
  bit          verbose;

  // tb_top ends the test on this event, so a design stuck in reset fails
  // at its first error instead of at the cycle watchdog
  function automatic void tb_count_error();
    error_count++;
    if (error_limit != 0 && error_count == error_limit) ->error_limit_reached;
  endfunction

  function automatic void tb_error(string msg);
    $display("[%0d] ERROR: %s", now_cycle, msg);
    tb_count_error();
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", now_cycle, msg);
  endfunction

  // bound core monitors, numbered as they start
  string       core_names[$];

  function automatic int register_core(string name);
    core_names.push_back(name);
    return core_names.size() - 1;
  endfunction

  // ==========================================================================
  // Random streams
  // ==========================================================================

  // Each long-running testbench process draws from a stream of its own,
  // seeded from the test seed (+verilator+seed+N, 0 without it) and the
  // process's fixed name by FNV-1a, so that its draws do not depend on when
  // other processes draw.
  function automatic int unsigned tb_stream_seed(string name);
    int unsigned seed;
    int unsigned h;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    h = 32'h811C_9DC5;
    for (int i = 0; i < 4; i++) h = (h ^ seed[8*i+:8]) * 32'h0100_0193;
    foreach (name[i]) h = (h ^ name[i]) * 32'h0100_0193;
    return h;
  endfunction

  // In Verilator 5.052 the processes of a testbench that uses std::process
  // have a generator each, and $urandom in any task or function draws from
  // the generator of the calling process. Without std::process they all
  // share one.
  function automatic void tb_seed_process(string name);
    std::process::self().srandom(tb_stream_seed(name));
  endfunction

  // A stream owned by an object, for draws that belong to a shared driver
  // rather than to the process that calls it. $urandom in a method would draw
  // from the caller's stream, so the object's own generator is reached
  // through randomize().
  class tb_stream;
    rand bit [31:0] value;

    function new(string name);
      this.srandom(tb_stream_seed(name));
    endfunction

    // as $urandom_range(hi, lo), for hi >= lo
    function int unsigned range(int unsigned hi, int unsigned lo = 0);
      void'(this.randomize());
      return lo + value % (hi - lo + 1);
    endfunction
  endclass

  `include "tb_axi_mem.svh"
  `include "tb_axil_drv.svh"
  `include "tb_profile.svh"
  `include "tb_job.svh"
  `include "tb_scoreboard.svh"
  `include "tb_env.svh"
  `include "tb_tests.svh"
  `include "tb_tests_cov.svh"
  `include "tb_tests_rules.svh"
  `include "tb_tests_spec_jobs.svh"
  `include "tb_tests_spec_regs.svh"

  // scoreboard reached by the bound core monitors
  tb_scoreboard sb;

endpackage
