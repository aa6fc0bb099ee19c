// ============================================================================
// alc_ram_tb.sv : RAM wrapper testbench on the shapes in use
// ============================================================================

module alc_ram_tb;

  localparam int unsigned Cycles   = 20000;
  localparam int unsigned Watchdog = Cycles + 1000;
  localparam int unsigned Num1rw   = 6;
  localparam int unsigned Num1r1w  = 9;

  // shapes of the 2-core 512-couple and 16-core 2048-couple builds
  localparam int unsigned Depth1rw[Num1rw]   = '{1024, 128, 512, 512, 2048, 2048};
  localparam int unsigned Width1rw[Num1rw]   = '{32, 88, 12, 24, 12, 24};
  localparam int unsigned Depth1r1w[Num1r1w] = '{256, 32, 512, 2048, 64, 64, 64, 64, 256};
  localparam int unsigned Width1r1w[Num1r1w] = '{129, 128, 2, 2, 154, 48, 60, 16, 16};

  logic clk;
  logic rst_n;
  int   trace;
  int   cycle;
  int   errors_1rw [Num1rw];
  int   checks_1rw [Num1rw];
  int   errors_1r1w [Num1r1w];
  int   checks_1r1w [Num1r1w];
  int   collisions [Num1r1w];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar index = 0; index < Num1rw; index++) begin : g_1rw
    alc_ram_check #(
      .DEPTH   (Depth1rw[index]),
      .WIDTH   (Width1rw[index]),
      .INDEX   (index),
      .TWO_PORT(1'b0)
    ) u_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .trace_i     (trace),
      .errors_o    (errors_1rw[index]),
      .checks_o    (checks_1rw[index]),
      .collisions_o()
    );
  end

  for (genvar index = 0; index < Num1r1w; index++) begin : g_1r1w
    alc_ram_check #(
      .DEPTH   (Depth1r1w[index]),
      .WIDTH   (Width1r1w[index]),
      .INDEX   (Num1rw + index),
      .TWO_PORT(1'b1)
    ) u_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .trace_i     (trace),
      .errors_o    (errors_1r1w[index]),
      .checks_o    (checks_1r1w[index]),
      .collisions_o(collisions[index])
    );
  end

  // watchdog
  always @(posedge clk) begin
    cycle++;
    if (cycle > Watchdog) begin
      $display("FAIL: ram watchdog after %0d cycles", cycle);
      $fatal(1);
    end
  end

  initial begin
    string trace_file;
    int    errors;
    int    checks;

    trace = 0;
    if ($value$plusargs("trace=%s", trace_file)) begin
      trace = $fopen(trace_file, "w");
    end

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (Cycles) @(posedge clk);

    errors = 0;
    checks = 0;
    for (int index = 0; index < Num1rw; index++) begin
      errors += errors_1rw[index];
      checks += checks_1rw[index];
      if (checks_1rw[index] < 1000) begin
        $display("ERROR ram 1rw %0d: only %0d checked reads", index, checks_1rw[index]);
        errors++;
      end
    end
    for (int index = 0; index < Num1r1w; index++) begin
      errors += errors_1r1w[index];
      checks += checks_1r1w[index];
      if (checks_1r1w[index] < 1000 || collisions[index] == 0) begin
        $display("ERROR ram 1r1w %0d: %0d checked reads, %0d collisions", index,
                 checks_1r1w[index], collisions[index]);
        errors++;
      end
    end
    if (trace != 0) begin
      $fclose(trace);
    end

    if (errors == 0) begin
      $display("PASS: ram wrappers, %0d checked reads", checks);
      $finish;
    end else begin
      $display("FAIL: ram wrappers, %0d errors in %0d checked reads", errors, checks);
      $fatal(1);
    end
  end

endmodule
