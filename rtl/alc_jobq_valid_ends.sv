// ============================================================================
// alc_jobq_valid_ends.sv : stream lengths and end-address check
// ============================================================================

`include "alc_assert.svh"

module alc_jobq_valid_ends
  import alc_pkg::*;
#(
  parameter int unsigned MAX_COUPLES = 2048,
  localparam int unsigned NumAddrs = ALC_MAX_REPLICAS + 2,
  localparam int unsigned MaxValues = ALC_NUM_STREAMS * MAX_COUPLES,
  localparam int unsigned SpanWidth = $clog2((ALC_LLR_W * MaxValues + ALC_DATA_W - 1) / ALC_DATA_W)
) (
  input logic clk_i,
  input logic rst_ni,

  // descriptor take and returned profile words
  input logic                    take_i,
  input logic                    period_take_i,
  input logic                    pattern_take_i,
  input logic                    head_take_i,
  input logic                    head_pass_i,
  input logic [ALC_MASK_LEN-1:0] word_i,
  input logic                    read_done_i,
  input logic                    addrs_done_i,

  // job fields
  input alc_count_t                                        n_couples_i,
  input logic            [ALC_PERIOD_W-1:0]                period_i,
  input logic            [             3:0]                llr_width_i,
  input logic            [             2:0]                replicas_i,
  input alc_reenc_mode_e                                   reenc_mode_i,
  input logic            [    NumAddrs-1:0][SpanWidth-1:0] base_i,
  input logic            [    NumAddrs-1:0]                top_i,

  // outcome
  output logic done_o,
  output logic bad_o
);

  localparam int unsigned ValueWidth = $clog2(MAX_COUPLES + 1);
  localparam int unsigned ValuesWidth = $clog2(MaxValues + 1);
  localparam int unsigned BitsWidth = $clog2(ALC_LLR_W * MaxValues + 1);
  localparam int unsigned CountWidth = $clog2(ALC_NUM_STREAMS * ALC_MASK_LEN + 1);
  localparam int unsigned LaneWidth = $clog2(ALC_MASK_LEN + 1);
  localparam int unsigned EndStepWidth = $clog2(ValueWidth + 1);

  typedef enum logic [2:0] {
    E_IDLE,
    E_DIVIDE,
    E_PATTERNS,
    E_MULTIPLY,
    E_SUM,
    E_WIDTH,
    E_CHECK,
    E_DONE
  } end_state_e;

  // lanes below count, so every lane for a count of ALC_MASK_LEN or more
  function automatic logic [ALC_MASK_LEN-1:0] low_lanes(input logic [ALC_PERIOD_W-1:0] count);
    logic [ALC_MASK_LEN-1:0] lanes;
    for (int unsigned lane = 0; lane < ALC_MASK_LEN; lane++) begin
      lanes[lane] = (ALC_PERIOD_W'(lane) < count);
    end
    return lanes;
  endfunction

  function automatic logic [LaneWidth-1:0] lane_count(input logic [ALC_MASK_LEN-1:0] lanes);
    logic [LaneWidth-1:0] count;
    count = '0;
    for (int unsigned lane = 0; lane < ALC_MASK_LEN; lane++) begin
      count = count + LaneWidth'(lanes[lane]);
    end
    return count;
  endfunction

  end_state_e                    end_state_q;
  logic       [EndStepWidth-1:0] end_step_q;
  logic       [  ValueWidth-1:0] quot_q;
  logic       [ALC_PERIOD_W-1:0] part_q;
  logic       [  CountWidth-1:0] full_count_q;
  logic       [  CountWidth-1:0] head_count_q;
  logic       [ ValuesWidth-1:0] values_q;
  logic       [ ValuesWidth-1:0] code_bits_q;
  logic       [   BitsWidth-1:0] llr_bits_q;
  logic                          end_bad_q;
  logic       [EndStepWidth-1:0] end_index;
  logic       [  ALC_PERIOD_W:0] div_shifted;
  logic                          div_fits;
  logic       [   LaneWidth-1:0] lane_ones;
  logic       [   LaneWidth-1:0] lane_ones_q;
  logic                          full_add_q;
  logic                          head_add_q;
  logic       [  ValueWidth-1:0] n_bits;
  logic       [ ValuesWidth-1:0] values_sum;
  logic       [ ValuesWidth-1:0] six_n;
  logic       [             2:0] span_index;
  logic                          span_used;
  logic       [   SpanWidth-1:0] span_base;
  logic       [   BitsWidth-1:0] span_bits;
  logic       [     SpanWidth:0] span_end;

  // ==========================================================================
  // Divider, lane count and stream end
  // ==========================================================================

  assign end_index = end_step_q - 1'b1;

  // N by the mask period, one quotient bit per cycle
  assign n_bits = ValueWidth'(n_couples_i);
  assign div_shifted = {part_q, n_bits[end_index]};
  assign div_fits = (div_shifted >= {1'b0, period_i});

  // The patterns are read twice and share one count, the lanes of a whole
  // period first and then the lanes before N mod period. The count is
  // registered before it is added, because the word comes from the profile RAM.
  assign lane_ones = lane_count(word_i & low_lanes(head_pass_i ? part_q : period_i));

  assign values_sum = values_q + ValuesWidth'(head_count_q);
  assign six_n = ValuesWidth'({n_couples_i, 2'b0}) + ValuesWidth'({n_couples_i, 1'b0});

  // one used stream per step, the code stream first
  always_comb begin
    span_index = 3'(end_index);
    if (span_index < 3'(ALC_MAX_REPLICAS)) begin
      span_used = (span_index < replicas_i);
      span_base = base_i[2'(span_index)];
      span_bits = llr_bits_q;
    end else if (span_index == 3'(ALC_MAX_REPLICAS)) begin
      span_used = 1'b1;
      span_base = base_i[ALC_MAX_REPLICAS];
      span_bits = BitsWidth'({n_couples_i, 1'b0});
    end else begin
      span_used = (reenc_mode_i != ALC_REENC_OFF);
      span_base = base_i[ALC_MAX_REPLICAS+1];
      span_bits = BitsWidth'(code_bits_q);
    end
    span_end = (SpanWidth + 1)'(span_base) + (SpanWidth + 1)'(span_bits >> 7) +
               (SpanWidth + 1)'(span_bits[6:0] != '0);
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_state_q <= E_IDLE;
      end_step_q  <= '0;
      full_add_q  <= 1'b0;
      head_add_q  <= 1'b0;
    end else if (take_i) begin
      end_state_q <= E_IDLE;
      full_add_q  <= 1'b0;
      head_add_q  <= 1'b0;
    end else begin
      full_add_q <= pattern_take_i;
      head_add_q <= head_take_i;

      unique case (end_state_q)
        E_IDLE: begin
          if (period_take_i) begin
            end_step_q  <= EndStepWidth'(ValueWidth);
            end_state_q <= E_DIVIDE;
          end
        end

        E_DIVIDE: begin
          end_step_q <= end_step_q - 1'b1;
          if (end_step_q == EndStepWidth'(1)) begin
            end_state_q <= E_PATTERNS;
          end
        end

        E_PATTERNS: begin
          if (read_done_i) begin
            end_step_q  <= EndStepWidth'(CountWidth);
            end_state_q <= E_MULTIPLY;
          end
        end

        E_MULTIPLY: begin
          end_step_q <= end_step_q - 1'b1;
          if (end_step_q == EndStepWidth'(1)) begin
            end_state_q <= E_SUM;
          end
        end

        E_SUM: begin
          end_step_q  <= EndStepWidth'($bits(llr_width_i));
          end_state_q <= E_WIDTH;
        end

        E_WIDTH: begin
          end_step_q <= end_step_q - 1'b1;
          if (end_step_q == EndStepWidth'(1)) begin
            end_step_q  <= EndStepWidth'(NumAddrs);
            end_state_q <= E_CHECK;
          end
        end

        // the addresses are complete once the last address beat is in
        E_CHECK: begin
          if (addrs_done_i) begin
            end_step_q <= end_step_q - 1'b1;
            if (end_step_q == EndStepWidth'(1)) begin
              end_state_q <= E_DONE;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // ==========================================================================
  // Quotient, counts and lengths
  // ==========================================================================

  // These registers are payload behind end_state_q and carry no reset.
  always_ff @(posedge clk_i) begin
    if (period_take_i) begin
      part_q       <= '0;
      full_count_q <= '0;
      head_count_q <= '0;
    end else if (end_state_q == E_DIVIDE) begin
      part_q <= div_fits ? ALC_PERIOD_W'(div_shifted - {1'b0, period_i}) :
                           ALC_PERIOD_W'(div_shifted);
      quot_q <= {quot_q[ValueWidth-2:0], div_fits};
    end

    // transmitted values per period and before phase N mod period
    lane_ones_q <= lane_ones;
    if (full_add_q) begin
      full_count_q <= full_count_q + CountWidth'(lane_ones_q);
    end
    if (head_add_q) begin
      head_count_q <= head_count_q + CountWidth'(lane_ones_q);
    end

    // quotient times values per period, then the values before the phase
    if (read_done_i) begin
      values_q <= '0;
    end else if (end_state_q == E_MULTIPLY) begin
      values_q <= (values_q << 1) +
        (full_count_q[$clog2(CountWidth)'(end_index)] ? ValuesWidth'(quot_q) : '0);
    end else if (end_state_q == E_SUM) begin
      values_q <= values_sum;
    end

    if (end_state_q == E_SUM) begin
      code_bits_q <= (reenc_mode_i == ALC_REENC_MOTHER) ? six_n : values_sum;
      llr_bits_q  <= '0;
      end_bad_q   <= 1'b0;
    end

    // values times LLR width, one width bit per cycle
    if (end_state_q == E_WIDTH) begin
      llr_bits_q <= (llr_bits_q << 1) + (llr_width_i[2'(end_index)] ? BitsWidth'(values_q) : '0);
    end

    if ((end_state_q == E_CHECK) && addrs_done_i && span_used && top_i[span_index] &&
        (span_end > (SpanWidth + 1)'(1 << SpanWidth))) begin
      end_bad_q <= 1'b1;
    end
  end

  assign done_o = (end_state_q == E_DONE);
  assign bad_o  = end_bad_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `ALC_ASSERT_IMPLY(a_valid_divide_first, pattern_take_i || head_take_i, end_state_q == E_PATTERNS)

endmodule
