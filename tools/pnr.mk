# Layout with laypnr under OpenROAD-flow-scripts, from the gatesyn netlist of each unit.
#   make pnr                    every unit, then the table of figures; fails where a unit misses a target
#   make pnr-unit UNIT=cel_dma  one unit
#   make pnr-grid UNIT=cel_mat  one unit up to its power grid, with the grid step's warnings
# A run starts afresh in build/pnr/<unit>/ and writes its figures to build/pnr/<unit>/figures.txt; a grid run
# does the same in build/pnr_grid/<unit>/. With SYNTH_PARAMS (synth.mk) a run lays out the netlist of that
# configuration, build/synth/<unit>.<config>/, in build/pnr/<unit>.<config>/.

PNR_UNITS  ?= cel_keys cel_jobq cel_seq cel_csr cel_pack cel_dma cel_sample cel_shake cel_mat cel_tree cel_arith
PNR_CORES  ?= 3
PNR_CONFIG  = $(CEL_ROOT)/syn/pnr/config.mk
PNR_SDC     = $(CEL_ROOT)/syn/cel_top.sdc
PNR_WORK    = $(BUILD)/pnr
PNR_GRID_WORK = $(BUILD)/pnr_grid
PNR_REPORT  = python3 $(CEL_ROOT)/syn/pnr_report.py

# laypnr takes OpenROAD's place as the flow's tool
PNR_FLOW_ARGS = OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES)

# The netlist comes from gatesyn, so the flow's synthesis step is marked old (-o) and its two results are
# put in place here; without -o every make call would start again from synthesis.
# $(call pnr_flow,unit,work folder,flow target); the unit's folders take the configuration's suffix, and the
# flow's own design name stays the module's.
define pnr_flow
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@test -x "$(PNR_EXE)" || { echo "missing: $(PNR_EXE)"; exit 1; }
	@test -f $(SYNTH_DIR)/$(call synth_name,$(1))/$(1).v || $(MAKE) --no-print-directory synth-unit UNIT=$(1)
	$(if $(strip $(SYNTH_PARAMS)),@printf '%s\n' $(sort $(SYNTH_PARAMS)) | \
	  cmp -s - $(SYNTH_DIR)/$(call synth_name,$(1))/parameters.txt || \
	  { echo "$(1): $(SYNTH_DIR)/$(call synth_name,$(1)) was not synthesized with $(sort $(SYNTH_PARAMS))"; exit 1; })
	@rm -rf $(2)/$(call synth_name,$(1))
	@mkdir -p $(2)/$(call synth_name,$(1))/results/ihp-sg13g2/$(1)/base
	@cp $(SYNTH_DIR)/$(call synth_name,$(1))/$(1).v $(2)/$(call synth_name,$(1))/results/ihp-sg13g2/$(1)/base/1_2_yosys.v
	@cp $(PNR_SDC) $(2)/$(call synth_name,$(1))/results/ihp-sg13g2/$(1)/base/1_2_yosys.sdc
	@echo "layout of $(call synth_name,$(1)) to $(3) in $(2)/$(call synth_name,$(1))"
	@cd $(2)/$(call synth_name,$(1)) && start=$$(date +%s) && \
	$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(PNR_CONFIG) DESIGN_NAME=$(1) WORK_HOME=$(2)/$(call synth_name,$(1)) \
	  SYNTH_NETLIST_FILES=$(SYNTH_DIR)/$(call synth_name,$(1))/$(1).v $(PNR_FLOW_ARGS) \
	  -o $(2)/$(call synth_name,$(1))/results/ihp-sg13g2/$(1)/base/1_2_yosys.v \
	  -o $(2)/$(call synth_name,$(1))/results/ihp-sg13g2/$(1)/base/1_2_yosys.sdc \
	  $(3) > $(2)/$(call synth_name,$(1))/flow.log 2>&1; \
	status=$$?; \
	echo "run_seconds $$(( $$(date +%s) - start ))" > $(2)/$(call synth_name,$(1))/run_time.txt; \
	test $$status -eq 0 || { tail -n 20 $(2)/$(call synth_name,$(1))/flow.log; echo "$(1): layout flow failed"; exit $$status; }
endef

# $(call pnr_run,unit)
define pnr_run
	$(call pnr_flow,$(1),$(PNR_WORK),finish)
	@$(PNR_REPORT) $(PNR_WORK)/$(call synth_name,$(1)) > $(PNR_WORK)/$(call synth_name,$(1))/figures.txt; \
	  status=$$?; cat $(PNR_WORK)/$(call synth_name,$(1))/figures.txt; exit $$status
endef

.PHONY: pnr pnr-unit pnr-grid $(addprefix pnr-unit-,$(PNR_UNITS))
pnr:
	-@$(MAKE) --no-print-directory -k $(addprefix pnr-unit-,$(PNR_UNITS))
	@$(PNR_REPORT) $(foreach u,$(PNR_UNITS),$(PNR_WORK)/$(call synth_name,$(u)))

$(addprefix pnr-unit-,$(PNR_UNITS)): pnr-unit-%:
	$(call pnr_run,$*)

pnr-unit:
	@test -n "$(UNIT)" || { echo "usage: make pnr-unit UNIT=<unit>"; exit 1; }
	$(call pnr_run,$(UNIT))

# The floorplan stages alone, macro placement, rows and power grid, take minutes where a full layout takes
# most of an hour, so grid settings are tried here first.
pnr-grid:
	@test -n "$(UNIT)" || { echo "usage: make pnr-grid UNIT=<unit>"; exit 1; }
	$(call pnr_flow,$(UNIT),$(PNR_GRID_WORK),floorplan)
	@$(PNR_REPORT) --grid $(PNR_GRID_WORK)/$(call synth_name,$(UNIT)) > $(PNR_GRID_WORK)/$(call synth_name,$(UNIT))/figures.txt; \
	  status=$$?; cat $(PNR_GRID_WORK)/$(call synth_name,$(UNIT))/figures.txt; exit $$status
