# Upsets of storage that holds nothing (the squeeze and absorb buffers, the
# command registers, the cursor addresses and a sampler FIFO word), which must
# leave the SIGN byte-exact with no alarm, and upsets of the flags that guard
# them, which are still caught, on the fault build
EMPTY_TESTS := fault_empty_squeeze_sign fault_empty_squeeze_run_sign fault_empty_absorb_sign \
               fault_empty_shake_cmd_sign fault_empty_seq_cmd_sign fault_empty_seq_cursor_sign \
               fault_empty_sample_fifo_sign fault_empty_guard_squeeze_full_sign \
               fault_empty_guard_shake_phase_sign fault_empty_guard_seq_cmd_sign
FAULT_TESTS += $(EMPTY_TESTS)
