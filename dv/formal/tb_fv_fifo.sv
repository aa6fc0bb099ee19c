// ============================================================================
// tb_fv_fifo.sv : random replay of the alc_fifo formal properties
// ============================================================================

module tb_fv_fifo;

  localparam int unsigned Width = 4;
  localparam int unsigned Cycles = 20_000;

  logic                    clk_i = 1'b0;
  logic                    rst_ni = 1'b0;
  logic                    in_valid;
  logic        [Width-1:0] in_data;
  logic                    out_ready;
  logic                    watch;
  logic                    in_ready;
  logic                    out_valid;
  int unsigned             pops = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_fifo #(
    .WIDTH(Width),
    .DEPTH(3)
  ) u_harness (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid),
    .in_data_i  (in_data),
    .out_ready_i(out_ready),
    .watch_i    (watch),
    .in_ready_o (in_ready),
    .out_valid_o(out_valid)
  );

  always @(posedge clk_i) begin
    if (out_valid && out_ready) begin
      pops <= pops + 1;
    end
  end

  initial begin
    void'($urandom(1));
    {in_valid, in_data, out_ready, watch} = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      in_valid  = ($urandom_range(3) != 0);
      in_data   = Width'($urandom());
      out_ready = ($urandom_range(3) != 0);
      watch     = ($urandom_range(7) == 0);
    end
    if (pops < Cycles / 4) begin
      $display("FAIL tb_fv_fifo: only %0d pops", pops);
      $fatal(1);
    end
    $display("PASS tb_fv_fifo: %0d pops", pops);
    $finish;
  end

endmodule
