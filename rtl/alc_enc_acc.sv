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
  // Only the taps, period and N mod p are read.
  // verilator lint_off UNUSEDSIGNAL
  input  alc_dec_ctx_t                   dec_ctx_i,
  // verilator lint_on UNUSEDSIGNAL
  input  logic                           dec_half_i,
  // result lookup by alc_enc, for the draining half
  input  logic                           lookup_half_i,
  output logic                           lookup_hit_o,
  output logic         [ALC_STATE_W-1:0] lookup_s0n1_o,
  output logic         [ALC_STATE_W-1:0] lookup_s0n2_o,
  output logic                           lookup_dec2_o,
  output logic                           lookup_busy_o,
  input  logic                           lookup_release_i
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPowers = ALC_MAX_PERIOD;

  typedef logic [ALC_STATE_W-1:0][ALC_STATE_W-1:0] matrix_t;
  typedef matrix_t [NumPowers-1:0] powers_t;

  typedef struct packed {
    logic                   valid;
    logic [ALC_STATE_W-1:0] s0n1;
    logic [ALC_STATE_W-1:0] s0n2;
    logic                   dec2;
  } entry_t;

  // ==========================================================================
  // Powers of the zero-input map
  // ==========================================================================

  // Column c of power e is G^e applied to unit vector c. Each bit depends
  // on the three feedback taps only, so the powers are formed without flops.
  powers_t power;

  function automatic powers_t powers_of(input logic [ALC_STATE_W-1:0] fb_taps);
    powers_t                   result;
    logic    [ALC_STATE_W-1:0] vector;
    for (int unsigned column = 0; column < ALC_STATE_W; column++) begin
      vector = ALC_STATE_W'(1) << column;
      for (int unsigned step = 0; step < NumPowers; step++) begin
        result[step][column] = vector;
        vector               = alc_next_state(vector, 2'b00, fb_taps);
      end
    end
    return result;
  endfunction

  assign power = powers_of(dec_ctx_i.code.fb_taps);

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
  logic                   work_half_q;
  logic [ALC_STATE_W-1:0] done1_q;
  logic [ALC_STATE_W-1:0] done2_q;
  logic                   done_dec2_q;

  assign period = dec_ctx_i.code.period;
  assign n_mod_p = dec_ctx_i.perm.n_mod_p;

  // encoder input vector (A ^ B, B, B), exchanged for encoder 2 on swap
  assign couple2 = dw_swap_q ? {dw_bits_q[0], dw_bits_q[1]} : dw_bits_q;
  assign input1 = {dw_bits_q[1] ^ dw_bits_q[0], dw_bits_q[0], dw_bits_q[0]};
  assign input2 = {couple2[1] ^ couple2[0], couple2[0], couple2[0]};

  assign term1 = apply(power[exponent_of(dw_nat_res_q, n_mod_p, period)], input1);
  assign term2 = apply(power[exponent_of(dw_ord_res_q, n_mod_p, period)], input2);

  assign sum1 = work1_q ^ (dw_valid_q ? term1 : '0);
  assign sum2 = work2_q ^ ((dw_valid_q && work_dec2_q) ? term2 : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work1_q     <= '0;
      work2_q     <= '0;
      work_dec2_q <= 1'b0;
      work_seen_q <= 1'b0;
      work_half_q <= 1'b0;
      done1_q     <= '0;
      done2_q     <= '0;
      done_dec2_q <= 1'b0;
    end else if (start_q) begin
      work1_q     <= '0;
      work2_q     <= '0;
      work_dec2_q <= dec2_in_q;
      work_seen_q <= 1'b0;
      work_half_q <= dec_half_i;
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

  // One entry per core half. A half is decoded again only after its drain,
  // which releases the entry, so a push never meets a live result.
  entry_t [NumHalves-1:0] entry_q;
  logic                   push;
  entry_t                 pushed;

  assign push = end_q && last_q && !start_q;

  always_comb begin
    pushed       = '0;
    pushed.valid = 1'b1;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      if (lookup_release_i) begin
        entry_q[lookup_half_i].valid <= 1'b0;
      end
      if (push) begin
        entry_q[work_half_q] <= pushed;
      end
    end
  end

  // A half can be offered for draining in the cycle after its last hi_end,
  // before the result lands here, so the lookup is held off until then.
  assign lookup_busy_o = hi_end_i || end_q;
  assign lookup_hit_o  = entry_q[lookup_half_i].valid;
  assign lookup_s0n1_o = entry_q[lookup_half_i].s0n1;
  assign lookup_s0n2_o = entry_q[lookup_half_i].s0n2;
  assign lookup_dec2_o = entry_q[lookup_half_i].dec2;

  `ALC_ASSERT_IMPLY(a_acc_push_free, push, !entry_q[work_half_q].valid)
  `ALC_ASSERT_IMPLY(a_acc_release_other, lookup_release_i && push, lookup_half_i != work_half_q)
  `ALC_ASSERT(a_acc_start_end, !(hi_start_i && hi_end_i))
  `ALC_ASSERT_IMPLY(a_acc_res_range, dw_valid_i, dw_nat_res_i < dec_ctx_i.code.period)
  `ALC_ASSERT_IMPLY(a_acc_ord_range, dw_valid_q && work_dec2_q,
                    dw_ord_res_q < dec_ctx_i.code.period)

endmodule
