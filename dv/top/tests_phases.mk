# Directed upsets aimed at each job phase of a SIGN with verify after sign, and
# upsets between jobs, for the fault cover points. They run on the fault build,
# whose rule is in tests_faults.mk; the coverage run takes them from this list.
PHASE_FAULT_TESTS := fault_phase_state_expand_sign fault_phase_state_challenges_sign fault_phase_state_verify_sign \
                     fault_phase_keccak_challenges_sign fault_phase_keccak_output_sign fault_phase_keccak_verify_sign \
                     fault_phase_parity_challenges_sign fault_phase_watchdog_challenges_sign \
                     fault_phase_watchdog_output_sign fault_phase_watchdog_verify_sign \
                     fault_idle_state fault_idle_lockstep fault_idle_scrub_watchdog fault_idle_lifecycle_invalid
FAULT_TESTS += $(PHASE_FAULT_TESTS)
