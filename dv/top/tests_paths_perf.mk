# CYCLE FIGURES OF THE SECOND CROSS-ID PATH
# top_paths_perf_<set> measures Sign's two round loops, the SIGN and a VERIFY
# with each core's busy cycles, in whichever build runs it, and prints them
# as PATHS_FIGURE lines. The large sets take minutes, so these tests stay out
# of make test and run here or in make paths-figures.
PATHS_PERF_TESTS := top_paths_perf_large_r top_paths_perf_large_g top_paths_perf_small_r_t256

# in the one-path build
.PHONY: $(addprefix test-,$(PATHS_PERF_TESTS))
$(addprefix test-,$(PATHS_PERF_TESTS)): test-%: top-build
	$(TOP_SIM) +test=$* +paths=1 $(TOP_RUN_ARGS) $(TEST_ARGS)

# in the two-path parameter builds
.PHONY: $(foreach b,paths2 paths2_lanes16,$(addprefix test-param_$(b).,$(PATHS_PERF_TESTS)))
$(addprefix test-param_paths2.,$(PATHS_PERF_TESTS)): test-param_paths2.%: param-build_paths2
	$(PARAM_BUILD)/paths2/Vcel_top_tb +test=$* +paths=2 $(TOP_RUN_ARGS) $(call param_args,paths2) $(TEST_ARGS)
$(addprefix test-param_paths2_lanes16.,$(PATHS_PERF_TESTS)): test-param_paths2_lanes16.%: param-build_paths2_lanes16
	$(PARAM_BUILD)/paths2_lanes16/Vcel_top_tb +test=$* +paths=2 $(TOP_RUN_ARGS) $(call param_args,paths2_lanes16) \
	  $(TEST_ARGS)

# The PATHS = 2 figures against the one-path build of the same revision, on
# large-r and large-g, against the targets of the second path. If large-g
# misses a target with LANES = 8, its LANES = 8 rows are printed and it runs
# again with LANES = 16, whose figures then stand for the set and name their
# LANES. A missing build, run or figure fails the step.
PATHS_FIGURES_RUN = python3 $(TOP_DIR)/paths_figures.py --jobs $(JOBS) --logs $(BUILD)/paths-figures \
  --one '$(TOP_SIM) +paths=1 $(TOP_RUN_ARGS)' \
  --two '$(PARAM_BUILD)/paths2/Vcel_top_tb +paths=2 $(TOP_RUN_ARGS) $(call param_args,paths2)' \
  --two-wide '$(PARAM_BUILD)/paths2_lanes16/Vcel_top_tb +paths=2 $(TOP_RUN_ARGS) $(call param_args,paths2_lanes16)'

.PHONY: paths-figures
paths-figures: top-build param-build_paths2 param-build_paths2_lanes16
	$(PATHS_FIGURES_RUN)
