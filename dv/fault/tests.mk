# FAULT CAMPAIGN
# Single-bit upsets on the fault harness (dv/top/tests_faults.mk builds it).
FAULT_JOB   ?= sign
FAULT_SET   ?= tiny-r-t128
FAULT_SIG   ?= valid
FAULT_COUNT ?= 2000
FAULT_SEED  ?= 1
FAULT_SLICE ?= 40
# FAULT_RESUME=1 keeps the rows an interrupted campaign of the same draw wrote;
# FAULT_FIRST=N runs only the first N upsets of the draw; FAULT_FRESH=1 starts
# every upset in a process of its own instead of a fork of one run
FAULT_RESUME ?=
FAULT_FIRST  ?=
FAULT_FRESH  ?=
# FAULT_PATHS=2 runs the campaign in the fault harness of the two-path build,
# with the Keccak group drawn over both cores
FAULT_PATHS  ?= 1
FAULT_DRAW     = python3 $(CEL_ROOT)/dv/fault/campaign.py --jobs $(JOBS) --count $(FAULT_COUNT) --seed $(FAULT_SEED)
FAULT_CAMPAIGN = $(FAULT_DRAW) --sim $(FAULT_SIM)

# TWO-PATH FAULT HARNESS
# The fault harness built again in a folder of its own, with PATHS = 2 given
# to the simulator's build.
FAULT_PATHS2_BUILD = $(BUILD)/fault-paths2
FAULT_PATHS2_SIM   = $(FAULT_PATHS2_BUILD)/fault/sim/Vcel_top_tb
.PHONY: fault-build-paths2
fault-build-paths2:
	@mkdir -p $(FAULT_PATHS2_BUILD)
	$(MAKE) --no-print-directory -C $(CEL_ROOT) BUILD=$(FAULT_PATHS2_BUILD) SIM_VERILATE='$(SIM_VERILATE) -GPATHS=2' \
	  fault-build

ifeq ($(FAULT_PATHS),2)
FAULT_HARNESS   := fault-build-paths2
FAULT_RUN_SIM    = $(FAULT_PATHS2_SIM)
FAULT_RUN_SUFFIX := -paths2
else ifeq ($(FAULT_PATHS),1)
FAULT_HARNESS   := fault-build
FAULT_RUN_SIM    = $(FAULT_SIM)
FAULT_RUN_SUFFIX :=
else
$(error FAULT_PATHS is 1 or 2, not $(FAULT_PATHS))
endif

# the whole campaign, against the 99.5% target
.PHONY: fault-campaign fault-one
fault-campaign: $(FAULT_HARNESS)
	$(FAULT_DRAW) --sim $(FAULT_RUN_SIM) --paths $(FAULT_PATHS) --job $(FAULT_JOB) --set $(FAULT_SET) \
	  --sig $(FAULT_SIG) --out $(BUILD)/fault/campaign-$(FAULT_JOB)-$(FAULT_SET)$(FAULT_RUN_SUFFIX).csv \
	  $(if $(FAULT_RESUME),--resume) $(if $(FAULT_FIRST),--first $(FAULT_FIRST)) $(if $(FAULT_FRESH),--fresh)

# one upset again: make fault-one TARGET=<name> WORD=<word or -1> BIT=<bit> CYCLE=<cycles after the doorbell>
WORD ?= -1
fault-one: $(FAULT_HARNESS)
	$(FAULT_RUN_SIM) +test=fault_upset +job=$(FAULT_JOB) +set=$(FAULT_SET) +sig=$(FAULT_SIG) +target=$(TARGET) \
	  +word=$(WORD) +bit=$(BIT) +cycle=$(CYCLE) +seed=1 +verilator+rand+reset+2 +verilator+seed+1

# CI runs the first upsets of each fixed draw; a slice passes with no escape
FAULT_SLICES := fault_slice_sign fault_slice_keygen fault_slice_verify
TESTS += $(FAULT_SLICES)
.PHONY: $(addprefix test-,$(FAULT_SLICES))
test-fault_slice_sign: fault-build
	$(FAULT_CAMPAIGN) --first $(FAULT_SLICE) --job sign --set tiny-r-t128 --logs $(BUILD)/fault/slice-sign.logs
test-fault_slice_keygen: fault-build
	$(FAULT_CAMPAIGN) --first $(FAULT_SLICE) --job keygen --set tiny-g-f128 --logs $(BUILD)/fault/slice-keygen.logs
test-fault_slice_verify: fault-build
	$(FAULT_CAMPAIGN) --first $(FAULT_SLICE) --job verify --set tiny-r-t128 --sig invalid \
	  --logs $(BUILD)/fault/slice-verify.logs
