PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYN_DIR := $(abspath $(PNR_DIR)/..)

export PLATFORM    = ihp-sg13g2
export DESIGN_NAME ?= cel_top
export SDC_FILE    = $(SYN_DIR)/cel_top.sdc

# Variables are expanded once here, because the flow exports them to every shell it starts.
export ABC_CLOCK_PERIOD_IN_PS := $(shell awk '/^set clk_period/ {print $$3 * 1000}' $(SDC_FILE))

# SRAM MACROS
# the macros that the RAM wrappers instantiate
SRAM_DIR    := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS := $(sort $(shell grep -ho 'RM_IHPSG13_[A-Za-z0-9_]*' $(SYN_DIR)/../rtl/prim/*.sv))

export ADDITIONAL_LEFS      := $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS       := $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS := $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  := $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS := $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)

# CORNERS
# setup is closed at the slow corner (1.08 V, 125 C) and hold at the fast one (1.32 V, -40 C)
export CORNERS           = slow fast
export HOLD_SLACK_MARGIN = 0.2

# The hold slack of cel_mat's matrix RAM data pins (a hold time of 0.38 ns at the fast corner) drops by about
# 0.2 ns from global to detailed routing, which left some of them short with the default margin.
ifeq ($(DESIGN_NAME),cel_mat)
export HOLD_SLACK_MARGIN = 0.4
endif

# FLOORPLAN
# Utilization counts the macros, so it stays low enough for the halo and the channels between them.
export CORE_UTILIZATION ?= 40

# The ports of cel_pack (4,774 pins) need a die edge of about 1,150 um at two tracks a pin, far more than its
# cells need. Pins on every track left same-net faults on Metal3 at the edge that the router could not clear.
ifeq ($(DESIGN_NAME),cel_pack)
export CORE_UTILIZATION = 14
endif

# Global routing of cel_tree at 40% overflowed along the pin edges of its SRAM macros, in the channels
# between them, so the unit gets a larger die and a wider macro halo.
ifeq ($(DESIGN_NAME),cel_tree)
export CORE_UTILIZATION = 32
export MACRO_PLACE_HALO = 40 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 20
export MACRO_PLACE_HALO ?= 30 30
export PDN_TCL           = $(PNR_DIR)/pdn.tcl
export TAPCELL_TCL       = $(PNR_DIR)/tapcell.tcl

# Recovery checks are dropped before placement, because the reset net has no buffers until then.
export PRE_FLOORPLAN_TCL    = $(PNR_DIR)/floorplan_checks.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_DIR)/floorplan_checks.tcl

# PLACEMENT AND ROUTING
export PLACE_DENSITY     ?= 0.60
export TNS_END_PERCENT    = 100

# Detailed routing leaves buffers on long port wires of cel_arith up to 0.04 pF over the 0.3 pF limit, so the
# repair of that unit keeps a fifth of the limit in hand. Some still end over it (syn/README.rst, Layout).
ifeq ($(DESIGN_NAME),cel_arith)
export CAP_MARGIN = 20
endif

# FIGURES
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/final_figures.tcl
