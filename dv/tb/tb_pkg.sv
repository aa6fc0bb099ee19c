// ============================================================================
// tb_pkg.sv : top-level testbench classes
// ============================================================================

package tb_pkg;

  import alc_pkg::*;
  import tb_stream_pkg::*;
  import alc_dpi_pkg::*;

  localparam int unsigned TB_ADDR_WIDTH = 40;

  // ==========================================================================
  // Reporting
  // ==========================================================================

  int unsigned error_count;
  int unsigned error_limit = 1;
  event        error_limit_reached;
  bit          reset_expected;
  bit          verbose;

  // Every stamp reads the cycle count of tb_top, which moves only by a
  // nonblocking assignment, so all processes of one edge see one number.
  virtual tb_clk_if clock_if;

  function automatic longint now_cycle();
    return (clock_if == null) ? 0 : clock_if.cycle;
  endfunction

  // tb_top ends the test on this event, so a design stuck in reset fails
  // at its first error instead of at the cycle watchdog
  function automatic void tb_count_error();
    error_count++;
    if (error_limit != 0 && error_count == error_limit) ->error_limit_reached;
  endfunction

  function automatic void tb_error(string msg);
    $display("[%0d] ERROR: %s", now_cycle(), msg);
    tb_count_error();
  endfunction

  function automatic void tb_info(string msg);
    $display("[%0d] %s", now_cycle(), msg);
  endfunction

  // bound core monitors, numbered as they start
  string       core_names[$];

  function automatic int register_core(string name);
    core_names.push_back(name);
    return core_names.size() - 1;
  endfunction

  // bound slice monitors, numbered as they start
  string       slice_names[$];

  function automatic int register_slice(string name);
    slice_names.push_back(name);
    return slice_names.size() - 1;
  endfunction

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
  `include "tb_tests_spec_flow.svh"
  `include "tb_tests_spec_race.svh"
  `include "tb_tests_spec_codec.svh"
  `include "tb_tests_spec_host.svh"
  `include "tb_tests_spec_rules.svh"
  `include "tb_tests_spec_trace.svh"
  `include "tb_tests_spec_drain.svh"

  // scoreboard reached by the bound core monitors
  tb_scoreboard sb;

endpackage
