-f ${CEL_ROOT}/rtl/cel_dma.f
${CEL_ROOT}/dv/sram/cel_sram_models.sv
${CEL_ROOT}/rtl/prim/cel_d3_check.sv
${CEL_ROOT}/rtl/prim/cel_par_check.sv
${CEL_ROOT}/rtl/cel_jobq_hold.sv
${CEL_ROOT}/rtl/cel_jobq_fetch.sv
${CEL_ROOT}/rtl/cel_jobq.sv
${CEL_ROOT}/dv/unit/dma/tb_axi_pkg.sv
${CEL_ROOT}/dv/unit/dma/tb_axi_mem.sv
${CEL_ROOT}/dv/unit/jobq/tb_jobq.sv
