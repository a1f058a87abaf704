// Assertion macros used by every module of the engine.
`ifndef PNA_ASSERT_SVH
`define PNA_ASSERT_SVH

`ifndef SYNTHESIS
`define PNA_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define PNA_ASSUME(name, prop) \
  name : assume property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define PNA_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define PNA_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (!$isunknown(sig))) \
    else $error("%m: %s is unknown", `"sig`");
`else
`define PNA_ASSERT(name, prop)
`define PNA_ASSUME(name, prop)
`define PNA_COVER(name, prop)
`define PNA_ASSERT_KNOWN(name, sig)
`endif

`endif
