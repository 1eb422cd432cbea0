[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 10

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DFORMAL -I . -G SQ_DEPTH=4 -G THREADS=2 --top tky_sq tky_sq_state.v tky_sq_age.v tky_sq_addr.v tky_sq_data.v tky_amo_sq.v tky_sq.v tky_sq_fwd.v tky_sq_copy.v tky_sq_formal_sva.sv
prep -top tky_sq

[files]
rtl/tky_lsu_defs.vh
rtl/tky_sq_state.v
rtl/tky_sq_age.v
rtl/tky_sq_addr.v
rtl/tky_sq_data.v
rtl/tky_amo_sq.v
rtl/tky_sq.v
rtl/tky_sq_fwd.v
rtl/tky_sq_copy.v
dv/sva/tky_sq_formal_sva.sv
