-f ${CEL_ROOT}/rtl/cel_sample.f
${CEL_ROOT}/dv/unit/sample/sample_ref_pkg.sv
${CEL_ROOT}/dv/unit/sample/tb_sample.sv
