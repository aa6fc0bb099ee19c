// ============================================================================
// alc_derm_depuncture.sv : depuncture rows into couple writes
// ============================================================================

`include "alc_assert.svh"

module alc_derm_depuncture
  import alc_pkg::*;
#(
  localparam int unsigned Lanes  = ALC_NUM_STREAMS,
  localparam int unsigned PhaseW = $clog2(ALC_MASK_LEN)
) (
  input logic clk_i,
  input logic rst_ni,

  // job phase and fields
  input logic                        idle_i,
  input logic                        scan_i,
  input logic                        start_i,
  input logic                        run_i,
  input logic                        halt_i,
  input logic      [ALC_COUNT_W-1:0] n_couples_i,
  input alc_mask_t                   mask_i,

  // mask phase for the set-up scan
  output logic [       2:0] need_o,
  output logic [PhaseW-1:0] phase_o,

  // scaled rows from the row FIFO
  input  logic                             row_valid_i,
  output logic                             row_pop_o,
  input  logic [Lanes-1:0][ALC_CHAN_W-1:0] row_i,

  // couple pair writes of alc_core
  output logic                 load_we_o,
  output alc_index_t           load_addr_o,
  output alc_sys_word_t  [1:0] load_sys_o,
  output alc_par2_word_t [1:0] load_par2_o,
  output logic                 couples_done_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // A pair takes up to two rows of values. The window holds a third row so
  // that it can always grow to the need of the next pair.
  localparam int unsigned PairValues = 2 * Lanes;
  localparam int unsigned WindowSize = 3 * Lanes;
  localparam int unsigned WindowCountW = $clog2(WindowSize + 1);
  localparam int unsigned IndexW = $clog2(PairValues);

  typedef logic [WindowSize-1:0][ALC_CHAN_W-1:0] window_t;
  typedef logic [Lanes-1:0][ALC_CHAN_W-1:0] couple_values_t;

  function automatic logic [2:0] popcount6(input logic [Lanes-1:0] bits);
    logic [2:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      count = count + 3'(bits[lane]);
    end
    return count;
  endfunction

  function automatic logic [Lanes-1:0] pattern_at(input logic [Lanes-1:0][ALC_MASK_LEN-1:0] pattern,
                                                  input logic [PhaseW-1:0] phase);
    logic [Lanes-1:0] bits;
    bits = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      bits[lane] = pattern[lane][phase];
    end
    return bits;
  endfunction

  // ==========================================================================
  // Mask phase
  // ==========================================================================

  // phase_q belongs to the even couple of the next pair and phase_odd_q to
  // the odd one.
  logic [PhaseW-1:0] phase_q;
  logic [PhaseW-1:0] phase_odd_q;
  logic [PhaseW-1:0] phase_even_next;
  logic [ Lanes-1:0] transmit;
  logic [ Lanes-1:0] transmit_odd;
  logic [       2:0] need;
  logic [       2:0] need_odd;

  function automatic logic [PhaseW-1:0] next_phase(input logic [PhaseW-1:0] phase,
                                                   input logic [ALC_PERIOD_W-1:0] period);
    return (phase == PhaseW'(period - 1'b1)) ? '0 : phase + 1'b1;
  endfunction

  assign transmit        = pattern_at(mask_i.pattern, phase_q);
  assign transmit_odd    = pattern_at(mask_i.pattern, phase_odd_q);
  assign need            = popcount6(transmit);
  assign need_odd        = popcount6(transmit_odd);
  assign phase_even_next = next_phase(phase_odd_q, mask_i.period);
  assign need_o          = need;
  assign phase_o         = phase_q;

  // ==========================================================================
  // Depuncture and couple pair writes
  // ==========================================================================

  window_t                           window_q;
  logic           [WindowCountW-1:0] window_count_q;
  logic           [ ALC_COUNT_W-1:0] couple_q;
  logic                              couples_done_q;
  logic                              single;
  logic                              final_pair;
  logic           [WindowCountW-1:0] pair_need;
  logic                              emit;
  logic           [WindowCountW-1:0] kept;
  window_t                           window_shifted;
  couple_values_t                    even_values;
  couple_values_t                    odd_values;

  // An odd N ends on a single couple, whose odd partner is written as zero.
  assign single     = (couple_q == n_couples_i - 1'b1);
  assign final_pair = single || (couple_q + ALC_COUNT_W'(2) == n_couples_i);
  assign pair_need  = WindowCountW'(need) + (single ? '0 : WindowCountW'(need_odd));
  assign emit       = run_i && !halt_i && !couples_done_q && (window_count_q >= pair_need);
  assign kept       = window_count_q - (emit ? pair_need : '0);
  assign row_pop_o  = row_valid_i && (halt_i || (run_i && (kept <= WindowCountW'(PairValues))));

  // The odd couple takes its values from behind those of the even one.
  always_comb begin
    logic [IndexW-1:0] index;
    index = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      even_values[lane] = transmit[lane] ? window_q[index] : '0;
      index             = index + IndexW'(transmit[lane]);
    end
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      odd_values[lane] = (transmit_odd[lane] && !single) ? window_q[index] : '0;
      index            = index + IndexW'(transmit_odd[lane]);
    end
  end

  // Shifts go by whole values, one stage per bit of the count.
  always_comb begin
    window_t row_placed;
    window_shifted = window_q;
    row_placed     = window_t'(row_i);
    for (int stage = 0; stage < WindowCountW; stage++) begin
      if (emit && pair_need[stage]) begin
        window_shifted = window_shifted >> ((1 << stage) * ALC_CHAN_W);
      end
    end
    for (int stage = 0; stage < WindowCountW; stage++) begin
      if (kept[stage]) begin
        row_placed = row_placed << ((1 << stage) * ALC_CHAN_W);
      end
    end
    if (row_pop_o && !halt_i) begin
      window_shifted = window_shifted | row_placed;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q       <= '0;
      window_count_q <= '0;
      couple_q       <= '0;
      phase_q        <= '0;
      phase_odd_q    <= '0;
      couples_done_q <= 1'b0;
    end else if (start_i) begin
      window_q       <= '0;
      window_count_q <= '0;
      couple_q       <= '0;
      phase_q        <= '0;
      phase_odd_q    <= next_phase('0, mask_i.period);
      couples_done_q <= 1'b0;
    end else begin
      window_q       <= window_shifted;
      window_count_q <= kept + ((row_pop_o && !halt_i) ? WindowCountW'(Lanes) : '0);
      // The mask scan of the set-up uses the even phase counter alone.
      if (idle_i) begin
        phase_q <= '0;
      end else if (scan_i) begin
        phase_q <= phase_q + 1'b1;
      end
      if (emit) begin
        couple_q       <= couple_q + ALC_COUNT_W'(2);
        phase_q        <= phase_even_next;
        phase_odd_q    <= next_phase(phase_even_next, mask_i.period);
        couples_done_q <= final_pair;
      end
    end
  end

  logic                 we_q;
  alc_index_t           addr_out_q;
  alc_sys_word_t  [1:0] sys_q;
  alc_par2_word_t [1:0] par2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      we_q <= 1'b0;
    end else begin
      we_q <= emit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      addr_out_q <= ALC_INDEX_W'(couple_q);
      sys_q[0] <= {
        even_values[ALC_STREAM_W1],
        even_values[ALC_STREAM_Y1],
        even_values[ALC_STREAM_B],
        even_values[ALC_STREAM_A]
      };
      sys_q[1] <= {
        odd_values[ALC_STREAM_W1],
        odd_values[ALC_STREAM_Y1],
        odd_values[ALC_STREAM_B],
        odd_values[ALC_STREAM_A]
      };
      par2_q[0] <= {even_values[ALC_STREAM_W2], even_values[ALC_STREAM_Y2]};
      par2_q[1] <= {odd_values[ALC_STREAM_W2], odd_values[ALC_STREAM_Y2]};
    end
  end

  assign load_we_o      = we_q;
  assign load_addr_o    = addr_out_q;
  assign load_sys_o     = sys_q;
  assign load_par2_o    = par2_q;

  assign couples_done_o = couples_done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_derm_window, window_count_q <= WindowCountW'(WindowSize))
  `ALC_ASSERT_IMPLY(a_derm_addr_range, load_we_o, ALC_COUNT_W'(load_addr_o) < n_couples_i)
  `ALC_ASSERT_IMPLY(a_derm_halt_no_write, halt_i, !emit)
  `ALC_ASSERT_IMPLY(a_derm_pair_even, load_we_o, !load_addr_o[0])
  `ALC_ASSERT_IMPLY(a_derm_pop_fits, row_pop_o && !halt_i, kept <= WindowCountW'(PairValues))
  `ALC_ASSERT(a_derm_pair_need, pair_need <= WindowCountW'(PairValues))

  // a pair that does not fit yet always leaves room for the next row
  `ALC_ASSERT_IMPLY(a_derm_window_grows, run_i && !halt_i && !couples_done_q && !emit,
                    window_count_q <= WindowCountW'(PairValues))

endmodule
