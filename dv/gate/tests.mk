# Gate-level simulation of the synthesized netlist, outside CI because it needs make synth-top.
#   make gate-reset   the netlist leaves reset from unknown values with its control outputs known
#   make gate-sim     KEYGEN, SIGN with verify after sign and VERIFY on tiny-r-t128 through the top-level harness
GATE_DIR   := $(CEL_ROOT)/dv/gate
GATE_BUILD := $(BUILD)/gate
GATE_TEST  ?= top_sign_tiny_r_t128
GATE_WALL  ?= 20000
GATE_NETLIST ?= $(BUILD)/synth/cel_top/cel_top.v
GATE_DEPS  := $(GATE_DIR)/tests.mk $(GATE_DIR)/cel_top_shell.sv $(CEL_ROOT)/rtl/cel_pkg.sv $(CEL_ROOT)/dv/sram/cel_sram_models.sv \
              $(wildcard $(CEL_ROOT)/dv/top/*.sv $(CEL_ROOT)/dv/top/*.cpp $(CEL_ROOT)/dv/top/*.h) \
              $(wildcard $(CEL_ROOT)/dv/model/*.cpp $(CEL_ROOT)/dv/model/*.h)

# The netlist's module is renamed in a copy, so the parameterized shell can take the name cel_top.
GATE_RENAMED = $(GATE_BUILD)/cel_top_netlist.v
GATE_SOURCES = +incdir+$(CEL_ROOT)/rtl $(CEL_ROOT)/rtl/cel_pkg.sv $(GATE_CELL_MODELS) $(GATE_RENAMED) \
               $(GATE_DIR)/cel_top_shell.sv
GATE_VFLAGS  = $(subst -f $(TOP_F),$(GATE_SOURCES),$(TOP_VFLAGS)) +define+CEL_NETLIST
GATE_SIM_BIN = $(GATE_BUILD)/top/Vcel_top_tb

.PHONY: gate-reset gate-sim gate-netlist
gate-netlist:
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST), run make synth-top first"; exit 1; }

$(GATE_RENAMED): $(GATE_NETLIST)
	@mkdir -p $(GATE_BUILD)
	sed 's/^module cel_top(/module cel_top_netlist(/' $< > $@.tmp
	@test $$(grep -c '^module cel_top_netlist(' $@.tmp) -eq 1 || { echo "no module cel_top in $<"; exit 1; }
	mv $@.tmp $@

gate-reset: gate-netlist $(GATE_RENAMED)
	@mkdir -p $(GATE_BUILD)/reset
	cd $(GATE_BUILD)/reset && \
	  $(SIM_RUN) $(SIM_FLAGS) $(GATE_SIM_FLAGS) $(GATE_SOURCES) $(SRAM_MODELS) $(GATE_DIR)/cel_gate_reset_tb.sv \
	  --top cel_gate_reset_tb --seed 1 > run.log 2>&1; status=$$?; tail -n 20 run.log; \
	  test $$status -eq 0 && grep -q "^PASS cel_gate_reset_tb" run.log

$(GATE_SIM_BIN): $(GATE_RENAMED) $(GATE_DEPS)
	@mkdir -p $(GATE_BUILD)/top
	cd $(GATE_BUILD)/top && \
	  $(SIM_VERILATE) $(GATE_VFLAGS) -Mdir $(GATE_BUILD)/top > build.log 2>&1 || { tail -n 40 build.log; exit 1; }
	@tail -n 1 $(GATE_BUILD)/top/build.log

gate-sim: gate-netlist $(GATE_SIM_BIN)
	cd $(GATE_BUILD)/top && \
	  $(GATE_SIM_BIN) +test=$(GATE_TEST) +wall=$(GATE_WALL) $(TOP_RUN_ARGS) > run.log 2>&1; status=$$?; \
	  tail -n 30 run.log; test $$status -eq 0
