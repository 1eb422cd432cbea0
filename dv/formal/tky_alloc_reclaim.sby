[tasks]
prove
cover
request

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
request: mode prove
request: depth 4

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
request: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL -I . -G THREADS=2 -G DEPTH=3 --top tky_alloc_reclaim tky_alloc_reclaim.v tky_alloc_reclaim_sva.sv
cover: read_slang -DFORMAL -I . -G THREADS=2 -G DEPTH=3 --top tky_alloc_reclaim tky_alloc_reclaim.v tky_alloc_reclaim_sva.sv
request: read_slang -DFORMAL -I . -G THREADS=2 -G DEPTH=3 --top tky_alloc_reclaim tky_alloc_reclaim.v tky_alloc_reclaim_sva.sv tky_alloc_reclaim_formal_sva.sv
prep -top tky_alloc_reclaim

[files]
rtl/tky_lsu_defs.vh
rtl/tky_alloc_reclaim.v
dv/sva/tky_alloc_reclaim_sva.sv
dv/sva/tky_alloc_reclaim_formal_sva.sv
