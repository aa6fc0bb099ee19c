// ============================================================================
// alc_fv_skid.sv : formal harness for alc_skid order, hold and rate
// ============================================================================

`include "alc_assert.svh"
`include "alc_fv_assume.svh"

module alc_fv_skid #(
  parameter int unsigned WIDTH = 2
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             in_valid_i,
  input  logic [WIDTH-1:0] in_data_i,
  input  logic             out_ready_i,
  input  logic             watch_i,
  output logic             in_ready_o,
  output logic             out_valid_o,
  output logic [WIDTH-1:0] out_data_o
);

  alc_skid #(
    .WIDTH(WIDTH)
  ) u_dut (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (in_valid_i),
    .in_ready_o (in_ready_o),
    .in_data_i  (in_data_i),
    .out_valid_o(out_valid_o),
    .out_ready_i(out_ready_i),
    .out_data_o (out_data_o)
  );

  // Reset is held in the first cycle and left free after it, so the reset
  // checks start from every reachable state and not only from the first.
`ifdef ALC_FORMAL
  logic fv_init_q = 1'b1;
  always_ff @(posedge clk_i) fv_init_q <= 1'b0;
  always_comb assume (!fv_init_q || !rst_ni);
`endif

  // ==========================================================================
  // Shadow occupancy and one watched item
  // ==========================================================================

  // held_q has room for three items, so an overfill shows before it wraps.
  // The watched item is chosen freely at its push and must leave after
  // exactly as many pops as there were items ahead of it.
  logic             push;
  logic             pop;
  logic [      1:0] held_q;
  logic             watch_valid_q;
  logic [WIDTH-1:0] watch_data_q;
  logic [      1:0] watch_pos_q;
  logic             watch_behind_q;
  logic             watch_out;

  assign push      = in_valid_i && in_ready_o;
  assign pop       = out_valid_o && out_ready_i;
  assign watch_out = watch_valid_q && pop && (watch_pos_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q         <= '0;
      watch_valid_q  <= 1'b0;
      watch_data_q   <= '0;
      watch_pos_q    <= '0;
      watch_behind_q <= 1'b0;
    end else begin
      held_q <= held_q + 2'(push) - 2'(pop);
      if (watch_valid_q) begin
        if (watch_out) begin
          watch_valid_q <= 1'b0;
        end else if (pop) begin
          watch_pos_q <= watch_pos_q - 1'b1;
        end
      end else if (push && watch_i) begin
        watch_valid_q  <= 1'b1;
        watch_data_q   <= in_data_i;
        watch_pos_q    <= held_q - 2'(pop);
        watch_behind_q <= (held_q - 2'(pop)) != '0;
      end
    end
  end

  // ==========================================================================
  // History for the next-cycle checks
  // ==========================================================================

  logic             out_of_reset_q;
  logic             stall_q;
  logic [WIDTH-1:0] stall_data_q;
  logic             pass_q;
  logic [WIDTH-1:0] pass_data_q;
  logic             open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_of_reset_q <= 1'b0;
      stall_q        <= 1'b0;
      stall_data_q   <= '0;
      pass_q         <= 1'b0;
      pass_data_q    <= '0;
      open_q         <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
      stall_q        <= out_valid_o && !out_ready_i;
      stall_data_q   <= out_data_o;
      pass_q         <= push && out_ready_i;
      pass_data_q    <= in_data_i;
      open_q         <= in_ready_o && out_ready_i;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  // This check is written out without a disable, because it must hold in
  // reset as well.
  a_fv_reset_ready :
  assert property (@(posedge clk_i) out_of_reset_q || !in_ready_o)
  else $error("%m: %s", "a_fv_reset_ready");

  // occupancy
  `ALC_ASSERT(a_fv_held_max, held_q <= 2'd2)
  `ALC_ASSERT(a_fv_valid, out_valid_o == (held_q != '0))
  `ALC_ASSERT_IMPLY(a_fv_ready, out_of_reset_q, in_ready_o == (held_q != 2'd2))

  // order, loss and duplication
  `ALC_ASSERT_IMPLY(a_fv_watch_inside, watch_valid_q, watch_pos_q < held_q)
  `ALC_ASSERT_IMPLY(a_fv_watch_order, watch_out, out_data_o == watch_data_q)

  // output held until taken
  `ALC_ASSERT_IMPLY(a_fv_out_hold, stall_q, out_valid_o && out_data_o == stall_data_q)

  // full rate
  `ALC_ASSERT_IMPLY(a_fv_rate_data, pass_q, out_valid_o && out_data_o == pass_data_q)
  `ALC_ASSERT_IMPLY(a_fv_rate_ready, open_q, in_ready_o)

  // The same next-cycle checks written as sequences, for the replay only.
  // sby proves the one-expression forms above.
`ifndef ALC_FORMAL
  a_fv_reset_ready_seq :
  assert property (@(posedge clk_i) (!rst_ni || $rose(rst_ni)) |-> !in_ready_o)
  else $error("%m: %s", "a_fv_reset_ready_seq");
`endif
  `ALC_ASSERT_HANDSHAKE(a_fv_out_hold_seq, out_valid_o, out_ready_i, out_data_o)
  `ALC_ASSERT_NEXT(a_fv_rate_data_seq, in_valid_i && in_ready_o && out_ready_i,
                   out_valid_o && out_data_o == $past(in_data_i))
  `ALC_ASSERT_NEXT(a_fv_rate_ready_seq, in_ready_o && out_ready_i, in_ready_o)

  `ALC_FV_COVER(c_fv_full, held_q == 2'd2)
  `ALC_FV_COVER(c_fv_watch_behind, watch_out && watch_behind_q)
  `ALC_FV_COVER(c_fv_rate, pass_q && pop && push)

endmodule
