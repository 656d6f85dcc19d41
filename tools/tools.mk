# Team tool commands. Every other file refers to these variables only.

# simulator: compile and run a SystemVerilog testbench in one step
SIM_RUN       ?= poppy sim
SIM_FLAGS     ?= --timescale 1ns/1ps -Wno-fatal
# simulator: build a C++ harness around the design, Verilator options
SIM_VERILATE  ?= poppy verilate
# synthesis
SYNTH         ?= gatesyn
# structural checks for the elab target: latches, loops, undriven and multiply driven nets
# $(call ELAB_CMD,top,trusted macro models,file list)
ELAB_CMD       = gatesyn lint --rules chip --no-latches --top $(1) --ours $(2) -f $(3)
# equivalence of netlists against RTL
EQUIV         ?= eqcheck
# place and route
PNR_EXE       ?= /usr/local/bin/laypnr
