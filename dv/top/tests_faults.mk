# FAULT TEST LISTS
# A file dv/top/tests_*.mk registers its fault tests by appending them to
# FAULT_TESTS with +=, never :=, as this file does below, and defines no
# test-NAME rule for them. A list of its own, such as UPSET_TESTS, is
# registered by FAULT_TESTS += $(UPSET_TESTS). Every test in FAULT_TESTS
# then joins make test, gets its make test-NAME rule and runs once, in the
# instrumented fault harness of dv/coverage.mk, whose data make coverage
# merges. A test too slow for that harness goes on COV_FAULT_SKIP there and
# runs in the fast fault harness below. A known issue runs but its data is
# not merged.

# FAULT HARNESS
# The same harness built with every design variable visible to the simulator's
# VPI, so a test can flip a flop or a macro word by its hierarchical name. It
# leaves out the design's assertions, because an upset breaks the invariants
# they check on purpose and the engine has to handle it without them.
FAULT_BUILD := $(BUILD)/fault
FAULT_SIM   := $(FAULT_BUILD)/sim/Vcel_top_tb
FAULT_CPP   := $(CEL_ROOT)/dv/fault/cel_fault.cpp
FAULT_DEPS  := $(TOP_DEPS) $(FAULT_CPP) $(CEL_ROOT)/dv/fault/cel_fault.h $(TOP_DIR)/tb_fault_util.h

$(FAULT_SIM): $(FAULT_DEPS)
	@mkdir -p $(FAULT_BUILD)/sim
	$(SIM_VERILATE) $(filter-out --assert,$(TOP_VFLAGS)) --vpi --public-flat-rw -CFLAGS "-DCEL_FAULT_BUILD -I$(CEL_ROOT)/dv/fault" \
	  $(FAULT_CPP) -Mdir $(FAULT_BUILD)/sim

.PHONY: fault-build
fault-build:
	@mkdir -p $(FAULT_BUILD)
	flock $(FAULT_BUILD)/build.lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(FAULT_SIM)

# Directed fault tests need the fault harness, so they stay out of TOP_TESTS.
FAULT_TESTS += fault_list fault_keccak_keygen fault_keccak_main_keygen fault_keccak_unshadowed_keygen \
               fault_ded_matrix_keygen fault_sec_matrix_keygen fault_ded_key_seed_keygen fault_ded_key_s_keygen \
               fault_ded_matrix_verify fault_ded_key_s_verify fault_sec_key_s_verify \
               fault_ded_dma_verify fault_sec_dma_verify \
               fault_ded_gx_keygen fault_ded_gx_verify fault_sec_gx_verify \
               fault_state_keygen fault_pc_keygen fault_pc_verify fault_loop_verify \
               fault_parity_round_verify fault_parity_board_keygen \
               fault_watchdog_keygen fault_watchdog_verify_round fault_slow_bus_verify fault_budget_keygen \
               fault_keccak_sign fault_ded_matrix_sign fault_ded_estore_sign fault_sec_estore_sign \
               fault_ded_seed_tree_sign fault_sec_seed_tree_sign fault_ded_merkle_sign fault_ded_key_seed_sign \
               fault_ded_gx_sign fault_ded_dma_sign fault_sec_dma_sign fault_pc_sign fault_state_sign fault_parity_round_sign fault_parity_job_sign \
               fault_parity_board_sign fault_watchdog_sign fault_budget_sign fault_lifecycle_sign \
               fault_keccak_presign_sign fault_ded_estore_presign_sign fault_lifecycle_presign_idle \
               fault_presign_discard_verify \
               fault_stale_read_sign fault_stale_write_verify fault_count_start_verify fault_count_taken_verify \
               fault_r14_seed_write_truncated fault_r14_seed_write_fast fault_pattern_sign \
               fault_admit_take_sign fault_admit_start_sign fault_admit_before_sign fault_start_count_sign \
               fault_watchdog_count_sign fault_cursor_moved_sign fault_cursor_clear_sign fault_abort_count_sign \
               fault_uaddr_sign fault_uaddr_parity_sign fault_uword_sign fault_uword_parity_sign \
               fault_idle_valid fault_shake_queue_phantom_sign \
               fault_shake_queue_lost_sign fault_estore_round_read_sign fault_estore_round_read_plain_sign \
               fault_estore_round_write_sign fault_estore_round_parity_sign fault_estore_word_read_plain_sign \
               fault_arith_round_commit_plain_sign fault_arith_round_body_plain_sign \
               fault_result_wait_presign fault_result_wait_sign fault_result_status_sign \
               fault_tree_header_seed_sign
