// ============================================================================
// tb_ctrl_stream.sv : random streams of the tb_ctrl processes
// ============================================================================

package tb_ctrl_stream_pkg;

  // FNV-1a of the test seed (+verilator+seed+N, 0 without it) and the name,
  // as in the top-level testbench
  function automatic int unsigned stream_seed(string name);
    int unsigned seed;
    int unsigned h;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    h = 32'h811C_9DC5;
    for (int i = 0; i < 4; i++) h = (h ^ seed[8*i+:8]) * 32'h0100_0193;
    foreach (name[i]) h = (h ^ name[i]) * 32'h0100_0193;
    return h;
  endfunction

  // $urandom in any task or function then draws from the calling process
  function automatic void seed_process(string name);
    std::process::self().srandom(stream_seed(name));
  endfunction

  // Draws of an always block come from an object, because an always block
  // is no process that can be seeded once at its start.
  class stream_c;
    rand bit [31:0] value;

    function new(string name);
      this.srandom(stream_seed(name));
    endfunction

    // as $urandom_range(hi, lo), for hi >= lo
    function int unsigned range(int unsigned hi, int unsigned lo = 0);
      void'(this.randomize());
      return lo + value % (hi - lo + 1);
    endfunction
  endclass

endpackage
