[tasks]
full_10 full
full_20 full
full_40 full
full_57 full pdr
full_64 full pdr
full_65 full pdr
full_160 full pdr
clean_269 split
zero_269 split

[options]
mode prove
depth 1

[engines]
~pdr: smtbmc yices
pdr: abc pdr

[script]
full_10: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=10 -G SPLIT=0
full_20: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=20 -G SPLIT=0
full_40: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=40 -G SPLIT=0
full_57: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=57 -G SPLIT=0
full_64: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=64 -G SPLIT=0
full_65: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=65 -G SPLIT=0
full_160: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=160 -G SPLIT=0
clean_269: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=269 -G SPLIT=1
zero_269: read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_secded_pkg.sv cel_secded_enc.sv cel_secded_dec.sv cel_secded_formal.sv --top cel_secded_formal -G DATA_W=269 -G SPLIT=2
prep -top cel_secded_formal

[files]
../rtl/cel_assert.svh
../rtl/prim/cel_secded_pkg.sv
../rtl/prim/cel_secded_enc.sv
../rtl/prim/cel_secded_dec.sv
cel_secded_formal.sv
