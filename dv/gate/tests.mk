# Gate-level simulation of the synthesized netlist, outside CI because it needs make synth-top.
#   make gate-reset   the netlist leaves reset from unknown values with its control outputs known
#   make gate-sim     KEYGEN, SIGN with verify after sign and VERIFY on tiny-r-t128 through the top-level harness
#   make gate-fault   directed upsets in flops of the netlist during SIGN, each of which must end in FAULT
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

# FAULTS
# The harness of gate-sim with VPI access to the flops of the netlist. The flop models of cel_gate_flops.sv hold
# the state where a deposit holds, and the tests (cel_gate_fault.cpp) name each flop as synthesis did.
GATE_FAULT_TESTS ?= gate_fault_keccak_shadow gate_fault_keccak_main gate_fault_cmd_valid gate_fault_state \
                    gate_fault_pc gate_fault_jobq_status gate_fault_estore_index gate_fault_uword
GATE_FAULT_BUILD   = $(GATE_BUILD)/fault
GATE_FAULT_BIN     = $(GATE_FAULT_BUILD)/Vcel_top_tb
GATE_FAULT_CPP     = $(CEL_ROOT)/dv/fault/cel_fault.cpp $(GATE_DIR)/cel_gate_fault.cpp
GATE_FAULT_SOURCES = +incdir+$(CEL_ROOT)/rtl $(CEL_ROOT)/rtl/cel_pkg.sv $(GATE_DIR)/cel_gate_flops.sv \
                     $(GATE_CELL_MODELS) $(GATE_RENAMED) $(GATE_DIR)/cel_top_shell.sv
# without the design's assertions, as in the RTL fault build
GATE_FAULT_VFLAGS  = $(filter-out --assert,$(subst -f $(TOP_F),$(GATE_FAULT_SOURCES),$(TOP_VFLAGS))) \
                     +define+CEL_NETLIST $(GATE_FAULT_FLAGS) -CFLAGS "-DCEL_GATE_FAULT -I$(CEL_ROOT)/dv/fault" \
                     $(GATE_FAULT_CPP)

$(GATE_FAULT_BIN): $(GATE_RENAMED) $(GATE_DEPS) $(GATE_DIR)/cel_gate_flops.sv $(GATE_FAULT_CPP) \
                   $(CEL_ROOT)/dv/fault/cel_fault.h
	@mkdir -p $(GATE_FAULT_BUILD)
	cd $(GATE_FAULT_BUILD) && \
	  $(SIM_VERILATE) $(GATE_FAULT_VFLAGS) -Mdir $(GATE_FAULT_BUILD) > build.log 2>&1 || { tail -n 40 build.log; exit 1; }
	@tail -n 1 $(GATE_FAULT_BUILD)/build.log

# Each test leaves its log and one result line. A test passes only with exit status zero, the harness's PASS
# line and its result line, so a flop it cannot find, a crash or a time-out fails.
.PHONY: gate-fault $(addprefix gate-fault-,$(GATE_FAULT_TESTS))
$(addprefix gate-fault-,$(GATE_FAULT_TESTS)): gate-fault-%: gate-netlist $(GATE_FAULT_BIN)
	@cd $(GATE_FAULT_BUILD) && rm -f $*.log $*.result && \
	  $(GATE_FAULT_BIN) +test=$* +wall=$(GATE_WALL) $(TOP_RUN_ARGS) > $*.log 2>&1; status=$$?; \
	  line=$$(grep "^gate-fault $*:" $*.log); \
	  if [ $$status -eq 0 ] && grep -q "^$* seed .* 0 errors: PASS$$" $*.log && [ -n "$$line" ]; then \
	    echo "PASS $${line#gate-fault }" > $*.result; \
	  else \
	    echo "FAIL $*: exit status $$status, $${line:-no result line}" > $*.result; \
	    grep -m 5 -i "error" $*.log >> $*.result; \
	  fi; cat $*.result; grep -q "^PASS" $*.result

# results of an earlier run go first, so a build that fails leaves every test without a result
gate-fault: gate-netlist
	@rm -f $(addprefix $(GATE_FAULT_BUILD)/,$(addsuffix .result,$(GATE_FAULT_TESTS)))
	-@$(MAKE) --no-print-directory -k $(addprefix gate-fault-,$(GATE_FAULT_TESTS))
	@echo "gate-fault on $(GATE_NETLIST):"
	@fail=0; for t in $(GATE_FAULT_TESTS); do \
	  if [ -f $(GATE_FAULT_BUILD)/$$t.result ]; then head -n 1 $(GATE_FAULT_BUILD)/$$t.result; \
	  else echo "FAIL $$t: no result"; fail=1; fi; \
	  grep -q "^PASS" $(GATE_FAULT_BUILD)/$$t.result 2>/dev/null || fail=1; \
	done; exit $$fail
