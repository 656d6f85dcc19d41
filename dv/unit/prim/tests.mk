PRIM_DIR   := $(CEL_ROOT)/dv/unit/prim
PRIM_BUILD := $(BUILD)/prim
PRIM_RTL   := $(CEL_ROOT)/rtl/prim

PRIM_SECDED_FILES := +incdir+$(CEL_ROOT)/rtl $(PRIM_RTL)/cel_secded_pkg.sv $(PRIM_RTL)/cel_secded_enc.sv \
                     $(PRIM_RTL)/cel_secded_dec.sv $(PRIM_DIR)/tb_secded.sv
PRIM_FIFO_FILES   := +incdir+$(CEL_ROOT)/rtl $(PRIM_RTL)/cel_fifo.sv $(PRIM_DIR)/tb_fifo.sv
PRIM_RAM_FILES    := +incdir+$(CEL_ROOT)/rtl $(SRAM_MODELS) $(PRIM_RTL)/cel_sram_1p_tile.sv $(PRIM_RTL)/cel_sram_2p_tile.sv \
                     $(PRIM_RTL)/cel_ram_1p.sv $(PRIM_RTL)/cel_ram_2p.sv $(PRIM_DIR)/tb_ram.sv
PRIM_BENCHES      := secded fifo ram

TESTS += $(addprefix prim_,$(PRIM_BENCHES)) $(addsuffix _verilator,$(addprefix prim_,$(PRIM_BENCHES)))

# simulator runs, fixed seed
.PHONY: $(addprefix test-prim_,$(PRIM_BENCHES))
$(addprefix test-prim_,$(PRIM_BENCHES)): test-prim_%:
	@mkdir -p $(PRIM_BUILD)/$*
	cd $(PRIM_BUILD)/$* && $(SIM_RUN) $(SIM_FLAGS) $(PRIM_$(shell echo $* | tr a-z A-Z)_FILES) \
	  --top tb --seed 3 > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS prim_$*" run.log

# Verilator builds of the same three benches
PRIM_VL_FLAGS := --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
                 --top-module tb -o Vtb
# the SECDED bench does real work at run time, the others build faster unoptimized
PRIM_VL_OPT_fifo := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
PRIM_VL_OPT_ram  := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

$(PRIM_BUILD)/verilator/%/Vtb: $(PRIM_DIR)/tb_%.sv $(wildcard $(PRIM_RTL)/*.sv) $(SRAM_MODELS)
	@mkdir -p $(@D)
	$(VERILATOR) $(PRIM_VL_FLAGS) $(PRIM_$(shell echo $* | tr a-z A-Z)_FILES) $(PRIM_VL_OPT_$*) \
	  -Mdir $(@D) > $(@D)/build.log 2>&1 || (cat $(@D)/build.log; exit 1)

.PHONY: $(addsuffix _verilator,$(addprefix test-prim_,$(PRIM_BENCHES)))
$(addsuffix _verilator,$(addprefix test-prim_,$(PRIM_BENCHES))): test-prim_%_verilator: \
  $(PRIM_BUILD)/verilator/%/Vtb
	cd $(PRIM_BUILD)/verilator/$* && ./Vtb +verilator+seed+3 > run.log 2>&1; status=$$?; \
	  cat run.log; test $$status -eq 0 && grep -q "^PASS prim_$*" run.log
