`ifndef AL1_ASSERT_SVH
`define AL1_ASSERT_SVH

// concurrent assertions, off in synthesis
`ifndef SYNTHESIS
`define AL1_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: %s", `"name`");

`define AL1_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !(prop)) \
    else $error("%m: %s", `"name`");

`define AL1_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni) \
  name: assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define AL1_ASSERT_INIT(name, prop) \
  initial begin : name \
    assert (prop) else $fatal(1, "%m: %s", `"name`"); \
  end
`else
`define AL1_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define AL1_ASSERT_NEVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define AL1_ASSERT_KNOWN(name, sig, clk = clk_i, rst_n = rst_ni)
`define AL1_ASSERT_INIT(name, prop)
`endif

`endif
