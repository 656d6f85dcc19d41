# Wait bounds: the bound registers, a TRNG that stops and a subordinate that stops answering
BOUND_TESTS := top_bound_regs top_trng_stop top_bus_stall_read top_bus_stall_write
TOP_TESTS += $(BOUND_TESTS)
