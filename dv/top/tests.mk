TOP_DIR   := $(CEL_ROOT)/dv/top
TOP_BUILD := $(BUILD)/top
TOP_SV    := $(TOP_DIR)/cel_top_tb.sv
TOP_CPP   := $(TOP_DIR)/tb_env.cpp $(sort $(wildcard $(TOP_DIR)/tb_tests*.cpp)) \
             $(CEL_ROOT)/dv/model/cel_model.cpp
TOP_DEPS  := $(TOP_SV) $(TOP_CPP) $(TOP_DIR)/tb_env.h $(TOP_DIR)/tb_util.h $(CEL_ROOT)/dv/model/cel_model.h \
             $(CEL_ROOT)/sw/cel_regs.h $(TOP_F) $(SRAM_MODELS) \
             $(wildcard $(CEL_ROOT)/rtl/*.sv $(CEL_ROOT)/rtl/*.svh $(CEL_ROOT)/rtl/prim/*.sv)
TOP_VFLAGS = --cc --exe --build -j 2 --assert --x-initial unique --x-assign unique \
             -Wno-fatal -Wno-lint -Wno-style --top-module cel_top_tb -o Vcel_top_tb \
             -CFLAGS "-std=c++17 -I$(TOP_DIR) -I$(CEL_ROOT)/dv/model -I$(CEL_ROOT)/sw" -LDFLAGS -lcrypto \
             -CFLAGS '-DCEL_CASES_DIR=\"$(CEL_ROOT)/tests/cases\"' \
             -f $(TOP_F) $(SRAM_MODELS) $(TOP_SV) $(TOP_CPP)

# the simulator's build runs the tests; plain Verilator builds the same harness for coverage
TOP_SIM := $(TOP_BUILD)/sim/Vcel_top_tb
TOP_VLT := $(TOP_BUILD)/vlt/Vcel_top_tb

$(TOP_SIM): $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)/sim
	$(SIM_VERILATE) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/sim

$(TOP_VLT): $(TOP_DEPS)
	@mkdir -p $(TOP_BUILD)/vlt
	$(VERILATOR) $(TOP_VFLAGS) -Mdir $(TOP_BUILD)/vlt

# tests run in parallel, so one of them builds the harness while the others wait
.PHONY: top-build top-build-vlt
top-build:
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/build.lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(TOP_SIM)
top-build-vlt:
	@mkdir -p $(TOP_BUILD)
	flock $(TOP_BUILD)/build.lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(TOP_VLT)

TOP_TESTS := top_verify_tiny_r_t128 top_verify_tiny_g_f128 top_verify_small_r_f192 \
             top_verify_small_g_t192 top_verify_small_r_t256 top_verify_small_g_f256 \
             top_ring top_handover top_abort top_slverr top_reset \
             top_r1_set_isolation top_r2_reload top_r10_presign_parked top_r11_cpl_order \
             top_r12_reset_outstanding top_r13_shared_seed_pk top_keygen top_keygen_cleanup top_sign \
             top_verify_random top_malformed top_lifecycle top_desc_load top_irq top_reset_each \
             top_budget top_regs top_slots
# Each further test file lists its tests in a make include of its own, top-level
# tests in TOP_TESTS and fault tests in FAULT_TESTS (dv/top/tests_faults.mk says how).
FAULT_TESTS :=
include $(sort $(wildcard $(TOP_DIR)/tests_*.mk))
TOP_SEEDED := top_verify_random_seed2 top_verify_random_seed3
TESTS += $(TOP_TESTS) $(TOP_SEEDED) $(FAULT_TESTS)
TOP_SEED ?= 1
TOP_RUN_ARGS = +seed=$(TOP_SEED) +verilator+rand+reset+2 +verilator+seed+$(TOP_SEED)

# The rules test-NAME of the top-level and fault tests are in dv/coverage.mk,
# because most of them run in the instrumented harness and leave its data.
