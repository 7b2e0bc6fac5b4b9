`ifndef LGS_ASSERT_SVH
`define LGS_ASSERT_SVH

// concurrent assertions are compiled out for synthesis and elaboration checks
`ifndef SYNTHESIS

// a check is armed by the first clock edge that sees its reset, so random
// state before the first reset is never checked
`define LGS_ARM(name, clk, rst) \
  logic name``_armed; \
  initial name``_armed = 1'b0; \
  always @(posedge clk) if (rst) name``_armed <= 1'b1;

`define LGS_ASSERT(name, prop, clk, rst) \
  `LGS_ARM(name, clk, rst) \
  name: assert property (@(posedge clk) disable iff ((rst) || !name``_armed) (prop)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_NEVER(name, prop, clk, rst) \
  `LGS_ARM(name, clk, rst) \
  name: assert property (@(posedge clk) disable iff ((rst) || !name``_armed) !(prop)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_KNOWN(name, sig, clk, rst) \
  `LGS_ARM(name, clk, rst) \
  name: assert property (@(posedge clk) disable iff ((rst) || !name``_armed) !$isunknown(sig)) \
    else $error("%m: %s", `"name`");

// for cells without a reset, such as the RAM wrappers
`define LGS_ASSERT_NORESET(name, prop, clk) \
  name: assert property (@(posedge clk) (prop)) \
    else $error("%m: %s", `"name`");

`define LGS_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`define LGS_COVER(name, prop, clk, rst) \
  `LGS_ARM(name, clk, rst) \
  name: cover property (@(posedge clk) disable iff ((rst) || !name``_armed) (prop));

`else

`define LGS_ASSERT(name, prop, clk, rst)
`define LGS_ASSERT_NORESET(name, prop, clk)
`define LGS_ASSERT_NEVER(name, prop, clk, rst)
`define LGS_ASSERT_KNOWN(name, sig, clk, rst)
`define LGS_ASSERT_INIT(name, cond)
`define LGS_COVER(name, prop, clk, rst)

`endif

`endif
