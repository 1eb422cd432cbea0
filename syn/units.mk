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
	tky_l1_data

# Units not laid out alone, each with its reason:
#   tky_lsu       the whole block, about 600,000 cells
#   tky_l1_cache  holds tky_l1_tag, tky_l1_data, tky_l1_state, tky_l1_ctrl,
#                 tky_mshr, tky_wbb, tky_l2_if and tky_amo, laid out one by one
#   tky_sq        past 40,000 cells, to be split
#   tky_lq        past 40,000 cells, to be split
#   tky_lq_exec   past 40,000 cells, to be split
#   tky_lq_order  past 40,000 cells, to be split
#   tky_csb       past 40,000 cells, to be split
#   tky_dtlb      past 40,000 cells, to be split
#   tky_lap       past 40,000 cells, to be split

# Units mapped alone by make synth of the whole block, largest first so that
# two at a time finish together. A unit split into children leaves this list
# for SYNTH_PARENTS, and its children join this list.
SYNTH_UNITS := \
	tky_sq \
	tky_lq \
	tky_csb \
	tky_lq_exec \
	tky_dtlb \
	tky_lap \
	tky_lq_order \
	tky_lq_viol \
	tky_mdp \
	tky_lq_pred \
	tky_l1_data \
	tky_l1_ctrl \
	tky_mshr \
	tky_pipe_arb \
	tky_alloc \
	tky_ld_pipe \
	tky_l1_tag \
	tky_st_pipe \
	tky_wbb \
	tky_amo \
	tky_l2_if \
	tky_l1_state \
	tky_tlb_miss \
	tky_csr \
	tky_ctx \
	tky_rpl

# Modules that hold only unit instances and wires. They are synthesized with
# the top, the units standing in as blackboxes.
SYNTH_PARENTS := \
	tky_l1_cache
