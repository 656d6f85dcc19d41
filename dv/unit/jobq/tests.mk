JOBQ_DIR   := $(CEL_ROOT)/dv/unit/jobq
JOBQ_BUILD := $(BUILD)/jobq
JOBQ_CASES := ring full coalescing cpl_error quiesce reset stray upset

TESTS += $(foreach p,2 4 8,$(addprefix jobq_p$(p)_,$(JOBQ_CASES))) jobq_verilator

define JOBQ_RULE
.PHONY: test-jobq_p$(1)_$(2)
test-jobq_p$(1)_$(2):
	@mkdir -p $(JOBQ_BUILD)/p$(1)_$(2)
	cd $(JOBQ_BUILD)/p$(1)_$(2) && $(SIM_RUN) $(SIM_FLAGS) $(call SIM_PARAM,PREFETCH=$(1)) -f $(JOBQ_DIR)/files.f \
	  --top tb --seed 1 +test=$(2) +seed=1
endef

$(foreach p,2 4 8,$(foreach c,$(JOBQ_CASES),$(eval $(call JOBQ_RULE,$(p),$(c)))))

# the same testbench built and run by Verilator with assertions on, unoptimised
# because the runs are short and the C++ build dominates
.PHONY: test-jobq_verilator
test-jobq_verilator:
	@mkdir -p $(JOBQ_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 \
	  -GPREFETCH=4 --top-module tb -f $(JOBQ_DIR)/files.f --Mdir $(JOBQ_BUILD)/verilator -o tb_jobq
	$(JOBQ_BUILD)/verilator/tb_jobq +test=ring +seed=1
	$(JOBQ_BUILD)/verilator/tb_jobq +test=cpl_error +seed=1
	$(JOBQ_BUILD)/verilator/tb_jobq +test=reset +seed=1
	$(JOBQ_BUILD)/verilator/tb_jobq +test=stray +seed=1
	$(JOBQ_BUILD)/verilator/tb_jobq +test=upset +seed=1
