// Executed-load record

`include "tky_lsu_defs.vh"

module tky_lq_exec #(
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Writeback from E3, one per load pipe
    input wire [                  1:0] wb_valid,
    input wire [  2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                  1:0] wb_exec,
    input wire [                  1:0] wb_split,
    input wire [ 2*`TKY_PA_WORD_W-1:0] wb_pa0,
    input wire [2*`TKY_WORD_BYTES-1:0] wb_mask0,
    input wire [                  1:0] wb_fwd0,
    input wire [  2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx0,
    input wire [ 2*`TKY_PA_WORD_W-1:0] wb_pa1,
    input wire [2*`TKY_WORD_BYTES-1:0] wb_mask1,
    input wire [                  1:0] wb_fwd1,
    input wire [  2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx1,

    // Store queue state
    input wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    input wire [           SQ_DEPTH-1:0] sq_release,
    input wire [                    1:0] s_stcmt_valid,
    input wire [    2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,

    // Entries released in the previous cycle
    input wire [LQ_DEPTH-1:0] lq_freed,

    // Record per entry
    output wire [                LQ_DEPTH-1:0] exec_vec,
    output wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    output wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask0,
    output wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    output wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask1,
    output wire [                LQ_DEPTH-1:0] exec_split,
    output wire [                LQ_DEPTH-1:0] exec_fwd0,
    output wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob0,
    output wire [                LQ_DEPTH-1:0] exec_fwd1,
    output wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob1
);

  localparam HALF = LQ_DEPTH / 2;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam ROB_W = `TKY_ROB_W;

  // One instance per half of the entries
  genvar h;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      tky_lq_exec_half #(
          .SQ_DEPTH(SQ_DEPTH),
          .ENTRIES (HALF),
          .FIRST   (h * HALF)
      ) u_half (
          .clk           (clk),
          .rst_n         (rst_n),
          .wb_valid      (wb_valid),
          .wb_lq_idx     (wb_lq_idx),
          .wb_exec       (wb_exec),
          .wb_split      (wb_split),
          .wb_pa0        (wb_pa0),
          .wb_mask0      (wb_mask0),
          .wb_fwd0       (wb_fwd0),
          .wb_fwd_idx0   (wb_fwd_idx0),
          .wb_pa1        (wb_pa1),
          .wb_mask1      (wb_mask1),
          .wb_fwd1       (wb_fwd1),
          .wb_fwd_idx1   (wb_fwd_idx1),
          .sq_cmt_vec    (sq_cmt_vec),
          .sq_rob_vec    (sq_rob_vec),
          .sq_release    (sq_release),
          .s_stcmt_valid (s_stcmt_valid),
          .s_stcmt_sq_idx(s_stcmt_sq_idx),
          .lq_freed      (lq_freed[h*HALF+:HALF]),
          .exec_vec      (exec_vec[h*HALF+:HALF]),
          .exec_pa0      (exec_pa0[h*HALF*PA_W+:HALF*PA_W]),
          .exec_mask0    (exec_mask0[h*HALF*MASK_W+:HALF*MASK_W]),
          .exec_pa1      (exec_pa1[h*HALF*PA_W+:HALF*PA_W]),
          .exec_mask1    (exec_mask1[h*HALF*MASK_W+:HALF*MASK_W]),
          .exec_split    (exec_split[h*HALF+:HALF]),
          .exec_fwd0     (exec_fwd0[h*HALF+:HALF]),
          .exec_fwd_rob0 (exec_fwd_rob0[h*HALF*ROB_W+:HALF*ROB_W]),
          .exec_fwd1     (exec_fwd1[h*HALF+:HALF]),
          .exec_fwd_rob1 (exec_fwd_rob1[h*HALF*ROB_W+:HALF*ROB_W])
      );
    end
  endgenerate

endmodule
