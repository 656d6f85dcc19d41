SHAKE_DV    := $(CEL_ROOT)/dv/unit/shake
SHAKE_BUILD := $(BUILD)/shake
SHAKE_REF   := $(SHAKE_BUILD)/libshake_ref
SHAKE_SRC   := -f $(CEL_ROOT)/rtl/cel_shake.f $(SHAKE_DV)/tb_shake.sv
SHAKE_SEED  ?= 1

$(SHAKE_REF).so: $(SHAKE_DV)/shake_ref.c
	@mkdir -p $(SHAKE_BUILD)
	$(CC) -O2 -fPIC -shared -o $@ $< -lcrypto

# $(call shake_sim,test,rounds)
shake_sim = mkdir -p $(SHAKE_BUILD)/$(1) && cd $(SHAKE_BUILD)/$(1) && \
  $(SIM_RUN) $(SIM_FLAGS) $(SHAKE_SRC) $(call SIM_DPI_LIB,$(SHAKE_REF)) \
  -G KECCAK_ROUNDS=$(2) --top tb_shake --seed $(SHAKE_SEED) +test=$(1) +seed=$(SHAKE_SEED)

TESTS += shake_basic shake_contexts shake_abort shake_fault shake_upsets shake_empty shake_r1 shake_verilator \
         shake_verilator_r1

.PHONY: test-shake_basic test-shake_contexts test-shake_abort test-shake_fault test-shake_upsets \
        test-shake_empty \
        test-shake_r1 \
        test-shake_verilator test-shake_verilator_r1

test-shake_basic: $(SHAKE_REF).so
	$(call shake_sim,basic,2)

test-shake_contexts: $(SHAKE_REF).so
	$(call shake_sim,contexts,2)

test-shake_abort: $(SHAKE_REF).so
	$(call shake_sim,abort,2)

test-shake_fault: $(SHAKE_REF).so
	$(call shake_sim,fault,2)

test-shake_upsets: $(SHAKE_REF).so
	$(call shake_sim,upsets,2)

test-shake_empty: $(SHAKE_REF).so
	$(call shake_sim,empty,2)

test-shake_r1: $(SHAKE_REF).so
	$(call shake_sim,r1,1)

# Verilator build of the same testbench, one binary per round count. The C++
# is compiled without optimization because the build dominates the run time.
SHAKE_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 4 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -LDFLAGS -lcrypto --top-module tb_shake

$(SHAKE_BUILD)/vl_r%/Vtb_shake: $(SHAKE_DV)/tb_shake.sv $(SHAKE_DV)/shake_ref.c \
    $(CEL_ROOT)/rtl/cel_shake.f $(wildcard $(CEL_ROOT)/rtl/cel_shake*.sv)
	@mkdir -p $(SHAKE_BUILD)/vl_r$*
	$(VERILATOR) $(SHAKE_VL_FLAGS) -GKECCAK_ROUNDS=$* $(SHAKE_SRC) $(SHAKE_DV)/shake_ref.c \
	  -Mdir $(SHAKE_BUILD)/vl_r$* -o Vtb_shake

test-shake_verilator: $(SHAKE_BUILD)/vl_r2/Vtb_shake
	cd $(SHAKE_BUILD)/vl_r2 && ./Vtb_shake +test=short +seed=$(SHAKE_SEED)
	cd $(SHAKE_BUILD)/vl_r2 && ./Vtb_shake +test=fault +seed=$(SHAKE_SEED)
	cd $(SHAKE_BUILD)/vl_r2 && ./Vtb_shake +test=upsets +seed=$(SHAKE_SEED)
	cd $(SHAKE_BUILD)/vl_r2 && ./Vtb_shake +test=empty +seed=$(SHAKE_SEED)

test-shake_verilator_r1: $(SHAKE_BUILD)/vl_r1/Vtb_shake
	cd $(SHAKE_BUILD)/vl_r1 && ./Vtb_shake +test=short +seed=$(SHAKE_SEED)
