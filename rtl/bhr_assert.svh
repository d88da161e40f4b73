// Assertion macros

`ifndef BHR_ASSERT_SVH
`define BHR_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef BHR_NO_ASSERT

// Property must hold on every clock outside reset
`define BHR_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("assertion %s failed", `"name`");

// Valid must hold, with stable payload, until ready
`define BHR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("handshake %s dropped or changed", `"name`");

// Never push a full FIFO or pop an empty one
`define BHR_ASSERT_FIFO(name, push, pop, full, empty, clk, rst_n) \
  name``_overflow: assert property (@(posedge clk) disable iff (!(rst_n)) \
    !((push) && (full) && !(pop))) else $error("fifo %s overflow", `"name`"); \
  name``_underflow: assert property (@(posedge clk) disable iff (!(rst_n)) \
    !((pop) && (empty))) else $error("fifo %s underflow", `"name`");

// Signal is never unknown outside reset
`define BHR_ASSERT_KNOWN(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) !$isunknown(sig)) \
    else $error("signal %s unknown", `"name`");

// At most one bit set
`define BHR_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) $onehot0(sig)) \
    else $error("signal %s has more than one bit set", `"name`");

// Cover point
`define BHR_COVER(name, prop, clk, rst_n) \
  name: cover property (@(posedge clk) disable iff (!(rst_n)) (prop));

`else
`define BHR_ASSERT(name, prop, clk, rst_n)
`define BHR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define BHR_ASSERT_FIFO(name, push, pop, full, empty, clk, rst_n)
`define BHR_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BHR_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define BHR_COVER(name, prop, clk, rst_n)
`endif
`else
`define BHR_ASSERT(name, prop, clk, rst_n)
`define BHR_ASSERT_HANDSHAKE(name, valid, ready, payload, clk, rst_n)
`define BHR_ASSERT_FIFO(name, push, pop, full, empty, clk, rst_n)
`define BHR_ASSERT_KNOWN(name, sig, clk, rst_n)
`define BHR_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define BHR_COVER(name, prop, clk, rst_n)
`endif

`endif
