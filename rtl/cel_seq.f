+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/cel_seq_pkg.sv
${CEL_ROOT}/rtl/prim/cel_d3_check.sv
${CEL_ROOT}/rtl/cel_seq_rom.sv
${CEL_ROOT}/rtl/cel_seq_pc.sv
${CEL_ROOT}/rtl/cel_seq_presign.sv
${CEL_ROOT}/rtl/cel_seq_result.sv
${CEL_ROOT}/rtl/cel_seq_cmd_reg.sv
${CEL_ROOT}/rtl/cel_seq_board.sv
${CEL_ROOT}/rtl/cel_seq_check.sv
${CEL_ROOT}/rtl/cel_seq_issue.sv
${CEL_ROOT}/rtl/cel_seq_admit.sv
${CEL_ROOT}/rtl/cel_seq_cond.sv
${CEL_ROOT}/rtl/cel_seq_const.sv
${CEL_ROOT}/rtl/cel_seq_cursor.sv
${CEL_ROOT}/rtl/cel_seq_fault.sv
${CEL_ROOT}/rtl/cel_seq_state.sv
${CEL_ROOT}/rtl/cel_seq_job.sv
${CEL_ROOT}/rtl/cel_seq_exec.sv
${CEL_ROOT}/rtl/cel_seq.sv
