+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_sram_1p_tile.sv
${CEL_ROOT}/rtl/prim/cel_ram_1p.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/cel_tree_pkg.sv
${CEL_ROOT}/rtl/cel_tree_stack.sv
${CEL_ROOT}/rtl/cel_tree_groups.sv
${CEL_ROOT}/rtl/cel_tree_ref.sv
${CEL_ROOT}/rtl/cel_tree_verify_data.sv
${CEL_ROOT}/rtl/cel_tree_verify.sv
${CEL_ROOT}/rtl/cel_tree_mem.sv
${CEL_ROOT}/rtl/cel_tree_port.sv
${CEL_ROOT}/rtl/cel_tree_build.sv
${CEL_ROOT}/rtl/cel_tree_sign.sv
${CEL_ROOT}/rtl/cel_tree_sqz_hold.sv
${CEL_ROOT}/rtl/cel_tree_ff_hold.sv
${CEL_ROOT}/rtl/cel_tree_cores.sv
${CEL_ROOT}/rtl/cel_tree_cmt1.sv
${CEL_ROOT}/rtl/cel_tree.sv
