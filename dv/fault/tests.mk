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
FAULT_CAMPAIGN = python3 $(CEL_ROOT)/dv/fault/campaign.py --sim $(FAULT_SIM) --jobs $(JOBS) --count $(FAULT_COUNT) \
                 --seed $(FAULT_SEED)

# the whole campaign, against the 99.5% target
.PHONY: fault-campaign fault-one
fault-campaign: fault-build
	$(FAULT_CAMPAIGN) --job $(FAULT_JOB) --set $(FAULT_SET) --sig $(FAULT_SIG) \
	  --out $(BUILD)/fault/campaign-$(FAULT_JOB)-$(FAULT_SET).csv $(if $(FAULT_RESUME),--resume) \
	  $(if $(FAULT_FIRST),--first $(FAULT_FIRST)) $(if $(FAULT_FRESH),--fresh)

# one upset again: make fault-one TARGET=<name> WORD=<word or -1> BIT=<bit> CYCLE=<cycles after the doorbell>
WORD ?= -1
fault-one: fault-build
	$(FAULT_SIM) +test=fault_upset +job=$(FAULT_JOB) +set=$(FAULT_SET) +sig=$(FAULT_SIG) +target=$(TARGET) \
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
