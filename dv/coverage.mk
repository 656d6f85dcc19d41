COV_BUILD := $(BUILD)/coverage
COV_DAT   := $(COV_BUILD)/dat
COV_LOG   := $(COV_BUILD)/logs
COV_KNOWN := $(shell sed -e '/^[[:space:]]*$$/d' -e '/^\#/d' -e 's/[[:space:]].*//' $(CEL_ROOT)/dv/known_issues.txt)

# TOP-LEVEL HARNESS
# The harness with line and branch points and the covergroups of cel_cover.sv,
# which binds itself into cel_top_tb. The large sets take ten minutes or more
# each and stay out; the small sets run the same programs.
COV_TOP      := $(COV_BUILD)/top/Vcel_top_tb
COV_TOP_SKIP := top_r3_sign_large_r top_sign_large_g top_r4_shake_busy_large_r top_r5_shake_busy_large_g
COV_TOP_ALL  := $(filter-out $(COV_TOP_SKIP),$(TOP_TESTS) top_verify_random_seed2 top_verify_random_seed3)
COV_TOP_RUN  := $(filter-out $(COV_KNOWN),$(COV_TOP_ALL))
COV_COVER_SV := $(TOP_DIR)/cel_cover.sv
# split the generated C++ so the compile runs on every job slot
COV_TOP_VFLAGS = --coverage-line --coverage-user --output-split 20000 --build-jobs $(JOBS) \
                 -MAKEFLAGS "VM_PARALLEL_BUILDS=1 OPT_FAST=-O1 OPT_SLOW=-O0"

$(COV_TOP): $(TOP_DEPS) $(COV_COVER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(COV_TOP_VFLAGS) $(COV_COVER_SV) -Mdir $(@D) > $(@D)/build.log 2>&1 || \
	  (tail -30 $(@D)/build.log; exit 1)

# $(call cov_top_rule,run name,test,seed)
define cov_top_rule
$(COV_DAT)/$(1).dat: $(COV_TOP)
	@mkdir -p $(COV_DAT) $(COV_LOG)
	cd $(COV_BUILD)/top && ./Vcel_top_tb +test=$(2) +seed=$(strip $(3)) +verilator+rand+reset+2 +verilator+seed+$(strip $(3)) \
	  +verilator+coverage+file+$$@.part > $(COV_LOG)/$(1).log 2>&1 && mv $$@.part $$@ || \
	  { tail -20 $(COV_LOG)/$(1).log; rm -f $$@.part; exit 1; }
endef
COV_SEEDED = $(filter top_verify_random_seed%,$(1))
$(foreach t,$(COV_TOP_RUN),$(eval $(call cov_top_rule,$(t),$(if $(call COV_SEEDED,$(t)),top_verify_random,$(t)),\
  $(if $(call COV_SEEDED,$(t)),$(patsubst top_verify_random_seed%,%,$(t)),1))))

# FAULT HARNESS
# The fault build with the same points, so the upsets of the directed fault
# tests reach the fault paths and the fault cover points. The slow-bus test
# waits out read latencies of 70,000 cycles, which the instrumented build
# does not finish inside the test's wall-clock limit.
COV_FAULT      := $(COV_BUILD)/fault/Vcel_top_tb
COV_FAULT_SKIP := fault_slow_bus_verify
COV_FAULT_RUN  := $(filter-out $(COV_KNOWN) $(COV_FAULT_SKIP),$(FAULT_TESTS))

$(COV_FAULT): $(FAULT_DEPS) $(COV_COVER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(filter-out --assert,$(TOP_VFLAGS)) --vpi --public-flat-rw \
	  -CFLAGS "-DCEL_FAULT_BUILD -I$(CEL_ROOT)/dv/fault" $(FAULT_CPP) $(COV_TOP_VFLAGS) $(COV_COVER_SV) \
	  -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# $(call cov_fault_rule,test)
define cov_fault_rule
$(COV_DAT)/$(1).dat: $(COV_FAULT)
	@mkdir -p $(COV_DAT) $(COV_LOG)
	cd $(COV_BUILD)/fault && ./Vcel_top_tb +test=$(1) +seed=1 +verilator+rand+reset+2 +verilator+seed+1 \
	  +verilator+coverage+file+$$@.part > $(COV_LOG)/$(1).log 2>&1 && mv $$@.part $$@ || \
	  { tail -20 $(COV_LOG)/$(1).log; rm -f $$@.part; exit 1; }
endef
$(foreach t,$(COV_FAULT_RUN),$(eval $(call cov_fault_rule,$(t))))

# UNIT TESTBENCHES
# The units' own Verilator builds with line and branch points added, from their file lists.
COV_VL := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --coverage-line -o Vtb \
          -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# $(call cov_unit_rule,bench,Verilator arguments,dependencies)
define cov_unit_rule
$(COV_BUILD)/$(1)/Vtb: $(3)
	@mkdir -p $$(@D)
	$(VERILATOR) $(COV_VL) $(2) -Mdir $$(@D) > $$(@D)/build.log 2>&1 || (tail -30 $$(@D)/build.log; exit 1)
endef

# $(call cov_run_rule,bench,run name,plusargs,line the log must hold or empty)
define cov_run_rule
$(COV_DAT)/$(1)_$(2).dat: $(COV_BUILD)/$(1)/Vtb
	@mkdir -p $(COV_DAT) $(COV_LOG)
	cd $(COV_BUILD)/$(1) && ./Vtb $(3) +verilator+coverage+file+$$@.part > $(COV_LOG)/$(1)_$(2).log 2>&1 \
	  $(if $(4),&& grep -q "$(4)" $(COV_LOG)/$(1)_$(2).log) && mv $$@.part $$@ || \
	  { tail -20 $(COV_LOG)/$(1)_$(2).log; rm -f $$@.part; exit 1; }
COV_UNIT_DATS += $(COV_DAT)/$(1)_$(2).dat
endef

COV_UNIT_DATS :=

ifeq ($(filter arith_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,arith,--timescale 1ns/1ps --top-module tb_arith -GLANES=8 $(ARITH_SRC),\
  $(ARITH_DV)/tb_arith.sv $(wildcard $(ARITH_DV)/*.svh $(CEL_ROOT)/rtl/cel_arith*.sv) $(CEL_ROOT)/rtl/cel_mat.sv))
$(eval $(call cov_run_rule,arith,short,+test=short +seed=$(ARITH_SEED),))
endif

ifeq ($(filter csr_regs_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,csr,--timescale 1ns/1ps --top-module tb -f $(CEL_ROOT)/rtl/cel_csr.f $(CSR_DIR)/tb_csr.sv,$(CSR_DEPS)))
$(eval $(call cov_run_rule,csr,regs,+verilator+seed+1,^PASS tb_csr))
endif

ifeq ($(filter dma_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,dma,--timescale 1ns/1ps --top-module tb -f $(DMA_DIR)/files.f,\
  $(wildcard $(DMA_DIR)/*.sv $(DMA_DIR)/files.f $(CEL_ROOT)/rtl/cel_dma*.sv)))
$(foreach c,random abort protocol buffer,$(eval $(call cov_run_rule,dma,$(c),+test=$(c) +seed=1,)))
endif

ifeq ($(filter jobq_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,jobq,--timescale 1ns/1ps -GPREFETCH=4 --top-module tb -f $(JOBQ_DIR)/files.f,\
  $(wildcard $(JOBQ_DIR)/*.sv $(JOBQ_DIR)/files.f $(CEL_ROOT)/rtl/cel_jobq*.sv)))
$(foreach c,ring cpl_error reset stray upset,$(eval $(call cov_run_rule,jobq,$(c),+test=$(c) +seed=1,)))
endif

$(foreach b,secded fifo ram,$(if $(filter prim_$(b)_verilator,$(COV_KNOWN)),,\
  $(eval $(call cov_unit_rule,prim_$(b),--timescale 1ns/1ps --top-module tb $(PRIM_$(shell echo $(b) | tr a-z A-Z)_FILES),\
    $(PRIM_DIR)/tb_$(b).sv $(wildcard $(PRIM_RTL)/*.sv)))\
  $(eval $(call cov_run_rule,prim_$(b),run,+verilator+seed+3,^PASS prim_$(b)))))

ifeq ($(filter sample_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,sample,--timescale 1ns/1ps -f $(SAMPLE_FILES) --top-module tb_sample,$(SAMPLE_DEPS)))
$(eval $(call cov_run_rule,sample,all,+verilator+seed+7 +test=all,^PASS all))
endif

ifeq ($(filter shake_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,shake,-LDFLAGS -lcrypto --top-module tb_shake -GKECCAK_ROUNDS=2 $(SHAKE_SRC) $(SHAKE_DV)/shake_ref.c,\
  $(SHAKE_DV)/tb_shake.sv $(SHAKE_DV)/shake_ref.c $(wildcard $(CEL_ROOT)/rtl/cel_shake*.sv)))
$(foreach c,short fault,$(eval $(call cov_run_rule,shake,$(c),+test=$(c) +seed=$(SHAKE_SEED),)))
endif

ifeq ($(filter shake_verilator_r1,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,shake_r1,-LDFLAGS -lcrypto --top-module tb_shake -GKECCAK_ROUNDS=1 $(SHAKE_SRC) $(SHAKE_DV)/shake_ref.c,\
  $(SHAKE_DV)/tb_shake.sv $(SHAKE_DV)/shake_ref.c $(wildcard $(CEL_ROOT)/rtl/cel_shake*.sv)))
$(eval $(call cov_run_rule,shake_r1,short,+test=short +seed=$(SHAKE_SEED),))
endif

ifeq ($(filter tree_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,tree,--timescale 1ns/1ps -LDFLAGS -lcrypto --top-module tb $(TREE_SRCS),\
  $(wildcard $(TREE_DIR)/*.sv $(TREE_DIR)/*.c $(CEL_ROOT)/rtl/cel_tree*.sv)))
$(eval $(call cov_run_rule,tree,small,+suite=small +seed=1,))
$(eval $(call cov_run_rule,tree,fast,+suite=fast +seed=2,))
$(eval $(call cov_run_rule,tree,corrupt,+suite=corrupt +seed=5,))
$(eval $(call cov_run_rule,tree,parity,+suite=parity +seed=6,))
$(eval $(call cov_run_rule,tree,sign_small,+suite=sign_small +seed=7,))
$(eval $(call cov_run_rule,tree,sign_faults_quick,+suite=sign_faults_quick +seed=9,))
endif

# MERGE AND REPORT
COV_DATS := $(addprefix $(COV_DAT)/,$(addsuffix .dat,$(COV_TOP_RUN) $(COV_FAULT_RUN))) $(COV_UNIT_DATS)

# The runs go on after one fails, so the report shows every figure; a run
# that leaves no data fails the target.
.PHONY: coverage coverage-data coverage-clean
coverage:
	@$(MAKE) --no-print-directory -k -j $(JOBS) coverage-data; \
	python3 $(CEL_ROOT)/dv/coverage_summary.py --root $(CEL_ROOT) --out $(COV_BUILD) \
	  --waivers $(CEL_ROOT)/dv/coverage_waivers.txt $(COV_DATS)

coverage-data: $(COV_DATS)

coverage-clean:
	rm -rf $(COV_DAT) $(COV_LOG)
