# Celandine-PQC build and test entry points.

CEL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export CEL_ROOT
BUILD    ?= $(CEL_ROOT)/build
JOBS     ?= $(shell nproc)

include $(CEL_ROOT)/tools/tools.mk
.DEFAULT_GOAL := all

VERILATOR ?= verilator
SLANG     ?= slang
TOP_F     := $(CEL_ROOT)/rtl/cel_top.f
SRAM_MODELS := $(CEL_ROOT)/dv/sram/cel_sram_models.sv

# PARAMETER BUILDS: top-level parameters of each build other than the shipped one
PARAM_BUILDS    := lanes4 lanes16 rounds1 slots4 slots32 prefetch2 prefetch8 \
                   paths2 paths2_lanes4 paths2_lanes16
PARAM_lanes4    := LANES=4
PARAM_lanes16   := LANES=16
PARAM_rounds1   := KECCAK_ROUNDS=1
PARAM_slots4    := KEY_SLOTS=4
PARAM_slots32   := KEY_SLOTS=32
PARAM_prefetch2 := DESC_PREFETCH=2
PARAM_prefetch8 := DESC_PREFETCH=8
PARAM_paths2    := PATHS=2
PARAM_paths2_lanes4  := PATHS=2 LANES=4
PARAM_paths2_lanes16 := PATHS=2 LANES=16
# builds that CI checks with lint and elaboration only; their harness is built on demand
PARAM_CHECK_ONLY := paths2_lanes4
PARAM_SIM_BUILDS  = $(filter-out $(PARAM_CHECK_ONLY),$(PARAM_BUILDS))

TESTS :=
include $(sort $(wildcard $(CEL_ROOT)/dv/*/tests.mk) $(wildcard $(CEL_ROOT)/dv/unit/*/tests.mk))
include $(CEL_ROOT)/dv/params/params.mk

.PHONY: all lint elab test lint-params elab-params
all: lint lint-params elab elab-params test

# LINT
# $(call lint_run,parameter overrides)
define lint_run
	$(VERILATOR) --lint-only -Wall $(CEL_ROOT)/rtl/lint.vlt -f $(TOP_F) $(SRAM_MODELS) --top-module cel_top \
	  $(addprefix -G,$(1))
	$(SLANG) -q -f $(TOP_F) $(SRAM_MODELS) --top cel_top $(addprefix -G ,$(1))
endef

lint: coverage-waivers
	$(call lint_run,)

lint-params:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix lint-param_,$(PARAM_BUILDS))
lint-param_%:
	$(call lint_run,$(PARAM_$*))

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(call ELAB_RUN,cel_top,$(SRAM_MODELS),$(TOP_F),,$(BUILD)/elab/elab.log)

elab-params:
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix elab-param_,$(PARAM_BUILDS))
elab-param_%:
	@mkdir -p $(BUILD)/elab/param_$*
	cd $(BUILD)/elab/param_$* && \
	  $(call ELAB_RUN,cel_top,$(SRAM_MODELS),$(TOP_F),$(PARAM_$*),$(BUILD)/elab/param_$*/elab.log)

# TESTS
# The two large-set SIGN tests with verify after sign take 18 and 22 minutes
# each, longer than the rest of CI on eight cores, so they run in make
# test-release on the release revision and not in CI or make test.
RELEASE_TESTS := top_sign_large_g top_r3_sign_large_r
CI_TESTS       = $(filter-out $(RELEASE_TESTS) $(JOB_END_EXTRA) $(addprefix param_paths2.,$(JOB_END_EXTRA) $(PATHS2_REST)),\
                   $(TESTS))

# The harnesses build first, side by side, so no test spends its wall-clock
# limit waiting on a build. A harness that fails to build fails its tests.
# The tests then start longest first, by the seconds of this build's last run,
# which dv/run_tests.py writes to build/logs/times.txt. Without them the
# large-set tests, the slow-bus test and the fault-campaign slices, which take
# minutes each, start first.
LONG_TESTS = $(filter %_large_r %_large_g,$(CI_TESTS)) $(COV_FAULT_SKIP) $(FAULT_SLICES)
TEST_FIRST = $(LONG_TESTS)
TEST_HARNESSES = $(if $(filter coverage,$(TEST_BUILD)),cov-build-top cov-build-fault) top-build fault-build \
                 $(addprefix param-build_,$(PARAM_SIM_BUILDS)) $(addprefix param-fault-build_,$(PARAM_FAULT_BUILDS))
.PHONY: test-harnesses test-release
test-harnesses:
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(TEST_HARNESSES)

test: test-harnesses
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs \
	  --times $(BUILD)/logs/times.txt --times-out $(BUILD)/logs/times.txt \
	  $(filter $(TEST_FIRST),$(CI_TESTS)) $(filter-out $(TEST_FIRST),$(CI_TESTS))

test-release: top-build
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs $(RELEASE_TESTS)

# COVERAGE AND PROOFS
include $(CEL_ROOT)/dv/coverage.mk
include $(CEL_ROOT)/formal/formal.mk

# SYNTHESIS, outside the per-landing CI
include $(CEL_ROOT)/tools/synth.mk
include $(CEL_ROOT)/tools/equiv.mk
include $(CEL_ROOT)/tools/pnr.mk

# MUTANTS: each row of dv/mutants/table.csv on a copy of the tree
MUTANT_UNITS ?= cel_shake cel_sample cel_arith cel_mat cel_tree cel_pack cel_seq cel_keys cel_dma cel_jobq cel_csr
MUTANT_RUN    = python3 $(CEL_ROOT)/dv/mutants/run.py --work $(BUILD)/mutants $(addprefix --unit ,$(MUTANT_UNITS))
.PHONY: mutants lint-unit mutant-copy mutant-report
mutants:
	$(MUTANT_RUN) --jobs $(JOBS)

# the same run one step at a time, for make ci: the unmutated copy, each
# test on it, each row, and the report
mutant-copy:
	$(MUTANT_RUN) --copy-base
mutant-base_%:
	$(MUTANT_RUN) --base $*
mutant-row_%:
	$(MUTANT_RUN) --one $*
mutant-report:
	$(MUTANT_RUN) --summary

# lint of one unit in Verilator and the simulator, used to tell a mutant that does not build
lint-unit:
	$(VERILATOR) --lint-only -Wno-fatal $(CEL_ROOT)/rtl/lint.vlt -f $(CEL_ROOT)/rtl/$(UNIT).f $(SRAM_MODELS) --top-module $(UNIT) \
	  $(addprefix -G,$(SYNTH_PARAMS))
	$(SIM_LINT) $(SIM_FLAGS) -f $(CEL_ROOT)/rtl/$(UNIT).f $(SRAM_MODELS) --top $(UNIT) \
	  $(foreach p,$(SYNTH_PARAMS),$(call SIM_PARAM,$(p)))

# CI
# Every step of the per-landing run goes into one pool of $(JOBS) cores:
# harness builds, tests, lint and elaboration, proofs, mutants and coverage.
# dv/run_tests.py starts each step once the steps it needs have ended,
# longest chain first, so no stage waits on the tail of another. A harness
# build, a campaign slice and a top-level mutant take two or four cores.
comma := ,
empty :=
space := $(empty) $(empty)
# $(call ci_item,name,kind,cores,needed items,make target)
ci_item = $(1) $(2) $(3) $(or $(subst $(space),$(comma),$(strip $(4))),-) $(5)

CI_ITEMS   = $(BUILD)/logs/ci_items.txt
CI_COV    := $(filter coverage,$(TEST_BUILD))
# the harness a test runs in; a parameter build's fault test runs in that build's fault harness
ci_param_harness = build-param_$(word 1,$(subst ., ,$(patsubst param_%,%,$(1))))$(if \
  $(call param_is_fault,$(word 2,$(subst ., ,$(1)))),_fault)
ci_harness = $(strip \
  $(if $(filter $(1),$(COV_TOP_ALL)),$(if $(CI_COV),build-cov-top,build-top),\
  $(if $(filter $(1),$(COV_TOP_SKIP)),build-top,\
  $(if $(filter $(1),$(COV_FAULT_ALL)),$(if $(CI_COV),build-cov-fault,build-fault),\
  $(if $(filter $(1),$(COV_FAULT_SKIP) $(FAULT_SLICES)),build-fault,\
  $(if $(filter param_%,$(1)),$(call ci_param_harness,$(1))))))))

ci_test_line = $(call ci_item,$(1),test,$(if $(filter $(1),$(FAULT_SLICES)),4,1),$(call ci_harness,$(1)),test-$(1))

# Seconds of the steps known to take longest, for the order of a first run;
# the seconds of the last run in the same build folder replace them.
CI_HINTS = $(BUILD)/logs/ci_hints.txt

CI_COV_TESTS = $(if $(CI_COV),$(filter $(COV_TOP_RUN) $(COV_FAULT_RUN),$(CI_TESTS)))
CI_COV_UNIT  = $(if $(CI_COV),$(COV_UNIT_RUNS))

.PHONY: ci ci-items
ci-items:
	@: $(shell mkdir -p $(BUILD)/logs)
	$(file >$(CI_HINTS),# seconds name)
	$(foreach t,$(LONG_TESTS),$(file >>$(CI_HINTS),600 $(t)))
	$(foreach r,$(FORMAL_LONG),$(file >>$(CI_HINTS),120 formal-$(r)))
	$(file >$(CI_ITEMS),# name kind cores needs target)
	$(foreach b,$(if $(CI_COV),cov-top cov-fault) top fault,\
	  $(file >>$(CI_ITEMS),$(call ci_item,build-$(b),build,2,,$(if $(filter cov-%,$(b)),cov-build-$(patsubst cov-%,%,$(b)),$(b)-build))))
	$(foreach b,$(PARAM_SIM_BUILDS),$(file >>$(CI_ITEMS),$(call ci_item,build-param_$(b),build,2,,param-build_$(b))))
	$(foreach b,$(PARAM_FAULT_BUILDS),\
	  $(file >>$(CI_ITEMS),$(call ci_item,build-param_$(b)_fault,build,2,,param-fault-build_$(b))))
	$(foreach t,$(CI_TESTS),$(file >>$(CI_ITEMS),$(call ci_test_line,$(t))))
	$(file >>$(CI_ITEMS),$(call ci_item,lint,lint,1,,lint))
	$(file >>$(CI_ITEMS),$(call ci_item,elab,elab,1,,elab))
	$(foreach b,$(PARAM_BUILDS),$(file >>$(CI_ITEMS),$(call ci_item,lint-param_$(b),lint,1,,lint-param_$(b)))\
	  $(file >>$(CI_ITEMS),$(call ci_item,elab-param_$(b),elab,1,,elab-param_$(b))))
	$(foreach r,$(FORMAL_RUNS),$(file >>$(CI_ITEMS),$(call ci_item,formal-$(r),proof,1,,formal-$(r))))
	$(file >>$(CI_ITEMS),$(call ci_item,formal-report,report,1,$(addprefix formal-,$(FORMAL_RUNS)),formal-report))
	$(file >>$(CI_ITEMS),$(call ci_item,mutant-copy,mutant,1,,mutant-copy))
	$(foreach b,$(sort $(foreach r,$(CI_COV_UNIT),$(word 1,$(subst :, ,$(r))))),\
	  $(file >>$(CI_ITEMS),$(call ci_item,cov-build-$(b),build,1,,$(COV_BUILD)/$(b)/Vtb)))
	$(foreach r,$(CI_COV_UNIT),$(file >>$(CI_ITEMS),$(call ci_item,cov-$(subst :,_,$(r)),step,1,\
	  cov-build-$(word 1,$(subst :, ,$(r))),$(COV_DAT)/$(subst :,_,$(r)).dat)))
	$(if $(CI_COV),$(file >>$(CI_ITEMS),$(call ci_item,coverage,report,1,\
	  $(CI_COV_TESTS) $(addprefix cov-,$(subst :,_,$(CI_COV_UNIT))),coverage)))
	@$(MUTANT_RUN) --list > $(BUILD)/logs/mutant_rows.txt
	@awk '$$2 == "base" { print "mutant-base_" $$3, "mutant", ($$3 ~ /^(top|fault)_/ ? 2 : 1), "mutant-copy", \
	       "mutant-base_" $$3; next } \
	     { print "mutant-row_" $$1, "mutant", ($$2 == "top" ? 2 : 1), ($$2 == "proof" ? "mutant-copy" : \
	       "mutant-base_" $$3), "mutant-row_" $$1; rows = rows (rows ? "," : "") "mutant-row_" $$1 } \
	     END { print "mutant-report report 1", (rows ? rows : "-"), "mutant-report" }' \
	  $(BUILD)/logs/mutant_rows.txt >> $(CI_ITEMS)

ci: ci-items
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs --items $(CI_ITEMS) \
	  --times $(CI_HINTS) --times $(BUILD)/logs/times.txt --times-out $(BUILD)/logs/times.txt
