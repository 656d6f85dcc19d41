// Assertion macros shared by every module.
`ifndef CEL_ASSERT_SVH
`define CEL_ASSERT_SVH

`ifndef SYNTHESIS

// Concurrent assertion on clk_i, off during reset.
`define CEL_ASSERT(name, prop) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// Concurrent assertion with an extra disable condition, such as an abort.
`define CEL_ASSERT_DIS(name, prop, dis) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || (dis)) (prop)) \
    else $error("%m: assertion %s failed", `"name`");

// A valid held without ready stays high with a stable payload.
`define CEL_ASSERT_HANDSHAKE(name, valid, ready, payload, dis) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni || (dis)) \
    ((valid) && !(ready)) |=> ((valid) && $stable(payload))) \
    else $error("%m: handshake %s broken", `"name`");

// A signal is never X or Z out of reset.
`define CEL_ASSERT_KNOWN(name, sig) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(sig)) \
    else $error("%m: %s unknown", `"name`");

`define CEL_COVER(name, prop) \
  name : cover property (@(posedge clk_i) disable iff (!rst_ni) (prop));

// Deferred check of a combinational block, skipped while its inputs are unknown.
`define CEL_ASSERT_COMB(name, inputs, prop) \
  always_comb if (!$isunknown(inputs)) begin \
    name : assert final (prop) else $error("%m: assertion %s failed", `"name`"); \
  end

`else

`define CEL_ASSERT(name, prop)
`define CEL_ASSERT_DIS(name, prop, dis)
`define CEL_ASSERT_HANDSHAKE(name, valid, ready, payload, dis)
`define CEL_ASSERT_KNOWN(name, sig)
`define CEL_COVER(name, prop)
`define CEL_ASSERT_COMB(name, inputs, prop)

`endif

`endif
