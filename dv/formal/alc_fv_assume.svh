// ============================================================================
// alc_fv_assume.svh : assume, cover and reset macros for formal harnesses
// ============================================================================

`ifndef ALC_FV_ASSUME_SVH
`define ALC_FV_ASSUME_SVH

// One expression, so the same line serves sby and Verilator. In simulation
// it checks that the testbench driver keeps the environment contract.
`define ALC_ASSUME(name, ante, cons) \
  name : assume property (@(posedge clk_i) (!rst_ni) || !(ante) || (cons)) \
    else $error("%m: %s", `"name`");

// Reachability of the interesting cases, so a proof cannot pass on an
// environment that is too tight.
`ifdef ALC_FORMAL
`define ALC_FV_COVER(name, expr) \
  name : cover property (@(posedge clk_i) rst_ni && (expr));
`else
`define ALC_FV_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));
`endif

// Reset held for the first cycle only. Formal builds alone use the
// initial value, simulation drives rst_ni from the testbench.
`ifdef ALC_FORMAL
`define ALC_FV_RESET \
  logic fv_init_q = 1'b1; \
  always_ff @(posedge clk_i) fv_init_q <= 1'b0; \
  always_comb assume (rst_ni == !fv_init_q);
`else
`define ALC_FV_RESET
`endif

`endif
