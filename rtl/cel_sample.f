+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_cpl_check.sv
${CEL_ROOT}/rtl/cel_sample_queue.sv
${CEL_ROOT}/rtl/cel_sample_fifo.sv
${CEL_ROOT}/rtl/cel_sample_reject.sv
${CEL_ROOT}/rtl/cel_sample_chall2.sv
${CEL_ROOT}/rtl/cel_sample.sv
