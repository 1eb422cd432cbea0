[tasks]
record
pick
cover

[options]
record: mode prove
record: depth 2
pick: mode prove
pick: depth 2
cover: mode cover
cover: depth 10

[engines]
smtbmc bitwuzla

[script]
record: read_slang -DFORMAL -DTKY_VIOL_RECORD -I . --top tky_lq_viol_formal tky_index_select.v tky_lq_exec_half.v tky_lq_exec.v tky_lq_viol.v tky_lq_exec_formal_sva.sv tky_lq_viol_formal_sva.sv tky_lq_viol_formal.sv
pick: read_slang -DFORMAL -DTKY_VIOL_PICK -I . --top tky_lq_viol_formal tky_index_select.v tky_lq_exec_half.v tky_lq_exec.v tky_lq_viol.v tky_lq_exec_formal_sva.sv tky_lq_viol_formal_sva.sv tky_lq_viol_formal.sv
cover: read_slang -DFORMAL -I . --top tky_lq_viol_formal tky_index_select.v tky_lq_exec_half.v tky_lq_exec.v tky_lq_viol.v tky_lq_exec_formal_sva.sv tky_lq_viol_formal_sva.sv tky_lq_viol_formal.sv
prep -top tky_lq_viol_formal
setundef -anyseq

[files]
rtl/tky_lsu_defs.vh
rtl/tky_index_select.v
rtl/tky_lq_exec_half.v
rtl/tky_lq_exec.v
rtl/tky_lq_viol.v
dv/sva/tky_lq_exec_formal_sva.sv
dv/sva/tky_lq_viol_formal_sva.sv
dv/formal/tky_lq_viol_formal.sv
