// ============================================================================
// alc_fv_fifo.sv : formal harness for alc_fifo order and loss
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_fifo #(
  parameter int unsigned WIDTH = 4,
  parameter int unsigned DEPTH = 3,
  localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  input  logic [WIDTH-1:0] in_data_i,
  input  logic             out_ready_i,
  input  logic             watch_i,
  output logic             in_ready_o,
  output logic             out_valid_o
);

  logic [     WIDTH-1:0] out_data;
  logic [CountWidth-1:0] count;

  alc_fifo #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data),
    .count_o    (count)
  );

  // ==========================================================================
  // Shadow occupancy and one watched entry
  // ==========================================================================

  // The watched entry is chosen freely at its push. Its position counts the
  // entries ahead of it, so it must leave after exactly that many pops.
  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] held_q;
  logic                  watch_valid_q;
  logic [     WIDTH-1:0] watch_data_q;
  logic [CountWidth-1:0] watch_pos_q;
  logic                  watch_out;

  assign push      = in_valid_i && in_ready_o;
  assign pop       = out_valid_o && out_ready_i;
  assign watch_out = watch_valid_q && pop && (watch_pos_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      watch_valid_q <= 1'b0;
      watch_data_q  <= '0;
      watch_pos_q   <= '0;
    end else begin
      held_q <= held_q + CountWidth'(push) - CountWidth'(pop);
      if (watch_valid_q) begin
        if (watch_out) begin
          watch_valid_q <= 1'b0;
        end else if (pop) begin
          watch_pos_q <= watch_pos_q - 1'b1;
        end
      end else if (push && watch_i) begin
        watch_valid_q <= 1'b1;
        watch_data_q  <= in_data_i;
        watch_pos_q   <= held_q - CountWidth'(pop);
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  `ALC_FV_RESET

  `ALC_ASSERT(a_fv_count, count == held_q)
  `ALC_ASSERT(a_fv_valid, out_valid_o == (held_q != '0))
  `ALC_ASSERT(a_fv_ready, in_ready_o == (held_q != CountWidth'(DEPTH)))
  `ALC_ASSERT_IMPLY(a_fv_watch_inside, watch_valid_q, watch_pos_q < held_q)
  `ALC_ASSERT_IMPLY(a_fv_watch_order, watch_out, out_data == watch_data_q)

  `ALC_FV_COVER(c_fv_watch_deep, watch_out && held_q == CountWidth'(DEPTH))

endmodule
