// ============================================================================
// rng_check.sv : scratch check of per-process random streams in Verilator
// ============================================================================
//
// Not part of any make target. It shows what the seeding of dv/tb relies on,
// and should be run again when Verilator changes:
//
//   $ verilator --binary --timing -Wno-fatal -Wno-lint dv/tb/rng_check.sv \
//     --Mdir build/rng/own -o rng_check
//   $ verilator --binary --timing -Wno-fatal -Wno-lint -DSHARED dv/tb/rng_check.sv \
//     --Mdir build/rng/shared -o rng_check
//   build/rng/own/rng_check +verilator+seed+5 +NB=1 +NW=1    (and NB=3, NW=2)
//
// Process A (the test) draws two values per step, process B (a memory loop)
// draws NB values per cycle, and A makes NW driver accesses per step, each
// with a fork and a nonblocking assignment. With -DSHARED nothing names
// std::process, as in the old testbench, and A's draws change with NB and NW.
// Without it every process seeds itself from +verilator+seed and its name,
// the driver draws from an object stream and gives back the caller's state,
// and neither A's nor B's draws change with NB or NW. With +NORESTORE the
// driver keeps the caller's state as the fork and the nonblocking assignment
// left it, and A's draws change with NW.

interface rng_if;
  logic clk;
  logic sig;
endinterface

package rng_pkg;

  function automatic int unsigned stream_seed(string name);
    int unsigned seed;
    int unsigned h;
    if (!$value$plusargs("verilator+seed+%d", seed)) seed = 0;
    h = 32'h811C_9DC5;
    for (int i = 0; i < 4; i++) h = (h ^ seed[8*i+:8]) * 32'h0100_0193;
    foreach (name[i]) h = (h ^ name[i]) * 32'h0100_0193;
    return h;
  endfunction

  function automatic void seed_process(string name);
`ifndef SHARED
    std::process::self().srandom(stream_seed(name));
`endif
  endfunction

  class stream;
    rand bit [31:0] value;
    function new(string name);
      this.srandom(stream_seed(name));
    endfunction
    function int unsigned range(int unsigned hi, int unsigned lo);
      void'(this.randomize());
      return lo + value % (hi - lo + 1);
    endfunction
  endclass

  class drv;
    virtual rng_if vif;
    stream         rng;
    function new(virtual rng_if vif);
      this.vif = vif;
      this.rng = new("drv");
    endfunction
    function int delay();
`ifdef SHARED
      return $urandom_range(3, 0);
`else
      return rng.range(3, 0);
`endif
    endfunction
    task write();
`ifndef SHARED
      string state;
      state = std::process::self().get_randstate();
`endif
      fork
        repeat (delay()) @(posedge vif.clk);
        repeat (delay()) @(posedge vif.clk);
      join
      vif.sig <= 1'b1;
      @(posedge vif.clk);
      vif.sig <= 1'b0;
`ifndef SHARED
      if (!$test$plusargs("NORESTORE")) std::process::self().set_randstate(state);
`endif
    endtask
  endclass

  class mem;
    virtual rng_if vif;
    int            nb;
    int unsigned   first[$];
    task run();
      fork
        loop("mem ar");
      join_none
    endtask
    task loop(string name);
      seed_process(name);
      forever begin
        @(posedge vif.clk);
        for (int k = 0; k < nb; k++) begin
          int unsigned v;
          v = $urandom_range(99, 0);
          if (first.size() < 8) first.push_back(v);
        end
      end
    endtask
  endclass

endpackage

module rng_check;
  import rng_pkg::*;

  rng_if intf ();
  initial begin
    intf.clk = 1'b0;
    forever #5 intf.clk = ~intf.clk;
  end

  int nb;
  int nw;
  mem m;
  drv d;
  int unsigned a[$];

  initial begin
    seed_process("test");
    if (!$value$plusargs("NB=%d", nb)) nb = 1;
    if (!$value$plusargs("NW=%d", nw)) nw = 1;
    d      = new(intf);
    m      = new();
    m.vif  = intf;
    m.nb   = nb;
    m.run();
    for (int i = 0; i < 6; i++) begin
      repeat (3) @(posedge intf.clk);
      for (int w = 0; w < nw; w++) d.write();
      a.push_back($urandom_range(999, 0));
      a.push_back($urandom_range(999, 0));
    end
    $display("A %p", a);
    $display("B %p", m.first);
    $finish;
  end
endmodule
