DMA_DIR   := $(CEL_ROOT)/dv/unit/dma
DMA_BUILD := $(BUILD)/dma
DMA_CASES := random outstanding errors abort protocol isolation reset buffer slice wready stray_slice stall \
             stall_request stall_edge stray_pad

TESTS += $(addprefix dma_,$(DMA_CASES)) dma_random_seed2 dma_abort_seed2 dma_verilator

define DMA_RULE
.PHONY: test-dma_$(1)
test-dma_$(1):
	@mkdir -p $(DMA_BUILD)/$(1)
	cd $(DMA_BUILD)/$(1) && $(SIM_RUN) $(SIM_FLAGS) -f $(DMA_DIR)/files.f --top tb --seed $(3) +test=$(2) +seed=$(3)
endef

$(foreach c,$(DMA_CASES),$(eval $(call DMA_RULE,$(c),$(c),1)))
$(eval $(call DMA_RULE,random_seed2,random,2))
$(eval $(call DMA_RULE,abort_seed2,abort,2))

# the same testbench built and run by Verilator with assertions on, unoptimised
# because the runs are short and the C++ build dominates
.PHONY: test-dma_verilator
test-dma_verilator:
	@mkdir -p $(DMA_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O0 \
	  --top-module tb -f $(DMA_DIR)/files.f --Mdir $(DMA_BUILD)/verilator -o tb_dma
	$(DMA_BUILD)/verilator/tb_dma +test=random +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=abort +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=protocol +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=buffer +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=slice +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=wready +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=stray_slice +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=stall +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=stall_request +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=stall_edge +seed=1
	$(DMA_BUILD)/verilator/tb_dma +test=stray_pad +seed=1
