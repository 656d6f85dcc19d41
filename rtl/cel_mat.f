+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/cel_arith_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_sram_1p_tile.sv
${CEL_ROOT}/rtl/prim/cel_ram_1p.sv
${CEL_ROOT}/rtl/cel_arith_elem_in.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/prim/cel_par_check.sv
${CEL_ROOT}/rtl/cel_mat_estore.sv
${CEL_ROOT}/rtl/cel_mat_rowwr.sv
${CEL_ROOT}/rtl/cel_mat.sv
