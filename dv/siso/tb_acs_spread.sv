// ============================================================================
// tb_acs_spread.sv : alc_acs spread assertion must fire
// ============================================================================

module tb_acs_spread;

  import alc_pkg::*;

  localparam int Cycles = 20;

  logic         clk;
  logic         rst_n;
  logic         step_valid;
  alc_step_in_t step;
  logic         load;
  alc_metrics_t load_metrics;
  logic         apply;
  alc_metrics_t metrics;
  alc_metrics_t result;

  alc_acs #(
    .BACKWARD(1'b0)
  ) dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .trellis_i     (alc_trellis_table(3'b101, 4'b1101, 4'b1001)),
    .step_valid_i  (step_valid),
    .step_i        (step),
    .load_i        (load),
    .load_metrics_i(load_metrics),
    .apply_o       (apply),
    .metrics_o     (metrics),
    .result_o      (result),
    .prior_o       (),
    .par_o         ()
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // States 0, 1, 6 and 7 feed state 0. With a zero step their candidates
  // are 0, 600, 1200 and 0, a set that spans 1,200.
  initial begin
    rst_n        = 1'b0;
    step_valid   = 1'b0;
    step         = '0;
    load         = 1'b0;
    load_metrics = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    load            = 1'b1;
    load_metrics[1] = 11'd600;
    load_metrics[6] = 11'd1200;
    @(negedge clk);
    load       = 1'b0;
    step_valid = 1'b1;
    @(negedge clk);
    step_valid = 1'b0;
    repeat (Cycles) @(negedge clk);
    $display("FAIL alc_acs spread: assertion did not fire");
    $fatal(1);
  end

endmodule
