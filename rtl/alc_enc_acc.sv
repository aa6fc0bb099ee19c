// ============================================================================
// alc_enc_acc.sv : re-encoder pass 1 from decision writes
// ============================================================================

`include "alc_assert.svh"

module alc_enc_acc
  import alc_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // decision writes of alc_core
  input  logic                           hi_start_i,
  input  logic                           hi_dec2_i,
  input  logic                           hi_end_i,
  input  logic                           hi_last_i,
  input  logic                           dw_valid_i,
  input  logic         [            1:0] dw_bits_i,
  input  logic                           dw_swap_i,
  input  logic         [  ALC_RES_W-1:0] dw_nat_res_i,
  input  logic         [  ALC_RES_W-1:0] dw_ord_res_i,
  // Only the ids, taps, period and N mod p are read.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_dec_ctx_t                   dec_ctx_i,
  // verilator lint_on UNUSEDSIGNAL
  // result lookup by alc_enc
  input  logic         [ ALC_RING_W-1:0] lookup_ring_i,
  input  logic         [ ALC_SLOT_W-1:0] lookup_slot_i,
  input  logic         [  ALC_TAG_W-1:0] lookup_tag_i,
  output logic                           lookup_hit_o,
  output logic         [ALC_STATE_W-1:0] lookup_s0n1_o,
  output logic         [ALC_STATE_W-1:0] lookup_s0n2_o,
  output logic                           lookup_dec2_o,
  output logic                           lookup_busy_o,
  input  logic                           lookup_release_i
);

  localparam int unsigned NumEntries = 2;
  localparam int unsigned NumPowers = ALC_MAX_PERIOD;

  typedef logic [ALC_STATE_W-1:0][ALC_STATE_W-1:0] matrix_t;

  typedef struct packed {
    logic                   valid;
    logic [ALC_RING_W-1:0]  ring;
    logic [ALC_SLOT_W-1:0]  slot;
    logic [ALC_TAG_W-1:0]   tag;
    logic [ALC_STATE_W-1:0] s0n1;
    logic [ALC_STATE_W-1:0] s0n2;
    logic                   dec2;
  } entry_t;

  // ==========================================================================
  // Powers of the zero-input map
  // ==========================================================================

  // Column c of power e is G^e applied to unit vector c. The chain settles
  // within NumPowers cycles of a context change, long before the first
  // decision of a half-iteration.
  matrix_t [NumPowers-1:0] power_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_q <= '0;
    end else begin
      for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
        power_q[0][column] <= ALC_STATE_W'(1) << column;
      end
      for (int unsigned exponent = 1; exponent < NumPowers; exponent++) begin
        for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
          power_q[exponent][column] <=
            alc_next_state(power_q[exponent-1][column], 2'b00, dec_ctx_i.code.fb_taps);
        end
      end
    end
  end

  function automatic logic [ALC_STATE_W-1:0] apply(input matrix_t matrix,
                                                   input logic [ALC_STATE_W-1:0] vector);
    logic [ALC_STATE_W-1:0] result;
    result = '0;
    for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
      if (vector[column]) begin
        result = result ^ matrix[column];
      end
    end
    return result;
  endfunction

  // (N - 1 - i) mod p from i mod p
  function automatic logic [ALC_RES_W-1:0] exponent_of(input logic [ALC_RES_W-1:0] res,
                                                       input logic [ALC_RES_W-1:0] n_mod_p,
                                                       input logic [ALC_RES_W-1:0] period);
    logic [ALC_RES_W:0] value;
    value = {1'b0, n_mod_p} + {1'b0, period} - (ALC_RES_W + 1)'(1) - {1'b0, res};
    if (value >= {1'b0, period}) begin
      value = value - {1'b0, period};
    end
    return value[ALC_RES_W-1:0];
  endfunction

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic                 start_q;
  logic                 dec2_in_q;
  logic                 end_q;
  logic                 last_q;
  logic                 dw_valid_q;
  logic [          1:0] dw_bits_q;
  logic                 dw_swap_q;
  logic [ALC_RES_W-1:0] dw_nat_res_q;
  logic [ALC_RES_W-1:0] dw_ord_res_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q      <= 1'b0;
      dec2_in_q    <= 1'b0;
      end_q        <= 1'b0;
      last_q       <= 1'b0;
      dw_valid_q   <= 1'b0;
      dw_bits_q    <= '0;
      dw_swap_q    <= 1'b0;
      dw_nat_res_q <= '0;
      dw_ord_res_q <= '0;
    end else begin
      start_q      <= hi_start_i;
      dec2_in_q    <= hi_dec2_i;
      end_q        <= hi_end_i;
      last_q       <= hi_last_i;
      dw_valid_q   <= dw_valid_i;
      dw_bits_q    <= dw_bits_i;
      dw_swap_q    <= dw_swap_i;
      dw_nat_res_q <= dw_nat_res_i;
      dw_ord_res_q <= dw_ord_res_i;
    end
  end

  // ==========================================================================
  // Accumulation
  // ==========================================================================

  logic [  ALC_RES_W-1:0] period;
  logic [  ALC_RES_W-1:0] n_mod_p;
  logic [ALC_STATE_W-1:0] input1;
  logic [ALC_STATE_W-1:0] input2;
  logic [            1:0] couple2;
  logic [ALC_STATE_W-1:0] term1;
  logic [ALC_STATE_W-1:0] term2;
  logic [ALC_STATE_W-1:0] sum1;
  logic [ALC_STATE_W-1:0] sum2;

  logic [ALC_STATE_W-1:0] work1_q;
  logic [ALC_STATE_W-1:0] work2_q;
  logic                   work_dec2_q;
  logic                   work_seen_q;
  logic [ ALC_RING_W-1:0] work_ring_q;
  logic [ ALC_SLOT_W-1:0] work_slot_q;
  logic [  ALC_TAG_W-1:0] work_tag_q;
  logic [ALC_STATE_W-1:0] done1_q;
  logic [ALC_STATE_W-1:0] done2_q;
  logic                   done_dec2_q;

  assign period = dec_ctx_i.code.period;
  assign n_mod_p = dec_ctx_i.perm.n_mod_p;

  // encoder input vector (A ^ B, B, B), exchanged for encoder 2 on swap
  assign couple2 = dw_swap_q ? {dw_bits_q[0], dw_bits_q[1]} : dw_bits_q;
  assign input1 = {dw_bits_q[1] ^ dw_bits_q[0], dw_bits_q[0], dw_bits_q[0]};
  assign input2 = {couple2[1] ^ couple2[0], couple2[0], couple2[0]};

  assign term1 = apply(power_q[exponent_of(dw_nat_res_q, n_mod_p, period)], input1);
  assign term2 = apply(power_q[exponent_of(dw_ord_res_q, n_mod_p, period)], input2);

  assign sum1 = work1_q ^ (dw_valid_q ? term1 : '0);
  assign sum2 = work2_q ^ ((dw_valid_q && work_dec2_q) ? term2 : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work1_q     <= '0;
      work2_q     <= '0;
      work_dec2_q <= 1'b0;
      work_seen_q <= 1'b0;
      work_ring_q <= '0;
      work_slot_q <= '0;
      work_tag_q  <= '0;
      done1_q     <= '0;
      done2_q     <= '0;
      done_dec2_q <= 1'b0;
    end else if (start_q) begin
      work1_q     <= '0;
      work2_q     <= '0;
      work_dec2_q <= dec2_in_q;
      work_seen_q <= 1'b0;
      work_ring_q <= dec_ctx_i.ring;
      work_slot_q <= dec_ctx_i.slot;
      work_tag_q  <= dec_ctx_i.tag;
    end else begin
      work1_q <= sum1;
      work2_q <= sum2;
      if (dw_valid_q) begin
        work_seen_q <= 1'b1;
      end

      // A half-iteration that wrote nothing was cancelled, so the result of
      // the one before it stands.
      if (end_q && (work_seen_q || dw_valid_q)) begin
        done1_q     <= sum1;
        done2_q     <= sum2;
        done_dec2_q <= work_dec2_q;
      end
    end
  end

  // ==========================================================================
  // Results kept until drained
  // ==========================================================================

  entry_t [NumEntries-1:0] entry_q;
  logic                    oldest_q;
  logic                    push;
  logic                    push_slot;
  logic   [NumEntries-1:0] match;
  logic                    match_slot;
  entry_t                  pushed;

  assign push = end_q && last_q && !start_q;

  always_comb begin
    pushed       = '0;
    pushed.valid = 1'b1;
    pushed.ring  = work_ring_q;
    pushed.slot  = work_slot_q;
    pushed.tag   = work_tag_q;
    if (work_seen_q || dw_valid_q) begin
      pushed.s0n1 = sum1;
      pushed.s0n2 = sum2;
      pushed.dec2 = work_dec2_q;
    end else begin
      pushed.s0n1 = done1_q;
      pushed.s0n2 = done2_q;
      pushed.dec2 = done_dec2_q;
    end
  end

  // a stale entry of an aborted job is overwritten first
  always_comb begin
    if (!entry_q[0].valid) begin
      push_slot = 1'b0;
    end else if (!entry_q[1].valid) begin
      push_slot = 1'b1;
    end else begin
      push_slot = oldest_q;
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < NumEntries; index++) begin
      match[index] = entry_q[index].valid && (entry_q[index].ring == lookup_ring_i) &&
                     (entry_q[index].slot == lookup_slot_i) &&
                     (entry_q[index].tag == lookup_tag_i);
    end
    match_slot = match[1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      oldest_q <= 1'b0;
    end else begin
      if (lookup_release_i && lookup_hit_o) begin
        entry_q[match_slot].valid <= 1'b0;
      end
      if (push) begin
        entry_q[push_slot] <= pushed;
        oldest_q           <= !push_slot;
      end
    end
  end

  // A half can be offered for draining in the cycle after its last hi_end,
  // before the result lands here, so the lookup is held off until then.
  assign lookup_busy_o = hi_end_i || end_q;
  assign lookup_hit_o  = |match;
  assign lookup_s0n1_o = entry_q[match_slot].s0n1;
  assign lookup_s0n2_o = entry_q[match_slot].s0n2;
  assign lookup_dec2_o = entry_q[match_slot].dec2;

  `ALC_ASSERT(a_acc_one_match, $onehot0(match))
  `ALC_ASSERT(a_acc_start_end, !(hi_start_i && hi_end_i))
  `ALC_ASSERT_IMPLY(a_acc_res_range, dw_valid_i, dw_nat_res_i < dec_ctx_i.code.period)
  `ALC_ASSERT_IMPLY(a_acc_ord_range, dw_valid_q && work_dec2_q,
                    dw_ord_res_q < dec_ctx_i.code.period)

endmodule
