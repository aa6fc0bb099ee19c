// ============================================================================
// tb_siso.sv : alc_siso unit test top
// ============================================================================

module tb_siso;

  bit random_done;
  bit random_pass;
  bit model_done;
  bit model_pass;

  tb_siso_random u_random (
    .done_o(random_done),
    .pass_o(random_pass)
  );

  tb_siso_model u_model (
    .done_o(model_done),
    .pass_o(model_pass)
  );

  initial begin
    wait (random_done && model_done);
    if (random_pass && model_pass) begin
      $display("PASS alc_siso");
      $finish;
    end else begin
      $display("FAIL alc_siso");
      $fatal(1);
    end
  end

endmodule
