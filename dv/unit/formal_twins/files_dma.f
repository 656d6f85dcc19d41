-f ${CEL_ROOT}/rtl/cel_dma.f
${CEL_ROOT}/dv/sram/cel_sram_models.sv
${CEL_ROOT}/formal/cel_dma_formal.sv
${CEL_ROOT}/dv/unit/formal_twins/tb_formal_dma.sv
