// ============================================================================
// tb_slice_mon.sv : dispatch and status monitor of alc_slice
// ============================================================================

module tb_slice_mon
  import alc_pkg::*;
(
  input logic         clk_i,
  input logic         rst_ni,
  input logic         disp_valid_i,
  input logic         disp_ready_i,
  input alc_job_ctx_t disp_ctx_i,
  input logic         idle_i,
  input logic         busy_i
);

  int slice_id;

  initial slice_id = tb_pkg::register_slice($sformatf("%m"));

  always @(posedge clk_i) begin
    if (rst_ni && tb_pkg::dispatch_probe != null) begin
      tb_pkg::dispatch_probe.sample(slice_id, tb_pkg::now_cycle(), disp_valid_i, disp_ready_i,
                                    idle_i, busy_i, disp_ctx_i.tag);
    end
  end

endmodule
