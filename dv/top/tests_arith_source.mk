# Upsets of cel_arith's x source copies while the issue stage holds a command
# of a SIGN with verify after sign or of a VERIFY, and between jobs, on the
# fault build
ARITH_SOURCE_TESTS := fault_arith_x_source_sign fault_arith_x_source_verify fault_arith_x_source_idle
FAULT_TESTS += $(ARITH_SOURCE_TESTS)
