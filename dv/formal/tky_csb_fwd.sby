[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 5
cover: mode cover
cover: depth 5

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I . -G THREADS=2 --top tky_csb tky_csb_merge.v tky_csb.v tky_csb_thread.v tky_csb_formal_sva.sv
prep -top tky_csb

[files]
rtl/tky_lsu_defs.vh
rtl/tky_csb_merge.v
rtl/tky_csb.v
rtl/tky_csb_thread.v
dv/sva/tky_csb_formal_sva.sv
