// ============================================================================
// alc_fv_jobq_slice.sv : slice port model for the alc_jobq port proofs
// ============================================================================

`include "alc_assert.svh"

module alc_fv_jobq_slice
  import alc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // alc_shared side
  input  logic                             disp_valid_i,
  output logic                             disp_ready_o,
  input  alc_job_ctx_t                     disp_ctx_i,
  input  logic                             disp_watch_i,
  output logic                             idle_o,
  output logic                             busy_o,
  output logic                             rec_valid_o,
  input  logic                             rec_ready_i,
  output alc_record_t                      rec_o,
  output logic                             rec_watch_o,
  input  logic         [ALC_NUM_RINGS-1:0] abort_ring_i,

  // core side
  output logic                             core_valid_o,
  input  logic                             core_ready_i,
  output alc_job_ctx_t                     core_ctx_o,
  output logic                             core_watch_o,
  input  logic                             core_idle_i,
  input  logic                             core_busy_i,
  input  logic                             core_rec_valid_i,
  output logic                             core_rec_ready_o,
  input  alc_record_t                      core_rec_i,
  input  logic                             core_rec_watch_i,
  output logic         [ALC_NUM_RINGS-1:0] core_abort_ring_o
);

  // ==========================================================================
  // Dispatch register and status flops
  // ==========================================================================

  // The watched flag of the harness travels beside the context.
  logic                             disp_valid_q;
  logic                             disp_ready_q;
  logic                             idle_q;
  logic                             busy_q;
  logic         [ALC_NUM_RINGS-1:0] abort_ring_q;
  alc_job_ctx_t                     disp_ctx_q;
  logic                             disp_watch_q;
  logic                             take;

  assign take = disp_valid_q && core_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= 1'b0;
      disp_ready_q <= 1'b0;
      idle_q       <= 1'b0;
      busy_q       <= 1'b0;
      abort_ring_q <= '0;
    end else begin
      disp_valid_q <= disp_valid_i || (disp_valid_q && !take);
      disp_ready_q <= core_ready_i && !disp_valid_i && !disp_valid_q;
      idle_q       <= core_idle_i && !disp_valid_i && !disp_valid_q;
      busy_q       <= core_busy_i || disp_valid_i || disp_valid_q;
      abort_ring_q <= abort_ring_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (disp_valid_i) begin
      disp_ctx_q   <= disp_ctx_i;
      disp_watch_q <= disp_watch_i;
    end
  end

  assign disp_ready_o      = disp_ready_q;
  assign idle_o            = idle_q;
  assign busy_o            = busy_q;
  assign core_valid_o      = disp_valid_q;
  assign core_ctx_o        = disp_ctx_q;
  assign core_watch_o      = disp_watch_q;
  assign core_abort_ring_o = abort_ring_q;

  // ==========================================================================
  // Record buffer
  // ==========================================================================

  alc_skid #(
    .WIDTH($bits(alc_record_t) + 1)
  ) u_rec_skid (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (core_rec_valid_i),
    .in_ready_o (core_rec_ready_o),
    .in_data_i  ({core_rec_watch_i, core_rec_i}),
    .out_valid_o(rec_valid_o),
    .out_ready_i(rec_ready_i),
    .out_data_o ({rec_watch_o, rec_o})
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A job reaches the slice only under a registered ready, never while the
  // dispatch register holds a job the core does not take, and the core
  // takes every job in the cycle after it arrived.
  `ALC_ASSERT(a_fv_slice_promised, !disp_valid_i || disp_ready_q)
  `ALC_ASSERT(a_fv_slice_single, !disp_valid_i || !disp_valid_q || take)
  `ALC_ASSERT(a_fv_slice_taken, !disp_valid_q || core_ready_i)

endmodule
