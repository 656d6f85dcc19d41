# Upsets of a completion record beat and of a signature beat while they wait
# in the W slice with WREADY low, and of each flop that holds the verdict of a
# VERIFY or of verify after sign, on the fault build
VERDICT_TESTS := fault_w_slice_status_verify fault_w_slice_strobe_verify fault_w_slice_data_strobe_sign \
                 fault_verdict_tree_equal_verify fault_verdict_tree_equal_n_verify \
                 fault_verdict_seq_equal_verify fault_verdict_seq_equal_n_verify \
                 fault_verdict_parse_invalid_malformed fault_verdict_parse_invalid_n_malformed \
                 fault_verdict_seq_invalid_malformed fault_verdict_seq_invalid_n_malformed \
                 fault_verdict_admit_status_truncated fault_verdict_seq_status_truncated \
                 fault_verdict_tree_equal_vas fault_verdict_tree_equal_n_vas
FAULT_TESTS += $(VERDICT_TESTS)
