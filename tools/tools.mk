# Team tool commands. Every other file refers to these variables only.

# simulator: compile and run a SystemVerilog testbench in one step
SIM_RUN       ?= poppy sim
SIM_FLAGS     ?= --timescale 1ns/1ps -Wno-fatal
# simulator: compile only, to tell a design that does not build from a failing test
SIM_LINT      ?= poppy sim --lint-only
# simulator: load a DPI-C shared library, $(call SIM_DPI_LIB,path without the .so suffix)
SIM_DPI_LIB    = -sv_lib $(1)
# simulator: build a C++ harness around the design, Verilator options
SIM_VERILATE  ?= poppy verilate
# synthesis
SYNTH         ?= gatesyn
# structural checks for the elab target: latches, loops, undriven and multiply driven nets
# $(call ELAB_CMD,top,trusted macro models,file list,NAME=VALUE parameter overrides)
ELAB_CMD       = gatesyn lint --rules chip --no-latches --top $(1) $(addprefix -G ,$(4)) --ours $(2) -f $(3)
# an elab log passes only with the tool's header, a zero exit status and no warning or error
# $(call ELAB_RUN,top,trusted macro models,file list,parameter overrides,log)
ELAB_RUN       = $(call ELAB_CMD,$(1),$(2),$(3),$(4)) > $(5) 2>&1; \
                 python3 $(CEL_ROOT)/tools/elab_check.py --status $$? --root $(CEL_ROOT) $(5)
# equivalence of netlists against RTL
EQUIV         ?= eqcheck
# place and route
PNR_EXE       ?= /usr/local/bin/laypnr

# every tool the per-landing targets call must be on PATH
TOOLS_REQUIRED := poppy gatesyn verilator verilator_coverage slang verible-verilog-format sby yosys eqy
.PHONY: tools-check
tools-check:
	@for t in $(TOOLS_REQUIRED); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; \
	done
	@echo "tools present: $(TOOLS_REQUIRED)"
# simulator: override a parameter of the top module, $(call SIM_PARAM,NAME=VALUE)
SIM_PARAM      = -G $(1)
# simulator: start every register and memory from random values, $(call SIM_RANDOM_INIT,seed)
SIM_RANDOM_INIT = -initreg random:$(1)
