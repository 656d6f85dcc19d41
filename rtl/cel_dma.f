+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/cel_dma_rd_client.sv
${CEL_ROOT}/rtl/cel_dma_rd_track.sv
${CEL_ROOT}/rtl/cel_dma_wr_client.sv
${CEL_ROOT}/rtl/cel_dma_wr_track.sv
${CEL_ROOT}/rtl/cel_dma.sv
