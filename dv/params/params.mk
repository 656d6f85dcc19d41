PARAM_BUILD := $(BUILD)/params

# the smoke test of the parameter builds, and two tests that ran there before it was written
PARAM_TESTS := $(filter top_build_smoke,$(TOP_TESTS)) top_keygen top_verify_tiny_r_t128

# LANES = 16, ONE PATH AND TWO
# Both builds run KEYGEN, SIGN with verify after sign, VERIFY of valid, mutated
# and truncated signatures on every tiny and small set, and the mixed ring.
LANES16_SETS := tiny_r_t128 tiny_g_f128 small_r_f192 small_g_t192 small_r_t256 small_g_f256
LANES16_TESTS := top_build_smoke top_keygen top_ring $(addprefix top_sign_,$(LANES16_SETS)) \
                 $(addprefix top_verify_,$(LANES16_SETS))
PARAM_TESTS_lanes16 = $(LANES16_TESTS)
# The two-path build also signs over its own message and a message that the
# host changes once the SIGN has read it, both with verify after sign, and
# runs the tests of a request held through a bus stall and of a stray R beat
# behind an early RLAST.
PARAM_TESTS_paths2_lanes16 = $(LANES16_TESTS) top_vas_overlap_small_r_f192 top_vas_changed_small_r_f192 \
                             $(STALL_REQUEST_TESTS)

# The small Verify test names slot 5 as an empty slot, which a four-slot build
# rightly refuses with BAD_JOB, so that build leaves it to top_build_smoke.
PARAM_SKIP_slots4 := top_verify_tiny_r_t128

# TWO CROSS-ID PATHS
# The paths2 build runs every top-level test of the shipped build, both seeded
# runs of the random VERIFY test and the fault tests, against the same model,
# and the upsets of path 1 that only it has. Its fault tests run in a fault
# harness of the same parameters. The tests on the large sets take from
# minutes to a quarter of an hour each, so they run in make test-paths2-large
# and not in CI. Of the rest, CI runs the subset PATHS2_CI below and make
# test-paths2 runs the others.
PATHS2_LARGE := $(filter %_large_r %_large_g,$(TOP_TESTS))
# fault tests left out of the paths2 build
PATHS2_SKIP  :=
PARAM_TESTS_paths2 = $(filter-out $(PATHS2_LARGE) $(PATHS2_SKIP),\
                       $(TOP_TESTS) $(TOP_SEEDED) $(FAULT_TESTS) $(PATHS_FAULT_TESTS))

# CI subset of the paths2 build
# Every job kind on an RSDP and an RSDP(G) set, with odd t on both tree shapes
# (top_p1_odd_t), the review rows P1, P2, P4, P6 and P7, one job-end sweep and
# every upset of path 1 and of the storage the second path adds:
# - top_build_smoke: KEYGEN, SIGN with and without verify after sign, PRESIGN
#   then SIGN, VERIFY of valid and mutated signatures, IMPORT_PK and
#   ZEROIZE_SLOT on tiny-g-f128, IMPORT_PK, VERIFY and ZEROIZE_SLOT on
#   tiny-r-t128
# - top_verify_tiny_r_t128, top_verify_tiny_g_f128: VERIFY of valid, mutated
#   and wrong-length signatures, IMPORT_PK of malformed keys
# - top_p1_odd_t: KEYGEN, SIGN, IMPORT_PK and VERIFY of valid and changed
#   signatures on odd-t sets of both variants and both tree shapes
# - top_end_presign_tiny_r_t128: PRESIGN then SIGN on RSDP with VERIFYs
#   between them that end INVALID, BUS_ERROR or ABORTED
# - top_sign_slverr, top_keygen_cleanup: BUS_ERROR and ABORTED on RSDP(G)
# - top_vas_overlap_small_r_f192, top_vas_overlap_tiny_g_f128,
#   top_vas_changed_small_r_f192, top_vas_presign_overlap_small_r_f192: SIGN
#   with verify after sign over its own message on RSDP and RSDP(G), on a
#   message that the host changes once the SIGN has read it, and after a
#   PRESIGN
# - top_stall_held_ar, top_stall_held_aw, top_stray_rlast_first_beat: a
#   request held on AR or AW through a bus stall, and a stray R beat behind
#   an RLAST on a burst's first beat, on RSDP(G)
# - fault_arith_x_source_sign, fault_arith_x_source_verify,
#   fault_arith_x_source_idle: an upset of cel_arith's x source copies while
#   the issue stage holds a command of a SIGN or a VERIFY, and between jobs
# - fault_arith_v_source_sign, fault_arith_v_source_verify,
#   fault_arith_v_source_idle: an upset of cel_arith's pass A v source copies
#   while pass A runs a product of v in a SIGN or a VERIFY on RSDP(G), and
#   between jobs
# - fault_arith_x_vector_commit_sign, fault_arith_x_vector_response_sign,
#   fault_arith_x_vector_verify, fault_arith_x_vector_idle: an upset of
#   cel_arith's x vector in the cycle in which the issue stage picks the
#   element, in a commitment and a response product of a SIGN and in a
#   product of a VERIFY, and between jobs
PATHS2_CI := top_build_smoke top_verify_tiny_r_t128 top_verify_tiny_g_f128 \
             top_p1_unrevealed_pair top_p1_odd_t top_p2_path1_ahead top_p4_malformed_back_to_back \
             top_p6_late_tree_leaf top_end_presign_tiny_r_t128 top_sign_slverr top_keygen_cleanup \
             top_vas_overlap_small_r_f192 top_vas_overlap_tiny_g_f128 top_vas_changed_small_r_f192 \
             top_vas_presign_overlap_small_r_f192 $(STALL_REQUEST_TESTS) $(PATHS_FAULT_TESTS) \
             $(ARITH_SOURCE_TESTS) $(ARITH_V_SOURCE_TESTS) $(ARITH_VECTOR_TESTS)
PATHS2_REST = $(filter-out $(PATHS2_CI),$(PARAM_TESTS_paths2))
# a renamed test would drop out of CI unseen, so a name the build lacks stops make
$(if $(filter-out $(PARAM_TESTS_paths2),$(PATHS2_CI)),\
  $(error PATHS2_CI names tests the paths2 build does not run: $(filter-out $(PARAM_TESTS_paths2),$(PATHS2_CI))))

# builds whose fault tests need a fault harness of their own
PARAM_FAULT_BUILDS := paths2

param_tests = $(filter-out $(PARAM_SKIP_$(1)),$(if $(filter $(1),$(PARAM_CHECK_ONLY)),,\
                $(if $(PARAM_TESTS_$(1)),$(PARAM_TESTS_$(1)),$(PARAM_TESTS))))
param_is_fault = $(filter $(1),$(FAULT_TESTS) $(PATHS_FAULT_TESTS))
# a seeded run names its test and seed: top_verify_random_seed2 is top_verify_random with seed 2
param_test_of = $(if $(filter $(1),$(TOP_SEEDED)),$(patsubst %_seed$(lastword $(subst _seed, ,$(1))),%,$(1)),$(1))
param_seed_of = $(if $(filter $(1),$(TOP_SEEDED)),$(lastword $(subst _seed, ,$(1))),$(TOP_SEED))

# the harness is told the sizes it cannot read from the design
param_value = $(or $(patsubst $(1)=%,%,$(filter $(1)=%,$(PARAM_$(2)))),$(shell sed -n \
  's/.*localparam int unsigned $(1)_DEFAULT = \([0-9]*\);.*/\1/p' $(CEL_ROOT)/rtl/cel_pkg.sv))
param_args = +key_slots=$(call param_value,KEY_SLOTS,$(1)) +lanes=$(call param_value,LANES,$(1))

# $(call param_rule,build): one harness build, made once while its tests wait
define param_rule
$(PARAM_BUILD)/$(1)/Vcel_top_tb: $(TOP_DEPS)
	@mkdir -p $$(@D)
	$(SIM_VERILATE) $(TOP_VFLAGS) $(addprefix -G,$(PARAM_$(1))) -Mdir $$(@D) > $$(@D)/build.log 2>&1 || \
	  { tail -30 $$(@D)/build.log; exit 1; }

.PHONY: param-build_$(1) test-param_$(1)
param-build_$(1):
	@mkdir -p $(PARAM_BUILD)
	flock $(PARAM_BUILD)/$(1).lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(PARAM_BUILD)/$(1)/Vcel_top_tb
test-param_$(1): $(addprefix test-param_$(1).,$(call param_tests,$(1)))
endef

# $(call param_fault_rule,build): the fault harness of a build, as in tests_faults.mk
define param_fault_rule
$(PARAM_BUILD)/$(1)_fault/Vcel_top_tb: $(FAULT_DEPS)
	@mkdir -p $$(@D)
	$(SIM_VERILATE) $(filter-out --assert,$(TOP_VFLAGS)) --vpi --public-flat-rw \
	  -CFLAGS "-DCEL_FAULT_BUILD -I$(CEL_ROOT)/dv/fault" $(FAULT_CPP) $(addprefix -G,$(PARAM_$(1))) -Mdir $$(@D) \
	  > $$(@D)/build.log 2>&1 || { tail -30 $$(@D)/build.log; exit 1; }

.PHONY: param-fault-build_$(1)
param-fault-build_$(1):
	@mkdir -p $(PARAM_BUILD)
	flock $(PARAM_BUILD)/$(1)_fault.lock $(MAKE) --no-print-directory -C $(CEL_ROOT) \
	  $(PARAM_BUILD)/$(1)_fault/Vcel_top_tb
endef

# $(call param_test_rule,build,run name)
define param_test_rule
.PHONY: test-param_$(1).$(2)
test-param_$(1).$(2): $(if $(call param_is_fault,$(2)),param-fault-build_$(1),param-build_$(1))
	$(PARAM_BUILD)/$(1)$(if $(call param_is_fault,$(2)),_fault)/Vcel_top_tb +test=$(call param_test_of,$(2)) \
	  +seed=$(call param_seed_of,$(2)) +verilator+rand+reset+2 +verilator+seed+$(call param_seed_of,$(2)) \
	  $(call param_args,$(1)) $$(TEST_ARGS)
endef

# every build has its harness rule, and a build that CI only checks has no tests
$(foreach b,$(PARAM_BUILDS),$(eval $(call param_rule,$(b)))\
  $(foreach t,$(call param_tests,$(b)),$(eval $(call param_test_rule,$(b),$(t)))))
$(foreach b,$(PARAM_FAULT_BUILDS),$(eval $(call param_fault_rule,$(b))))
$(foreach t,$(PATHS2_LARGE),$(eval $(call param_test_rule,paths2,$(t))))

TESTS += $(foreach b,$(PARAM_SIM_BUILDS),$(addprefix param_$(b).,$(call param_tests,$(b))))

# the paths2 tests outside the CI subset, outside CI
.PHONY: test-paths2
test-paths2:
	-@$(MAKE) --no-print-directory -k -j $(JOBS) param-build_paths2 param-fault-build_paths2
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs \
	  --times $(BUILD)/logs/times.txt --times-out $(BUILD)/logs/times.txt \
	  $(addprefix param_paths2.,$(PATHS2_REST))

# the large-set tests of the paths2 build, outside CI
.PHONY: test-paths2-large
test-paths2-large: param-build_paths2
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs --timeout 3600 \
	  $(addprefix param_paths2.,$(PATHS2_LARGE))
