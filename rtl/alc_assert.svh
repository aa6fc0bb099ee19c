// ============================================================================
// alc_assert.svh : assertion macros for every module
// ============================================================================

`ifndef ALC_ASSERT_SVH
`define ALC_ASSERT_SVH

// Concurrent checks are compiled for simulation only. The formal builds
// define ALC_FORMAL and keep the one-expression form, which sby accepts.
`ifndef SYNTHESIS

// one expression, every cycle out of reset
`define ALC_ASSERT(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: %s", `"name`");

`ifndef ALC_FORMAL

// antecedent implies consequent in the same cycle
`define ALC_ASSERT_IMPLY(name, ante, cons) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |-> (cons)) \
    else $error("%m: %s", `"name`");

// antecedent implies consequent in the next cycle
`define ALC_ASSERT_NEXT(name, ante, cons) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (ante) |=> (cons)) \
    else $error("%m: %s", `"name`");

// valid held with stable payload until ready
`define ALC_ASSERT_HANDSHAKE(name, valid, ready, payload) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: %s", `"name`");

// no X on a signal out of reset
`define ALC_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// functional cover point
`define ALC_COVER(name, expr) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

`else

`define ALC_ASSERT_IMPLY(name, ante, cons) \
  name : assert property (@(posedge clk_i) (!rst_ni) || !(ante) || (cons));
`define ALC_ASSERT_NEXT(name, ante, cons)
`define ALC_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define ALC_ASSERT_KNOWN(name, sig)
`define ALC_COVER(name, expr)

`endif

`else

`define ALC_ASSERT(name, expr)
`define ALC_ASSERT_IMPLY(name, ante, cons)
`define ALC_ASSERT_NEXT(name, ante, cons)
`define ALC_ASSERT_HANDSHAKE(name, valid, ready, payload)
`define ALC_ASSERT_KNOWN(name, sig)
`define ALC_COVER(name, expr)

`endif

`endif
