// ============================================================================
// tb_stream_pkg.sv : random streams of testbench processes
// ============================================================================

package tb_stream_pkg;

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

endpackage
