# Wait bounds: the bound registers, a TRNG that stops and a subordinate that stops answering
BOUND_TESTS := top_bound_regs top_trng_stop top_bus_stall_read top_bus_stall_write
TOP_TESTS += $(BOUND_TESTS)
# upsets of the bounds, the bus wait counts, the stall flag, the entropy destination and the TRNG staging valid, and a DMA read count (a known issue), on the fault build
BOUND_UPSET_TESTS := fault_bound_toward_zero fault_bus_wait_count_verify fault_entropy_dst_beat_keygen \
                     fault_entropy_dst_request_sign fault_trng_valid_keygen fault_dma_count_verify
FAULT_TESTS += $(BOUND_UPSET_TESTS)
