# Review rows P1, P2, P4 and P6 of the second CROSS-ID path: round pairs with two
# unrevealed rounds, odd t, path 1 ahead of a held path 0, a malformed VERIFY
# followed by a valid one, and the tree's leaf offered to core 0 late in the
# last pair of an odd t. They run in every build.
TOP_TESTS += top_p1_unrevealed_pair top_p1_odd_t top_p2_path1_ahead top_p4_malformed_back_to_back \
             top_p6_late_tree_leaf
# Upsets of path 1's core and sampler, of the checked storage that the second
# path adds to the sequencer, cel_tree and cel_arith during a SIGN with verify
# after sign, and of the tree's cores register between jobs. Only the paths2
# build has them, and they run in its fault harness (dv/params/params.mk).
PATHS_FAULT_TESTS := fault_path1_keccak_main_sign fault_path1_keccak_shadow_sign fault_path1_sample_fifo_sign \
                     fault_path1_sample_buffer_sign \
                     fault_path1_tree_cmt1_sign fault_path1_tree_hold_sign \
                     fault_path1_seq_shake_cmd_sign fault_path1_seq_shake_parity_sign \
                     fault_path1_seq_shake_valid_sign fault_path1_seq_sample_cmd_sign \
                     fault_path1_seq_sample_valid_sign fault_path1_count_shake_sign fault_path1_count_sample_sign \
                     fault_path1_tree_hold_pointer_sign fault_path1_tree_cmt1_valid_sign fault_path1_tree_cores_sign \
                     fault_path1_arith_slot_v_sign fault_path1_tree_cores_idle \
                     fault_path1_tree_capture_sign fault_path1_tree_capture_core0_sign
