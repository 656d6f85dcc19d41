CSR_DIR   := $(CEL_ROOT)/dv/unit/csr
CSR_BUILD := $(BUILD)/csr
CSR_FILES := $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv
CSR_DEPS  := $(CSR_DIR)/tb_csr.sv $(CEL_ROOT)/rtl/cel_csr.f $(CEL_ROOT)/rtl/cel_pkg.sv \
             $(wildcard $(CEL_ROOT)/rtl/cel_csr*.sv) $(CEL_ROOT)/rtl/prim/cel_fifo.sv

TESTS += csr_regs csr_regs_verilator

.PHONY: test-csr_regs
test-csr_regs:
	@mkdir -p $(CSR_BUILD)/sim
	cd $(CSR_BUILD)/sim && $(SIM_RUN) $(SIM_FLAGS) -f $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv \
	  --top tb --seed 1 > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS tb_csr" run.log

CSR_VL_DIR := $(CSR_BUILD)/verilator
CSR_VL_BIN := $(CSR_VL_DIR)/Vtb

$(CSR_VL_BIN): $(CSR_DEPS)
	@mkdir -p $(CSR_VL_DIR)
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  -f $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv --top-module tb -Mdir $(CSR_VL_DIR) -o Vtb \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	  > $(CSR_VL_DIR)/build.log 2>&1 || (cat $(CSR_VL_DIR)/build.log; exit 1)

.PHONY: test-csr_regs_verilator
test-csr_regs_verilator: $(CSR_VL_BIN)
	cd $(CSR_VL_DIR) && ./Vtb +verilator+seed+1 > run.log 2>&1; status=$$?; \
	  cat run.log; test $$status -eq 0 && grep -q "^PASS tb_csr" run.log
