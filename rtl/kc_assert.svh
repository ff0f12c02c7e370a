`ifndef KC_ASSERT_SVH
`define KC_ASSERT_SVH

`ifndef SYNTHESIS
`define KC_ASSERT(name, prop) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define KC_ASSUME(name, prop) \
  name: assume property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: %s", `"name`");
`define KC_COVER(name, prop) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));
`define KC_ASSERT_KNOWN(name, sig) \
  name: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");
`else
`define KC_ASSERT(name, prop)
`define KC_ASSUME(name, prop)
`define KC_COVER(name, prop)
`define KC_ASSERT_KNOWN(name, sig)
`endif

`endif
