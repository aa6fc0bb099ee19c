// ============================================================================
// tb_fv_rr_arb.sv : random replay of the alc_rr_arb formal properties
// ============================================================================

module tb_fv_rr_arb;

  localparam int unsigned Num = 3;
  localparam int unsigned Cycles = 20_000;

  logic                  clk_i = 1'b0;
  logic                  rst_ni = 1'b0;
  logic        [Num-1:0] req;
  logic                  advance;
  logic                  grant_valid;
  int unsigned           grants = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_rr_arb #(
    .NUM(Num)
  ) u_harness (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .req_i        (req),
    .advance_i    (advance),
    .grant_valid_o(grant_valid)
  );

  always @(posedge clk_i) begin
    if (grant_valid && advance) begin
      grants <= grants + 1;
    end
  end

  // Requests mostly stay up, so the wait bound is reached often.
  initial begin
    void'($urandom(1));
    req     = '0;
    advance = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      for (int unsigned i = 0; i < Num; i++) begin
        if ($urandom_range(7) == 0) begin
          req[i] = !req[i];
        end
      end
      advance = ($urandom_range(3) != 0);
    end
    if (grants < Cycles / 4) begin
      $display("FAIL tb_fv_rr_arb: only %0d grants", grants);
      $fatal(1);
    end
    $display("PASS tb_fv_rr_arb: %0d grants", grants);
    $finish;
  end

endmodule
