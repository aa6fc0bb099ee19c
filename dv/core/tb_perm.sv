// ============================================================================
// tb_perm.sv : alc_perm unit testbench
// ============================================================================

module tb_perm;
  import alc_pkg::*;

  localparam int NumCases = 60;
  localparam int unsigned Watchdog = 2_000_000;

  logic                clk;
  logic                rst_ni;
  logic                start;
  alc_index_t          start_pos;
  alc_perm_cfg_t       cfg;
  alc_count_t          n;
  logic                swap_en;
  logic          [2:0] period;
  logic                step;
  logic                valid;
  alc_index_t          pos;
  alc_index_t          addr;
  logic                swap;
  logic          [2:0] pos_res;
  logic          [2:0] addr_res;

  int unsigned         rng_state;
  int                  errors;
  int unsigned         cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  alc_perm u_dut (
    .clk_i      (clk),
    .rst_ni     (rst_ni),
    .start_i    (start),
    .start_pos_i(start_pos),
    .cfg_i      (cfg),
    .n_i        (n),
    .swap_en_i  (swap_en),
    .period_i   (period),
    .step_i     (step),
    .valid_o    (valid),
    .pos_o      (pos),
    .addr_o     (addr),
    .swap_o     (swap),
    .pos_res_o  (pos_res),
    .addr_res_o (addr_res)
  );

  always @(posedge clk) begin
    cycles++;
    if (cycles > Watchdog) begin
      $display("FAIL tb_perm: watchdog after %0d cycles", cycles);
      $fatal(1);
    end
  end

  function automatic int unsigned next_rand();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int range(int lo, int hi);
    return lo + int'(next_rand() % $unsigned(hi - lo + 1));
  endfunction

  function automatic int expect_addr(int j);
    return int'((longint'(cfg.p0) * j + cfg.q[j%4]) % n);
  endfunction

  task automatic check(int j);
    int p;
    int a;
    p = int'(period);
    a = expect_addr(j);
    if (int'(pos) != j || int'(addr) != a || int'(pos_res) != j % p || int'(addr_res) != a % p ||
        swap != (swap_en && (j % 2 == 0))) begin
      errors++;
      if (errors < 10) begin
        $display("ERROR N=%0d P0=%0d j=%0d: pos %0d addr %0d (expected %0d) res %0d/%0d", n,
                 cfg.p0, j, pos, addr, a, pos_res, addr_res);
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_state = 32'h9e37_79b9 ^ seed;
    errors    = 0;
    cycles    = 0;
    rst_ni    = 1'b0;
    start     = 1'b0;
    step      = 1'b0;
    start_pos = '0;
    cfg       = '0;
    n         = 12'd48;
    swap_en   = 1'b0;
    period    = 3'd7;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_ni = 1'b1;

    for (int c = 0; c < NumCases; c++) begin
      int nv;
      int pv;
      int j;
      int steps;
      nv = (c < 4) ? ((c % 2 == 0) ? 48 : 2048) : range(48, 2048);
      pv = range(1, 7);
      @(negedge clk);
      n       = alc_count_t'(nv);
      period  = 3'(pv);
      swap_en = 1'(range(0, 1));
      cfg.p0  = alc_index_t'(range(0, nv - 1));
      for (int r = 0; r < 4; r++) begin
        cfg.q[r]       = alc_index_t'(range(0, nv - 1));
        cfg.q_mod_p[r] = 3'(int'(cfg.q[r]) % pv);
      end
      cfg.p0_mod_p = 3'(int'(cfg.p0) % pv);
      cfg.n_mod_p  = 3'(nv % pv);
      j            = (c % 3 == 0) ? nv - range(1, 47) : range(0, nv - 1);
      if (c == 1) begin
        j = nv - 1;
      end
      start_pos = alc_index_t'(j);
      start     = 1'b1;
      @(negedge clk);
      start = 1'b0;
      while (!valid) begin
        @(negedge clk);
      end

      // step with random stalls across at least one wrap
      steps = range(70, 200);
      for (int s = 0; s < steps; s++) begin
        check(j);
        step = (range(0, 3) != 0);
        @(negedge clk);
        if (step) begin
          j = (j + 1) % nv;
        end
      end
      step = 1'b0;
    end

    if (errors == 0) begin
      $display("PASS tb_perm seed %0d: %0d cases", seed, NumCases);
      $finish;
    end else begin
      $display("FAIL tb_perm seed %0d: %0d errors", seed, errors);
      $fatal(1);
    end
  end

endmodule
