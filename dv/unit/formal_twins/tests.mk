TWINS_DIR   := $(CEL_ROOT)/dv/unit/formal_twins
TWINS_BUILD := $(BUILD)/formal/twins

TESTS += formal_twin_jobq formal_twin_jobq_progress formal_twin_keys formal_twin_codes formal_twin_dma formal_twin_verilator

.PHONY: test-formal_twin_jobq test-formal_twin_jobq_progress test-formal_twin_keys test-formal_twin_codes
.PHONY: test-formal_twin_dma
.PHONY: test-formal_twin_verilator

test-formal_twin_jobq:
	@mkdir -p $(TWINS_BUILD)/jobq
	cd $(TWINS_BUILD)/jobq && $(SIM_RUN) $(SIM_FLAGS) -f $(TWINS_DIR)/files_jobq.f \
	  --top tb --seed 1 +seed=1

test-formal_twin_jobq_progress:
	@mkdir -p $(TWINS_BUILD)/jobq_progress
	cd $(TWINS_BUILD)/jobq_progress && $(SIM_RUN) $(SIM_FLAGS) $(call SIM_PARAM,FAIR=1) \
	  -f $(TWINS_DIR)/files_jobq.f --top tb --seed 1 +seed=1

test-formal_twin_keys:
	@mkdir -p $(TWINS_BUILD)/keys
	cd $(TWINS_BUILD)/keys && $(SIM_RUN) $(SIM_FLAGS) -f $(TWINS_DIR)/files_keys.f \
	  --top tb --seed 1 +seed=1

test-formal_twin_codes:
	@mkdir -p $(TWINS_BUILD)/codes
	cd $(TWINS_BUILD)/codes && $(SIM_RUN) $(SIM_FLAGS) -f $(TWINS_DIR)/files_codes.f \
	  --top tb --seed 1 +seed=1 > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS formal_twin_codes" run.log

test-formal_twin_dma:
	@mkdir -p $(TWINS_BUILD)/dma
	cd $(TWINS_BUILD)/dma && $(SIM_RUN) $(SIM_FLAGS) -f $(TWINS_DIR)/files_dma.f \
	  --top tb --seed 1 +seed=1 > run.log 2>&1; status=$$?; cat run.log; \
	  test $$status -eq 0 && grep -q "^PASS formal_twin_dma" run.log

# the same testbenches built and run by Verilator with assertions on
TWINS_VL := $(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint \
  -Wno-style --top-module tb

test-formal_twin_verilator:
	@mkdir -p $(TWINS_BUILD)/vl_jobq $(TWINS_BUILD)/vl_jobq_progress $(TWINS_BUILD)/vl_keys $(TWINS_BUILD)/vl_codes \
	  $(TWINS_BUILD)/vl_dma
	$(TWINS_VL) -f $(TWINS_DIR)/files_jobq.f --Mdir $(TWINS_BUILD)/vl_jobq -o tb
	$(TWINS_BUILD)/vl_jobq/tb +seed=1
	$(TWINS_VL) -GFAIR=1 -f $(TWINS_DIR)/files_jobq.f --Mdir $(TWINS_BUILD)/vl_jobq_progress -o tb
	$(TWINS_BUILD)/vl_jobq_progress/tb +seed=1
	$(TWINS_VL) -f $(TWINS_DIR)/files_keys.f --Mdir $(TWINS_BUILD)/vl_keys -o tb
	$(TWINS_BUILD)/vl_keys/tb +seed=1
	$(TWINS_VL) -f $(TWINS_DIR)/files_codes.f --Mdir $(TWINS_BUILD)/vl_codes -o tb
	$(TWINS_BUILD)/vl_codes/tb +seed=1 > $(TWINS_BUILD)/vl_codes/run.log 2>&1; status=$$?; \
	  cat $(TWINS_BUILD)/vl_codes/run.log; test $$status -eq 0 && grep -q "^PASS formal_twin_codes" $(TWINS_BUILD)/vl_codes/run.log
	$(TWINS_VL) -f $(TWINS_DIR)/files_dma.f --Mdir $(TWINS_BUILD)/vl_dma -o tb
	$(TWINS_BUILD)/vl_dma/tb +seed=1 > $(TWINS_BUILD)/vl_dma/run.log 2>&1; status=$$?; \
	  cat $(TWINS_BUILD)/vl_dma/run.log; test $$status -eq 0 && grep -q "^PASS formal_twin_dma" $(TWINS_BUILD)/vl_dma/run.log
