COV_BUILD := $(BUILD)/coverage
COV_DAT   := $(COV_BUILD)/dat
COV_LOG   := $(COV_BUILD)/logs
COV_KNOWN := $(shell sed -e '/^[[:space:]]*$$/d' -e '/^\#/d' -e 's/[[:space:]].*//' $(CEL_ROOT)/dv/known_issues.txt)

# TOP-LEVEL AND FAULT TESTS
# Each top-level and fault test runs once, in make test, in the harness built
# with line and branch points and the covergroups of cel_cover.sv, which binds
# itself into cel_top_tb. Its exit status is the test's result, and a run that
# passes leaves its data in $(COV_DAT) for make coverage to merge. A run that
# fails leaves none, so make coverage runs it again and fails on it. This
# harness runs the top-level tests in about half the CPU time of the
# simulator's build (top_r4_shake_busy_large_r took 103 s against 245 s), so
# the SHAKE-busy tests of the large sets run here too. The large-set SIGN
# tests of make test-release run in the simulator's build and leave no data.
# TEST_BUILD=fast runs every test in the fast harnesses and leaves no data, as
# the mutant copies do.
TEST_BUILD   ?= coverage
# plusargs added to every top-level and fault test run (the mutant runs give
# +stop_on_error and +max_cycles=N)
TEST_ARGS    ?=
COV_TOP      := $(COV_BUILD)/top/Vcel_top_tb
COV_TOP_SKIP := $(RELEASE_TESTS) $(JOB_END_EXTRA)
COV_TOP_ALL  := $(filter-out $(COV_TOP_SKIP),$(TOP_TESTS) $(TOP_SEEDED))
COV_TOP_RUN  := $(filter-out $(COV_KNOWN),$(COV_TOP_ALL))
COV_COVER_SV := $(TOP_DIR)/cel_cover.sv
# -O2 (with -O1 for the slow path) ran the fault tests 1.5 times as fast, but
# took the fault harness's build from 2 to 21 minutes on two cores, and every
# instrumented test waits for that build, so the harness stays at -O1.
COV_OPT       ?= OPT_FAST=-O1 OPT_SLOW=-O0
# split the generated C++ so the compile runs on every job slot
COV_TOP_VFLAGS = --coverage-line --coverage-user --output-split 20000 --build-jobs $(JOBS) \
                 -MAKEFLAGS "VM_PARALLEL_BUILDS=1 $(COV_OPT)"

$(COV_TOP): $(TOP_DEPS) $(COV_COVER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VFLAGS) $(COV_TOP_VFLAGS) $(COV_COVER_SV) -Mdir $(@D) > $(@D)/build.log 2>&1 || \
	  (tail -30 $(@D)/build.log; exit 1)

# The fault build with the same points, so the upsets of the directed fault
# tests reach the fault paths and the fault cover points. The slow-bus test
# waits out read latencies of 70,000 cycles, which the instrumented build
# does not finish inside the test's wall-clock limit.
COV_FAULT      := $(COV_BUILD)/fault/Vcel_top_tb
COV_FAULT_SKIP := fault_slow_bus_verify
COV_FAULT_ALL  := $(filter-out $(COV_FAULT_SKIP),$(FAULT_TESTS))
COV_FAULT_RUN  := $(filter-out $(COV_KNOWN),$(COV_FAULT_ALL))

$(COV_FAULT): $(FAULT_DEPS) $(COV_COVER_SV)
	@mkdir -p $(@D)
	$(VERILATOR) $(filter-out --assert,$(TOP_VFLAGS)) --vpi --public-flat-rw \
	  -CFLAGS "-DCEL_FAULT_BUILD -I$(CEL_ROOT)/dv/fault" $(FAULT_CPP) $(COV_TOP_VFLAGS) $(COV_COVER_SV) \
	  -Mdir $(@D) > $(@D)/build.log 2>&1 || (tail -30 $(@D)/build.log; exit 1)

# parallel tests wait while one of them builds an instrumented harness
.PHONY: cov-build-top cov-build-fault
cov-build-top cov-build-fault: cov-build-%:
	@mkdir -p $(COV_BUILD)
	flock $(COV_BUILD)/build-$*.lock $(MAKE) --no-print-directory -C $(CEL_ROOT) $(COV_BUILD)/$*/Vcel_top_tb

# $(call cov_test_run,harness folder,test,seed,run name): old data goes first,
# and only a passing run's data is kept
cov_test_run = mkdir -p $(COV_DAT) && rm -f $(COV_DAT)/$(4).dat && cd $(1) && \
  ./Vcel_top_tb +test=$(2) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3) $(TEST_ARGS) \
  +verilator+coverage+file+$(COV_DAT)/$(4).dat.part && mv $(COV_DAT)/$(4).dat.part $(COV_DAT)/$(4).dat || \
  { rm -f $(COV_DAT)/$(4).dat.part; exit 1; }

# $(call top_test_rule,run name,test,seed): make test-NAME, and the data
# make coverage asks for when make test has not left it
define top_test_rule
.PHONY: test-$(1)
ifneq ($(filter $(1),$(COV_TOP_ALL)),)
ifeq ($(TEST_BUILD),coverage)
test-$(1): cov-build-top
	$$(call cov_test_run,$(COV_BUILD)/top,$(2),$(3),$(1))
else
test-$(1): top-build
	$(TOP_SIM) +test=$(2) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3) $$(TEST_ARGS)
endif
$(COV_DAT)/$(1).dat: $(COV_TOP)
	@mkdir -p $(COV_LOG)
	($$(call cov_test_run,$(COV_BUILD)/top,$(2),$(3),$(1))) > $(COV_LOG)/$(1).log 2>&1 || \
	  { tail -20 $(COV_LOG)/$(1).log; exit 1; }
else
test-$(1): top-build
	$(TOP_SIM) +test=$(2) +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3) $$(TEST_ARGS)
endif
endef
$(foreach t,$(TOP_TESTS),$(eval $(call top_test_rule,$(t),$(t),$$(TOP_SEED))))
$(foreach s,2 3,$(eval $(call top_test_rule,top_verify_random_seed$(s),top_verify_random,$(s))))

# $(call fault_test_rule,test)
define fault_test_rule
.PHONY: test-$(1)
ifneq ($(filter $(1),$(COV_FAULT_ALL)),)
ifeq ($(TEST_BUILD),coverage)
test-$(1): cov-build-fault
	$$(call cov_test_run,$(COV_BUILD)/fault,$(1),$$(TOP_SEED),$(1))
else
test-$(1): fault-build
	$(FAULT_SIM) +test=$(1) $$(TOP_RUN_ARGS) $$(TEST_ARGS)
endif
$(COV_DAT)/$(1).dat: $(COV_FAULT)
	@mkdir -p $(COV_LOG)
	($$(call cov_test_run,$(COV_BUILD)/fault,$(1),$$(TOP_SEED),$(1))) > $(COV_LOG)/$(1).log 2>&1 || \
	  { tail -20 $(COV_LOG)/$(1).log; exit 1; }
else
test-$(1): fault-build
	$(FAULT_SIM) +test=$(1) $$(TOP_RUN_ARGS) $$(TEST_ARGS)
endif
endef
$(foreach t,$(FAULT_TESTS),$(eval $(call fault_test_rule,$(t))))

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
COV_UNIT_RUNS += $(1):$(2)
endef

COV_UNIT_DATS :=
COV_UNIT_RUNS :=

ifeq ($(filter arith_verilator,$(COV_KNOWN)),)
$(eval $(call cov_unit_rule,arith,--timescale 1ns/1ps --top-module tb_arith -GLANES=8 $(ARITH_SRC),\
  $(ARITH_DV)/tb_arith.sv $(wildcard $(ARITH_DV)/*.svh $(CEL_ROOT)/rtl/cel_arith*.sv $(CEL_ROOT)/rtl/cel_mat*.sv)))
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
COV_DATS    := $(addprefix $(COV_DAT)/,$(addsuffix .dat,$(COV_TOP_RUN) $(COV_FAULT_RUN))) $(COV_UNIT_DATS)
COV_SUMMARY := python3 $(CEL_ROOT)/dv/coverage_summary.py --root $(CEL_ROOT) \
               --waivers $(CEL_ROOT)/dv/coverage_waivers.txt

# The runs go on after one fails, so the report shows every figure; a run
# that leaves no data fails the target.
.PHONY: coverage coverage-data coverage-clean coverage-waivers
coverage:
	@$(MAKE) --no-print-directory -k -j $(JOBS) coverage-data; \
	$(COV_SUMMARY) --out $(COV_BUILD) $(COV_DATS)

# the line exclusions against the RTL, without coverage data; make lint runs it
coverage-waivers:
	$(COV_SUMMARY) --check-waivers

coverage-data: $(COV_DATS)

coverage-clean:
	rm -rf $(COV_DAT) $(COV_LOG)
