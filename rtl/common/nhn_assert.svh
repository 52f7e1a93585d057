// Assertion macros

`ifndef NHN_ASSERT_SVH
`define NHN_ASSERT_SVH

`ifndef SYNTHESIS
`ifndef NHN_NO_ASSERT

// Check a property on every clock out of reset
`define NHN_ASSERT(name, prop, clk, rst_n) \
  name: assert property (@(posedge clk) disable iff (!(rst_n)) (prop)) \
    else $error("%m: %s", `"name`");

// Check that a signal never holds X or Z out of reset
`define NHN_ASSERT_KNOWN(name, sig, clk, rst_n) \
  `NHN_ASSERT(name, !$isunknown(sig), clk, rst_n)

// Check that valid stays up and data stays put until ready
`define NHN_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n) \
  `NHN_ASSERT(name``_hold, (valid) && !(ready) |=> (valid) && $stable(data), clk, rst_n)

// Check at most one bit is set
`define NHN_ASSERT_ONEHOT0(name, sig, clk, rst_n) \
  `NHN_ASSERT(name, $onehot0(sig), clk, rst_n)

// Check a combinational condition once its inputs have settled
`define NHN_ASSERT_COMB(name, cond) \
  always_comb begin \
    name: assert final (cond) else $error("%m: %s", `"name`"); \
  end

// Check a condition at elaboration
`define NHN_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: %s", `"name`"); \
  end

`else
`define NHN_ASSERT(name, prop, clk, rst_n)
`define NHN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define NHN_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define NHN_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define NHN_ASSERT_COMB(name, cond)
`define NHN_ASSERT_INIT(name, cond)
`endif
`else
`define NHN_ASSERT(name, prop, clk, rst_n)
`define NHN_ASSERT_KNOWN(name, sig, clk, rst_n)
`define NHN_ASSERT_HANDSHAKE(name, valid, ready, data, clk, rst_n)
`define NHN_ASSERT_ONEHOT0(name, sig, clk, rst_n)
`define NHN_ASSERT_COMB(name, cond)
`define NHN_ASSERT_INIT(name, cond)
`endif

`endif
