+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/cel_arith_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_sram_2p_tile.sv
${CEL_ROOT}/rtl/prim/cel_ram_2p.sv
${CEL_ROOT}/rtl/cel_arith_barrett.sv
${CEL_ROOT}/rtl/cel_arith_elem_in.sv
${CEL_ROOT}/rtl/cel_arith_load.sv
${CEL_ROOT}/rtl/cel_arith_elem.sv
${CEL_ROOT}/rtl/cel_arith_lane.sv
${CEL_ROOT}/rtl/cel_arith_pass.sv
${CEL_ROOT}/rtl/cel_arith_mac.sv
${CEL_ROOT}/rtl/cel_arith_tables.sv
${CEL_ROOT}/rtl/cel_arith_chall1.sv
${CEL_ROOT}/rtl/cel_arith_front.sv
${CEL_ROOT}/rtl/cel_arith_slots.sv
${CEL_ROOT}/rtl/cel_arith.sv
