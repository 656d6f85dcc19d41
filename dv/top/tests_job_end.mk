# The end of a job at a spread of points, each followed in the ring by valid
# jobs against the model: a malformed or changed VERIFY, an abort of a SIGN
# with verify after sign in each of its phases, SLVERR and DECERR on the reads
# and writes of SIGN and VERIFY, random ends of every kind under changing bus
# timing, VERIFYs that end early between a PRESIGN and its SIGN, and an ABORT
# written in the last cycles of a VERIFY or a SIGN (review row P4)
JOB_END_SETS := tiny_r_t128 tiny_g_f128 small_r_f192 small_g_t192
TOP_TESTS += $(foreach s,$(JOB_END_SETS),top_end_malformed_$(s) top_end_abort_$(s) top_end_bus_error_$(s) \
               top_end_random_$(s) top_end_presign_$(s))
TOP_TESTS += $(foreach s,tiny_r_t128 tiny_g_f128,top_end_late_verify_$(s) top_end_late_sign_$(s))
