SAMPLE_DIR   := $(CEL_ROOT)/dv/unit/sample
SAMPLE_BUILD := $(BUILD)/sample
SAMPLE_FILES := $(SAMPLE_DIR)/tb.f
SAMPLE_DEPS  := $(SAMPLE_DIR)/sample_ref_pkg.sv $(SAMPLE_DIR)/tb_sample.sv \
                $(CEL_ROOT)/rtl/cel_sample.sv $(CEL_ROOT)/rtl/cel_sample_reject.sv \
                $(CEL_ROOT)/rtl/cel_sample_chall2.sv $(CEL_ROOT)/rtl/cel_sample_fifo.sv \
                $(CEL_ROOT)/rtl/cel_sample_queue.sv $(CEL_ROOT)/rtl/prim/cel_cpl_check.sv \
                $(CEL_ROOT)/rtl/cel_pkg.sv $(CEL_ROOT)/rtl/cel_sample.f $(SAMPLE_FILES)
SAMPLE_SIM_TESTS := ops matrix concurrent budget chall2 abort reset random paired paired_large empty

TESTS += $(addprefix sample_,$(SAMPLE_SIM_TESTS)) sample_random_init sample_verilator

# simulator runs, one scenario and fixed seed each
.PHONY: $(addprefix test-sample_,$(SAMPLE_SIM_TESTS))
$(addprefix test-sample_,$(SAMPLE_SIM_TESTS)): test-sample_%:
	@mkdir -p $(SAMPLE_BUILD)/$*
	cd $(SAMPLE_BUILD)/$* && $(SIM_RUN) $(SIM_FLAGS) -f $(SAMPLE_FILES) --top tb_sample --seed 7 +test=$* \
	  > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS $*" run.log

# random traffic with every register and array starting from a random value
.PHONY: test-sample_random_init
test-sample_random_init:
	@mkdir -p $(SAMPLE_BUILD)/random_init
	cd $(SAMPLE_BUILD)/random_init && $(SIM_RUN) $(SIM_FLAGS) $(call SIM_RANDOM_INIT,11) -f $(SAMPLE_FILES) \
	  --top tb_sample --seed 11 +test=random > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS random" run.log

# Verilator build of the same testbench, running every scenario once
SAMPLE_VL_DIR := $(SAMPLE_BUILD)/verilator
SAMPLE_VL_BIN := $(SAMPLE_VL_DIR)/Vtb_sample

$(SAMPLE_VL_BIN): $(SAMPLE_DEPS)
	@mkdir -p $(SAMPLE_VL_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -f $(SAMPLE_FILES) --top-module tb_sample -Mdir $(SAMPLE_VL_DIR) -o Vtb_sample \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" > $(SAMPLE_VL_DIR)/build.log 2>&1 || (cat $(SAMPLE_VL_DIR)/build.log; exit 1)

.PHONY: test-sample_verilator
test-sample_verilator: $(SAMPLE_VL_BIN)
	cd $(SAMPLE_VL_DIR) && ./Vtb_sample +verilator+seed+7 +test=all > run.log 2>&1; status=$$?; \
	  cat run.log; test $$status -eq 0 && grep -q "^PASS all" run.log
