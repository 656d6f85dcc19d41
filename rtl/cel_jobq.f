+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_d3_check.sv
${CEL_ROOT}/rtl/prim/cel_par_check.sv
${CEL_ROOT}/rtl/cel_jobq_hold.sv
${CEL_ROOT}/rtl/cel_jobq_fetch.sv
${CEL_ROOT}/rtl/cel_jobq.sv
