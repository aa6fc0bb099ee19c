// ============================================================================
// tb_fv_skid.sv : random replay of the alc_skid formal properties
// ============================================================================

module tb_fv_skid;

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
  logic        [Width-1:0] out_data;
  logic        [Width-1:0] expected      [$];
  int unsigned             pops = 0;
  int unsigned             full = 0;
  int unsigned             passes = 0;
  int unsigned             resets = 0;
  int unsigned             errors = 0;

  always #1 clk_i = ~clk_i;

  alc_fv_skid #(
    .WIDTH(Width)
  ) u_harness (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid),
    .in_data_i  (in_data),
    .out_ready_i(out_ready),
    .watch_i    (watch),
    .in_ready_o (in_ready),
    .out_valid_o(out_valid),
    .out_data_o (out_data)
  );

  // every item, in order
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected.delete();
    end else begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0 || out_data != expected[0]) begin
          $display("FAIL tb_fv_skid: item %0d out of order", pops);
          errors <= errors + 1;
        end else begin
          void'(expected.pop_front());
        end
        pops <= pops + 1;
      end
      if (in_valid && in_ready) begin
        expected.push_back(in_data);
      end
      if (!in_ready && u_harness.out_of_reset_q) begin
        full <= full + 1;
      end
      if (u_harness.pass_q && out_ready) begin
        passes <= passes + 1;
      end
    end
  end

  // Stretches with out_ready_i held high run the buffer at full rate, and a
  // rare reset lands on a buffer that holds items.
  initial begin
    int unsigned fast = 0;

    void'($urandom(1));
    {in_valid, in_data, out_ready, watch} = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (fast == 0 && $urandom_range(31) == 0) begin
        fast = $urandom_range(40, 8);
      end
      in_valid  = ($urandom_range(3) != 0);
      in_data   = Width'($urandom());
      out_ready = (fast != 0) || ($urandom_range(2) != 0);
      watch     = ($urandom_range(7) == 0);
      if (fast != 0) begin
        fast--;
      end
      if ($urandom_range(499) == 0) begin
        rst_ni = 1'b0;
        resets++;
        repeat ($urandom_range(2, 1)) @(negedge clk_i);
        rst_ni = 1'b1;
      end
    end
    if (errors != 0 || pops < Cycles / 2 || full < Cycles / 20 || passes < Cycles / 10
        || resets == 0) begin
      $display("FAIL tb_fv_skid: %0d errors, %0d pops, %0d full, %0d passes, %0d resets", errors,
               pops, full, passes, resets);
      $fatal(1);
    end
    $display("PASS tb_fv_skid: %0d pops, %0d full, %0d passes, %0d resets", pops, full, passes,
             resets);
    $finish;
  end

endmodule
