// Memory dependence predictor

`include "tky_lsu_defs.vh"

module tky_mdp #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [    2*`TKY_PC_W-1:0] s_disp_ld_pc,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Store dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [    `TKY_PC_W-1:0] s_disp_st_pc,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx,

    // Context and controls
    input wire [    `TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [     `TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [                `TKY_MAX_THREADS-1:0] ctx_ready,
    input wire                                        pflush_valid,
    input wire [                      `TKY_TID_W-1:0] pflush_tid,
    input wire [                      `TKY_CTX_W-1:0] pflush_slot,
    input wire [`TKY_MAX_THREADS*(`TKY_PRIV_M+1)-1:0] ssbd,
    input wire [                 `TKY_APB_DATA_W-1:0] clear_interval,

    // Store address resolution and entry release
    input wire                     srch_valid,
    input wire [`TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input wire [     SQ_DEPTH-1:0] sq_release,
    input wire [     LQ_DEPTH-1:0] lq_freed,

    // Training from the violation pick
    input wire                     train_valid,
    input wire [   `TKY_TID_W-1:0] train_tid,
    input wire [`TKY_LQ_IDX_W-1:0] train_lq_idx,
    input wire [`TKY_SQ_IDX_W-1:0] train_sq_idx,

    // Load pipe writeback
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_exec,
    input wire [                1:0] wb_park,
    input wire [  2*`TKY_PARK_W-1:0] wb_cause,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_wait,
    input wire [                1:0] wb_fwd0,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx0,
    input wire [                1:0] wb_fwd1,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx1,

    // Prediction to the LQ
    output wire [                1:0] mdp_ld_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    output wire [     2*SQ_DEPTH-1:0] mdp_ld_wait_mask,

    // Hold events
    output wire [             1:0] evt_hold,
    output wire [2*`TKY_TID_W-1:0] evt_hold_tid
);

  localparam PART_W = `TKY_TID_W + `TKY_CTX_W;
  localparam HASH_W = `TKY_MDP_IDX_W - PART_W;
  localparam PC_TAG_W = `TKY_MDP_TAG_W;
  localparam INDEX_W = `TKY_MDP_IDX_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;
  localparam SET_TAG_W = `TKY_TID_W + `TKY_SSID_W;
  localparam SEQ_W = `TKY_MDP_SEQ_W;
  localparam DIST_W = `TKY_MDP_DIST_W;
  localparam ENTRIES = `TKY_MDP_ENTRIES;
  localparam SLOTS = 1 << `TKY_CTX_W;

  // Stage-1 ops and the training pair between the lookup and the training read
  wire [                        1:0] ld1_valid;
  wire [           2*`TKY_TID_W-1:0] ld1_tid;
  wire [                 2*LQ_W-1:0] ld1_lq_idx;
  wire [               2*HASH_W-1:0] ld1_hash;
  wire [             2*PC_TAG_W-1:0] ld1_tag;
  wire                               st1_valid;
  wire [             `TKY_TID_W-1:0] st1_tid;
  wire [                   SQ_W-1:0] st1_sq_idx;
  wire [                 HASH_W-1:0] st1_hash;
  wire [               PC_TAG_W-1:0] st1_tag;
  wire                               train1_valid;
  wire [                INDEX_W-1:0] train1_load_index;
  wire [               PC_TAG_W-1:0] train1_load_tag;
  wire [                INDEX_W-1:0] train1_store_index;
  wire [               PC_TAG_W-1:0] train1_store_tag;
  wire                               train1_trained;
  wire                               train1_epoch;
  wire [                        1:0] ld2_trained;
  wire [                        1:0] ld2_epoch;

  // Entry bits and the merged training update between the tables and the bits
  wire [                ENTRIES-1:0] set_valid_vec;
  wire [                ENTRIES-1:0] alias_vec;
  wire [                ENTRIES-1:0] epoch_vec;
  wire                               train2_valid;
  wire [                INDEX_W-1:0] train2_load_index;
  wire [                INDEX_W-1:0] train2_store_index;
  wire                               train2_load_owner;
  wire                               train2_load_sticky;
  wire                               train2_load_fresh;
  wire [               PC_TAG_W-1:0] train2_load_tag;
  wire [               PC_TAG_W-1:0] train2_store_tag;
  wire [         2*SLOTS*DIST_W-1:0] ld1_dist_row;
  wire [2*SLOTS*`TKY_MDP_CONF_W-1:0] ld1_conf_row;

  // Delivered predictions and the load pipe's learning between the lookup, the records and the fields
  wire [                        1:0] ld3_valid;
  wire [                 2*LQ_W-1:0] ld3_lq_idx;
  wire [                        1:0] ld3_held;
  wire [            2*SET_TAG_W-1:0] ld3_tag;
  wire [                2*SEQ_W-1:0] ld3_count;
  wire [               2*DIST_W-1:0] ld3_dist;
  wire [                        1:0] learn1_store;
  wire [                 2*SQ_W-1:0] learn1_sq_idx;
  wire [                        1:0] learn2_member;
  wire [            2*SET_TAG_W-1:0] learn2_tag;
  wire [                2*SEQ_W-1:0] learn2_seq;
  wire [                        1:0] learn_valid;
  wire [              2*INDEX_W-1:0] learn_index;
  wire [                        1:0] learn_record;
  wire [             2*PC_TAG_W-1:0] learn_tag;
  wire [               2*DIST_W-1:0] learn_dist;

  // Look up the tables and form the wait masks
  tky_mdp_lookup #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .HASH_W   (HASH_W),
      .PC_TAG_W (PC_TAG_W),
      .SET_TAG_W(SET_TAG_W)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_disp_ld_valid   (s_disp_ld_valid),
      .s_disp_ld_tid     (s_disp_ld_tid),
      .s_disp_ld_pc      (s_disp_ld_pc),
      .s_disp_ld_rob     (s_disp_ld_rob),
      .disp_ld_lq_idx    (disp_ld_lq_idx),
      .s_disp_st_valid   (s_disp_st_valid),
      .s_disp_st_tid     (s_disp_st_tid),
      .s_disp_st_pc      (s_disp_st_pc),
      .s_disp_st_rob     (s_disp_st_rob),
      .s_disp_st_op      (s_disp_st_op),
      .disp_st_sq_idx    (disp_st_sq_idx),
      .ctx_priv          (ctx_priv),
      .ctx_slot          (ctx_slot),
      .ctx_ready         (ctx_ready),
      .pflush_valid      (pflush_valid),
      .pflush_tid        (pflush_tid),
      .pflush_slot       (pflush_slot),
      .ssbd              (ssbd),
      .clear_interval    (clear_interval),
      .srch_valid        (srch_valid),
      .srch_sq_idx       (srch_sq_idx),
      .sq_release        (sq_release),
      .lq_freed          (lq_freed),
      .train1_valid      (train1_valid),
      .train1_load_index (train1_load_index),
      .train1_load_tag   (train1_load_tag),
      .train1_store_index(train1_store_index),
      .train1_store_tag  (train1_store_tag),
      .train1_trained    (train1_trained),
      .train1_epoch      (train1_epoch),
      .set_valid_vec     (set_valid_vec),
      .alias_vec         (alias_vec),
      .epoch_vec         (epoch_vec),
      .ld1_dist_row      (ld1_dist_row),
      .ld1_conf_row      (ld1_conf_row),
      .train2_valid      (train2_valid),
      .train2_load_index (train2_load_index),
      .train2_store_index(train2_store_index),
      .train2_load_owner (train2_load_owner),
      .train2_load_sticky(train2_load_sticky),
      .train2_load_fresh (train2_load_fresh),
      .train2_load_tag   (train2_load_tag),
      .train2_store_tag  (train2_store_tag),
      .ld1_valid_reg     (ld1_valid),
      .ld1_tid_reg       (ld1_tid),
      .ld1_lq_reg        (ld1_lq_idx),
      .ld1_hash_reg      (ld1_hash),
      .ld1_tag_reg       (ld1_tag),
      .st1_valid_reg     (st1_valid),
      .st1_tid_reg       (st1_tid),
      .st1_sq_reg        (st1_sq_idx),
      .st1_hash_reg      (st1_hash),
      .st1_tag_reg       (st1_tag),
      .ld2_trained_reg   (ld2_trained),
      .ld2_epoch_reg     (ld2_epoch),
      .ld3_valid_reg     (ld3_valid),
      .ld3_lq_reg        (ld3_lq_idx),
      .ld3_held_reg      (ld3_held),
      .ld3_tag_reg       (ld3_tag),
      .ld3_count_reg     (ld3_count),
      .ld3_dist_reg      (ld3_dist),
      .learn_read_valid  (learn1_store),
      .learn_read_sq_idx (learn1_sq_idx),
      .learn_read_member (learn2_member),
      .learn_read_tag    (learn2_tag),
      .learn_read_seq    (learn2_seq),
      .mdp_ld_valid      (mdp_ld_valid),
      .mdp_ld_lq_idx     (mdp_ld_lq_idx),
      .mdp_ld_wait_mask  (mdp_ld_wait_mask),
      .evt_hold          (evt_hold),
      .evt_hold_tid      (evt_hold_tid)
  );

  // Hold the valid, alias and violation bits of every entry
  tky_mdp_bits #(
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .PART_W (PART_W)
  ) u_bits (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush_valid      (pflush_valid),
      .flush_part       ({pflush_tid, pflush_slot}),
      .clear_interval   (clear_interval),
      .train_valid      (train2_valid),
      .train_load_index (train2_load_index),
      .train_store_index(train2_store_index),
      .train_load_owner (train2_load_owner),
      .train_load_fresh (train2_load_fresh),
      .set_valid_vec    (set_valid_vec),
      .alias_vec        (alias_vec),
      .epoch_vec        (epoch_vec)
  );

  // Hold the store distance and wait confidence of every entry
  tky_mdp_conf #(
      .THREADS(THREADS),
      .HASH_W (HASH_W),
      .ENTRIES(ENTRIES),
      .INDEX_W(INDEX_W),
      .PART_W (PART_W)
  ) u_conf (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush_valid      (pflush_valid),
      .flush_part       ({pflush_tid, pflush_slot}),
      .clear_interval   (clear_interval),
      .raise_valid      (train2_valid),
      .raise_index      (train2_load_index),
      .raise_tag        (train2_load_tag),
      .raise_store_index(train2_store_index),
      .raise_store_tag  (train2_store_tag),
      .raise_sticky     (train2_load_sticky),
      .raise_fresh      (train2_load_fresh),
      .learn_valid      (learn_valid),
      .learn_index      (learn_index),
      .learn_record     (learn_record),
      .learn_tag        (learn_tag),
      .learn_dist       (learn_dist),
      .s_disp_ld_valid  (s_disp_ld_valid),
      .s_disp_ld_tid    (s_disp_ld_tid),
      .s_disp_ld_pc     (s_disp_ld_pc),
      .ld1_dist_row     (ld1_dist_row),
      .ld1_conf_row     (ld1_conf_row)
  );

  // Read the records of a violating pair, and learn from the load pipe's outcomes
  tky_mdp_train #(
      .THREADS  (THREADS),
      .LQ_DEPTH (LQ_DEPTH),
      .SQ_DEPTH (SQ_DEPTH),
      .HASH_W   (HASH_W),
      .TAG_W    (PC_TAG_W),
      .SET_TAG_W(SET_TAG_W)
  ) u_train (
      .clk               (clk),
      .rst_n             (rst_n),
      .ld1_valid         (ld1_valid),
      .ld1_tid           (ld1_tid),
      .ld1_lq_idx        (ld1_lq_idx),
      .ld1_hash          (ld1_hash),
      .ld1_tag           (ld1_tag),
      .st1_valid         (st1_valid),
      .st1_tid           (st1_tid),
      .st1_sq_idx        (st1_sq_idx),
      .st1_hash          (st1_hash),
      .st1_tag           (st1_tag),
      .ld2_trained       (ld2_trained),
      .ld2_epoch         (ld2_epoch),
      .lq_freed          (lq_freed),
      .ctx_slot          (ctx_slot),
      .train_valid       (train_valid),
      .train_tid         (train_tid),
      .train_lq_idx      (train_lq_idx),
      .train_sq_idx      (train_sq_idx),
      .train1_valid      (train1_valid),
      .train1_load_index (train1_load_index),
      .train1_load_tag   (train1_load_tag),
      .train1_store_index(train1_store_index),
      .train1_store_tag  (train1_store_tag),
      .train1_trained    (train1_trained),
      .train1_epoch      (train1_epoch),
      .ld3_valid         (ld3_valid),
      .ld3_lq_idx        (ld3_lq_idx),
      .ld3_held          (ld3_held),
      .pflush_valid      (pflush_valid),
      .pflush_part       ({pflush_tid, pflush_slot}),
      .clear_interval    (clear_interval),
      .train2_valid      (train2_valid),
      .train2_load_index (train2_load_index),
      .train2_load_tag   (train2_load_tag),
      .train2_store_index(train2_store_index),
      .train2_store_tag  (train2_store_tag),
      .ld3_tag           (ld3_tag),
      .ld3_count         (ld3_count),
      .ld3_dist          (ld3_dist),
      .wb_valid          (wb_valid),
      .wb_lq_idx         (wb_lq_idx),
      .wb_exec           (wb_exec),
      .wb_park           (wb_park),
      .wb_cause          (wb_cause),
      .wb_wait           (wb_wait),
      .wb_fwd0           (wb_fwd0),
      .wb_fwd_idx0       (wb_fwd_idx0),
      .wb_fwd1           (wb_fwd1),
      .wb_fwd_idx1       (wb_fwd_idx1),
      .learn1_store      (learn1_store),
      .learn1_sq_idx     (learn1_sq_idx),
      .learn2_member     (learn2_member),
      .learn2_tag        (learn2_tag),
      .learn2_seq        (learn2_seq),
      .learn_valid       (learn_valid),
      .learn_index       (learn_index),
      .learn_record      (learn_record),
      .learn_tag         (learn_tag),
      .learn_dist        (learn_dist)
  );

endmodule
