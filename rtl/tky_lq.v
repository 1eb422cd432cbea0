// Load queue

`include "tky_lsu_defs.vh"

module tky_lq #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [  2*`TKY_SIZE_W-1:0] s_disp_ld_size,
    input wire [                1:0] s_disp_ld_signed,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Store-slot dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx,

    // Store queue status
    input wire [     SQ_DEPTH-1:0] sq_valid_vec,
    input wire [     SQ_DEPTH-1:0] sq_tid_vec,
    input wire [     SQ_DEPTH-1:0] sq_blocking_vec,
    input wire [     SQ_DEPTH-1:0] sq_release,
    input wire                     sq_data_valid,
    input wire [`TKY_SQ_IDX_W-1:0] sq_data_idx,

    // Issue check in E1
    output wire [2*`TKY_LQ_IDX_W-1:0] look_lq_idx,
    output wire [                1:0] look_blocked,
    input  wire [                1:0] look_verify,

    // Issue record from the arbiter
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] rec_va,
    input wire [                1:0] rec_park,
    input wire [  2*`TKY_PARK_W-1:0] rec_cause,

    // Replay offers
    output wire [                1:0] rpl_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx,
    output wire [   2*`TKY_TID_W-1:0] rpl_tid,
    output wire [   2*`TKY_ROB_W-1:0] rpl_rob,
    output wire [    2*`TKY_VA_W-1:0] rpl_va,
    output wire [  2*`TKY_SIZE_W-1:0] rpl_size,
    output wire [                1:0] rpl_signed,
    output wire [ 2*`TKY_FAULT_W-1:0] rpl_prefault,
    output wire [    2*`TKY_VA_W-1:0] rpl_prefault_va,
    input  wire [                1:0] rpl_take,

    // Writeback from E3
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_park,
    input wire [  2*`TKY_PARK_W-1:0] wb_cause,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_wait,
    input wire [                1:0] wb_high,

    // Wake events
    input wire                                       mshr_fill_valid,
    input wire [                `TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                                       mshr_fill_error,
    input wire                                       mshr_free_any,
    input wire [               `TKY_MAX_THREADS-1:0] mshr_credit_wake,
    input wire                                       walk_done_valid,
    input wire [                `TKY_WALK_IDX_W-1:0] walk_done_id,
    input wire [                 `TKY_TLB_FLT_W-1:0] walk_done_fault,
    input wire                                       walk_free,
    input wire [               `TKY_MAX_THREADS-1:0] csb_free_valid,
    input wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_free_idx,

    // Dependence prediction, all ones to wait for every older store address
    input wire [                1:0] mdp_ld_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    input wire [     2*SQ_DEPTH-1:0] mdp_ld_wait_mask,
    input wire [       SQ_DEPTH-1:0] sq_order_vec,
    input wire                       srch_valid,
    input wire [  `TKY_SQ_IDX_W-1:0] srch_sq_idx,

    // Commit and flush
    input wire [                            1:0] s_ldcmt_valid,
    input wire [            2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Predicted launches
    input  wire [   LQ_DEPTH-1:0] vf_done_vec,
    input  wire [   LQ_DEPTH-1:0] vf_rerun_vec,
    output wire [2*`TKY_VA_W-1:0] trn_va,

    // Entries freed in the previous cycle
    output wire [LQ_DEPTH-1:0] lq_freed,

    // Fills of the two cycles before, for the predicted launches
    output wire [1:0] fill_hist_valid,
    output wire [2*`TKY_MSHR_IDX_W-1:0] fill_hist_idx,
    output wire [1:0] fill_hist_error,

    // Entry views for the searches and the predicted launch
    output wire [           LQ_DEPTH-1:0] tid_vec,
    output wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    output wire [           LQ_DEPTH-1:0] blocked_vec,
    output wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_vec
);

  // Wires between the parts
  wire [       LQ_DEPTH-1:0] free_vec;
  wire [       LQ_DEPTH-1:0] ready_vec;
  wire [       LQ_DEPTH-1:0] fenced_vec;
  wire [     2*LQ_DEPTH-1:0] offer_onehot;
  wire [                1:0] offer_hold;
  wire [2*`TKY_LQ_IDX_W-1:0] cand_lq_idx;

  // Entry state, parking and wake
  tky_lq_entry #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_entry (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_disp_ld_valid (s_disp_ld_valid),
      .s_disp_ld_tid   (s_disp_ld_tid),
      .s_disp_ld_rob   (s_disp_ld_rob),
      .s_disp_ld_size  (s_disp_ld_size),
      .s_disp_ld_signed(s_disp_ld_signed),
      .disp_ld_lq_idx  (disp_ld_lq_idx),
      .sq_release      (sq_release),
      .sq_data_valid   (sq_data_valid),
      .sq_data_idx     (sq_data_idx),
      .blocked_vec     (blocked_vec),
      .fenced_vec      (fenced_vec),
      .look_lq_idx     (look_lq_idx),
      .look_verify     (look_verify),
      .rec_valid       (rec_valid),
      .rec_lq_idx      (rec_lq_idx),
      .rec_park        (rec_park),
      .rec_cause       (rec_cause),
      .offer_onehot    (offer_onehot),
      .offer_hold      (offer_hold),
      .cand_lq_idx     (cand_lq_idx),
      .rpl_take        (rpl_take),
      .rpl_size        (rpl_size),
      .rpl_signed      (rpl_signed),
      .rpl_prefault    (rpl_prefault),
      .wb_valid        (wb_valid),
      .wb_lq_idx       (wb_lq_idx),
      .wb_park         (wb_park),
      .wb_cause        (wb_cause),
      .wb_wait         (wb_wait),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_idx   (mshr_fill_idx),
      .mshr_fill_error (mshr_fill_error),
      .mshr_free_any   (mshr_free_any),
      .mshr_credit_wake(mshr_credit_wake),
      .walk_done_valid (walk_done_valid),
      .walk_done_id    (walk_done_id),
      .walk_done_fault (walk_done_fault),
      .walk_free       (walk_free),
      .csb_free_valid  (csb_free_valid),
      .csb_free_idx    (csb_free_idx),
      .s_ldcmt_valid   (s_ldcmt_valid),
      .s_ldcmt_lq_idx  (s_ldcmt_lq_idx),
      .s_flush_valid   (s_flush_valid),
      .s_flush_rob     (s_flush_rob),
      .vf_done_vec     (vf_done_vec),
      .vf_rerun_vec    (vf_rerun_vec),
      .lq_freed        (lq_freed),
      .fill_hist_valid (fill_hist_valid),
      .fill_hist_idx   (fill_hist_idx),
      .fill_hist_error (fill_hist_error),
      .tid_vec         (tid_vec),
      .rob_vec         (rob_vec),
      .free_vec        (free_vec),
      .ready_vec       (ready_vec)
  );

  // Older-store masks and the issue rule
  tky_lq_wait #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_wait (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_disp_ld_valid (s_disp_ld_valid),
      .s_disp_ld_tid   (s_disp_ld_tid),
      .s_disp_ld_rob   (s_disp_ld_rob),
      .disp_ld_lq_idx  (disp_ld_lq_idx),
      .s_disp_st_valid (s_disp_st_valid),
      .s_disp_st_tid   (s_disp_st_tid),
      .s_disp_st_rob   (s_disp_st_rob),
      .s_disp_st_op    (s_disp_st_op),
      .disp_st_sq_idx  (disp_st_sq_idx),
      .sq_valid_vec    (sq_valid_vec),
      .sq_tid_vec      (sq_tid_vec),
      .sq_blocking_vec (sq_blocking_vec),
      .sq_release      (sq_release),
      .mdp_ld_valid    (mdp_ld_valid),
      .mdp_ld_lq_idx   (mdp_ld_lq_idx),
      .mdp_ld_wait_mask(mdp_ld_wait_mask),
      .sq_order_vec    (sq_order_vec),
      .srch_valid      (srch_valid),
      .srch_sq_idx     (srch_sq_idx),
      .free_vec        (free_vec),
      .rec_valid       (rec_valid),
      .rec_lq_idx      (rec_lq_idx),
      .look_blocked    (look_blocked),
      .blocked_vec     (blocked_vec),
      .fenced_vec      (fenced_vec)
  );

  // Age matrix and replay pick
  tky_lq_pick #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH)
  ) u_pick (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (s_disp_ld_valid),
      .alloc_idx    (disp_ld_lq_idx),
      .alloc_rob    (s_disp_ld_rob),
      .ready_vec    (ready_vec),
      .tid_vec      (tid_vec),
      .rob_vec      (rob_vec),
      .s_flush_valid(s_flush_valid),
      .s_flush_rob  (s_flush_rob),
      .offer_valid  (rpl_valid),
      .offer_onehot (offer_onehot),
      .offer_lq_idx (rpl_lq_idx),
      .offer_tid    (rpl_tid),
      .offer_rob    (rpl_rob),
      .offer_take   (rpl_take),
      .offer_hold   (offer_hold),
      .cand_lq_idx  (cand_lq_idx),
      .older_vec    (older_vec)
  );

  // Issued addresses, commit lookup and offer addresses
  tky_lq_addr #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_addr (
      .clk            (clk),
      .rst_n          (rst_n),
      .rec_valid      (rec_valid),
      .rec_lq_idx     (rec_lq_idx),
      .rec_va         (rec_va),
      .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
      .trn_va         (trn_va),
      .wb_valid       (wb_valid),
      .wb_lq_idx      (wb_lq_idx),
      .wb_park        (wb_park),
      .wb_high        (wb_high),
      .offer_hold     (offer_hold),
      .cand_lq_idx    (cand_lq_idx),
      .rpl_take       (rpl_take),
      .rpl_va         (rpl_va),
      .rpl_prefault_va(rpl_prefault_va)
  );

endmodule
