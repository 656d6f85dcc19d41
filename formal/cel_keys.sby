[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_secded_pkg.sv cel_fifo.sv cel_secded_enc.sv cel_secded_dec.sv cel_ram_1p_formal.sv cel_keys_mem.sv cel_keys_gather.sv cel_keys.sv cel_keys_formal.sv --top cel_keys_formal -G KEY_SLOTS=4
prep -top cel_keys_formal
memory_map
techmap
opt -fast
setundef -anyseq
async2sync
dffunmap

[files]
../rtl/cel_pkg.sv
../rtl/cel_assert.svh
../rtl/prim/cel_secded_pkg.sv
../rtl/prim/cel_fifo.sv
../rtl/prim/cel_secded_enc.sv
../rtl/prim/cel_secded_dec.sv
../rtl/cel_keys_mem.sv
../rtl/cel_keys_gather.sv
../rtl/cel_keys.sv
cel_ram_1p_formal.sv
cel_keys_formal.sv
cel_keys_state.svh ${CEL_KEYS_STATE}
