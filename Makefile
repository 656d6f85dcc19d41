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
PARAM_BUILDS    := lanes4 lanes16 rounds1 slots4 slots32 prefetch2 prefetch8
PARAM_lanes4    := LANES=4
PARAM_lanes16   := LANES=16
PARAM_rounds1   := KECCAK_ROUNDS=1
PARAM_slots4    := KEY_SLOTS=4
PARAM_slots32   := KEY_SLOTS=32
PARAM_prefetch2 := DESC_PREFETCH=2
PARAM_prefetch8 := DESC_PREFETCH=8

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

lint:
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
# The harnesses build first, side by side, so no test spends its wall-clock
# limit waiting on a build. A harness that fails to build fails its tests.
# The tests then start longest first, by the seconds of this build's last run,
# which dv/run_tests.py writes to build/logs/times.txt. Without them the
# large-set tests, the slow-bus test and the fault-campaign slices, which take
# minutes each, start first.
TEST_FIRST = $(COV_TOP_SKIP) $(COV_FAULT_SKIP) $(FAULT_SLICES)
TEST_HARNESSES = $(if $(filter coverage,$(TEST_BUILD)),cov-build-top cov-build-fault) top-build fault-build \
                 $(addprefix param-build_,$(PARAM_BUILDS))
.PHONY: test-harnesses
test-harnesses:
	-@$(MAKE) --no-print-directory -k -j $(JOBS) $(TEST_HARNESSES)

test: test-harnesses
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs \
	  --times $(BUILD)/logs/times.txt --times-out $(BUILD)/logs/times.txt \
	  $(filter $(TEST_FIRST),$(TESTS)) $(filter-out $(TEST_FIRST),$(TESTS))

# COVERAGE AND PROOFS
include $(CEL_ROOT)/dv/coverage.mk
include $(CEL_ROOT)/formal/formal.mk

# SYNTHESIS, outside the per-landing CI
include $(CEL_ROOT)/tools/synth.mk
include $(CEL_ROOT)/tools/equiv.mk
include $(CEL_ROOT)/tools/pnr.mk

# MUTANTS: each row of dv/mutants/table.csv on a copy of the tree
MUTANT_UNITS ?= cel_shake cel_sample cel_arith cel_mat cel_tree cel_pack cel_seq cel_keys cel_dma cel_jobq cel_csr
.PHONY: mutants lint-unit
mutants:
	python3 $(CEL_ROOT)/dv/mutants/run.py --jobs $(JOBS) --work $(BUILD)/mutants $(addprefix --unit ,$(MUTANT_UNITS))

# lint of one unit in Verilator and the simulator, used to tell a mutant that does not build
lint-unit:
	$(VERILATOR) --lint-only -Wno-fatal $(CEL_ROOT)/rtl/lint.vlt -f $(CEL_ROOT)/rtl/$(UNIT).f $(SRAM_MODELS) --top-module $(UNIT)
	$(SIM_LINT) $(SIM_FLAGS) -f $(CEL_ROOT)/rtl/$(UNIT).f $(SRAM_MODELS) --top $(UNIT)
