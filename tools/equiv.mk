# Equivalence of the synthesized and routed netlists against the RTL, with eqcheck on netlists of gatesyn.
#   make equiv                                   every unit synthesized alone and proved against its RTL
#   make equiv-unit UNIT=cel_dma                 one unit
#   make equiv-top                               the whole design, once, within EQUIV_TOP_WALL seconds
#   make equiv-routed UNIT=cel_jobq PNR_DIR=dir  the final netlist of one unit from layout
#   make equiv-routed-chain UNIT=cel_arith PNR_DIR=dir
#                                                the final netlist of one unit against its synthesized netlist,
#                                                whose own proof against the RTL (make equiv-unit) must have passed
#   make equiv-routed-chain-planted UNIT=cel_arith PNR_DIR=dir
#                                                the final netlist with one gate changed must fail
#   make equiv-planted                           a netlist with one gate changed must fail
#   make equiv-glue                              cel_top with every unit a black box
#   make equiv-glue-planted                      the glue netlist with one gate changed must fail
#   make equiv-pieces                            the glue and unit proofs fit: box pins as unit ports
# Only exit 0 of eqcheck with an EQUIVALENT verdict passes. Results go to build/equiv/<name>/.
# With SYNTH_PARAMS (synth.mk) every target but equiv-pieces proves that configuration: the reference is
# elaborated with the same parameters, the netlists come from the configuration's folders, and each result
# folder takes the configuration's suffix (build/equiv/<unit>.<config>/, routed_<unit>.<config>/ ..).

EQUIV_DIR       = $(BUILD)/equiv
EQUIV_THREADS  ?= 3
EQUIV_WALL     ?= 3600
EQUIV_TOP_WALL ?= 3600
EQUIV_TOP_RSS  ?= 12
EQUIV_UNITS    ?= $(SYNTH_UNITS)
EQUIV_LIBS      = $(SYNTH_STD_LIB) $(SYNTH_MACRO_LIBS)
# cells without function that layout adds, dropped from the routed netlist only where the proof refuses them
EQUIV_ROUTED_IGNORE ?=
# the final netlist of the layout flow, in PNR_DIR itself or in the flow's results folder
PNR_NETLIST ?= $(firstword $(wildcard $(PNR_DIR)/6_final.v $(PNR_DIR)/results/ihp-sg13g2/$(UNIT)/base/6_final.v \
                 $(PNR_DIR)/$(UNIT).v) $(PNR_DIR)/6_final.v)

# $(call equiv_run,top,file list,netlist,stage folder or nothing,work folder,wall seconds,extra options)
equiv_run = python3 $(CEL_ROOT)/tools/equiv.py --top $(1) $(if $(2),--file-list $(2)) --netlist $(3) \
            $(if $(4),--stages $(4)) --work $(5) --wall $(6) --threads $(EQUIV_THREADS) \
            --gatesyn $(SYNTH) --eqcheck $(EQUIV) \
            $(addprefix --lib ,$(EQUIV_LIBS)) $(addprefix --parameter ,$(sort $(SYNTH_PARAMS))) $(7)

# A netlist is synthesized again, with its stage folder, unless it is newer than every RTL file and the
# synthesis script and has one.
EQUIV_RTL = $(wildcard $(CEL_ROOT)/rtl/*.sv $(CEL_ROOT)/rtl/*.svh $(CEL_ROOT)/rtl/*.f $(CEL_ROOT)/rtl/prim/*.sv)
# $(call equiv_synth,top,synthesis target and its variables[,folder under build/synth/]); the folder takes the
# configuration's suffix.
equiv_synth_dir = $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))
equiv_synth = if [ ! -f $(equiv_synth_dir)/$(1).v ] || [ ! -d $(equiv_synth_dir)/stages ] || \
                [ -n "$$(find $(EQUIV_RTL) $(CEL_ROOT)/tools/synth.tcl -newer $(equiv_synth_dir)/$(1).v -print -quit)" ]; then \
                $(MAKE) --no-print-directory $(2) SYNTH_STAGES=1 SYNTH_THREADS=$(EQUIV_THREADS) || exit 1; \
              else echo "$(1): netlist newer than the RTL, not synthesized again"; fi

.PHONY: equiv equiv-unit equiv-top equiv-routed $(addprefix equiv-unit-,$(EQUIV_UNITS))
equiv:
	-@$(MAKE) --no-print-directory -k $(addprefix equiv-unit-,$(EQUIV_UNITS))
	@python3 $(CEL_ROOT)/tools/equiv_table.py --dir $(EQUIV_DIR) $(addprefix --param ,$(sort $(SYNTH_PARAMS))) \
	  $(EQUIV_UNITS)

$(addprefix equiv-unit-,$(EQUIV_UNITS)): equiv-unit-%:
	@$(call equiv_synth,$*,synth-unit UNIT=$*)
	$(call equiv_run,$*,$(CEL_ROOT)/rtl/$*.f,$(SYNTH_DIR)/$(call synth_name,$*)/$*.v,\
	  $(SYNTH_DIR)/$(call synth_name,$*)/stages,$(EQUIV_DIR)/$(call synth_name,$*),$(EQUIV_WALL))

equiv-unit:
	@test -n "$(UNIT)" || { echo "usage: make equiv-unit UNIT=<module>"; exit 1; }
	@$(MAKE) --no-print-directory equiv-unit-$(UNIT)

# the whole design, with a memory budget because it shares the machine
equiv-top:
	@$(call equiv_synth,cel_top,synth-top)
	$(call equiv_run,cel_top,$(TOP_F),$(SYNTH_DIR)/$(call synth_name,cel_top)/cel_top.v,\
	  $(SYNTH_DIR)/$(call synth_name,cel_top)/stages,$(EQUIV_DIR)/$(call synth_name,cel_top),$(EQUIV_TOP_WALL),--rss $(EQUIV_TOP_RSS))

# Layout keeps no stage folder. Where the netlist that layout started from is the one of make synth-unit, byte
# for byte, that run's stage folder guides the proof; else the proof runs without hints.
PNR_INPUT ?= $(firstword $(wildcard $(PNR_DIR)/1_2_yosys.v $(PNR_DIR)/results/ihp-sg13g2/$(UNIT)/base/1_2_yosys.v))
# the unit's synthesis folder and its name in this configuration
EQUIV_UNIT_NAME  = $(call synth_name,$(UNIT))
EQUIV_UNIT_SYNTH = $(SYNTH_DIR)/$(EQUIV_UNIT_NAME)
equiv-routed:
	@test -n "$(UNIT)" -a -n "$(PNR_DIR)" || { echo "usage: make equiv-routed UNIT=<module> PNR_DIR=<folder>"; exit 1; }
	@if [ -n "$(PNR_INPUT)" ] && [ -d $(EQUIV_UNIT_SYNTH)/stages ] && cmp -s $(PNR_INPUT) $(EQUIV_UNIT_SYNTH)/$(UNIT).v; then \
	  echo "$(EQUIV_UNIT_NAME): layout started from the netlist of make synth-unit, its stages guide the proof"; \
	  $(call equiv_run,$(UNIT),$(CEL_ROOT)/rtl/$(UNIT).f,$(PNR_NETLIST),$(EQUIV_UNIT_SYNTH)/stages,$(EQUIV_DIR)/routed_$(EQUIV_UNIT_NAME),$(EQUIV_WALL),\
	    $(addprefix --ignore-cells ,$(EQUIV_ROUTED_IGNORE))); \
	else \
	  echo "$(EQUIV_UNIT_NAME): no stages of the netlist that layout started from, the proof runs without hints"; \
	  $(call equiv_run,$(UNIT),$(CEL_ROOT)/rtl/$(UNIT).f,$(PNR_NETLIST),,$(EQUIV_DIR)/routed_$(EQUIV_UNIT_NAME),$(EQUIV_WALL),\
	    $(addprefix --ignore-cells ,$(EQUIV_ROUTED_IGNORE))); \
	fi

# ROUTED NETLIST IN TWO STEPS
# The routed netlist is proved against the synthesized netlist of make synth-unit, read as cells of the same
# libraries, and that netlist against the RTL by make equiv-unit, which this target does not run. Layout keeps
# the registers, so the first proof pairs them one to one (mode strict), and a changed gate then ends as a
# difference rather than as no answer. Registers that nothing reads may go unpaired. The target checks the
# result of make equiv-unit before the proof and both results after it, so it fails unless both passed on these
# very files: the synthesized netlist by its checksum in both results, the routed netlist by its own, and the
# RTL by the checksum of its sources.
equiv_chain_check = python3 $(CEL_ROOT)/tools/equiv_chain.py --top $(UNIT) --file-list $(CEL_ROOT)/rtl/$(UNIT).f \
                    --synth-netlist $(EQUIV_UNIT_SYNTH)/$(UNIT).v --routed-netlist $(PNR_NETLIST) \
                    --synth-result $(EQUIV_DIR)/$(EQUIV_UNIT_NAME)/result.json $(if $(PNR_INPUT),--layout-input $(PNR_INPUT)) \
                    $(addprefix --parameter ,$(sort $(SYNTH_PARAMS))) $(1)

.PHONY: equiv-routed-chain equiv-routed-chain-planted
equiv-routed-chain:
	@test -n "$(UNIT)" -a -n "$(PNR_DIR)" || { echo "usage: make equiv-routed-chain UNIT=<module> PNR_DIR=<folder>"; exit 1; }
	@$(call equiv_chain_check)
	$(call equiv_run,$(UNIT),,$(PNR_NETLIST),,$(EQUIV_DIR)/chain_$(EQUIV_UNIT_NAME),$(EQUIV_WALL),\
	  --golden-netlist $(EQUIV_UNIT_SYNTH)/$(UNIT).v --mode strict $(addprefix --ignore-cells ,$(EQUIV_ROUTED_IGNORE)))
	@$(call equiv_chain_check,--routed-result $(EQUIV_DIR)/chain_$(EQUIV_UNIT_NAME)/result.json)

# One AND gate of a copy of the routed netlist becomes an OR, a deliberate test bug, and the proof against the
# synthesized netlist must fail.
equiv-routed-chain-planted:
	@test -n "$(UNIT)" -a -n "$(PNR_DIR)" || { echo "usage: make equiv-routed-chain-planted UNIT=<module> PNR_DIR=<folder>"; exit 1; }
	@test -f $(EQUIV_UNIT_SYNTH)/$(UNIT).v -a -f $(PNR_NETLIST) || { echo "no synthesized or routed netlist of $(EQUIV_UNIT_NAME)"; exit 1; }
	@mkdir -p $(EQUIV_DIR)/$(call synth_name,chain_planted_net)
	awk '!done && /^ *sg13g2_and2_1 / { sub(/sg13g2_and2_1/, "sg13g2_or2_1"); done = 1 } { print }' \
	  $(PNR_NETLIST) > $(EQUIV_DIR)/$(call synth_name,chain_planted_net)/$(UNIT).v
	@! cmp -s $(PNR_NETLIST) $(EQUIV_DIR)/$(call synth_name,chain_planted_net)/$(UNIT).v || { echo "no gate was changed"; exit 1; }
	@diff $(PNR_NETLIST) $(EQUIV_DIR)/$(call synth_name,chain_planted_net)/$(UNIT).v || true
	@if $(call equiv_run,$(UNIT),,$(EQUIV_DIR)/$(call synth_name,chain_planted_net)/$(UNIT).v,,\
	  $(EQUIV_DIR)/chain_planted_$(EQUIV_UNIT_NAME),$(EQUIV_WALL),\
	  --golden-netlist $(EQUIV_UNIT_SYNTH)/$(UNIT).v --mode strict $(addprefix --ignore-cells ,$(EQUIV_ROUTED_IGNORE))); \
	then echo "equiv-routed-chain-planted: FAIL, the changed netlist passed"; exit 1; fi
	@grep -q '"verdict": "NOT-EQUIVALENT"' $(EQUIV_DIR)/chain_planted_$(EQUIV_UNIT_NAME)/result.json || \
	  { echo "equiv-routed-chain-planted: FAIL, the proof ended without finding the difference"; exit 1; }
	@echo "equiv-routed-chain-planted: PASS, the changed netlist was found not equivalent"

# GATE-LEVEL SIMULATION
# cell models of the kit, with their timing paths and checks off
GATE_CELL_MODELS = $(SYNTH_KIT)/sg13g2_stdcell/verilog/sg13g2_udp.v $(SYNTH_KIT)/sg13g2_stdcell/verilog/sg13g2_stdcell.v
GATE_SIM_FLAGS   = -nospecify
# gate-level fault build (make gate-fault): VPI access, and the flop models of dv/gate/ read ahead of the kit's
# cells of the same name, whose state the VPI cannot write
GATE_FAULT_FLAGS = --vpi -Wno-MODDUP

# CHECK OF THE CHECK
# One AND gate of a copy of the cel_jobq netlist becomes an OR, a deliberate test bug, and the proof must fail.
.PHONY: equiv-planted
equiv-planted:
	@$(call equiv_synth,cel_jobq,synth-unit UNIT=cel_jobq)
	@mkdir -p $(EQUIV_DIR)/$(call synth_name,planted_net)
	awk '!done && /^  sg13g2_and2_1 / { sub(/sg13g2_and2_1/, "sg13g2_or2_1"); done = 1 } { print }' \
	  $(SYNTH_DIR)/$(call synth_name,cel_jobq)/cel_jobq.v > $(EQUIV_DIR)/$(call synth_name,planted_net)/cel_jobq.v
	@! cmp -s $(SYNTH_DIR)/$(call synth_name,cel_jobq)/cel_jobq.v $(EQUIV_DIR)/$(call synth_name,planted_net)/cel_jobq.v || \
	  { echo "no gate was changed"; exit 1; }
	@if $(call equiv_run,cel_jobq,$(CEL_ROOT)/rtl/cel_jobq.f,$(EQUIV_DIR)/$(call synth_name,planted_net)/cel_jobq.v,\
	  $(SYNTH_DIR)/$(call synth_name,cel_jobq)/stages,$(EQUIV_DIR)/$(call synth_name,planted),$(EQUIV_WALL)); \
	then echo "equiv-planted: FAIL, the changed netlist passed"; exit 1; fi
	@grep -q '"verdict": "NOT-EQUIVALENT"' $(EQUIV_DIR)/$(call synth_name,planted)/result.json || \
	  { echo "equiv-planted: FAIL, the proof ended without finding the difference"; exit 1; }
	@echo "equiv-planted: PASS, the changed netlist was found not equivalent"

# GLUE
# cel_top with the eleven units as black boxes, synthesized with the settings of make synth-top otherwise, and
# proved against a reference with the same boxes. A box with parameters is named by their values in both.
# The proof fails unless the reference and the netlist each hold exactly one instance of every unit's box.
EQUIV_GLUE_BOXES ?= $(SYNTH_UNITS)
EQUIV_GLUE_NET    = $(SYNTH_DIR)/$(call synth_name,cel_top_glue)/cel_top.v
equiv_glue_args   = $(addprefix --blackbox ,$(EQUIV_GLUE_BOXES)) --boxes-by-parameters

.PHONY: synth-glue equiv-glue equiv-glue-planted equiv-pieces
synth-glue:
	$(call synth_run,cel_top,$(TOP_F),cel_top_glue,$(EQUIV_GLUE_BOXES))

equiv-glue:
	@$(call equiv_synth,cel_top,synth-glue,cel_top_glue)
	$(call equiv_run,cel_top,$(TOP_F),$(EQUIV_GLUE_NET),$(SYNTH_DIR)/$(call synth_name,cel_top_glue)/stages,\
	  $(EQUIV_DIR)/$(call synth_name,glue),$(EQUIV_WALL),\
	  $(equiv_glue_args))

# One gate of a copy of the glue netlist takes another function, a deliberate test bug, and the proof must fail.
# The first AND or OR gate of two inputs is swapped for the other. Then a glue netlist in which cel_jobq was
# synthesized instead of boxed must be refused by the count of boxes.
equiv-glue-planted:
	@$(call equiv_synth,cel_top,synth-glue,cel_top_glue)
	@mkdir -p $(EQUIV_DIR)/$(call synth_name,glue_planted_net)
	awk '!done && /^  sg13g2_(and|or)2_1 / { if (!sub(/sg13g2_and2_1/, "sg13g2_or2_1")) sub(/sg13g2_or2_1/, "sg13g2_and2_1"); done = 1 } \
	  { print }' $(EQUIV_GLUE_NET) > $(EQUIV_DIR)/$(call synth_name,glue_planted_net)/cel_top.v
	@! cmp -s $(EQUIV_GLUE_NET) $(EQUIV_DIR)/$(call synth_name,glue_planted_net)/cel_top.v || { echo "no gate was changed"; exit 1; }
	@if $(call equiv_run,cel_top,$(TOP_F),$(EQUIV_DIR)/$(call synth_name,glue_planted_net)/cel_top.v,\
	  $(SYNTH_DIR)/$(call synth_name,cel_top_glue)/stages,$(EQUIV_DIR)/$(call synth_name,glue_planted),$(EQUIV_WALL),$(equiv_glue_args)); \
	then echo "equiv-glue-planted: FAIL, the changed netlist passed"; exit 1; fi
	@grep -q '"verdict": "NOT-EQUIVALENT"' $(EQUIV_DIR)/$(call synth_name,glue_planted)/result.json || \
	  { echo "equiv-glue-planted: FAIL, the proof ended without finding the difference"; exit 1; }
	@echo "equiv-glue-planted: the changed netlist was found not equivalent"
	$(call synth_run,cel_top,$(TOP_F),cel_top_glue_unboxed,$(filter-out cel_jobq,$(EQUIV_GLUE_BOXES)))
	@if $(call equiv_run,cel_top,$(TOP_F),$(SYNTH_DIR)/$(call synth_name,cel_top_glue_unboxed)/cel_top.v,,\
	  $(EQUIV_DIR)/$(call synth_name,glue_unboxed),$(EQUIV_WALL),$(equiv_glue_args)); \
	then echo "equiv-glue-planted: FAIL, the netlist with cel_jobq built in passed"; exit 1; fi
	@grep -q '^netlist: 0 instances of cel_jobq' $(EQUIV_DIR)/$(call synth_name,glue_unboxed)/boxes.txt || \
	  { echo "equiv-glue-planted: FAIL, the box check did not find cel_jobq built in"; exit 1; }
	@echo "equiv-glue-planted: PASS, the changed netlist was found not equivalent and the unboxed one refused"

# After make equiv-glue and make equiv: the glue proof passed, and every box has the pins, directions and ranges of
# the ports of that unit's netlist, which its own proof passed on (by the checksum in its result.json). Every
# netlist must be newer than the RTL. The units alone are matched by name to the boxes of the default
# configuration only, because a parameter of the top reaches only some units, under names of their own.
equiv-pieces:
	$(if $(strip $(SYNTH_PARAMS)),@echo "equiv-pieces takes the default configuration alone: SYNTH_PARAMS must be empty"; exit 1)
	@python3 $(CEL_ROOT)/tools/box_pins.py --boxes $(EQUIV_DIR)/glue/in/ref.v.boxes --synth-dir $(SYNTH_DIR) \
	  --equiv-dir $(EQUIV_DIR) --glue-netlist $(EQUIV_GLUE_NET) --rtl $(EQUIV_RTL) -- $(EQUIV_GLUE_BOXES)
