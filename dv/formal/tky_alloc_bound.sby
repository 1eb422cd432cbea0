[tasks]
safety
floor
cover

[options]
safety: mode prove
safety: depth 3
floor: mode bmc
floor: depth 72
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
safety: read_slang -DFORMAL -DTKY_SAFETY_ONLY -I . -G THREADS=2 -G LQ_DEPTH=32 -G SQ_DEPTH=24 -G MSHR_COUNT=8 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_formal_sva.sv
~safety: read_slang -DFORMAL -I . -G THREADS=2 -G LQ_DEPTH=32 -G SQ_DEPTH=24 -G MSHR_COUNT=8 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_formal_sva.sv
prep -top tky_alloc

[files]
rtl/tky_lsu_defs.vh
rtl/tky_alloc.v
rtl/tky_alloc_pool.v
rtl/tky_alloc_credit.v
dv/sva/tky_alloc_formal_sva.sv
