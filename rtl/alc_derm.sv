// ============================================================================
// alc_derm.sv : LLR fetch, replica sum, scale and depuncture
// ============================================================================

`include "alc_assert.svh"

// A chunk holds 384 values, so it starts on a beat boundary at every width
// from 4 to 8 bits and needs 3 beats per bit of width. Each chunk is read
// from every replica in turn and summed in the chunk accumulator.
module alc_derm
  import alc_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,
  // load port of alc_core
  input  logic           load_valid_i,
  output logic           load_ready_o,
  input  alc_load_ctx_t  load_ctx_i,
  output logic           load_we_o,
  output alc_index_t     load_addr_o,
  output alc_sys_word_t  load_sys_o,
  output alc_par2_word_t load_par2_o,
  output logic           load_done_o,
  output alc_status_e    load_status_o,
  input  logic           abort_i,
  // read client of alc_dma
  output logic           rd_req_valid_o,
  input  logic           rd_req_ready_i,
  output alc_mem_req_t   rd_req_o,
  input  logic           rd_valid_i,
  output logic           rd_ready_o,
  input  alc_rd_beat_t   rd_beat_i
);

  // ==========================================================================
  // Sizes
  // ==========================================================================

  localparam int unsigned Lanes = ALC_NUM_STREAMS;
  localparam int unsigned MaxWidth = 8;
  localparam int unsigned SumWidth = 10;
  localparam int unsigned RowBitsMax = Lanes * MaxWidth;
  localparam int unsigned BufWidth = ALC_DATA_W + RowBitsMax;
  localparam int unsigned BufCountW = $clog2(BufWidth + 1);
  localparam int unsigned RingWidth = 2 * ALC_DATA_W;
  localparam int unsigned RingPtrW = $clog2(RingWidth);
  localparam int unsigned ChunkValues = 384;
  localparam int unsigned ChunkRows = ChunkValues / Lanes;
  localparam int unsigned RowIndexW = $clog2(ChunkRows);
  localparam int unsigned ValueW = 15;
  localparam int unsigned BitCountW = 18;
  localparam int unsigned MagW = 8;
  localparam logic [MagW-1:0] LimitDividend = 8'd251;
  localparam int unsigned BeatCountW = 11;
  localparam int unsigned BeatAddrW = ALC_ADDR_W - 4;
  localparam int unsigned ChunkBeatsW = 5;
  localparam int unsigned PassValuesW = 9;
  localparam int unsigned MaxOutstand = 4;
  localparam int unsigned OutstandW = $clog2(MaxOutstand + 1);
  localparam int unsigned RowFifoDepth = 5;
  localparam int unsigned CreditW = $clog2(RowFifoDepth + 1);
  localparam int unsigned WindowSize = 2 * Lanes;
  localparam int unsigned WindowCountW = $clog2(WindowSize + 1);
  localparam int unsigned PageBeats = 256;
  localparam int unsigned PageBeatW = 9;
  localparam int unsigned PerPeriodW = 8;
  localparam int unsigned RemW = ALC_PERIOD_W + 1;
  localparam int unsigned PhaseW = $clog2(ALC_MASK_LEN);

  typedef logic signed [SumWidth-1:0] sum_t;
  typedef logic [Lanes-1:0][SumWidth-1:0] sum_row_t;
  typedef logic [Lanes-1:0][ALC_CHAN_W-1:0] chan_row_t;
  typedef logic [WindowSize-1:0][ALC_CHAN_W-1:0] window_t;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_DIV,
    ST_SUM,
    ST_MUL,
    ST_PREFIX,
    ST_BITS,
    ST_BEATS,
    ST_LIMIT,
    ST_START,
    ST_RUN,
    ST_DONE
  } state_e;

  typedef enum logic [1:0] {
    RQ_CALC,
    RQ_SEND,
    RQ_DONE
  } req_state_e;

  // ==========================================================================
  // Job registers
  // ==========================================================================

  state_e                                             state_q;
  logic        [     ALC_COUNT_W-1:0]                 n_couples;
  logic        [                 3:0]                 llr_width;
  logic        [                 5:0]                 lsb_scale;
  logic        [                 2:0]                 replicas;
  logic        [ALC_MAX_REPLICAS-1:0][ALC_ADDR_W-1:0] llr_addr;
  alc_mask_t                                          mask;

  logic        [                 3:0]                 step_q;
  logic        [            RemW-1:0]                 rem_q;
  logic        [     ALC_COUNT_W-1:0]                 quot_q;
  logic        [            MagW-1:0]                 limit_q;
  logic        [      PerPeriodW-1:0]                 per_period_q;
  logic        [      PerPeriodW-1:0]                 prefix_q;
  logic        [          ValueW-1:0]                 values_q;
  logic        [       BitCountW-1:0]                 bits_q;
  logic        [      BeatCountW-1:0]                 beats_q;
  logic        [     ChunkBeatsW-1:0]                 chunk_beats_q;

  logic                                               err_q;
  logic                                               abort_q;
  logic                                               halt;
  logic                                               finish;
  logic                                               done_q;
  alc_status_e                                        status_q;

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
  // Job fields
  // ==========================================================================

  // The job fields are read straight from the load context, which alc_core
  // holds from the load handshake until load_done_o. They are not copied.
  assign n_couples = load_ctx_i.n_couples;
  assign llr_width = load_ctx_i.llr_width;
  assign lsb_scale = load_ctx_i.lsb_scale;
  assign replicas  = load_ctx_i.replicas;
  assign llr_addr  = load_ctx_i.llr_addr;
  assign mask      = load_ctx_i.mask;

  // ==========================================================================
  // Stream length
  // ==========================================================================

  logic [     RemW-1:0] divisor;
  logic [     RemW-1:0] rem_shift;
  logic                 rem_fits;
  logic [   PhaseW-1:0] phase_q;
  logic [    Lanes-1:0] transmit;
  logic [          2:0] need;
  logic [   ValueW-1:0] values_step;
  logic [BitCountW-1:0] bits_step;

  // One restoring divider serves N / period and 251 / scale.
  assign divisor = (state_q == ST_LIMIT) ? RemW'(lsb_scale) : RemW'(mask.period);
  assign rem_shift = {
    rem_q[RemW-2:0], (state_q == ST_LIMIT) ? LimitDividend[step_q[2:0]] : n_couples[step_q]
  };
  assign rem_fits = (rem_shift >= divisor);
  assign transmit = pattern_at(mask.pattern, phase_q);
  assign need = popcount6(transmit);
  assign values_step = {values_q[ValueW-2:0], 1'b0} + (quot_q[step_q] ? ValueW'(per_period_q) : '0);
  assign bits_step = {bits_q[BitCountW-2:0], 1'b0} +
                     (llr_width[step_q[1:0]] ? BitCountW'(values_q) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= ST_IDLE;
      step_q        <= '0;
      rem_q         <= '0;
      quot_q        <= '0;
      limit_q       <= '0;
      per_period_q  <= '0;
      prefix_q      <= '0;
      values_q      <= '0;
      bits_q        <= '0;
      beats_q       <= '0;
      chunk_beats_q <= '0;
    end else begin
      unique case (state_q)
        ST_IDLE: begin
          if (load_valid_i) begin
            step_q <= 4'(ALC_COUNT_W - 1);
            rem_q <= '0;
            quot_q <= '0;
            per_period_q <= '0;
            prefix_q <= '0;
            chunk_beats_q <= ChunkBeatsW'({load_ctx_i.llr_width, 1'b0}) +
                             ChunkBeatsW'(load_ctx_i.llr_width);
            state_q <= ST_DIV;
          end
        end

        // N / period, one quotient bit per cycle
        ST_DIV: begin
          rem_q          <= rem_fits ? rem_shift - divisor : rem_shift;
          quot_q[step_q] <= rem_fits;
          step_q         <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_SUM;
          end
        end

        // values per period and before phase N mod period
        ST_SUM: begin
          per_period_q <= per_period_q + PerPeriodW'(need);
          if (RemW'(phase_q) < rem_q) begin
            prefix_q <= prefix_q + PerPeriodW'(need);
          end
          if (phase_q == PhaseW'(mask.period - 1'b1)) begin
            values_q <= '0;
            step_q   <= 4'(ALC_COUNT_W - 1);
            state_q  <= ST_MUL;
          end
        end

        // quotient times values per period, shift and add from the top bit
        ST_MUL: begin
          values_q <= values_step;
          step_q   <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_PREFIX;
          end
        end

        ST_PREFIX: begin
          values_q <= values_q + ValueW'(prefix_q);
          bits_q   <= '0;
          step_q   <= 4'd3;
          state_q  <= ST_BITS;
        end

        // values times width, one width bit per cycle
        ST_BITS: begin
          bits_q <= bits_step;
          step_q <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_BEATS;
          end
        end

        ST_BEATS: begin
          beats_q <= BeatCountW'((bits_q + BitCountW'(ALC_DATA_W - 1)) >> 7);
          rem_q   <= '0;
          step_q  <= 4'(MagW - 1);
          state_q <= ST_LIMIT;
        end

        // largest magnitude that the scale does not saturate, 255 for scale 0
        ST_LIMIT: begin
          rem_q                <= rem_fits ? rem_shift - divisor : rem_shift;
          limit_q[step_q[2:0]] <= rem_fits;
          step_q               <= step_q - 4'd1;
          if (step_q == '0) begin
            state_q <= ST_START;
          end
        end

        ST_START: begin
          state_q <= ST_RUN;
        end

        ST_RUN: begin
          if (finish) begin
            state_q <= ST_DONE;
          end
        end

        ST_DONE: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign load_ready_o = (state_q == ST_IDLE);

  // ==========================================================================
  // Read requests
  // ==========================================================================

  req_state_e                   rq_state_q;
  logic       [ BeatCountW-1:0] rq_chunk_q;
  logic       [ChunkBeatsW-1:0] rq_size_q;
  logic       [            1:0] rq_replica_q;
  logic       [ChunkBeatsW-1:0] rq_offset_q;
  logic       [  BeatAddrW-1:0] rq_beat_addr_q;
  alc_len_t                     rq_len_q;
  logic       [  OutstandW-1:0] outstanding_q;
  logic                         run_start;
  logic                         req_fire;
  logic                         burst_end;
  logic       [  PageBeatW-1:0] page_left;
  logic       [ChunkBeatsW-1:0] chunk_left;
  logic       [ChunkBeatsW-1:0] burst_beats;
  logic       [ChunkBeatsW-1:0] next_offset;
  logic       [ChunkBeatsW-1:0] next_offset_q;
  logic       [ BeatCountW-1:0] next_chunk_q;
  logic       [ BeatCountW-1:0] beats_after;
  logic                         next_same_q;
  logic                         next_replica_q;
  logic       [  BeatAddrW-1:0] chunk_base;
  logic       [ BeatCountW-1:0] chunk_offset;
  logic       [  BeatAddrW-1:0] chunk_addr;

  assign run_start = (state_q == ST_START);
  assign req_fire = rd_req_valid_o && rd_req_ready_i;
  assign burst_end = rd_valid_i && rd_ready_o && rd_beat_i.last;
  assign page_left = PageBeatW'(PageBeats) - PageBeatW'(rq_beat_addr_q[7:0]);
  assign chunk_left = rq_size_q - rq_offset_q;
  assign next_offset = rq_offset_q + burst_beats;
  assign beats_after = beats_q - next_chunk_q;

  // start of the next pass, the same chunk of the next replica or the next
  // chunk of replica 0
  assign chunk_base   = next_replica_q ? llr_addr[rq_replica_q+1'b1][ALC_ADDR_W-1:4] :
                                         llr_addr[0][ALC_ADDR_W-1:4];
  assign chunk_offset = next_replica_q ? rq_chunk_q : next_chunk_q;
  assign chunk_addr = chunk_base + BeatAddrW'(chunk_offset);

  always_comb begin
    burst_beats = ChunkBeatsW'(ALC_MAX_BEATS);
    if (chunk_left < burst_beats) begin
      burst_beats = chunk_left;
    end
    if (page_left < PageBeatW'(burst_beats)) begin
      burst_beats = ChunkBeatsW'(page_left);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rq_state_q     <= RQ_DONE;
      rq_chunk_q     <= '0;
      rq_size_q      <= '0;
      rq_replica_q   <= '0;
      rq_offset_q    <= '0;
      rq_beat_addr_q <= '0;
      rq_len_q       <= '0;
      next_offset_q  <= '0;
      next_chunk_q   <= '0;
      next_same_q    <= 1'b0;
      next_replica_q <= 1'b0;
    end else if (run_start) begin
      rq_state_q <= (beats_q == '0) ? RQ_DONE : RQ_CALC;
      rq_chunk_q <= '0;
      rq_size_q <= (beats_q < BeatCountW'(chunk_beats_q)) ? ChunkBeatsW'(beats_q) : chunk_beats_q;
      rq_replica_q <= '0;
      rq_offset_q <= '0;
      rq_beat_addr_q <= llr_addr[0][ALC_ADDR_W-1:4];
    end else begin
      unique case (rq_state_q)
        RQ_CALC: begin
          if (halt) begin
            rq_state_q <= RQ_DONE;
          end else if (outstanding_q < OutstandW'(MaxOutstand)) begin
            rq_len_q       <= ALC_LEN_W'(burst_beats - 1'b1);
            next_offset_q  <= next_offset;
            next_chunk_q   <= rq_chunk_q + BeatCountW'(rq_size_q);
            next_same_q    <= (next_offset != rq_size_q);
            next_replica_q <= (3'(rq_replica_q) + 3'd1 != replicas);
            rq_state_q     <= RQ_SEND;
          end
        end

        RQ_SEND: begin
          if (rd_req_ready_i) begin
            rq_state_q <= RQ_CALC;
            if (next_same_q) begin
              rq_offset_q <= next_offset_q;
              rq_beat_addr_q <= rq_beat_addr_q + BeatAddrW'(5'(rq_len_q) + 5'd1);
            end else if (next_replica_q) begin
              rq_offset_q <= '0;
              rq_replica_q <= rq_replica_q + 1'b1;
              rq_beat_addr_q <= chunk_addr;
            end else begin
              rq_offset_q <= '0;
              rq_replica_q <= '0;
              rq_chunk_q <= next_chunk_q;
              rq_beat_addr_q <= chunk_addr;
              rq_size_q    <= (beats_after < BeatCountW'(chunk_beats_q)) ?
                              ChunkBeatsW'(beats_after) : chunk_beats_q;
              if (next_chunk_q == beats_q) begin
                rq_state_q <= RQ_DONE;
              end
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign rd_req_valid_o = (rq_state_q == RQ_SEND);
  assign rd_req_o.addr  = {rq_beat_addr_q, 4'h0};
  assign rd_req_o.len   = rq_len_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandW'(req_fire) - OutstandW'(burst_end);
    end
  end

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
  logic [    CreditW-1:0]                 credit_q;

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
  logic                                   fifo_pop;

  assign row_bits = BufCountW'(llr_width) * BufCountW'(Lanes);
  assign pass_first = (pass_replica_q == '0);
  assign pass_final = (3'(pass_replica_q) + 3'd1 == replicas);
  assign last_row = (pass_values_q <= PassValuesW'(Lanes));

  assign extract = (state_q == ST_RUN) && !halt && pass_valid_q && !pass_gap_q &&
                   ((buf_count_q >= row_bits) || (pass_beats_q == '0)) &&
                   (!last_row || (pass_beats_q == '0)) &&
                   (!pass_final || (credit_q != '0));
  assign pass_end = extract && last_row;

  assign rd_ready_o = (state_q == ST_RUN) &&
                      (halt || (pass_valid_q && (pass_beats_q != '0) &&
                                 (buf_count_q <= BufCountW'(RowBitsMax))));
  assign beat_take = rd_valid_i && rd_ready_o && !halt && !rd_beat_i.err;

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
      unique case (llr_width)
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
  assign chunk_next      = stream_chunk_q + BeatCountW'(chunk_beats_q);
  assign beats_left_next = beats_q - chunk_next;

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
    end else if (run_start) begin
      slot_write_q <= 1'b0;
      ring_ptr_q <= '0;
      buf_count_q <= '0;
      pass_valid_q <= (values_q != '0);
      pass_gap_q <= 1'b0;
      pass_replica_q <= '0;
      pass_beats_q    <= (beats_q < BeatCountW'(chunk_beats_q)) ? ChunkBeatsW'(beats_q) :
                                                                  chunk_beats_q;
      pass_values_q   <= (values_q < ValueW'(ChunkValues)) ? PassValuesW'(values_q) :
                                                             PassValuesW'(ChunkValues);
      pass_row_q <= '0;
      stream_values_q <= values_q;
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
          pass_beats_q   <= (beats_q - stream_chunk_q < BeatCountW'(chunk_beats_q)) ?
                            ChunkBeatsW'(beats_q - stream_chunk_q) : chunk_beats_q;
          pass_values_q  <= (stream_values_q < ValueW'(ChunkValues)) ?
                            PassValuesW'(stream_values_q) : PassValuesW'(ChunkValues);
        end else begin
          pass_replica_q <= '0;
          stream_values_q <= values_next;
          stream_chunk_q <= chunk_next;
          pass_valid_q <= (stream_values_q > ValueW'(ChunkValues));
          pass_beats_q    <= (beats_left_next < BeatCountW'(chunk_beats_q)) ?
                             ChunkBeatsW'(beats_left_next) : chunk_beats_q;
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
      slot_q[slot_write_q] <= rd_beat_i.data;
    end
  end

  // ==========================================================================
  // Chunk accumulator
  // ==========================================================================

  logic                                         x_valid_q;
  logic                                         x_first_q;
  logic                                         x_final_q;
  logic      [     RowIndexW-1:0]               x_row_q;
  logic      [         Lanes-1:0][MaxWidth-1:0] x_values_q;
  logic      [Lanes*SumWidth-1:0]               acc_rdata;
  sum_row_t                                     x_sum;
  logic                                         s1_valid_q;
  sum_row_t                                     s1_sum_q;
  logic                                         s2_valid_q;
  logic      [         Lanes-1:0]               s2_negative_q;
  logic      [         Lanes-1:0]               s2_large_q;
  logic      [         Lanes-1:0][    MagW-1:0] s2_prod_q;
  chan_row_t                                    scaled_row;

  always_comb begin
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      x_sum[lane] = SumWidth'($signed(x_values_q[lane]));
      if (!x_first_q) begin
        x_sum[lane] = x_sum[lane] + acc_rdata[lane*SumWidth+:SumWidth];
      end
    end
  end

  alc_ram_1r1w #(
    .DEPTH(ChunkRows),
    .WIDTH(Lanes * SumWidth)
  ) u_acc_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .re_i   (extract && !pass_first),
    .raddr_i(pass_row_q),
    .rdata_o(acc_rdata),
    .we_i   (x_valid_q && !x_final_q),
    .waddr_i(x_row_q),
    .wdata_i(x_sum)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q  <= 1'b0;
      x_first_q  <= 1'b0;
      x_final_q  <= 1'b0;
      s1_valid_q <= 1'b0;
      s2_valid_q <= 1'b0;
    end else begin
      x_valid_q  <= extract;
      x_first_q  <= pass_first;
      x_final_q  <= pass_final;
      s1_valid_q <= x_valid_q && x_final_q;
      s2_valid_q <= s1_valid_q;
    end
  end

  // row data, qualified by the valid bits
  always_ff @(posedge clk_i) begin
    x_row_q    <= pass_row_q;
    x_values_q <= row_values;
    s1_sum_q   <= x_sum;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      logic [SumWidth-1:0] magnitude;
      magnitude = s1_sum_q[lane][SumWidth-1] ? -s1_sum_q[lane] : s1_sum_q[lane];
      s2_negative_q[lane] <= s1_sum_q[lane][SumWidth-1];
      s2_large_q[lane] <= ((magnitude[SumWidth-1:MagW] != '0) && (lsb_scale != '0)) ||
                          (magnitude[MagW-1:0] > limit_q);
      s2_prod_q[lane] <= MagW'(magnitude[MagW-1:0] * MagW'(lsb_scale));
    end
  end

  // ==========================================================================
  // LSB scale, round half away and saturate
  // ==========================================================================

  // The scale is applied to the magnitude of the sum. A product of 252 or
  // more saturates, which is a magnitude above limit_q = floor(251 / scale),
  // so only the low 8 bits of the product are formed.
  always_comb begin
    logic [      MagW-1:0] rounded;
    logic [ALC_CHAN_W-1:0] value;
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      rounded = s2_prod_q[lane] + MagW'(4);
      value = s2_large_q[lane] ? ALC_CHAN_W'(ALC_CHAN_MAX) : ALC_CHAN_W'(rounded >> 3);
      scaled_row[lane] = s2_negative_q[lane] ? -value : value;
    end
  end

  logic      fifo_valid;
  chan_row_t fifo_row;

  // Credits keep the FIFO from overflowing, so its ready and count are unused.
  alc_fifo #(
    .WIDTH(Lanes * ALC_CHAN_W),
    .DEPTH(RowFifoDepth)
  ) u_row_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (s2_valid_q),
    // verilator lint_off PINCONNECTEMPTY
    .in_ready_o (),
    .in_data_i  (scaled_row),
    .out_valid_o(fifo_valid),
    .out_ready_i(fifo_pop),
    .out_data_o (fifo_row),
    .count_o    ()
    // verilator lint_on PINCONNECTEMPTY
  );

  // one credit per row the FIFO can still take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditW'(RowFifoDepth);
    end else begin
      credit_q <= credit_q - CreditW'(extract && pass_final) + CreditW'(fifo_pop);
    end
  end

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

  assign emit     = (state_q == ST_RUN) && !halt && !couples_done_q &&
                    (window_count_q >= WindowCountW'(need));
  assign kept = window_count_q - (emit ? WindowCountW'(need) : '0);
  assign fifo_pop = fifo_valid && (halt || ((state_q == ST_RUN) && (kept <= WindowCountW'(Lanes))));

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
    row_placed     = window_t'(fifo_row);
    for (int stage = 0; stage < 3; stage++) begin
      if (emit && need[stage]) begin
        window_shifted = window_shifted >> ((1 << stage) * ALC_CHAN_W);
      end
      if (kept[stage]) begin
        row_placed = row_placed << ((1 << stage) * ALC_CHAN_W);
      end
    end
    if (fifo_pop && !halt) begin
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
    end else if (run_start) begin
      window_q       <= '0;
      window_count_q <= '0;
      couple_q       <= '0;
      phase_q        <= '0;
      couples_done_q <= 1'b0;
    end else begin
      window_q       <= window_shifted;
      window_count_q <= kept + ((fifo_pop && !halt) ? WindowCountW'(Lanes) : '0);
      // The mask scan of the set-up uses the same phase counter.
      if (state_q == ST_IDLE) begin
        phase_q <= '0;
      end else if (state_q == ST_SUM) begin
        phase_q <= phase_q + 1'b1;
      end
      if (emit) begin
        couple_q <= couple_q + 1'b1;
        phase_q  <= (phase_q == PhaseW'(mask.period - 1'b1)) ? '0 : phase_q + 1'b1;
        if (couple_q == n_couples - 1'b1) begin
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

  // ==========================================================================
  // Completion
  // ==========================================================================

  // After a read error or an abort every outstanding burst still drains
  // before done, with its data dropped.
  assign halt = err_q || abort_q;
  assign finish = (state_q == ST_RUN) && (rq_state_q == RQ_DONE) && (outstanding_q == '0) &&
                  !we_q && (halt ? (credit_q == CreditW'(RowFifoDepth)) && !fifo_valid &&
                                    !x_valid_q && !s1_valid_q && !s2_valid_q :
                                    couples_done_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q    <= 1'b0;
      abort_q  <= 1'b0;
      done_q   <= 1'b0;
      status_q <= ALC_ST_OK;
    end else begin
      done_q <= finish;
      if (state_q == ST_IDLE) begin
        abort_q <= load_valid_i && abort_i;
      end else if (abort_i && (state_q != ST_DONE) && !finish) begin
        abort_q <= 1'b1;
      end
      if (run_start) begin
        err_q <= 1'b0;
      end else if (rd_valid_i && rd_ready_o && rd_beat_i.err) begin
        err_q <= 1'b1;
      end
      if (finish) begin
        if (abort_q) begin
          status_q <= ALC_ST_ABORTED;
        end else if (err_q) begin
          status_q <= ALC_ST_LLR_READ_ERR;
        end else begin
          status_q <= ALC_ST_OK;
        end
      end
    end
  end

  assign load_done_o   = done_q;
  assign load_status_o = status_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_HANDSHAKE(a_derm_rd_req_hold, rd_req_valid_o, rd_req_ready_i, rd_req_o)
  `ALC_ASSERT_HANDSHAKE(a_derm_load_hold, load_valid_i, load_ready_o, load_ctx_i)
  `ALC_ASSERT_IMPLY(a_derm_ctx_stable, (state_q != ST_IDLE) && (state_q != ST_DONE), $stable(
                                                                                       load_ctx_i))
  `ALC_ASSERT_IMPLY(a_derm_no_4k_cross, rd_req_valid_o,
                    {1'b0, rd_req_o.addr[11:4]} + 9'(rd_req_o.len) < 9'(PageBeats))
  `ALC_ASSERT_IMPLY(
    a_derm_aligned, run_start,
    (llr_addr[0][3:0] == '0) && ((replicas < 3'd2) || (llr_addr[1][3:0] == '0)) && ((replicas < 3'd3) || (llr_addr[2][3:0] == '0)) && ((replicas < 3'd4) || (llr_addr[3][3:0] == '0)))
  `ALC_ASSERT(a_derm_outstanding, outstanding_q <= OutstandW'(MaxOutstand))
  `ALC_ASSERT_IMPLY(a_derm_unexpected_beat, rd_valid_i, outstanding_q != '0)
  `ALC_ASSERT(a_derm_credit, credit_q <= CreditW'(RowFifoDepth))
  `ALC_ASSERT(a_derm_buffer, buf_count_q <= BufCountW'(BufWidth))
  `ALC_ASSERT(a_derm_ring_even, !ring_ptr_q[0])
  `ALC_ASSERT_IMPLY(a_derm_ring_aligned, beat_take,
                    RingPtrW'(ring_ptr_q + RingPtrW'(buf_count_q)) == {slot_write_q, 7'd0})
  `ALC_ASSERT(a_derm_window, window_count_q <= WindowCountW'(WindowSize))
  `ALC_ASSERT_IMPLY(a_derm_addr_range, load_we_o, ALC_COUNT_W'(load_addr_o) < n_couples)
  `ALC_ASSERT_IMPLY(a_derm_beat_pass, beat_take, pass_beats_q != '0)
  `ALC_ASSERT_NEXT(a_derm_abort_no_req, abort_q && !rd_req_valid_o, !rd_req_valid_o)
  `ALC_ASSERT_IMPLY(a_derm_abort_no_write, abort_q, !emit)
  `ALC_ASSERT_IMPLY(a_derm_abort_status, load_done_o && abort_q, load_status_o == ALC_ST_ABORTED)

endmodule
