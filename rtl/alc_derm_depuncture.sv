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

  // couple writes of alc_core
  output logic           load_we_o,
  output alc_index_t     load_addr_o,
  output alc_sys_word_t  load_sys_o,
  output alc_par2_word_t load_par2_o,
  output logic           couples_done_o
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned WindowSize = 2 * Lanes;
  localparam int unsigned WindowCountW = $clog2(WindowSize + 1);

  typedef logic [WindowSize-1:0][ALC_CHAN_W-1:0] window_t;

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

  logic [PhaseW-1:0] phase_q;
  logic [ Lanes-1:0] transmit;
  logic [       2:0] need;

  assign transmit = pattern_at(mask_i.pattern, phase_q);
  assign need = popcount6(transmit);
  assign need_o = need;
  assign phase_o = phase_q;

  // ==========================================================================
  // Depuncture and couple writes
  // ==========================================================================

  window_t                                           window_q;
  logic           [WindowCountW-1:0]                 window_count_q;
  logic           [ ALC_COUNT_W-1:0]                 couple_q;
  logic                                              couples_done_q;
  logic                                              emit;
  logic           [WindowCountW-1:0]                 kept;
  window_t                                           window_shifted;
  logic           [       Lanes-1:0][ALC_CHAN_W-1:0] couple_values;

  logic                                              we_q;
  alc_index_t                                        addr_out_q;
  alc_sys_word_t                                     sys_q;
  alc_par2_word_t                                    par2_q;

  assign emit      = run_i && !halt_i && !couples_done_q && (window_count_q >= WindowCountW'(need));
  assign kept      = window_count_q - (emit ? WindowCountW'(need) : '0);
  assign row_pop_o = row_valid_i && (halt_i || (run_i && (kept <= WindowCountW'(Lanes))));

  always_comb begin
    logic [2:0] index;
    index = '0;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      couple_values[lane] = transmit[lane] ? window_q[index] : '0;
      index               = index + 3'(transmit[lane]);
    end
  end

  // Shifts go by whole values, one stage per bit of the count. A row is
  // popped only with at most one row kept, so three stages place it.
  always_comb begin
    window_t row_placed;
    window_shifted = window_q;
    row_placed     = window_t'(row_i);
    for (int stage = 0; stage < 3; stage++) begin
      if (emit && need[stage]) begin
        window_shifted = window_shifted >> ((1 << stage) * ALC_CHAN_W);
      end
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
      couples_done_q <= 1'b0;
    end else if (start_i) begin
      window_q       <= '0;
      window_count_q <= '0;
      couple_q       <= '0;
      phase_q        <= '0;
      couples_done_q <= 1'b0;
    end else begin
      window_q       <= window_shifted;
      window_count_q <= kept + ((row_pop_o && !halt_i) ? WindowCountW'(Lanes) : '0);
      // The mask scan of the set-up uses the same phase counter.
      if (idle_i) begin
        phase_q <= '0;
      end else if (scan_i) begin
        phase_q <= phase_q + 1'b1;
      end
      if (emit) begin
        couple_q <= couple_q + 1'b1;
        phase_q  <= (phase_q == PhaseW'(mask_i.period - 1'b1)) ? '0 : phase_q + 1'b1;
        if (couple_q == n_couples_i - 1'b1) begin
          couples_done_q <= 1'b1;
        end
      end
    end
  end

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
      sys_q.a    <= couple_values[ALC_STREAM_A];
      sys_q.b    <= couple_values[ALC_STREAM_B];
      sys_q.y1   <= couple_values[ALC_STREAM_Y1];
      sys_q.w1   <= couple_values[ALC_STREAM_W1];
      par2_q.y2  <= couple_values[ALC_STREAM_Y2];
      par2_q.w2  <= couple_values[ALC_STREAM_W2];
    end
  end

  assign load_we_o = we_q;
  assign load_addr_o = addr_out_q;
  assign load_sys_o = sys_q;
  assign load_par2_o = par2_q;

  assign couples_done_o = couples_done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_derm_window, window_count_q <= WindowCountW'(WindowSize))
  `ALC_ASSERT_IMPLY(a_derm_addr_range, load_we_o, ALC_COUNT_W'(load_addr_o) < n_couples_i)
  `ALC_ASSERT_IMPLY(a_derm_halt_no_write, halt_i, !emit)

endmodule
