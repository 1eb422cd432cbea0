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
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Store dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [    `TKY_PC_W-1:0] s_disp_st_pc,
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
    input wire [     LQ_DEPTH-1:0] lq_release,

    // Training from the violation pick
    input wire                     train_valid,
    input wire [   `TKY_TID_W-1:0] train_tid,
    input wire [`TKY_LQ_IDX_W-1:0] train_lq_idx,
    input wire [`TKY_SQ_IDX_W-1:0] train_sq_idx,

    // Prediction to the LQ
    output wire [                1:0] mdp_ld_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    output wire [     2*SQ_DEPTH-1:0] mdp_ld_wait_mask,

    // Event pulses
    output wire [             1:0] evt_hold,
    output wire [2*`TKY_TID_W-1:0] evt_hold_tid,
    output wire                    evt_clear
);

  localparam HASH_W = `TKY_MDP_IDX_W - `TKY_TID_W - `TKY_CTX_W;
  localparam PC_TAG_W = 8;
  localparam INDEX_W = `TKY_MDP_IDX_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;

  // Stage-1 ops and the training pair between the lookup and the training read
  wire [                 1:0] ld1_valid;
  wire [    2*`TKY_TID_W-1:0] ld1_tid;
  wire [          2*LQ_W-1:0] ld1_lq_idx;
  wire [        2*HASH_W-1:0] ld1_hash;
  wire [      2*PC_TAG_W-1:0] ld1_tag;
  wire                        st1_valid;
  wire [      `TKY_TID_W-1:0] st1_tid;
  wire [            SQ_W-1:0] st1_sq_idx;
  wire [          HASH_W-1:0] st1_hash;
  wire [        PC_TAG_W-1:0] st1_tag;
  wire                        train1_valid;
  wire [         INDEX_W-1:0] train1_load_index;
  wire [        PC_TAG_W-1:0] train1_load_tag;
  wire [         INDEX_W-1:0] train1_store_index;
  wire [        PC_TAG_W-1:0] train1_store_tag;

  // Entry bits and the merged training update between the tables and the bits
  wire [`TKY_MDP_ENTRIES-1:0] set_valid_vec;
  wire [`TKY_MDP_ENTRIES-1:0] alias_vec;
  wire [`TKY_MDP_ENTRIES-1:0] shared_vec;
  wire                        train2_valid;
  wire [         INDEX_W-1:0] train2_load_index;
  wire [         INDEX_W-1:0] train2_store_index;
  wire                        train2_load_owner;

  // Look up the tables and form the wait masks
  tky_mdp_lookup #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .HASH_W  (HASH_W),
      .PC_TAG_W(PC_TAG_W)
  ) u_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_disp_ld_valid   (s_disp_ld_valid),
      .s_disp_ld_tid     (s_disp_ld_tid),
      .s_disp_ld_pc      (s_disp_ld_pc),
      .disp_ld_lq_idx    (disp_ld_lq_idx),
      .s_disp_st_valid   (s_disp_st_valid),
      .s_disp_st_tid     (s_disp_st_tid),
      .s_disp_st_pc      (s_disp_st_pc),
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
      .lq_release        (lq_release),
      .train1_valid      (train1_valid),
      .train1_load_index (train1_load_index),
      .train1_load_tag   (train1_load_tag),
      .train1_store_index(train1_store_index),
      .train1_store_tag  (train1_store_tag),
      .set_valid_vec     (set_valid_vec),
      .alias_vec         (alias_vec),
      .shared_vec        (shared_vec),
      .train2_valid      (train2_valid),
      .train2_load_index (train2_load_index),
      .train2_store_index(train2_store_index),
      .train2_load_owner (train2_load_owner),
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
      .mdp_ld_valid      (mdp_ld_valid),
      .mdp_ld_lq_idx     (mdp_ld_lq_idx),
      .mdp_ld_wait_mask  (mdp_ld_wait_mask),
      .evt_hold          (evt_hold),
      .evt_hold_tid      (evt_hold_tid),
      .evt_clear         (evt_clear)
  );

  // Hold the valid, alias and shared bits of every entry
  tky_mdp_bits #(
      .ENTRIES(`TKY_MDP_ENTRIES),
      .INDEX_W(INDEX_W),
      .PART_W (`TKY_TID_W + `TKY_CTX_W)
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
      .set_valid_vec    (set_valid_vec),
      .alias_vec        (alias_vec),
      .shared_vec       (shared_vec)
  );

  // Read the records of a violating pair
  tky_mdp_train #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH),
      .HASH_W  (HASH_W),
      .TAG_W   (PC_TAG_W)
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
      .ctx_slot          (ctx_slot),
      .train_valid       (train_valid),
      .train_tid         (train_tid),
      .train_lq_idx      (train_lq_idx),
      .train_sq_idx      (train_sq_idx),
      .train1_valid      (train1_valid),
      .train1_load_index (train1_load_index),
      .train1_load_tag   (train1_load_tag),
      .train1_store_index(train1_store_index),
      .train1_store_tag  (train1_store_tag)
  );

endmodule
