// Eburonia-BC assertion macros

`ifndef EBC_ASSERT_SVH
`define EBC_ASSERT_SVH

// Assertions are left out of synthesis and of Yosys elaboration
`ifndef SYNTHESIS
`ifndef YOSYS

// Property holds on every clock outside reset
`define EBC_ASSERT(name, prop, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Signal is never unknown outside reset
`define EBC_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("%m: %s is unknown", `"sig`");

// Valid held with stable payload until ready
`define EBC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s dropped or changed", `"name`");

// Event never happens outside reset
`define EBC_ASSERT_NEVER(name, cond, clk, rst_n) \
  name : assert property (@(posedge clk) disable iff (!(rst_n)) !(cond)) \
    else $error("%m: %s", `"name`");

// Immediate check at elaboration
`define EBC_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`define EBC_COVER(name, prop, clk, rst_n) \
  name : cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else
`define EBC_ASSERT(name, prop, clk, rst_n)
`define EBC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define EBC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define EBC_ASSERT_NEVER(name, cond, clk, rst_n)
`define EBC_ASSERT_INIT(name, cond)
`define EBC_COVER(name, prop, clk, rst_n)
`endif
`else
`define EBC_ASSERT(name, prop, clk, rst_n)
`define EBC_ASSERT_KNOWN(name, sig, clk, rst_n)
`define EBC_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define EBC_ASSERT_NEVER(name, cond, clk, rst_n)
`define EBC_ASSERT_INIT(name, cond)
`define EBC_COVER(name, prop, clk, rst_n)
`endif

`endif
