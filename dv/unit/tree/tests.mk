TREE_DIR    := $(CEL_ROOT)/dv/unit/tree
TREE_BUILD  := $(BUILD)/tree
TREE_SRCS   := -f $(CEL_ROOT)/rtl/cel_tree.f $(CEL_ROOT)/dv/sram/cel_sram_models.sv $(TREE_DIR)/tb_tree.sv $(TREE_DIR)/tree_ref.c
TREE_CRYPTO := $(basename $(shell $(CC) -print-file-name=libcrypto.so))
TREE_SUITES := small fast large large_fast corrupt parity sign_small sign_large sign_faults sign_meet

TESTS += $(addprefix tree_,$(TREE_SUITES)) tree_verilator

define TREE_SIM_RULE
.PHONY: test-tree_$(1)
test-tree_$(1):
	@mkdir -p $(TREE_BUILD)/$(1)
	cd $(TREE_BUILD)/$(1) && $(SIM_RUN) $(SIM_FLAGS) $(TREE_SRCS) $(call SIM_DPI_LIB,$(TREE_CRYPTO)) --top tb --seed $(2) +suite=$(1) +seed=$(2)
endef
$(eval $(call TREE_SIM_RULE,small,1))
$(eval $(call TREE_SIM_RULE,fast,2))
$(eval $(call TREE_SIM_RULE,large,3))
$(eval $(call TREE_SIM_RULE,large_fast,4))
$(eval $(call TREE_SIM_RULE,corrupt,5))
$(eval $(call TREE_SIM_RULE,parity,6))
$(eval $(call TREE_SIM_RULE,sign_small,7))
$(eval $(call TREE_SIM_RULE,sign_large,8))
$(eval $(call TREE_SIM_RULE,sign_faults,9))
$(eval $(call TREE_SIM_RULE,sign_meet,11))

# The same testbench with two paths: rounds on the core of their path, core 1 ahead of core 0,
# and the fast-forward registers and holding storage (suite hold)
TREE_PATHS2_SUITES := small fast corrupt sign_small sign_faults hold sign_split

TESTS += $(addprefix tree_paths2_,$(TREE_PATHS2_SUITES))

define TREE_PATHS2_RULE
.PHONY: test-tree_paths2_$(1)
test-tree_paths2_$(1):
	@mkdir -p $(TREE_BUILD)/paths2_$(1)
	cd $(TREE_BUILD)/paths2_$(1) && $(SIM_RUN) $(SIM_FLAGS) $(call SIM_PARAM,PATHS=2) $(TREE_SRCS) $(call SIM_DPI_LIB,$(TREE_CRYPTO)) --top tb --seed $(2) +suite=$(1) +seed=$(2)
endef
$(eval $(call TREE_PATHS2_RULE,small,21))
$(eval $(call TREE_PATHS2_RULE,fast,22))
$(eval $(call TREE_PATHS2_RULE,corrupt,25))
$(eval $(call TREE_PATHS2_RULE,sign_small,27))
$(eval $(call TREE_PATHS2_RULE,sign_faults,29))
$(eval $(call TREE_PATHS2_RULE,hold,30))
$(eval $(call TREE_PATHS2_RULE,sign_split,31))

.PHONY: test-tree_verilator
test-tree_verilator:
	@mkdir -p $(TREE_BUILD)/verilator
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  --build-jobs 2 --Mdir $(TREE_BUILD)/verilator $(TREE_SRCS) -LDFLAGS -lcrypto --top-module tb -o Vtb
	$(TREE_BUILD)/verilator/Vtb +suite=small +seed=1
	$(TREE_BUILD)/verilator/Vtb +suite=fast +seed=2
	$(TREE_BUILD)/verilator/Vtb +suite=corrupt +seed=5
	$(TREE_BUILD)/verilator/Vtb +suite=parity +seed=6
	$(TREE_BUILD)/verilator/Vtb +suite=sign_small +seed=7
	$(TREE_BUILD)/verilator/Vtb +suite=sign_faults_quick +seed=9
	$(TREE_BUILD)/verilator/Vtb +suite=sign_meet +seed=11

TESTS += tree_paths2_verilator

.PHONY: test-tree_paths2_verilator
test-tree_paths2_verilator:
	@mkdir -p $(TREE_BUILD)/paths2_verilator
	$(VERILATOR) --binary --timing --assert --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
	  --build-jobs 2 --Mdir $(TREE_BUILD)/paths2_verilator $(TREE_SRCS) -LDFLAGS -lcrypto --top-module tb \
	  -GPATHS=2 -o Vtb
	$(TREE_BUILD)/paths2_verilator/Vtb +suite=small +seed=21
	$(TREE_BUILD)/paths2_verilator/Vtb +suite=sign_small +seed=27
	$(TREE_BUILD)/paths2_verilator/Vtb +suite=hold +seed=30
	$(TREE_BUILD)/paths2_verilator/Vtb +suite=sign_split +seed=31

# Sign-side builds against the SHAKE core, with cycle counts
TREE_SHAKE_SRCS := -f $(CEL_ROOT)/rtl/cel_tree.f $(CEL_ROOT)/dv/sram/cel_sram_models.sv \
  $(addprefix $(CEL_ROOT)/rtl/,prim/cel_par_check.sv cel_shake_pkg.sv cel_shake_round.sv \
  cel_shake_core.sv cel_shake_absorb.sv cel_shake_squeeze.sv cel_shake_ctx.sv cel_shake_ctrl.sv cel_shake.sv) \
  $(TREE_DIR)/tb_tree_shake.sv $(TREE_DIR)/tree_ref.c

TESTS += tree_shake tree_shake_paths2

.PHONY: test-tree_shake
test-tree_shake:
	@mkdir -p $(TREE_BUILD)/shake
	cd $(TREE_BUILD)/shake && $(SIM_RUN) $(SIM_FLAGS) $(TREE_SHAKE_SRCS) $(call SIM_DPI_LIB,$(TREE_CRYPTO)) --top tb_shake --seed 10

# the same with two paths, SeedLeaves on both cores
.PHONY: test-tree_shake_paths2
test-tree_shake_paths2:
	@mkdir -p $(TREE_BUILD)/shake_paths2
	cd $(TREE_BUILD)/shake_paths2 && $(SIM_RUN) $(SIM_FLAGS) $(call SIM_PARAM,PATHS=2) $(TREE_SHAKE_SRCS) \
	  $(call SIM_DPI_LIB,$(TREE_CRYPTO)) --top tb_shake --seed 10
