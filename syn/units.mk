# Units laid out alone by make pnr

# Smallest first, so that the loop reports early
PNR_UNITS := \
	tky_rpl \
	tky_agu \
	tky_mdp_sq \
	tky_ld_pipe \
	tky_pipe_arb \
	tky_alloc \
	tky_st_pipe \
	tky_l1_tag \
	tky_l1_state \
	tky_wbb \
	tky_ctx \
	tky_l2_if \
	tky_amo \
	tky_csr \
	tky_tlb_miss \
	tky_l1_ctrl \
	tky_mshr \
	tky_mdp \
	tky_lq_pred \
	tky_lq_viol \
	tky_l1_data \
	tky_lq_entry \
	tky_lq_wait \
	tky_lq_pick \
	tky_lq_addr \
	tky_lq_exec_half

# Units not laid out alone, each with its reason:
#   tky_lsu       the whole block, about 600,000 cells
#   tky_l1_cache  holds tky_l1_tag, tky_l1_data, tky_l1_state, tky_l1_ctrl,
#                 tky_mshr, tky_wbb, tky_l2_if and tky_amo, laid out one by one
#   tky_sq        past 40,000 cells, to be split
#   tky_lq        holds tky_lq_entry, tky_lq_wait, tky_lq_pick and
#                 tky_lq_addr, laid out one by one
#   tky_lq_exec   holds two tky_lq_exec_half, laid out once
#   tky_lq_order  past 40,000 cells, to be split
#   tky_csb       past 40,000 cells, to be split
#   tky_dtlb      past 40,000 cells, to be split
#   tky_lap       past 40,000 cells, to be split
