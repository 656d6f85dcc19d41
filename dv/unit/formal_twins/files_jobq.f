-f ${CEL_ROOT}/rtl/cel_jobq.f
${CEL_ROOT}/formal/cel_jobq_formal.sv
${CEL_ROOT}/dv/unit/formal_twins/tb_formal_jobq.sv
