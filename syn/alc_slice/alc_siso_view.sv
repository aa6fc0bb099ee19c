// ============================================================================
// alc_siso_view.sv : port view of the hardened alc_siso block
// ============================================================================

// The slice layout reads alc_siso as a hardened block through its timing
// model. The frontend turns each generate variable of a black-boxed module
// into an instance parameter that the model lacks, so the slice build reads
// this port view in place of the RTL body.
module alc_siso
  import alc_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  input  alc_code_t      code_i,
  input  logic           hi_start_i,
  input  alc_hi_cfg_t    hi_cfg_i,
  input  logic           hi_hold_i,
  input  logic           hi_cancel_i,
  output logic           hi_done_o,
  output logic           idle_o,
  input  logic           in_valid_i,
  output logic           in_ready_o,
  input  alc_step_in_t   in_step_i,
  input  alc_step_meta_t in_meta_i,
  output logic           out_valid_o,
  input  logic           out_ready_i,
  output alc_step_out_t  out_o
);
endmodule
