+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/cel_tree_pkg.sv
${CEL_ROOT}/rtl/cel_tree_stack.sv
${CEL_ROOT}/rtl/cel_tree_groups.sv
${CEL_ROOT}/rtl/cel_tree_ref.sv
${CEL_ROOT}/rtl/cel_tree_verify_data.sv
${CEL_ROOT}/rtl/cel_tree_verify.sv
${CEL_ROOT}/rtl/cel_tree.sv
