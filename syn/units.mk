# Units of the block for synthesis and layout

# Units laid out alone by make pnr, smallest first so that the loop reports early
PNR_UNITS := \
	tky_rpl \
	tky_ctx \
	tky_ld_pipe \
	tky_pipe_arb \
	tky_alloc \
	tky_st_pipe \
	tky_l1_tag \
	tky_l1_state \
	tky_wbb \
	tky_l2_if \
	tky_amo \
	tky_amo_sq \
	tky_csr \
	tky_tlb_miss \
	tky_lq_pred_verify \
	tky_lq_addr \
	tky_lq_wait \
	tky_lq_pick \
	tky_mdp_train \
	tky_l1_data \
	tky_mdp_bits \
	tky_mdp_conf \
	tky_lap_record \
	tky_lq_pred_launch \
	tky_sq_age \
	tky_sq_addr \
	tky_sq_data \
	tky_sq_copy \
	tky_sq_fwd \
	tky_dtlb_port \
	tky_dtlb_table \
	tky_lq_order_pick \
	tky_lap_count \
	tky_mdp_lookup \
	tky_l1_ctrl \
	tky_mshr \
	tky_lq_order_half \
	tky_lap_lookup \
	tky_lq_exec_half \
	tky_lq_viol \
	tky_lq_entry \
	tky_sq_state \
	tky_csb_thread \
	tky_lq_pred_addr

# Modules that are not laid out alone, each with its reason:
#   tky_lsu       the whole block, about 600,000 cells
#   tky_l1_cache, tky_sq, tky_lq, tky_lq_exec, tky_csb, tky_dtlb, tky_lap,
#   tky_lq_pred, tky_lq_order, tky_mdp
#                 hold only unit instances and wires
#   tky_agu       placed inside tky_pipe_arb and tky_st_pipe, whose registers
#                 bound its add
#   tky_mdp_sq, tky_mdp_table
#                 placed inside tky_mdp_lookup
#   tky_lap_table placed inside tky_lap_lookup
#   tky_lq_pred_offer
#                 placed inside tky_lq_pred_launch and tky_lq_pred_addr
#   tky_lq_pred_pick
#                 placed inside tky_lq_pred_launch and tky_lq_pred_verify
#   tky_csb_merge placed inside tky_ld_pipe, whose E2 check reads the CSB
#                 candidate of the load's thread through it

# Units mapped alone by make synth of the whole block, largest first so that
# two at a time finish together
SYNTH_UNITS := \
	tky_sq_state \
	tky_lq_entry \
	tky_csb_thread \
	tky_lap_lookup \
	tky_lq_pred_launch \
	tky_mdp_lookup \
	tky_lq_exec_half \
	tky_lq_order_half \
	tky_dtlb_table \
	tky_dtlb_port \
	tky_sq_fwd \
	tky_sq_copy \
	tky_sq_addr \
	tky_sq_data \
	tky_sq_age \
	tky_amo_sq \
	tky_lq_wait \
	tky_lq_pick \
	tky_lq_addr \
	tky_lap_record \
	tky_lap_count \
	tky_lq_pred_addr \
	tky_lq_pred_verify \
	tky_mdp_bits \
	tky_mdp_conf \
	tky_mdp_train \
	tky_lq_order_pick \
	tky_lq_viol \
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
	tky_l1_cache \
	tky_sq \
	tky_lq \
	tky_lq_exec \
	tky_csb \
	tky_dtlb \
	tky_lap \
	tky_lq_pred \
	tky_lq_order \
	tky_mdp
