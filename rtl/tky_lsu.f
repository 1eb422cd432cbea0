rtl/tky_ram_1r1w.v
rtl/tky_l1_tag.v
rtl/tky_l1_data.v
rtl/tky_l1_state.v
rtl/tky_l1_ctrl_arb.v
rtl/tky_l1_ctrl.v
rtl/tky_mshr.v
rtl/tky_wbb.v
rtl/tky_l2_if.v
rtl/tky_amo_alu.v
rtl/tky_amo.v
rtl/tky_l1_cache.v
rtl/tky_agu.v
rtl/tky_pipe_arb.v
rtl/tky_ld_pipe.v
rtl/tky_alloc_pool.v
rtl/tky_alloc_credit.v
rtl/tky_alloc_reclaim.v
rtl/tky_lq_reclaim.v
rtl/tky_sq_reclaim.v
rtl/tky_alloc.v
rtl/tky_lq_pick.v
rtl/tky_lq_entry.v
rtl/tky_lq_wait.v
rtl/tky_lq_addr.v
rtl/tky_index_select.v
rtl/tky_lq_exec_half.v
rtl/tky_lq_exec.v
rtl/tky_lq_viol.v
rtl/tky_lq_order_half.v
rtl/tky_lq_order_pick.v
rtl/tky_lq_order.v
rtl/tky_rpl_ldld.v
rtl/tky_rpl.v
rtl/tky_lq.v
rtl/tky_lap_table.v
rtl/tky_lap_match.v
rtl/tky_lap_record.v
rtl/tky_lap_lookup.v
rtl/tky_lap_count.v
rtl/tky_lap.v
rtl/tky_lq_pred_pick.v
rtl/tky_lq_pred_offer.v
rtl/tky_lq_pred_addr.v
rtl/tky_lq_pred_launch.v
rtl/tky_lq_pred_verify.v
rtl/tky_lq_pred.v
rtl/tky_dtlb_table.v
rtl/tky_dtlb_port.v
rtl/tky_dtlb.v
rtl/tky_tlb_miss.v
rtl/tky_ctx.v
rtl/tky_mdp_bits.v
rtl/tky_mdp_conf.v
rtl/tky_mdp_table.v
rtl/tky_mdp_sq.v
rtl/tky_mdp_lookup.v
rtl/tky_mdp_train.v
rtl/tky_mdp.v
rtl/tky_csr.v
rtl/tky_st_pipe.v
rtl/tky_sq_state.v
rtl/tky_sq_age.v
rtl/tky_sq_addr.v
rtl/tky_sq_data.v
rtl/tky_sq_fwd.v
rtl/tky_sq_copy.v
rtl/tky_amo_sq.v
rtl/tky_sq.v
rtl/tky_csb_merge.v
rtl/tky_csb_thread.v
rtl/tky_csb.v
rtl/tky_lsu.v
