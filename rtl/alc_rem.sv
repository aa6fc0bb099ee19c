// ============================================================================
// alc_rem.sv : sequential remainders by subtract and shift
// ============================================================================

`include "alc_assert.svh"

// The values and the divisor are read in every step, so the caller must hold
// them from the cycle after start_i until done_o.
module alc_rem #(
  parameter  int unsigned NUM_VALUES    = 1,
  parameter  int unsigned VALUE_WIDTH   = 12,
  parameter  int unsigned DIVISOR_WIDTH = 3,
  localparam int unsigned StepWidth     = $clog2(VALUE_WIDTH + 1)
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,
  input  logic                                        start_i,
  input  logic [   NUM_VALUES-1:0][  VALUE_WIDTH-1:0] value_i,
  input  logic [DIVISOR_WIDTH-1:0]                    divisor_i,
  output logic                                        busy_o,
  output logic                                        done_o,
  output logic [   NUM_VALUES-1:0][DIVISOR_WIDTH-1:0] rem_o
);

  logic [NUM_VALUES-1:0][DIVISOR_WIDTH:0] partial_q;
  logic [NUM_VALUES-1:0][DIVISOR_WIDTH:0] shifted;
  logic [NUM_VALUES-1:0][DIVISOR_WIDTH:0] reduced;
  logic [ StepWidth-1:0]                  steps_q;
  logic [ StepWidth-1:0]                  bit_index;
  logic                                   busy_q;
  logic                                   done_q;

  // one quotient bit per cycle, most significant first
  assign bit_index = steps_q - 1'b1;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_VALUES; lane++) begin
      shifted[lane] = {partial_q[lane][DIVISOR_WIDTH-1:0], value_i[lane][bit_index]};
      reduced[lane] = (shifted[lane] >= {1'b0, divisor_i}) ? shifted[lane] - {1'b0, divisor_i} :
                                                              shifted[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      steps_q <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else if (start_i) begin
      steps_q <= StepWidth'(VALUE_WIDTH);
      busy_q  <= 1'b1;
      done_q  <= 1'b0;
    end else if (busy_q) begin
      steps_q <= steps_q - 1'b1;
      if (steps_q == StepWidth'(1)) begin
        busy_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  // the remainders are payload behind done_q and carry no reset
  always_ff @(posedge clk_i) begin
    if (start_i) begin
      partial_q <= '0;
    end else if (busy_q) begin
      partial_q <= reduced;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_VALUES; lane++) begin
      rem_o[lane] = partial_q[lane][DIVISOR_WIDTH-1:0];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar lane = 0; lane < NUM_VALUES; lane++) begin : g_lane_checks
    `ALC_ASSERT_IMPLY(a_rem_below_divisor, busy_q && (divisor_i != '0),
                      reduced[lane] < {1'b0, divisor_i})
  end

  `ALC_ASSERT(a_rem_exclusive, !(busy_q && done_q))

endmodule
