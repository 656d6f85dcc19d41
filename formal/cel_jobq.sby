[tasks]
safety
progress
cover

[options]
safety: mode prove
safety: depth 4
progress: mode prove
progress: depth 4
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
safety: read_slang -DSYNTHESIS -DFORMAL -f cel_jobq.f cel_jobq_formal.sv --top cel_jobq_formal -G DESC_PREFETCH=2 -G FAIR=0
cover: read_slang -DSYNTHESIS -DFORMAL -f cel_jobq.f cel_jobq_formal.sv --top cel_jobq_formal -G DESC_PREFETCH=2 -G FAIR=0
progress: read_slang -DSYNTHESIS -DFORMAL -f cel_jobq.f cel_jobq_formal.sv --top cel_jobq_formal -G DESC_PREFETCH=2 -G FAIR=1
prep -top cel_jobq_formal
async2sync
dffunmap

[files]
cel_jobq_formal.sv
../rtl/cel_jobq.f
