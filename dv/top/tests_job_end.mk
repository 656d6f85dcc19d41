# The end of a job at a spread of points, each followed in the ring by valid
# jobs against the model: a malformed or changed VERIFY, an abort of a SIGN
# with verify after sign in each of its phases, SLVERR and DECERR on the reads
# and writes of SIGN and VERIFY, random ends of every kind under changing bus
# timing, VERIFYs that end early between a PRESIGN and its SIGN, and an ABORT
# written in the last cycles of a VERIFY or a SIGN (review row P4)
JOB_END_SETS := tiny_r_t128 tiny_g_f128 small_r_f192 small_g_t192
JOB_END_ALL  := $(foreach s,$(JOB_END_SETS),top_end_malformed_$(s) top_end_abort_$(s) top_end_bus_error_$(s) \
                  top_end_random_$(s) top_end_presign_$(s)) \
                $(foreach s,tiny_r_t128 tiny_g_f128,top_end_late_verify_$(s) top_end_late_sign_$(s))
TOP_TESTS += $(JOB_END_ALL)

# All of them together take about 40 minutes of one core in each build, so CI
# runs one of each kind on tiny-r-t128 and the malformed sweep on the odd-t set,
# and make test-job-end runs the rest in the simulator's build, in both builds.
JOB_END_CI    := top_end_malformed_tiny_r_t128 top_end_abort_tiny_r_t128 top_end_bus_error_tiny_r_t128 \
                 top_end_presign_tiny_r_t128 top_end_malformed_small_g_t192
JOB_END_EXTRA := $(filter-out $(JOB_END_CI),$(JOB_END_ALL))

.PHONY: test-job-end
test-job-end: top-build param-build_paths2
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs \
	  $(JOB_END_EXTRA) $(addprefix param_paths2.,$(JOB_END_EXTRA))
