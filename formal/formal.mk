FORMAL_DIR   := $(CEL_ROOT)/formal
FORMAL_BUILD := $(abspath $(BUILD))/formal
SBY          ?= sby
YOSYS        ?= yosys
SECDED_RUNS  := full_10 full_20 full_40 full_57 full_64 full_65 full_160 clean_269 zero_269
DMA_RUNS     := reads read write client cover
# the runs that took longest on eight cores start first, so the last ones end close together
FORMAL_LONG  := keys secded_full_160 dma_reads secded_clean_269 dma_read dma_client jobq_cover
FORMAL_RUNS  := jobq_safety jobq_progress jobq_cover keys $(addprefix secded_,$(SECDED_RUNS)) d3 \
                $(addprefix dma_,$(DMA_RUNS))
FORMAL_RUNS  := $(FORMAL_LONG) $(filter-out $(FORMAL_LONG),$(FORMAL_RUNS))

# the keys miter reads the same sources as its proof; the proof takes the
# generated state lemma from the build folder named in CEL_KEYS_STATE
KEYS_FORMAL_SRC := $(CEL_ROOT)/rtl/cel_pkg.sv $(CEL_ROOT)/rtl/prim/cel_secded_pkg.sv \
  $(CEL_ROOT)/rtl/prim/cel_fifo.sv $(CEL_ROOT)/rtl/prim/cel_secded_enc.sv \
  $(CEL_ROOT)/rtl/prim/cel_secded_dec.sv $(FORMAL_DIR)/cel_ram_1p_formal.sv \
  $(CEL_ROOT)/rtl/cel_keys_mem.sv $(CEL_ROOT)/rtl/cel_keys_gather.sv $(CEL_ROOT)/rtl/cel_keys.sv \
  $(FORMAL_DIR)/cel_keys_formal.sv

.PHONY: formal mutant-proofs $(addprefix formal-,$(FORMAL_RUNS))

# Every run goes ahead even when another fails, and the summary fails the
# target unless each run reports PASS.
formal:
	@mkdir -p $(FORMAL_BUILD)
	-@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k -j $(JOBS) \
	  $(addprefix formal-,$(FORMAL_RUNS))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) formal-report

# the summary alone, after the runs
.PHONY: formal-report
formal-report:
	@fail=0; for r in $(FORMAL_RUNS); do \
	  s=$$(cat $(FORMAL_BUILD)/$$r/status 2>/dev/null | head -n 1 | cut -d' ' -f1); \
	  t=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_BUILD)/$$r/logfile.txt 2>/dev/null); \
	  echo "formal $$r: $${s:-NOT RUN} ($${t:-?} s)"; \
	  [ "$$s" = PASS ] || fail=1; \
	done; exit $$fail

$(addprefix formal-jobq_,safety progress cover): formal-jobq_%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/jobq_$* cel_jobq.sby $* > $(FORMAL_BUILD)/jobq_$*.log

formal-keys:
	@mkdir -p $(FORMAL_BUILD)
	$(YOSYS) -q -p "read_slang -DSYNTHESIS -DFORMAL -DKEYS_STATE_SKIP +incdir+$(CEL_ROOT)/rtl \
	  $(KEYS_FORMAL_SRC) --top cel_keys_formal -G KEY_SLOTS=4; prep -top cel_keys_formal; \
	  write_json $(FORMAL_BUILD)/keys_netlist.json"
	python3 $(FORMAL_DIR)/keys_state.py $(FORMAL_BUILD)/keys_netlist.json $(FORMAL_BUILD)/cel_keys_state.svh
	cd $(FORMAL_DIR) && CEL_KEYS_STATE=$(FORMAL_BUILD)/cel_keys_state.svh \
	  $(SBY) -f -d $(FORMAL_BUILD)/keys cel_keys.sby > $(FORMAL_BUILD)/keys.log

$(addprefix formal-secded_,$(SECDED_RUNS)): formal-secded_%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/secded_$* cel_secded.sby $* > $(FORMAL_BUILD)/secded_$*.log

formal-d3:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/d3 cel_d3.sby > $(FORMAL_BUILD)/d3.log

$(addprefix formal-dma_,$(DMA_RUNS)): formal-dma_%:
	@mkdir -p $(FORMAL_BUILD)
	cd $(FORMAL_DIR) && $(SBY) -f -d $(FORMAL_BUILD)/dma_$* cel_dma.sby $* > $(FORMAL_BUILD)/dma_$*.log

# equivalent mutants: every row of dv/mutants/proved.txt through eqy, also run by the mutants target
mutant-proofs:
	python3 $(CEL_ROOT)/dv/mutants/run.py --jobs $(JOBS) --work $(BUILD)/mutants --proofs-only \
	  $(addprefix --unit ,$(MUTANT_UNITS))
