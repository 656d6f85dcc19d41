+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/cel_csr_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/cel_csr_derive.sv
${CEL_ROOT}/rtl/cel_csr_count.sv
${CEL_ROOT}/rtl/cel_csr_sets.sv
${CEL_ROOT}/rtl/cel_csr_entropy.sv
${CEL_ROOT}/rtl/cel_csr_bound.sv
${CEL_ROOT}/rtl/cel_csr.sv
