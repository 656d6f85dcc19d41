[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL +incdir+. cel_pkg.sv cel_seq_pkg.sv cel_d3_check.sv cel_d3_formal.sv --top cel_d3_formal
prep -top cel_d3_formal

[files]
../rtl/cel_assert.svh
../rtl/cel_pkg.sv
../rtl/cel_seq_pkg.sv
../rtl/prim/cel_d3_check.sv
cel_d3_formal.sv
