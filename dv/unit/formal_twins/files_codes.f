+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/cel_seq_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_d3_check.sv
${CEL_ROOT}/formal/cel_secded_formal.sv
${CEL_ROOT}/formal/cel_d3_formal.sv
${CEL_ROOT}/dv/unit/formal_twins/tb_formal_codes.sv
