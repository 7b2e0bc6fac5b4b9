`ifndef LGS_ASSERT_SVH
`define LGS_ASSERT_SVH

// concurrent assertions are compiled out for synthesis and elaboration checks
`ifndef SYNTHESIS

`define LGS_ASSERT(name, prop, clk, rst) \
  name: assert property (@(posedge clk) disable iff (rst) (prop)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_NEVER(name, prop, clk, rst) \
  name: assert property (@(posedge clk) disable iff (rst) !(prop)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_KNOWN(name, sig, clk, rst) \
  name: assert property (@(posedge clk) disable iff (rst) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`define LGS_COVER(name, prop, clk, rst) \
  name: cover property (@(posedge clk) disable iff (rst) (prop));

`else

`define LGS_ASSERT(name, prop, clk, rst)
`define LGS_ASSERT_NEVER(name, prop, clk, rst)
`define LGS_ASSERT_KNOWN(name, sig, clk, rst)
`define LGS_ASSERT_INIT(name, cond)
`define LGS_COVER(name, prop, clk, rst)

`endif

`endif
