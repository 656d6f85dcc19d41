# Sign-side fault flags of the tree unit flipped between jobs, on the fault build
TREE_ABORT_TESTS := fault_tree_flag_idle fault_tree_ded_flag_idle
FAULT_TESTS += $(TREE_ABORT_TESTS)
