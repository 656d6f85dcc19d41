+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/cel_pack_parse.sv
${CEL_ROOT}/rtl/cel_pack_emit.sv
${CEL_ROOT}/rtl/cel_pack.sv
