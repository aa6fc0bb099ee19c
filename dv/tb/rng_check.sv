// ============================================================================
// rng_check.sv : per-process random streams in Verilator
// ============================================================================

interface rng_if;
  logic clk;
  logic sig;
endinterface

package rng_pkg;

  function automatic int unsigned stream_seed(int unsigned seed, string name);
    int unsigned h;
    h = 32'h811C_9DC5;
    for (int i = 0; i < 4; i++) h = (h ^ seed[8*i+:8]) * 32'h0100_0193;
    foreach (name[i]) h = (h ^ name[i]) * 32'h0100_0193;
    return h;
  endfunction

  function automatic void seed_process(int unsigned seed, string name);
`ifndef SHARED
    std::process::self().srandom(stream_seed(seed, name));
`endif
  endfunction

  class stream;
    rand bit [31:0] value;
    function new(int unsigned seed, string name);
      this.srandom(stream_seed(seed, name));
    endfunction
    function int unsigned range(int unsigned hi, int unsigned lo);
      void'(this.randomize());
      return lo + value % (hi - lo + 1);
    endfunction
  endclass

  class drv;
    virtual rng_if vif;
    stream         rng;
    bit            restore;
    function new(virtual rng_if vif, int unsigned seed, bit restore);
      this.vif     = vif;
      this.rng     = new(seed, "drv");
      this.restore = restore;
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
      if (restore) std::process::self().set_randstate(state);
`endif
    endtask
  endclass

  class mem;
    virtual rng_if vif;
    int unsigned   seed;
    int            nb;
    bit            stop;
    int unsigned   first[$];
    function new(virtual rng_if vif, int unsigned seed, int nb);
      this.vif  = vif;
      this.seed = seed;
      this.nb   = nb;
    endfunction
    task run();
      fork
        loop("mem ar");
      join_none
    endtask
    task loop(string name);
      seed_process(seed, name);
      forever begin
        @(posedge vif.clk);
        if (stop) break;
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

  // ==========================================================================
  // One case
  // ==========================================================================

  // Process A is a new fork branch in every case, so each case starts as a
  // separate run of the same seed would. B is stopped by a flag because
  // disable fork would give every process a generator of its own, even
  // with -DSHARED.
  task automatic run_case(input int unsigned seed, input int nb, input int nw, input bit restore,
                          output string draws_a, output string draws_b);
    drv          d;
    mem          m;
    int unsigned a [$];

    // The old testbench drew from one generator per thread, seeded once
`ifdef SHARED
    void'($urandom(seed));
`endif
    fork
      begin
        seed_process(seed, "test");
        d = new(intf, seed, restore);
        m = new(intf, seed, nb);
        m.run();
        for (int i = 0; i < 6; i++) begin
          repeat (3) @(posedge intf.clk);
          for (int w = 0; w < nw; w++) d.write();
          a.push_back($urandom_range(999, 0));
          a.push_back($urandom_range(999, 0));
        end
        m.stop = 1'b1;
      end
    join

    draws_a = $sformatf("%p", a);
    draws_b = $sformatf("%p", m.first);
  endtask

  // ==========================================================================
  // Comparisons
  // ==========================================================================

  initial begin
    int unsigned seeds   [2] = '{5, 6};
    string       ref_a   [2];
    string       ref_b   [2];
    string       draws_a;
    string       draws_b;
    int          errors;

    // Same draws for every NB and NW
    errors = 0;
    foreach (seeds[s]) begin
      for (int nb = 1; nb <= 3; nb += 2) begin
        for (int nw = 1; nw <= 2; nw++) begin
          run_case(seeds[s], nb, nw, 1'b1, draws_a, draws_b);
          $display("seed %0d NB %0d NW %0d  A %s  B %s", seeds[s], nb, nw, draws_a, draws_b);
          if (nb == 1 && nw == 1) begin
            ref_a[s] = draws_a;
            ref_b[s] = draws_b;
          end else if (draws_a != ref_a[s] || draws_b != ref_b[s]) begin
            $display("ERROR: seed %0d NB %0d NW %0d draws differ from NB 1 NW 1", seeds[s], nb, nw);
            errors++;
          end
        end
      end
    end

    // Another seed, other streams
    if (ref_a[0] == ref_a[1] || ref_b[0] == ref_b[1]) begin
      $display("ERROR: seeds %0d and %0d give the same draws", seeds[0], seeds[1]);
      errors++;
    end

    // Without the restore, the driver's forks and nonblocking assignments
    // take draws from A's stream, so A must change with NW. This shows that
    // the comparisons above can see a change in A's draws.
    run_case(seeds[0], 1, 2, 1'b0, draws_a, draws_b);
    $display("seed %0d NB 1 NW 2 no restore  A %s", seeds[0], draws_a);
    if (draws_a == ref_a[0]) begin
      $display("ERROR: A's draws do not change with NW when the driver keeps its state");
      errors++;
    end

    if (errors == 0) $display("PASS: rng_check");
    else $display("FAIL: rng_check (%0d errors)", errors);
    $finish;
  end
endmodule
