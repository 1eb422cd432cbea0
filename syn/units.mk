# Units laid out alone by make pnr

# Smallest first, so that the loop reports early
PNR_UNITS := \
	tky_rpl \
	tky_agu \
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
	tky_lq_viol \
	tky_l1_data \
	tky_mdp_train \
	tky_mdp_bits \
	tky_mdp_lookup \
	tky_lq_order_pick \
	tky_lq_order_half \
	tky_lap_record \
	tky_lap_lookup \
	tky_lap_count \
	tky_lq_pred_addr \
	tky_lq_pred_launch \
	tky_lq_pred_verify

# Units not laid out alone, each with its reason:
#   tky_lsu       the whole block, about 600,000 cells
#   tky_l1_cache  holds tky_l1_tag, tky_l1_data, tky_l1_state, tky_l1_ctrl,
#                 tky_mshr, tky_wbb, tky_l2_if and tky_amo, laid out one by one
#   tky_sq        past 40,000 cells, to be split
#   tky_lq        past 40,000 cells, to be split
#   tky_lq_exec   past 40,000 cells, to be split
#   tky_lq_order  holds two tky_lq_order_half and tky_lq_order_pick, laid out one by one
#   tky_mdp       holds tky_mdp_lookup, tky_mdp_bits and tky_mdp_train, laid out one by one
#   tky_mdp_sq    laid out inside tky_mdp_lookup, whose stage-2 registers drive its tag compare
#   tky_csb       past 40,000 cells, to be split
#   tky_dtlb      past 40,000 cells, to be split
#   tky_lap       holds tky_lap_record, tky_lap_lookup and two tky_lap_count,
#                 laid out one by one
#   tky_lq_pred   holds tky_lq_pred_addr, tky_lq_pred_launch and
#                 tky_lq_pred_verify, laid out one by one
