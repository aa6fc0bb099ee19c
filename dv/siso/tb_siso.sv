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

  // The clip of the a-priori vector matters in a recursion only when a
  // clipped branch wins a state, which random steps reach rarely, so the
  // vector itself is compared with the reference over a grid of inputs.
  bit apr_pass;

  initial begin
    automatic tb_siso_ref_pkg::tb_siso_ref reference = new();
    automatic int                          errors = 0;
    automatic int                          checked = 0;
    for (int la = -128; la < 128; la += 5) begin
      for (int lb = -128; lb < 128; lb += 7) begin
        for (int lc = -128; lc < 128; lc += 3) begin
          alc_pkg::alc_step_in_t step;
          alc_pkg::alc_apr_vec_t got;
          int                    expected[4];
          step    = '0;
          step.la = alc_pkg::alc_llr_t'(la);
          step.lb = alc_pkg::alc_llr_t'(lb);
          step.lc = alc_pkg::alc_llr_t'(lc);
          got     = alc_pkg::alc_apr_vector(step.la, step.lb, step.lc);
          reference.prior_vector(step, expected);
          for (int z = 0; z < 4; z++) begin
            if (int'(signed'(got[z])) != expected[z]) begin
              if (errors < 5) begin
                $display("ERROR a-priori vector la=%0d lb=%0d lc=%0d z=%0d: got %0d, expected %0d",
                         la, lb, lc, z, int'(signed'(got[z])), expected[z]);
              end
              errors++;
            end
          end
          checked++;
        end
      end
    end
    apr_pass = (errors == 0);
    $display("%s a-priori vector, %0d inputs", apr_pass ? "PASS" : "FAIL", checked);
  end

  initial begin
    wait (random_done && model_done);
    if (random_pass && model_pass && apr_pass) begin
      $display("PASS alc_siso");
      $finish;
    end else begin
      $display("FAIL alc_siso");
      $fatal(1);
    end
  end

endmodule
