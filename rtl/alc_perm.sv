// ============================================================================
// alc_perm.sv : incremental almost-regular permutation generator
// ============================================================================

`include "alc_assert.svh"

module alc_perm
  import alc_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,
  input  logic                          start_i,
  input  alc_index_t                    start_pos_i,
  input  alc_perm_cfg_t                 cfg_i,
  input  alc_count_t                    n_i,
  input  logic                          swap_en_i,
  input  logic          [          2:0] period_i,
  input  logic                          step_i,
  output logic                          valid_o,
  output alc_index_t                    pos_o,
  output alc_index_t                    addr_o,
  output logic                          swap_o,
  output logic          [ALC_RES_W-1:0] pos_res_o,
  output logic          [ALC_RES_W-1:0] addr_res_o
);

  // ==========================================================================
  // Types and helpers
  // ==========================================================================

  localparam int unsigned SumWidth = ALC_COUNT_W + 1;
  localparam int unsigned BitWidth = $clog2(ALC_INDEX_W);

  typedef logic [SumWidth-1:0] sum_t;
  typedef logic [ALC_RES_W-1:0] res_t;

  typedef enum logic [1:0] {
    PermIdle,
    PermReduce,
    PermOffset,
    PermRun
  } perm_state_e;

  // (a + b) mod p for a, b below p
  function automatic res_t res_add(input res_t a, input res_t b, input res_t p);
    logic [ALC_RES_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= {1'b0, p}) begin
      sum = sum - {1'b0, p};
    end
    return sum[ALC_RES_W-1:0];
  endfunction

  // value mod N for a value below 2N, with the wrap flag on top
  function automatic logic [ALC_INDEX_W:0] wrap_once(input sum_t value, input sum_t modulus);
    logic [SumWidth:0] diff;
    diff = {1'b0, value} - {1'b0, modulus};
    if (diff[SumWidth]) begin
      return {1'b0, alc_index_t'(value)};
    end
    return {1'b1, alc_index_t'(diff)};
  endfunction

  // (a - b) mod p for a, b below p
  function automatic res_t res_sub(input res_t a, input res_t b, input res_t p);
    return (a >= b) ? res_t'(a - b) : res_t'(a + p - b);
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================

  perm_state_e                state_d;
  perm_state_e                state_q;
  logic        [BitWidth-1:0] bit_d;
  logic        [BitWidth-1:0] bit_q;
  alc_index_t                 pos_d;
  alc_index_t                 pos_q;
  alc_index_t                 base_d;
  alc_index_t                 base_q;
  alc_index_t                 addr_d;
  alc_index_t                 addr_q;
  res_t                       pos_res_d;
  res_t                       pos_res_q;
  res_t                       base_res_d;
  res_t                       base_res_q;
  res_t                       addr_res_d;
  res_t                       addr_res_q;

  sum_t                       n_ext;
  res_t                       period;

  assign n_ext  = sum_t'(n_i);
  assign period = period_i;

  // ==========================================================================
  // Q offset of the next position
  // ==========================================================================

  logic       [1:0] offset_sel;
  alc_index_t       offset_base;
  res_t             offset_base_res;
  sum_t             offset_sum;
  logic             offset_wrap;
  alc_index_t       offset_addr;
  res_t             offset_addr_res;

  always_comb begin
    offset_sum                 = sum_t'(offset_base) + sum_t'(cfg_i.q[offset_sel]);
    {offset_wrap, offset_addr} = wrap_once(offset_sum, n_ext);

    offset_addr_res            = res_add(offset_base_res, cfg_i.q_mod_p[offset_sel], period);
    if (offset_wrap) begin
      offset_addr_res = res_sub(offset_addr_res, cfg_i.n_mod_p, period);
    end
  end

  // ==========================================================================
  // Start value by shift and subtract
  // ==========================================================================

  // Each cycle doubles the partial product modulo N and adds P0 where the
  // start position has a one, most significant bit first.
  sum_t       double_sum;
  logic       double_wrap;
  alc_index_t double_base;
  res_t       double_res;
  sum_t       reduce_sum;
  logic       reduce_wrap;
  alc_index_t reduce_base;
  res_t       reduce_res;
  logic       reduce_bit;
  res_t       reduce_pos_res;

  always_comb begin
    reduce_bit                 = pos_q[bit_q];

    double_sum                 = sum_t'(base_q) << 1;
    {double_wrap, double_base} = wrap_once(double_sum, n_ext);
    double_res                 = res_add(base_res_q, base_res_q, period);
    if (double_wrap) begin
      double_res = res_sub(double_res, cfg_i.n_mod_p, period);
    end

    reduce_sum  = sum_t'(double_base) + sum_t'(cfg_i.p0);
    reduce_wrap = 1'b0;
    reduce_base = double_base;
    reduce_res  = double_res;
    if (reduce_bit) begin
      {reduce_wrap, reduce_base} = wrap_once(reduce_sum, n_ext);
      reduce_res                 = res_add(double_res, cfg_i.p0_mod_p, period);
      if (reduce_wrap) begin
        reduce_res = res_sub(reduce_res, cfg_i.n_mod_p, period);
      end
    end

    reduce_pos_res = res_add(res_add(pos_res_q, pos_res_q, period), res_t'(reduce_bit), period);
  end

  // ==========================================================================
  // Incremental step
  // ==========================================================================

  logic       step_last;
  alc_index_t step_pos;
  res_t       step_pos_res;
  sum_t       step_sum;
  logic       step_wrap;
  alc_index_t step_base;
  res_t       step_base_res;

  always_comb begin
    step_last              = (sum_t'(pos_q) + 1'b1 == n_ext);
    step_pos               = step_last ? '0 : pos_q + 1'b1;
    step_pos_res           = step_last ? '0 : res_add(pos_res_q, res_t'(1), period);

    step_sum               = sum_t'(base_q) + sum_t'(cfg_i.p0);
    {step_wrap, step_base} = wrap_once(step_sum, n_ext);
    step_base_res          = res_add(base_res_q, cfg_i.p0_mod_p, period);
    if (step_wrap) begin
      step_base_res = res_sub(step_base_res, cfg_i.n_mod_p, period);
    end
  end

  // ==========================================================================
  // Sequencing
  // ==========================================================================

  // While running, the offset is always formed from the stepped base, so the
  // late step_i only selects the result and stays out of the add chain.
  always_comb begin
    if (state_q == PermRun) begin
      offset_sel      = step_pos[1:0];
      offset_base     = step_base;
      offset_base_res = step_base_res;
    end else begin
      offset_sel      = pos_q[1:0];
      offset_base     = base_q;
      offset_base_res = base_res_q;
    end
  end

  always_comb begin
    state_d    = state_q;
    bit_d      = bit_q;
    pos_d      = pos_q;
    base_d     = base_q;
    addr_d     = addr_q;
    pos_res_d  = pos_res_q;
    base_res_d = base_res_q;
    addr_res_d = addr_res_q;

    unique case (state_q)
      PermReduce: begin
        base_d     = reduce_base;
        base_res_d = reduce_res;
        pos_res_d  = reduce_pos_res;
        bit_d      = bit_q - 1'b1;
        if (bit_q == '0) begin
          state_d = PermOffset;
        end
      end

      PermOffset: begin
        addr_d     = offset_addr;
        addr_res_d = offset_addr_res;
        state_d    = PermRun;
      end

      PermRun: begin
        if (step_i) begin
          pos_d      = step_pos;
          pos_res_d  = step_pos_res;
          base_d     = step_base;
          base_res_d = step_base_res;
          addr_d     = offset_addr;
          addr_res_d = offset_addr_res;
        end
      end

      default: ;
    endcase

    if (start_i) begin
      state_d    = PermReduce;
      bit_d      = BitWidth'(ALC_INDEX_W - 1);
      pos_d      = start_pos_i;
      base_d     = '0;
      pos_res_d  = '0;
      base_res_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= PermIdle;
      bit_q      <= '0;
      pos_q      <= '0;
      base_q     <= '0;
      addr_q     <= '0;
      pos_res_q  <= '0;
      base_res_q <= '0;
      addr_res_q <= '0;
    end else begin
      state_q    <= state_d;
      bit_q      <= bit_d;
      pos_q      <= pos_d;
      base_q     <= base_d;
      addr_q     <= addr_d;
      pos_res_q  <= pos_res_d;
      base_res_q <= base_res_d;
      addr_res_q <= addr_res_d;
    end
  end

  assign valid_o    = (state_q == PermRun);
  assign pos_o      = pos_q;
  assign addr_o     = addr_q;
  assign swap_o     = swap_en_i && !pos_q[0];
  assign pos_res_o  = pos_res_q;
  assign addr_res_o = addr_res_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_perm_start_range, start_i, sum_t'(start_pos_i) < n_ext)
  `ALC_ASSERT_IMPLY(a_perm_step_valid, step_i && !start_i, valid_o)
  `ALC_ASSERT_IMPLY(a_perm_addr_range, valid_o && step_i, sum_t'(addr_q) < n_ext)
  `ALC_ASSERT_IMPLY(a_perm_period, valid_o && step_i, period_i != '0)
  `ALC_ASSERT_NEXT(a_perm_cfg_reduce, (state_q == PermReduce) || (state_q == PermOffset),
                   start_i || ($stable(cfg_i) && $stable(n_i) && $stable(period_i)))
  `ALC_ASSERT_IMPLY(a_perm_cfg_step, valid_o && step_i, $stable(cfg_i) && $stable(n_i) && $stable
                    (period_i))

endmodule
