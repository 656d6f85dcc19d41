+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_par_check.sv
${CEL_ROOT}/rtl/cel_shake_pkg.sv
${CEL_ROOT}/rtl/cel_shake_round.sv
${CEL_ROOT}/rtl/cel_shake_core.sv
${CEL_ROOT}/rtl/cel_shake_absorb.sv
${CEL_ROOT}/rtl/cel_shake_squeeze.sv
${CEL_ROOT}/rtl/cel_shake_ctx.sv
${CEL_ROOT}/rtl/cel_shake_ctrl.sv
${CEL_ROOT}/rtl/cel_shake.sv
