[tasks]
prove
threads
cover

[options]
prove: mode prove
prove: depth 1
threads: mode prove
threads: depth 1
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc bitwuzla
threads: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -DFORMAL -I . --top tky_csb_thread tky_csb_thread.v tky_csb_thread_formal_sva.sv
prove: prep -top tky_csb_thread
threads: read_slang -DFORMAL -I . -G THREADS=2 --top tky_csb tky_csb.v tky_csb_thread.v tky_csb_formal_sva.sv
threads: prep -top tky_csb
cover: read_slang -DFORMAL -I . --top tky_csb_thread tky_csb_thread.v tky_csb_thread_formal_sva.sv
cover: prep -top tky_csb_thread

[files]
rtl/tky_lsu_defs.vh
rtl/tky_csb.v
rtl/tky_csb_thread.v
dv/sva/tky_csb_formal_sva.sv
dv/sva/tky_csb_thread_formal_sva.sv
