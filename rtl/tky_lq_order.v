// Load-load ordering search

`include "tky_lsu_defs.vh"

module tky_lq_order #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter PICKS    = 5
) (
    input wire clk,
    input wire rst_n,

    // Lines losing write permission or leaving the cache, from C3
    input wire                        ldord_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] ldord_line,

    // Drain writes of one thread, from C3
    input wire                        dwr_valid,
    input wire [      `TKY_TID_W-1:0] dwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] dwr_line,

    // AMO and successful SC writes of one thread, from C3
    input wire                        xwr_valid,
    input wire [      `TKY_TID_W-1:0] xwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] xwr_line,

    // Load queue entries
    input wire [           LQ_DEPTH-1:0] lq_alloc,
    input wire [           LQ_DEPTH-1:0] lq_freed,
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_mat,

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

    // Older operations that have not read data, and launches not yet matched
    input wire [                   LQ_DEPTH-1:0] pred_unread_vec,
    input wire [                   LQ_DEPTH-1:0] pred_open_vec,
    input wire [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,

    // Oldest found loads of each thread, oldest first, for the replay port
    output wire [              `TKY_MAX_THREADS*PICKS-1:0] ldld_pick_valid,
    output wire [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] ldld_pick_lq_idx,
    output wire [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] ldld_pick_rob,

    // Launches found before their address matched
    output wire [LQ_DEPTH-1:0] discard_vec
);

  localparam HALF = LQ_DEPTH / 2;
  localparam PA_W = `TKY_PA_WORD_W;

  wire [LQ_DEPTH-1:0] hit_vec;
  wire [LQ_DEPTH-1:0] hit_tid;

  // Search each half of the entries against both lines
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      tky_lq_order_half #(
          .THREADS (THREADS),
          .LQ_DEPTH(LQ_DEPTH),
          .BASE    (half * HALF),
          .ENTRIES (HALF)
      ) u_half (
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
          .exec_vec         (exec_vec),
          .pred_unread_vec  (pred_unread_vec),
          .rob_vec          (rob_vec[half*HALF*`TKY_ROB_W+:HALF*`TKY_ROB_W]),
          .older_mat        (older_mat[half*HALF*LQ_DEPTH+:HALF*LQ_DEPTH]),
          .exec_pa0         (exec_pa0[half*HALF*PA_W+:HALF*PA_W]),
          .exec_pa1         (exec_pa1[half*HALF*PA_W+:HALF*PA_W]),
          .exec_split       (exec_split[half*HALF+:HALF]),
          .pred_open_vec    (pred_open_vec[half*HALF+:HALF]),
          .stg_e2_valid     (stg_e2_valid),
          .stg_e2_lq_idx    (stg_e2_lq_idx),
          .stg_e2_pa        (stg_e2_pa),
          .stg_e3_valid     (stg_e3_valid),
          .stg_e3_lq_idx    (stg_e3_lq_idx),
          .stg_e3_pa        (stg_e3_pa),
          .sq_atomic_pending(sq_atomic_pending),
          .sq_atomic_rob    (sq_atomic_rob),
          .hit_vec          (hit_vec[half*HALF+:HALF]),
          .hit_tid          (hit_tid[half*HALF+:HALF]),
          .discard_vec      (discard_vec[half*HALF+:HALF])
      );
    end
  endgenerate

  // Pick the oldest hits of each thread
  tky_lq_order_pick #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (PICKS)
  ) u_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .lq_freed   (lq_freed),
      .rob_vec    (rob_vec),
      .older_mat  (older_mat),
      .hit_vec    (hit_vec),
      .hit_tid    (hit_tid),
      .pick_valid (ldld_pick_valid),
      .pick_lq_idx(ldld_pick_lq_idx),
      .pick_rob   (ldld_pick_rob)
  );

endmodule
