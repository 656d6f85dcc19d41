# Upsets of cel_arith's x vector in the cycle in which the issue stage picks
# the element, in a commitment and a response product of a SIGN with verify
# after sign and in a product of a VERIFY, and between jobs, on the fault build
ARITH_VECTOR_TESTS := fault_arith_x_vector_commit_sign fault_arith_x_vector_response_sign \
                      fault_arith_x_vector_verify fault_arith_x_vector_idle
FAULT_TESTS += $(ARITH_VECTOR_TESTS)
