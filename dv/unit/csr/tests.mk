CSR_DIR   := $(CEL_ROOT)/dv/unit/csr
CSR_BUILD := $(BUILD)/csr
CSR_FILES := $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv
CSR_DEPS  := $(CSR_DIR)/tb_csr.sv $(CEL_ROOT)/rtl/cel_csr.f $(CEL_ROOT)/rtl/cel_pkg.sv \
             $(wildcard $(CEL_ROOT)/rtl/cel_csr*.sv) $(CEL_ROOT)/rtl/prim/cel_fifo.sv
CSR_CASES := regs seed_latch entropy_reset apb_b2b apb_first_cycle entropy_stress

TESTS += $(addprefix csr_,$(CSR_CASES)) csr_regs_verilator

define CSR_RULE
.PHONY: test-csr_$(1)
test-csr_$(1):
	@mkdir -p $(CSR_BUILD)/sim_$(1)
	cd $(CSR_BUILD)/sim_$(1) && $(SIM_RUN) $(SIM_FLAGS) -f $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv \
	  --top tb --seed 1 +test=$(1) > run.log 2>&1; status=$$$$?; cat run.log; \
	  test $$$$status -eq 0 && grep -q "^PASS tb_csr $(1)" run.log
endef

$(foreach c,$(CSR_CASES),$(eval $(call CSR_RULE,$(c))))

CSR_VL_DIR := $(CSR_BUILD)/verilator
CSR_VL_BIN := $(CSR_VL_DIR)/Vtb

$(CSR_VL_BIN): $(CSR_DEPS)
	@mkdir -p $(CSR_VL_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -f $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv --top-module tb -Mdir $(CSR_VL_DIR) -o Vtb \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  > $(CSR_VL_DIR)/build.log 2>&1 || (cat $(CSR_VL_DIR)/build.log; exit 1)

# every case under Verilator too, one binary
.PHONY: test-csr_regs_verilator
test-csr_regs_verilator: $(CSR_VL_BIN)
	cd $(CSR_VL_DIR) && for c in $(CSR_CASES); do \
	  ./Vtb +verilator+seed+1 +test=$$c > run_$$c.log 2>&1; status=$$?; cat run_$$c.log; \
	  test $$status -eq 0 && grep -q "^PASS tb_csr $$c" run_$$c.log || exit 1; \
	done
