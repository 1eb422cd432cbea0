// Ordering search with the replay port's load-load candidate

`include "tky_lsu_defs.vh"

module tky_lq_order_harness #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Searches from C3
    input wire                        ldord_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] ldord_line,
    input wire                        dwr_valid,
    input wire [      `TKY_TID_W-1:0] dwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] dwr_line,
    input wire                        xwr_valid,
    input wire [      `TKY_TID_W-1:0] xwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] xwr_line,

    // Load queue entries
    input wire [           LQ_DEPTH-1:0] lq_alloc,
    input wire [           LQ_DEPTH-1:0] lq_freed,
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_mat,

    // Load commit
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,

    // Executed-load record
    input wire [               LQ_DEPTH-1:0] exec_vec,
    input wire [LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    input wire [LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    input wire [               LQ_DEPTH-1:0] exec_split,

    // Load pipe E2 and E3 stages
    input wire [                 1:0] stg_e2_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] stg_e2_lq_idx,
    input wire [2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input wire [                 1:0] stg_e3_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input wire [2*`TKY_PA_WORD_W-1:0] stg_e3_pa,

    // Older unread operations and open launches
    input wire [                   LQ_DEPTH-1:0] pred_unread_vec,
    input wire [                   LQ_DEPTH-1:0] pred_open_vec,
    input wire [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,

    // Candidate the replay port takes, and discarded launches
    output wire [           `TKY_MAX_THREADS-1:0] ldld_cand_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] ldld_cand_rob,
    output wire [                   LQ_DEPTH-1:0] discard_vec
);

  localparam PICKS = 5;

  wire [              `TKY_MAX_THREADS*PICKS-1:0] pick_valid;
  wire [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] pick_lq_idx;
  wire [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] pick_rob;

  tky_lq_order #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (PICKS)
  ) u_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .ldord_valid      (ldord_valid),
      .ldord_line       (ldord_line),
      .dwr_valid        (dwr_valid),
      .dwr_tid          (dwr_tid),
      .dwr_line         (dwr_line),
      .xwr_valid        (xwr_valid),
      .xwr_tid          (xwr_tid),
      .xwr_line         (xwr_line),
      .lq_alloc         (lq_alloc),
      .lq_freed         (lq_freed),
      .tid_vec          (tid_vec),
      .rob_vec          (rob_vec),
      .older_mat        (older_mat),
      .exec_vec         (exec_vec),
      .exec_pa0         (exec_pa0),
      .exec_pa1         (exec_pa1),
      .exec_split       (exec_split),
      .stg_e2_valid     (stg_e2_valid),
      .stg_e2_lq_idx    (stg_e2_lq_idx),
      .stg_e2_pa        (stg_e2_pa),
      .stg_e3_valid     (stg_e3_valid),
      .stg_e3_lq_idx    (stg_e3_lq_idx),
      .stg_e3_pa        (stg_e3_pa),
      .pred_unread_vec  (pred_unread_vec),
      .pred_open_vec    (pred_open_vec),
      .sq_atomic_pending(sq_atomic_pending),
      .sq_atomic_rob    (sq_atomic_rob),
      .ldld_pick_valid  (pick_valid),
      .ldld_pick_lq_idx (pick_lq_idx),
      .ldld_pick_rob    (pick_rob),
      .discard_vec      (discard_vec)
  );

  tky_rpl_ldld #(
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (PICKS)
  ) u_ldld (
      .pick_valid    (pick_valid),
      .pick_lq_idx   (pick_lq_idx),
      .pick_rob      (pick_rob),
      .s_ldcmt_valid (s_ldcmt_valid),
      .s_ldcmt_lq_idx(s_ldcmt_lq_idx),
      .lq_freed      (lq_freed),
      .cand_valid    (ldld_cand_valid),
      .cand_rob      (ldld_cand_rob)
  );

endmodule
