ARITH_DV    := $(CEL_ROOT)/dv/unit/arith
ARITH_BUILD := $(BUILD)/arith
ARITH_SEED  ?= 1
ARITH_SRC   := -f $(CEL_ROOT)/rtl/cel_arith.f -f $(CEL_ROOT)/rtl/cel_mat.f \
  $(CEL_ROOT)/dv/sram/cel_sram_models.sv +incdir+$(ARITH_DV) $(ARITH_DV)/tb_arith.sv
ARITH_CASES := basic large edge r1 secded sign large_sign ep_first row_pairs
ARITH_LANES := 4 8 16

# $(call arith_sim,test,lanes,paths if two)
arith_sim = mkdir -p $(ARITH_BUILD)/$(1)_l$(2)$(if $(3),_p2) && cd $(ARITH_BUILD)/$(1)_l$(2)$(if $(3),_p2) && \
  $(SIM_RUN) $(SIM_FLAGS) $(ARITH_SRC) -G LANES=$(2) $(addprefix -G ,$(3)) --top tb_arith \
  --seed $(ARITH_SEED) +test=$(1) +seed=$(ARITH_SEED)

ARITH_TESTS := $(foreach c,$(ARITH_CASES),$(foreach l,$(ARITH_LANES),arith_$(c)_l$(l)))
TESTS += $(ARITH_TESTS) arith_unbuilt arith_verilator

.PHONY: $(addprefix test-,$(ARITH_TESTS)) test-arith_unbuilt test-arith_verilator

$(addprefix test-,$(ARITH_TESTS)): test-arith_%:
	$(call arith_sim,$(word 1,$(subst _l, ,$*)),$(word 2,$(subst _l, ,$*)))

test-arith_unbuilt:
	$(call arith_sim,unbuilt,8)

# Verilator build of the same testbench at the shipped lane count, running the cases on the small
# sets in one run (basic, secded, unbuilt, sign without its n = 255 set, ep_first on the tiny sets);
# the large and edge sets run in the simulator only
ARITH_VL_FLAGS := --binary --build-jobs 2 --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --top-module tb_arith -GLANES=8

$(ARITH_BUILD)/vl/Vtb_arith: $(ARITH_DV)/tb_arith.sv $(wildcard $(ARITH_DV)/*.svh) \
    $(CEL_ROOT)/rtl/cel_arith.f $(CEL_ROOT)/rtl/cel_mat.f $(wildcard $(CEL_ROOT)/rtl/cel_arith*.sv) \
    $(wildcard $(CEL_ROOT)/rtl/cel_mat*.sv)
	@mkdir -p $(ARITH_BUILD)/vl
	$(VERILATOR) $(ARITH_VL_FLAGS) -Mdir $(ARITH_BUILD)/vl $(ARITH_SRC)

test-arith_verilator: $(ARITH_BUILD)/vl/Vtb_arith
	cd $(ARITH_BUILD)/vl && ./Vtb_arith +test=short +seed=$(ARITH_SEED)

# Two CROSS-ID paths: round pairs on the small sets with the checks of the path state, and on
# the large sets with the back-to-back pair cycles
ARITH2_CASES := pairs large_pairs
ARITH2_TESTS := $(foreach c,$(ARITH2_CASES),$(foreach l,$(ARITH_LANES),arith2_$(c)_l$(l)))
TESTS += $(ARITH2_TESTS)

.PHONY: $(addprefix test-,$(ARITH2_TESTS))
$(addprefix test-,$(ARITH2_TESTS)): test-arith2_%:
	$(call arith_sim,$(word 1,$(subst _l, ,$*)),$(word 2,$(subst _l, ,$*)),PATHS=2)
