# Upsets of a completion record beat and of a signature beat while they wait
# in the W slice with WREADY low, on the fault build
VERDICT_TESTS := fault_w_slice_status_verify fault_w_slice_strobe_verify fault_w_slice_data_strobe_sign
FAULT_TESTS += $(VERDICT_TESTS)
