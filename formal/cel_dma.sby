[tasks]
reads check
read check
write check
client check
cover

[options]
check: mode bmc
reads: depth 25
read: depth 14
write: depth 15
client: depth 24
cover: mode cover
cover: depth 24

[engines]
check: abc bmc3
cover: smtbmc yices

[script]
reads: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_fifo.sv cel_skid.sv cel_ram_2p_formal.sv cel_dma_rd_buf.sv cel_dma_rd_client.sv cel_dma_rd_track.sv cel_dma_wr_client.sv cel_dma_wr_track.sv cel_dma_watch.sv cel_dma.sv cel_dma_formal.sv --top cel_dma_formal -DDMA_CHECK_READS
read: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_fifo.sv cel_skid.sv cel_ram_2p_formal.sv cel_dma_rd_buf.sv cel_dma_rd_client.sv cel_dma_rd_track.sv cel_dma_wr_client.sv cel_dma_wr_track.sv cel_dma_watch.sv cel_dma.sv cel_dma_formal.sv --top cel_dma_formal -DDMA_CHECK_READ
write: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_fifo.sv cel_skid.sv cel_ram_2p_formal.sv cel_dma_rd_buf.sv cel_dma_rd_client.sv cel_dma_rd_track.sv cel_dma_wr_client.sv cel_dma_wr_track.sv cel_dma_watch.sv cel_dma.sv cel_dma_formal.sv --top cel_dma_formal -DDMA_CHECK_WRITE
client: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_fifo.sv cel_skid.sv cel_ram_2p_formal.sv cel_dma_rd_buf.sv cel_dma_rd_client.sv cel_dma_rd_track.sv cel_dma_wr_client.sv cel_dma_wr_track.sv cel_dma_watch.sv cel_dma.sv cel_dma_formal.sv --top cel_dma_formal -DDMA_CHECK_CLIENT
cover: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_fifo.sv cel_skid.sv cel_ram_2p_formal.sv cel_dma_rd_buf.sv cel_dma_rd_client.sv cel_dma_rd_track.sv cel_dma_wr_client.sv cel_dma_wr_track.sv cel_dma_watch.sv cel_dma.sv cel_dma_formal.sv --top cel_dma_formal
prep -top cel_dma_formal
async2sync
dffunmap

[files]
../rtl/cel_assert.svh
../rtl/cel_pkg.sv
../rtl/prim/cel_secded_pkg.sv
../rtl/prim/cel_secded_enc.sv
../rtl/prim/cel_secded_dec.sv
../rtl/prim/cel_fifo.sv
../rtl/prim/cel_skid.sv
cel_ram_2p_formal.sv
../rtl/cel_dma_rd_buf.sv
../rtl/cel_dma_rd_client.sv
../rtl/cel_dma_rd_track.sv
../rtl/cel_dma_wr_client.sv
../rtl/cel_dma_wr_track.sv
../rtl/cel_dma_watch.sv
../rtl/cel_dma.sv
cel_dma_formal.sv
