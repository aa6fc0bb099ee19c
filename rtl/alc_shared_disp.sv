// ============================================================================
// alc_shared_disp.sv : dispatch and status ports to the slices
// ============================================================================

`include "alc_assert.svh"

module alc_shared_disp
  import alc_pkg::*;
#(
  parameter int unsigned NUM_CORES = 16
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // job queue
  input  logic         [    NUM_CORES-1:0] jobq_valid_i,
  output logic         [    NUM_CORES-1:0] jobq_ready_o,
  input  alc_job_ctx_t                     jobq_ctx_i,
  output logic         [    NUM_CORES-1:0] jobq_idle_o,
  output logic         [    NUM_CORES-1:0] core_busy_o,
  input  logic         [ALC_NUM_RINGS-1:0] abort_ring_i,
  // slices
  output logic         [    NUM_CORES-1:0] disp_valid_o,
  input  logic         [    NUM_CORES-1:0] disp_ready_i,
  output alc_job_ctx_t                     disp_ctx_o,
  input  logic         [    NUM_CORES-1:0] idle_i,
  input  logic         [    NUM_CORES-1:0] busy_i,
  output logic         [ALC_NUM_RINGS-1:0] abort_ring_o
);

  // A slice keeps disp_ready_o high until a job reaches it, but the copy
  // seen here is two cycles old. A core is therefore held back from the
  // pick for the two cycles after a job was sent to it.
  logic         [    NUM_CORES-1:0] disp_valid_q;
  logic         [    NUM_CORES-1:0] disp_sent_q;
  alc_job_ctx_t                     disp_ctx_q;
  logic         [    NUM_CORES-1:0] disp_ready_q;
  logic         [    NUM_CORES-1:0] idle_q;
  logic         [    NUM_CORES-1:0] busy_q;
  logic         [ALC_NUM_RINGS-1:0] abort_ring_q;
  logic         [    NUM_CORES-1:0] on_the_way;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      disp_valid_q <= '0;
      disp_sent_q  <= '0;
      disp_ready_q <= '0;
      idle_q       <= '0;
      busy_q       <= '0;
      abort_ring_q <= '0;
    end else begin
      disp_valid_q <= jobq_valid_i;
      disp_sent_q  <= disp_valid_q;
      disp_ready_q <= disp_ready_i;
      idle_q       <= idle_i;
      busy_q       <= busy_i;
      abort_ring_q <= abort_ring_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|jobq_valid_i) begin
      disp_ctx_q <= jobq_ctx_i;
    end
  end

  assign on_the_way   = disp_valid_q | disp_sent_q;
  assign jobq_ready_o = disp_ready_q & ~on_the_way;
  assign jobq_idle_o  = idle_q & ~on_the_way;
  assign core_busy_o  = busy_q | on_the_way;
  assign disp_valid_o = disp_valid_q;
  assign disp_ctx_o   = disp_ctx_q;
  assign abort_ring_o = abort_ring_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_shared_disp_onehot, $onehot0(disp_valid_o))
  `ALC_ASSERT(a_shared_disp_port_ready, (disp_valid_o & ~disp_ready_i) == '0)

`ifndef SYNTHESIS
  // Sends seen at the port, kept apart from disp_sent_q so that the checks
  // do not share a register with the logic they check. A send stays pending
  // until the slice's ready of that core has been seen low.
  logic [NUM_CORES-1:0] check_last_q;
  logic [NUM_CORES-1:0] check_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_last_q    <= '0;
      check_pending_q <= '0;
    end else begin
      check_last_q    <= disp_valid_o;
      check_pending_q <= disp_valid_o | (check_pending_q & disp_ready_i);
    end
  end

  `ALC_ASSERT(a_shared_disp_pending, (disp_valid_o & check_pending_q) == '0)
  `ALC_ASSERT(a_shared_disp_back_to_back, (disp_valid_o & check_last_q) == '0)
`endif

endmodule
