# Synthesis at the slow corner of IHP SG13G2 with gatesyn.
#   make synth                    whole design (cel_top) and each unit alone, with a table of both
#   make synth-unit UNIT=cel_dma  one unit from rtl/<unit>.f
#   make elab-unit UNIT=cel_dma   structural checks of one unit
# Results and reports go to build/synth/<top>/.
# SYNTH_PARAMS="NAME=VALUE .." sets parameters of the top of every run here and in pnr.mk and equiv.mk. Such a
# configuration has folders of its own, build/synth/<top>.<NAME><VALUE>.. (names sorted, e.g. cel_top.PATHS2),
# so the folders of the default configuration are never written.

SYNTH_KIT      = $(PDK_ROOT)/ihp-sg13g2/libs.ref
SYNTH_CORNER   = slow_1p08V_125C
SYNTH_STD_LIB  = $(SYNTH_KIT)/sg13g2_stdcell/lib/sg13g2_stdcell_$(SYNTH_CORNER).lib
SYNTH_TECH_LEF = $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_tech.lef
SYNTH_CELL_LEF = $(SYNTH_KIT)/sg13g2_stdcell/lef/sg13g2_stdcell.lef

# macros that the RAM wrappers instantiate
SYNTH_MACROS    = $(sort $(shell grep -ho 'RM_IHPSG13_[A-Za-z0-9_]*' $(CEL_ROOT)/rtl/prim/*.sv))
SYNTH_MACRO_LIBS = $(foreach m,$(SYNTH_MACROS),$(SYNTH_KIT)/sg13g2_sram/lib/$(m)_$(SYNTH_CORNER).lib)
SYNTH_MACRO_LEFS = $(foreach m,$(SYNTH_MACROS),$(SYNTH_KIT)/sg13g2_sram/lef/$(m).lef)

# the same cells the layout platform bars
SYNTH_DONT_USE ?= sg13g2_lgcp_1 sg13g2_sighold sg13g2_slgcp_1 sg13g2_dfrbp_2
SYNTH_THREADS  ?= $(JOBS)
SYNTH_PATH_COUNT ?= 50
# largest array built from flops, as in the layout flow; RAM wrappers take the rest
SYNTH_MEMORY_MAX_BITS ?= 4096
SYNTH_SCRIPT   = $(CEL_ROOT)/tools/synth.tcl
SYNTH_DIR      = $(BUILD)/synth

# PARAMETER CONFIGURATION
SYNTH_PARAMS  ?=
synth_empty   :=
synth_space   := $(synth_empty) $(synth_empty)
SYNTH_CONFIG   = $(subst $(synth_space),.,$(subst =,,$(sort $(SYNTH_PARAMS))))
# $(call synth_name,top): the folder name of a top in this configuration, the top itself by default
synth_name     = $(1)$(if $(strip $(SYNTH_PARAMS)),.$(SYNTH_CONFIG))
# Only NAME=VALUE words of letters, digits and underscores, each name once, so that every configuration has
# one folder name and a folder name one configuration. The words are checked when make reads this file.
synth_word_chars := a b c d e f g h i j k l m n o p q r s t u v w x y z A B C D E F G H I J K L M N O P Q R S T U V W \
                    X Y Z 0 1 2 3 4 5 6 7 8 9 _
# $(call synth_strip,text,characters): the text without those characters
synth_strip = $(if $(2),$(call synth_strip,$(subst $(firstword $(2)),,$(1)),$(wordlist 2,$(words $(2)),$(2))),$(1))
synth_param_names = $(foreach p,$(SYNTH_PARAMS),$(firstword $(subst =, ,$(p))))
$(foreach p,$(SYNTH_PARAMS),$(if $(and $(filter =,$(call synth_strip,$(p),$(synth_word_chars))),\
  $(filter 2,$(words $(subst =, ,$(p))))),,$(error SYNTH_PARAMS: '$(p)' is not NAME=VALUE of letters, digits and underscores)))
$(if $(filter-out $(words $(synth_param_names)),$(words $(sort $(synth_param_names)))),\
  $(error SYNTH_PARAMS: a parameter is given twice in '$(strip $(SYNTH_PARAMS))'))

# a unit takes syn/<unit>.sdc where one exists, else the top-level constraints
synth_sdc = $(firstword $(wildcard $(CEL_ROOT)/syn/$(1).sdc) $(CEL_ROOT)/syn/cel_top.sdc)

# $(call synth_run,top,file list[,folder,black boxes]); the folder under build/synth/ defaults to the top, and
# takes the configuration's suffix either way.
# A run with black boxes keeps no register of a unit, so it is not held to the per-unit report.
define synth_run
	@test -n "$(PDK_ROOT)" || { echo "PDK_ROOT is not set"; exit 1; }
	@for f in $(SYNTH_STD_LIB) $(SYNTH_MACRO_LIBS) $(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS) $(2); do \
	  test -f $$f || { echo "missing: $$f"; exit 1; }; \
	done
	@mkdir -p $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))
	@echo "synthesis of $(1)$(if $(strip $(SYNTH_PARAMS)), with $(strip $(SYNTH_PARAMS)),) in $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))"
	@cd $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1))) && \
	SYNTH_TOP=$(1) \
	SYNTH_FILE_LIST=$(2) \
	SYNTH_SDC=$(call synth_sdc,$(1)) \
	SYNTH_OUT=$(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1))) \
	SYNTH_BLACKBOXES="$(4)" $(if $(strip $(SYNTH_PARAMS)),SYNTH_PARAMS="$(sort $(SYNTH_PARAMS))") \
	SYNTH_LIBS="$(SYNTH_STD_LIB) $(SYNTH_MACRO_LIBS)" \
	SYNTH_LEFS="$(SYNTH_TECH_LEF) $(SYNTH_CELL_LEF) $(SYNTH_MACRO_LEFS)" \
	SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
	SYNTH_THREADS=$(SYNTH_THREADS) \
	SYNTH_PATH_COUNT=$(SYNTH_PATH_COUNT) \
	SYNTH_MEMORY_MAX_BITS=$(SYNTH_MEMORY_MAX_BITS) \
	$(SYNTH) --run-record $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))/run.json $(SYNTH_SCRIPT) \
	  > $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))/synth.log 2>&1; \
	status=$$?; \
	grep -E 'ERROR|FLOW-04[0-9]' $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))/synth.log; \
	test $$status -eq 0 || exit $$status; \
	$(if $(4),,test $$(grep -c . $(SYNTH_DIR)/$(call synth_name,$(1))/units.rpt 2>/dev/null || echo 0) -gt 2 || \
	  { echo "$(1): no per-unit report"; exit 1; };) \
	grep -E '^(cells|area|worst slack) ' $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))/results.rpt; \
	grep -q 'FLOW-040.* is met with' $(SYNTH_DIR)/$(call synth_name,$(or $(3),$(1)))/synth.log || \
	  { echo "$(1): setup timing not met at the slow corner"; exit 1; }
endef

SYNTH_UNITS ?= cel_shake cel_sample cel_arith cel_mat cel_tree cel_pack cel_seq cel_jobq cel_dma cel_keys cel_csr

# every run goes ahead when another fails, and the table fails on a missing or missed result
.PHONY: synth synth-unit elab-unit synth-top $(addprefix synth-unit-,$(SYNTH_UNITS))
synth:
	-@$(MAKE) --no-print-directory -k synth-top $(addprefix synth-unit-,$(SYNTH_UNITS))
	@python3 $(CEL_ROOT)/tools/synth_table.py --dir $(SYNTH_DIR) --top cel_top \
	  $(addprefix --param ,$(sort $(SYNTH_PARAMS))) $(SYNTH_UNITS)

synth-top:
	$(call synth_run,cel_top,$(CEL_ROOT)/rtl/cel_top.f)

$(addprefix synth-unit-,$(SYNTH_UNITS)): synth-unit-%:
	$(call synth_run,$*,$(CEL_ROOT)/rtl/$*.f)

synth-unit:
	@test -n "$(UNIT)" || { echo "usage: make synth-unit UNIT=<module>"; exit 1; }
	$(call synth_run,$(UNIT),$(CEL_ROOT)/rtl/$(UNIT).f)

elab-unit:
	@test -n "$(UNIT)" || { echo "usage: make elab-unit UNIT=<module>"; exit 1; }
	@mkdir -p $(BUILD)/elab/$(call synth_name,$(UNIT))
	cd $(BUILD)/elab/$(call synth_name,$(UNIT)) && $(call ELAB_RUN,$(UNIT),$(SRAM_MODELS),$(CEL_ROOT)/rtl/$(UNIT).f,\
	  $(sort $(SYNTH_PARAMS)),$(BUILD)/elab/$(call synth_name,$(UNIT))/elab.log)
