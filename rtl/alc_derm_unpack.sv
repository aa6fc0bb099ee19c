// ============================================================================
// alc_derm_unpack.sv : LLR beat buffer and row unpacking
// ============================================================================

`include "alc_assert.svh"

module alc_derm_unpack
  import alc_pkg::*;
#(
  localparam int unsigned Lanes        = ALC_NUM_STREAMS,
  localparam int unsigned MaxWidth     = 8,
  localparam int unsigned ValueW       = 15,
  localparam int unsigned BeatCountW   = 11,
  localparam int unsigned ChunkBeatsW  = 5,
  localparam int unsigned ChunkValues  = 384,
  localparam int unsigned ChunkRows    = ChunkValues / Lanes,
  localparam int unsigned RowIndexW    = $clog2(ChunkRows),
  localparam int unsigned RowFifoDepth = 5,
  localparam int unsigned CreditW      = $clog2(RowFifoDepth + 1)
) (
  input logic clk_i,
  input logic rst_ni,

  // job phase and stream sizes
  input logic                   start_i,
  input logic                   run_i,
  input logic                   halt_i,
  input logic [            3:0] llr_width_i,
  input logic [            2:0] replicas_i,
  input logic [     ValueW-1:0] values_i,
  input logic [ BeatCountW-1:0] beats_i,
  input logic [ChunkBeatsW-1:0] chunk_beats_i,

  // read beats of alc_dma
  input  logic                  rd_valid_i,
  output logic                  rd_ready_o,
  input  logic [ALC_DATA_W-1:0] rd_data_i,
  input  logic                  rd_err_i,

  // rows towards the chunk accumulator
  output logic                               extract_o,
  output logic                               pass_first_o,
  output logic                               pass_final_o,
  output logic [RowIndexW-1:0]               pass_row_o,
  output logic [    Lanes-1:0][MaxWidth-1:0] row_values_o,
  input  logic [  CreditW-1:0]               credit_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned RowBitsMax = Lanes * MaxWidth;
  localparam int unsigned BufWidth = ALC_DATA_W + RowBitsMax;
  localparam int unsigned BufCountW = $clog2(BufWidth + 1);
  localparam int unsigned RingWidth = 2 * ALC_DATA_W;
  localparam int unsigned RingPtrW = $clog2(RingWidth);
  localparam int unsigned PassValuesW = 9;

  // ==========================================================================
  // Unpacking
  // ==========================================================================

  logic [            1:0][ALC_DATA_W-1:0] slot_q;
  logic                                   slot_write_q;
  logic [   RingPtrW-1:0]                 ring_ptr_q;
  logic [  BufCountW-1:0]                 buf_count_q;
  logic                                   pass_valid_q;
  logic                                   pass_gap_q;
  logic [            1:0]                 pass_replica_q;
  logic [ChunkBeatsW-1:0]                 pass_beats_q;
  logic [PassValuesW-1:0]                 pass_values_q;
  logic [  RowIndexW-1:0]                 pass_row_q;
  logic [     ValueW-1:0]                 stream_values_q;
  logic [ BeatCountW-1:0]                 stream_chunk_q;

  logic [  BufCountW-1:0]                 row_bits;
  logic                                   pass_first;
  logic                                   pass_final;
  logic                                   last_row;
  logic                                   extract;
  logic                                   pass_end;
  logic                                   beat_take;
  logic [  BufCountW-1:0]                 count_after;
  logic [ RowBitsMax-1:0]                 row_bits_window;
  logic [      Lanes-1:0][  MaxWidth-1:0] row_values;
  logic [     ValueW-1:0]                 values_next;
  logic [ BeatCountW-1:0]                 chunk_next;
  logic [ BeatCountW-1:0]                 beats_left_next;

  assign row_bits = BufCountW'(llr_width_i) * BufCountW'(Lanes);
  assign pass_first = (pass_replica_q == '0);
  assign pass_final = (3'(pass_replica_q) + 3'd1 == replicas_i);
  assign last_row = (pass_values_q <= PassValuesW'(Lanes));

  assign extract = run_i && !halt_i && pass_valid_q && !pass_gap_q &&
                   ((buf_count_q >= row_bits) || (pass_beats_q == '0)) &&
                   (!last_row || (pass_beats_q == '0)) &&
                   (!pass_final || (credit_i != '0));
  assign pass_end = extract && last_row;

  assign rd_ready_o = run_i &&
                      (halt_i || (pass_valid_q && (pass_beats_q != '0) &&
                                 (buf_count_q <= BufCountW'(RowBitsMax))));
  assign beat_take = rd_valid_i && rd_ready_o && !halt_i && !rd_err_i;

  // The two beat slots form a 256-bit ring read from ring_ptr_q. The
  // pointer is always even, and the rotation takes its largest step first
  // so each later stage only keeps the bits the row still needs.
  always_comb begin
    logic [RingWidth-1:0] rotated;
    rotated = slot_q;
    for (int stage = RingPtrW - 1; stage >= 1; stage--) begin
      if (ring_ptr_q[stage]) begin
        rotated = RingWidth'({rotated, rotated} >> (1 << stage));
      end
    end
    row_bits_window = rotated[RowBitsMax-1:0];
  end

  // value v of a row sits at bits v * width
  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      unique case (llr_width_i)
        4'd4:    row_values[lane] = MaxWidth'($signed(row_bits_window[lane*4+:4]));
        4'd5:    row_values[lane] = MaxWidth'($signed(row_bits_window[lane*5+:5]));
        4'd6:    row_values[lane] = MaxWidth'($signed(row_bits_window[lane*6+:6]));
        4'd7:    row_values[lane] = MaxWidth'($signed(row_bits_window[lane*7+:7]));
        default: row_values[lane] = row_bits_window[lane*8+:8];
      endcase
    end
  end

  always_comb begin
    count_after = buf_count_q;
    if (extract) begin
      count_after = (buf_count_q >= row_bits) ? buf_count_q - row_bits : '0;
    end
  end

  assign values_next     = stream_values_q - ValueW'(ChunkValues);
  assign chunk_next      = stream_chunk_q + BeatCountW'(chunk_beats_i);
  assign beats_left_next = beats_i - chunk_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_write_q    <= 1'b0;
      ring_ptr_q      <= '0;
      buf_count_q     <= '0;
      pass_valid_q    <= 1'b0;
      pass_gap_q      <= 1'b0;
      pass_replica_q  <= '0;
      pass_beats_q    <= '0;
      pass_values_q   <= '0;
      pass_row_q      <= '0;
      stream_values_q <= '0;
      stream_chunk_q  <= '0;
    end else if (start_i) begin
      slot_write_q <= 1'b0;
      ring_ptr_q <= '0;
      buf_count_q <= '0;
      pass_valid_q <= (values_i != '0);
      pass_gap_q <= 1'b0;
      pass_replica_q <= '0;
      pass_beats_q    <= (beats_i < BeatCountW'(chunk_beats_i)) ? ChunkBeatsW'(beats_i) :
                                                                  chunk_beats_i;
      pass_values_q   <= (values_i < ValueW'(ChunkValues)) ? PassValuesW'(values_i) :
                                                             PassValuesW'(ChunkValues);
      pass_row_q <= '0;
      stream_values_q <= values_i;
      stream_chunk_q <= '0;
    end else begin
      pass_gap_q <= pass_end;
      if (pass_end) begin
        slot_write_q <= 1'b0;
        ring_ptr_q   <= '0;
        buf_count_q  <= '0;
        pass_row_q   <= '0;
        if (!pass_final) begin
          pass_replica_q <= pass_replica_q + 1'b1;
          pass_beats_q   <= (beats_i - stream_chunk_q < BeatCountW'(chunk_beats_i)) ?
                            ChunkBeatsW'(beats_i - stream_chunk_q) : chunk_beats_i;
          pass_values_q  <= (stream_values_q < ValueW'(ChunkValues)) ?
                            PassValuesW'(stream_values_q) : PassValuesW'(ChunkValues);
        end else begin
          pass_replica_q <= '0;
          stream_values_q <= values_next;
          stream_chunk_q <= chunk_next;
          pass_valid_q <= (stream_values_q > ValueW'(ChunkValues));
          pass_beats_q    <= (beats_left_next < BeatCountW'(chunk_beats_i)) ?
                             ChunkBeatsW'(beats_left_next) : chunk_beats_i;
          pass_values_q   <= (values_next < ValueW'(ChunkValues)) ?
                             PassValuesW'(values_next) : PassValuesW'(ChunkValues);
        end
      end else begin
        buf_count_q <= count_after;
        if (beat_take) begin
          slot_write_q <= !slot_write_q;
          buf_count_q  <= count_after + BufCountW'(ALC_DATA_W);
          pass_beats_q <= pass_beats_q - 1'b1;
        end
        if (extract) begin
          ring_ptr_q    <= ring_ptr_q + RingPtrW'(row_bits);
          pass_values_q <= pass_values_q - PassValuesW'(Lanes);
          pass_row_q    <= pass_row_q + 1'b1;
        end
      end
    end
  end

  // Bits behind the pointer are stale, never cleared. A beat is taken only
  // with at most one row left, so it never lands on unread bits.
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      slot_q[slot_write_q] <= rd_data_i;
    end
  end


  assign extract_o    = extract;
  assign pass_first_o = pass_first;
  assign pass_final_o = pass_final;
  assign pass_row_o   = pass_row_q;
  assign row_values_o = row_values;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT(a_derm_buffer, buf_count_q <= BufCountW'(BufWidth))
  `ALC_ASSERT(a_derm_ring_even, !ring_ptr_q[0])
  `ALC_ASSERT_IMPLY(a_derm_ring_aligned, beat_take,
                    RingPtrW'(ring_ptr_q + RingPtrW'(buf_count_q)) == {slot_write_q, 7'd0})
  `ALC_ASSERT_IMPLY(a_derm_beat_pass, beat_take, pass_beats_q != '0)

endmodule
