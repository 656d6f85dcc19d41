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

TESTS :=
include $(sort $(wildcard $(CEL_ROOT)/dv/*/tests.mk) $(wildcard $(CEL_ROOT)/dv/unit/*/tests.mk))

.PHONY: all lint elab test
all: lint elab test

# LINT
lint:
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall $(CEL_ROOT)/rtl/lint.vlt -f $(TOP_F) $(SRAM_MODELS) --top-module cel_top
	$(SLANG) -q -f $(TOP_F) $(SRAM_MODELS) --top cel_top

# ELABORATION CHECKS
elab:
	@mkdir -p $(BUILD)/elab
	cd $(BUILD)/elab && $(call ELAB_CMD,cel_top,$(SRAM_MODELS),$(TOP_F))

# TESTS
test:
	@mkdir -p $(BUILD)/logs
	python3 $(CEL_ROOT)/dv/run_tests.py --jobs $(JOBS) --logs $(BUILD)/logs $(TESTS)

# COVERAGE AND PROOFS
include $(CEL_ROOT)/dv/coverage.mk
include $(CEL_ROOT)/formal/formal.mk

# SYNTHESIS, outside the per-landing CI
include $(CEL_ROOT)/tools/synth.mk

# MUTANTS: each row of dv/mutants/table.csv on a copy of the tree
MUTANT_UNITS ?= cel_shake cel_sample cel_arith cel_mat cel_tree cel_pack cel_seq cel_keys cel_dma cel_jobq cel_csr
.PHONY: mutants lint-unit
mutants:
	python3 $(CEL_ROOT)/dv/mutants/run.py --jobs $(JOBS) --work $(BUILD)/mutants $(addprefix --unit ,$(MUTANT_UNITS))

# lint of one unit, used to tell a mutant that does not build
lint-unit:
	$(VERILATOR) --lint-only -Wno-fatal $(CEL_ROOT)/rtl/lint.vlt -f $(CEL_ROOT)/rtl/$(UNIT).f $(SRAM_MODELS) --top-module $(UNIT)
