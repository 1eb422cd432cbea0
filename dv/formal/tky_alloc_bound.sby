[tasks]
safety
credit
seen
cover

[options]
safety: mode prove
safety: depth 3
credit: mode prove
credit: depth 8
seen: mode prove
seen: depth 4
cover: mode cover
cover: depth 12

[engines]
safety: smtbmc bitwuzla
credit: smtbmc bitwuzla
seen: smtbmc bitwuzla
cover: smtbmc yices

[script]
safety: read_slang -DFORMAL -DTKY_SAFETY_ONLY -I . -G THREADS=2 -G LQ_DEPTH=2 -G SQ_DEPTH=9 -G MSHR_COUNT=2 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_reclaim.v tky_lq_reclaim.v tky_sq_reclaim.v tky_alloc_formal_sva.sv
credit: read_slang -DFORMAL -DTKY_CREDIT_PROOF -DTKY_PART_CHANGE -I . -G THREADS=2 -G LQ_DEPTH=2 -G SQ_DEPTH=9 -G MSHR_COUNT=2 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_reclaim.v tky_lq_reclaim.v tky_sq_reclaim.v tky_alloc_formal_sva.sv
cover: read_slang -DFORMAL -DTKY_SAFETY_ONLY -I . -G THREADS=2 -G LQ_DEPTH=2 -G SQ_DEPTH=9 -G MSHR_COUNT=2 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_reclaim.v tky_lq_reclaim.v tky_sq_reclaim.v tky_alloc_formal_sva.sv
seen: read_slang -DFORMAL -DTKY_SEEN_PROOF -DTKY_PART_CHANGE -I . -G THREADS=2 -G LQ_DEPTH=2 -G SQ_DEPTH=9 -G MSHR_COUNT=2 --top tky_alloc tky_alloc.v tky_alloc_pool.v tky_alloc_credit.v tky_alloc_reclaim.v tky_lq_reclaim.v tky_sq_reclaim.v tky_alloc_formal_sva.sv
prep -top tky_alloc

[files]
rtl/tky_lsu_defs.vh
rtl/tky_alloc.v
rtl/tky_alloc_pool.v
rtl/tky_alloc_credit.v
rtl/tky_alloc_reclaim.v
rtl/tky_lq_reclaim.v
rtl/tky_sq_reclaim.v
dv/sva/tky_alloc_formal_sva.sv

