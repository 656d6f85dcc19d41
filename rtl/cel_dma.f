+incdir+${CEL_ROOT}/rtl
${CEL_ROOT}/rtl/cel_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_pkg.sv
${CEL_ROOT}/rtl/prim/cel_secded_enc.sv
${CEL_ROOT}/rtl/prim/cel_secded_dec.sv
${CEL_ROOT}/rtl/prim/cel_fifo.sv
${CEL_ROOT}/rtl/prim/cel_skid.sv
${CEL_ROOT}/rtl/prim/cel_sram_2p_tile.sv
${CEL_ROOT}/rtl/prim/cel_ram_2p.sv
${CEL_ROOT}/rtl/cel_dma_rd_buf.sv
${CEL_ROOT}/rtl/cel_dma_rd_client.sv
${CEL_ROOT}/rtl/cel_dma_rd_track.sv
${CEL_ROOT}/rtl/cel_dma_wr_client.sv
${CEL_ROOT}/rtl/cel_dma_wr_track.sv
${CEL_ROOT}/rtl/cel_dma_watch.sv
${CEL_ROOT}/rtl/cel_dma.sv
