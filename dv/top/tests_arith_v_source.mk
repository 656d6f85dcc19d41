# Upsets of cel_arith's pass A v source copies while pass A runs a product of
# v in a SIGN with verify after sign or in a VERIFY, and between jobs, on the
# fault build
ARITH_V_SOURCE_TESTS := fault_arith_v_source_sign fault_arith_v_source_verify fault_arith_v_source_idle
FAULT_TESTS += $(ARITH_V_SOURCE_TESTS)
