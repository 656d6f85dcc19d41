# Upsets of the sampler's queues, bit buffers and levels and of the arithmetic
# take state during a SIGN without verify after sign, of the held status of an
# IMPORT_PK and of the interrupt coalescing state, on the fault build
CHECK_TESTS := fault_sample_fifo_word_sign fault_sample_fifo_flag_sign fault_sample_fifo_level_sign \
               fault_sample_buffer_sign fault_sample_chall2_buffer_sign fault_sample_cmd_queue_sign \
               fault_arith_take_state_sign fault_import_status_lost fault_coal_count_idle \
               fault_coal_timer_idle
FAULT_TESTS += $(CHECK_TESTS)
