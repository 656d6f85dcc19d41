# Upsets between jobs that their checks correct, on the fault build
CORRECTED_TESTS := corr_idle_seq_state corr_idle_cmd_valid corr_idle_cmd_valid_n corr_idle_board_count \
                   corr_idle_seq_held_copy corr_idle_jobq_state corr_idle_jobq_cpl_count \
                   corr_idle_jobq_fetch_count corr_idle_presign_valid corr_idle_presign_binding \
                   corr_idle_shake_ctx_valid corr_idle_slot_policy corr_idle_param_set
FAULT_TESTS += $(CORRECTED_TESTS)
