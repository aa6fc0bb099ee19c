// ============================================================================
// alc_core_fetch.sv : step fetch sequencer feeding the SISO
// ============================================================================

`include "alc_assert.svh"

module alc_core_fetch
  import alc_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // half-iteration set-up, held for the whole half-iteration
  input logic                start_i,
  input logic                cancel_i,
  input logic                dec2_i,
  input logic                first_i,
  input logic                zero_apr_i,
  input alc_count_t          n_i,
  input logic                swap_en_i,
  input logic          [2:0] period_i,
  input logic          [6:0] prologue_i,
  input alc_perm_cfg_t       perm_i,

  // RAM reads, data one cycle later
  output logic                             sys_rd_o,
  output alc_index_t                       sys_addr_o,
  output logic                             par2_rd_o,
  output alc_index_t                       par2_addr_o,
  output logic                             ext_rd_o,
  output alc_index_t                       ext_addr_o,
  input  alc_sys_word_t                    sys_rdata_i,
  input  alc_par2_word_t                   par2_rdata_i,
  input  logic           [3*ALC_LLR_W-1:0] ext_rdata_i,

  // steps towards alc_siso
  output logic           in_valid_o,
  input  logic           in_ready_i,
  output alc_step_in_t   in_step_o,
  output alc_step_meta_t in_meta_o,
  output logic           busy_o,
  output logic           idle_o
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  // A step reaches the queue two cycles after its issue, and the credit
  // counts the queue and the stage but not a pop in the same cycle, so three
  // entries sustain one step per cycle.
  localparam int unsigned QueueDepth = 3;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned StepWidth = $bits(alc_step_in_t) + $bits(alc_step_meta_t);

  typedef logic [ALC_RES_W-1:0] res_t;

  typedef struct packed {
    alc_step_meta_t meta;
    alc_step_in_t   step;
  } queue_entry_t;

  // ==========================================================================
  // Prologue start position
  // ==========================================================================

  // (-Lp) mod N. Lp is at most 64 and N at least 48, so one subtract reduces
  // Lp below N.
  alc_count_t prologue_len;
  alc_count_t prologue_mod;
  alc_index_t prologue_start;

  assign prologue_len   = alc_count_t'(prologue_i);
  assign prologue_mod   = (prologue_len >= n_i) ? prologue_len - n_i : prologue_len;
  assign prologue_start = (prologue_mod == '0) ? '0 : alc_index_t'(n_i - prologue_mod);

  // ==========================================================================
  // Pass control
  // ==========================================================================

  logic                        active_q;
  alc_count_t                  remaining_q;
  logic                        primed_q;
  logic                        issue;
  logic                        issue_last;
  logic                        credit_ok;
  logic                        perm_start;
  alc_index_t                  perm_start_pos;

  logic       [CountWidth-1:0] queue_count;
  logic                        stage_valid_q;

  logic                        perm_valid;
  alc_index_t                  perm_pos;
  alc_index_t                  perm_addr;
  logic                        perm_swap;
  res_t                        perm_pos_res;
  res_t                        perm_addr_res;

  assign credit_ok      = (int'(queue_count) + int'(stage_valid_q)) < QueueDepth;
  assign issue          = active_q && !cancel_i && credit_ok && (!dec2_i || perm_valid);
  assign issue_last     = issue && (remaining_q == alc_count_t'(1));

  // The permutation for a decoder-2 pass is primed when the decoder-1 pass
  // before it has issued its last step, which hides the start-up reduction.
  assign perm_start     = (issue_last && !dec2_i) || (start_i && dec2_i && !primed_q);
  assign perm_start_pos = first_i ? prologue_start : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      remaining_q <= '0;
      primed_q    <= 1'b0;
    end else begin
      if (cancel_i) begin
        active_q <= 1'b0;
      end else if (start_i) begin
        active_q    <= 1'b1;
        remaining_q <= n_i + (first_i ? prologue_len : '0);
      end else if (issue) begin
        active_q    <= !issue_last;
        remaining_q <= remaining_q - 1'b1;
      end

      if (start_i) begin
        primed_q <= 1'b0;
      end
      if (issue_last && !dec2_i) begin
        primed_q <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Natural position counter
  // ==========================================================================

  alc_index_t nat_pos_q;
  res_t       nat_res_q;
  logic       nat_wrap;

  assign nat_wrap = (alc_count_t'(nat_pos_q) + 1'b1 == n_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nat_pos_q <= '0;
      nat_res_q <= '0;
    end else if (start_i) begin
      nat_pos_q <= first_i ? prologue_start : '0;
      nat_res_q <= '0;
    end else if (issue && !dec2_i) begin
      nat_pos_q <= nat_wrap ? '0 : nat_pos_q + 1'b1;
      if (nat_wrap || (nat_res_q + 1'b1 == period_i)) begin
        nat_res_q <= '0;
      end else begin
        nat_res_q <= nat_res_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Interleaved positions
  // ==========================================================================

  alc_perm u_perm (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .start_i    (perm_start),
    .start_pos_i(perm_start_pos),
    .cfg_i      (perm_i),
    .n_i        (n_i),
    .swap_en_i  (swap_en_i),
    .period_i   (period_i),
    .step_i     (issue && dec2_i),
    .valid_o    (perm_valid),
    .pos_o      (perm_pos),
    .addr_o     (perm_addr),
    .swap_o     (perm_swap),
    .pos_res_o  (perm_pos_res),
    .addr_res_o (perm_addr_res)
  );

  // ==========================================================================
  // RAM reads
  // ==========================================================================

  alc_step_meta_t issue_meta;

  always_comb begin
    if (dec2_i) begin
      issue_meta.addr    = perm_addr;
      issue_meta.swap    = perm_swap;
      issue_meta.nat_res = perm_addr_res;
      issue_meta.ord_res = perm_pos_res;
    end else begin
      issue_meta.addr    = nat_pos_q;
      issue_meta.swap    = 1'b0;
      issue_meta.nat_res = nat_res_q;
      issue_meta.ord_res = nat_res_q;
    end
  end

  assign sys_rd_o    = issue;
  assign sys_addr_o  = issue_meta.addr;
  assign par2_rd_o   = issue && dec2_i;
  assign par2_addr_o = perm_pos;
  assign ext_rd_o    = issue && !zero_apr_i;
  assign ext_addr_o  = issue_meta.addr;

  // ==========================================================================
  // Step assembly
  // ==========================================================================

  alc_step_meta_t stage_meta_q;
  queue_entry_t   stage_entry;
  alc_llr_t       ext_la;
  alc_llr_t       ext_lb;
  alc_llr_t       ext_lc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      stage_meta_q  <= '0;
    end else begin
      stage_valid_q <= issue && !cancel_i;
      if (issue) begin
        stage_meta_q <= issue_meta;
      end
    end
  end

  assign ext_la = zero_apr_i ? '0 : alc_llr_t'(ext_rdata_i[ALC_LLR_W-1:0]);
  assign ext_lb = zero_apr_i ? '0 : alc_llr_t'(ext_rdata_i[2*ALC_LLR_W-1:ALC_LLR_W]);
  assign ext_lc = zero_apr_i ? '0 : alc_llr_t'(ext_rdata_i[3*ALC_LLR_W-1:2*ALC_LLR_W]);

  // swap(j) exchanges A with B and LA with LB
  always_comb begin
    stage_entry.meta    = stage_meta_q;
    stage_entry.step.lc = ext_lc;
    if (stage_meta_q.swap) begin
      stage_entry.step.a  = sys_rdata_i.b;
      stage_entry.step.b  = sys_rdata_i.a;
      stage_entry.step.la = ext_lb;
      stage_entry.step.lb = ext_la;
    end else begin
      stage_entry.step.a  = sys_rdata_i.a;
      stage_entry.step.b  = sys_rdata_i.b;
      stage_entry.step.la = ext_la;
      stage_entry.step.lb = ext_lb;
    end
    if (dec2_i) begin
      stage_entry.step.y = par2_rdata_i.y2;
      stage_entry.step.w = par2_rdata_i.w2;
    end else begin
      stage_entry.step.y = sys_rdata_i.y1;
      stage_entry.step.w = sys_rdata_i.w1;
    end
  end

  // ==========================================================================
  // Step queue
  // ==========================================================================

  logic                 queue_in_ready;
  logic [StepWidth-1:0] queue_out;
  logic                 queue_valid;
  logic                 flush_q;
  logic                 flushing;

  // steps of a cancelled pass are dropped
  assign flushing = flush_q || cancel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= 1'b0;
    end else if (cancel_i) begin
      flush_q <= 1'b1;
    end else if (queue_count == '0) begin
      flush_q <= 1'b0;
    end
  end

  alc_fifo #(
    .WIDTH(StepWidth),
    .DEPTH(QueueDepth)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (stage_valid_q),
    .in_ready_o (queue_in_ready),
    .in_data_i  (stage_entry),
    .out_valid_o(queue_valid),
    .out_ready_i(in_ready_i || flushing),
    .out_data_o (queue_out),
    .count_o    (queue_count)
  );

  assign in_meta_o  = queue_out[StepWidth-1:$bits(alc_step_in_t)];
  assign in_step_o  = queue_out[$bits(alc_step_in_t)-1:0];
  assign in_valid_o = queue_valid && !flushing;
  assign busy_o     = active_q || stage_valid_q || queue_valid || flush_q;

  // The generator reads its set-up until the reduction ends, so the context
  // must not change before idle_o.
  logic perm_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perm_wait_q <= 1'b0;
    end else if (perm_start) begin
      perm_wait_q <= 1'b1;
    end else if (perm_valid) begin
      perm_wait_q <= 1'b0;
    end
  end

  assign idle_o = !busy_o && !perm_wait_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_fetch_queue_space, stage_valid_q, queue_in_ready)
  `ALC_ASSERT_IMPLY(a_fetch_start_idle, start_i, !busy_o)
  `ALC_ASSERT(a_fetch_start_cancel, !(start_i && cancel_i))
  `ALC_ASSERT_IMPLY(a_fetch_nonempty, start_i, n_i != '0)
  `ALC_ASSERT_NEXT(a_fetch_in_hold, in_valid_o && !in_ready_i, flushing || (in_valid_o && $stable
                   (queue_out)))

endmodule
