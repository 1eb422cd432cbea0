[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I . -G THREADS=2 -G DEPTH=3 --top tky_alloc_reclaim tky_alloc_reclaim.v tky_alloc_reclaim_sva.sv
prep -top tky_alloc_reclaim

[files]
rtl/tky_lsu_defs.vh
rtl/tky_alloc_reclaim.v
dv/sva/tky_alloc_reclaim_sva.sv
