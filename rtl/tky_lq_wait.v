// Load queue store-wait masks

`include "tky_lsu_defs.vh"

module tky_lq_wait #(
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Store-slot dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx,

    // Store queue status
    input wire [SQ_DEPTH-1:0] sq_valid_vec,
    input wire [SQ_DEPTH-1:0] sq_tid_vec,
    input wire [SQ_DEPTH-1:0] sq_blocking_vec,
    input wire [SQ_DEPTH-1:0] sq_release,

    // Dependence prediction, all ones to wait for every older store address
    input wire [                1:0] mdp_ld_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    input wire [     2*SQ_DEPTH-1:0] mdp_ld_wait_mask,
    input wire [       SQ_DEPTH-1:0] sq_order_vec,

    // Store address resolving in this cycle
    input wire                     srch_valid,
    input wire [`TKY_SQ_IDX_W-1:0] srch_sq_idx,

    // Free entries
    input wire [LQ_DEPTH-1:0] free_vec,

    // Issue record for the check in E1
    input  wire [                1:0] rec_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    output reg  [                1:0] look_blocked,

    // Mask tests per entry
    output reg [LQ_DEPTH-1:0] blocked_vec,
    output reg [LQ_DEPTH-1:0] fenced_vec
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Older-store mask per entry
  reg [SQ_DEPTH-1:0] mask_reg       [0:LQ_DEPTH-1];
  reg [SQ_DEPTH-1:0] mask_next      [0:LQ_DEPTH-1];
  reg [LQ_DEPTH-1:0] blocked_next;
  reg [LQ_DEPTH-1:0] fenced_next;

  // Issue record copy for the E1 check
  reg [         1:0] rec_valid_reg;
  reg [ 2*IDX_W-1:0] rec_lq_idx_reg;

  // Build older-store masks for both load slots
  reg [SQ_DEPTH-1:0] disp_mask      [         0:1];

  always @* begin : build_masks
    integer k;
    integer s;
    reg [SQ_DEPTH-1:0] same_thread_sq;
    reg store_older;

    for (k = 0; k < 2; k = k + 1) begin
      same_thread_sq = s_disp_ld_tid[k] ? sq_tid_vec : ~sq_tid_vec;
      disp_mask[k] = sq_valid_vec & sq_blocking_vec & ~sq_release & same_thread_sq;
      store_older = s_disp_st_valid && s_disp_st_tid == s_disp_ld_tid[k] &&
          (s_disp_st_rob - s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W] >= ROB_HALF);
      for (s = 0; s < SQ_DEPTH; s = s + 1) begin
        if (store_older && disp_st_sq_idx == s[`TKY_SQ_IDX_W-1:0]) disp_mask[k][s] = 1'b1;
      end
    end
  end

  // Order bits with the dispatching store
  // The SQ writes the fence and atomic flags of an entry at the end of its dispatch cycle, so
  // take the bit of the entry dispatched now from the op to avoid the previous occupant's bit.
  reg [SQ_DEPTH-1:0] order_now;

  always @* begin : merge_order
    integer s;
    reg disp_st_order;

    disp_st_order = s_disp_st_op == `TKY_SOP_FENCE || s_disp_st_op == `TKY_SOP_AMO ||
        s_disp_st_op == `TKY_SOP_LR || s_disp_st_op == `TKY_SOP_SC;
    order_now = sq_order_vec;
    for (s = 0; s < SQ_DEPTH; s = s + 1) begin
      if (s_disp_st_valid && disp_st_sq_idx == s[`TKY_SQ_IDX_W-1:0]) order_now[s] = disp_st_order;
    end
  end

  // Decode the resolving store
  reg [SQ_DEPTH-1:0] srch_hot;

  always @* begin : decode_search
    integer s;

    for (s = 0; s < SQ_DEPTH; s = s + 1) begin
      srch_hot[s] = srch_valid && srch_sq_idx == s[`TKY_SQ_IDX_W-1:0];
    end
  end

  // Form the terms that every entry shares
  reg [SQ_DEPTH-1:0] keep;
  reg [SQ_DEPTH-1:0] narrow[0:1];
  reg [1:0] disp_fenced;

  always @* begin : shared_terms
    integer k;

    keep = sq_blocking_vec & ~sq_release;
    for (k = 0; k < 2; k = k + 1) begin
      narrow[k] = (mdp_ld_wait_mask[k*SQ_DEPTH+:SQ_DEPTH] & ~srch_hot) | order_now;
      disp_fenced[k] = |(disp_mask[k] & order_now);
    end
  end

  // Compute the next masks as sums of products, because a chain of selects per bit takes the
  // unit past its cell limit. The store resolving now is dropped here, because the predictor
  // registers the store search.
  always @* begin : next_masks
    integer i;
    integer k;
    reg [SQ_DEPTH-1:0] kept;
    reg [1:0] pred_hit;
    reg [1:0] alloc_hit;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        pred_hit[k] = mdp_ld_valid[k] && mdp_ld_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0];
        alloc_hit[k] = free_vec[i] && s_disp_ld_valid[k] &&
            disp_ld_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0];
      end
      kept = mask_reg[i] & keep & {SQ_DEPTH{!free_vec[i]}} &
          (narrow[0] | {SQ_DEPTH{!pred_hit[0]}}) & (narrow[1] | {SQ_DEPTH{!pred_hit[1]}});
      mask_next[i] = kept | ({SQ_DEPTH{alloc_hit[0]}} & disp_mask[0]) |
          ({SQ_DEPTH{alloc_hit[1]}} & disp_mask[1]);
      blocked_next[i] = |mask_next[i];
      fenced_next[i] = |(kept & order_now) || (alloc_hit[0] && disp_fenced[0]) ||
          (alloc_hit[1] && disp_fenced[1]);
    end
  end

  // Update masks
  always @(posedge clk) begin : update_masks
    integer i;

    if (!rst_n) begin
      blocked_vec <= {LQ_DEPTH{1'b0}};
      fenced_vec  <= {LQ_DEPTH{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) mask_reg[i] <= {SQ_DEPTH{1'b0}};
    end else begin
      blocked_vec <= blocked_next;
      fenced_vec  <= fenced_next;
      for (i = 0; i < LQ_DEPTH; i = i + 1) mask_reg[i] <= mask_next[i];
    end
  end

  // Register the issue record
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg  <= 2'b00;
      rec_lq_idx_reg <= {(2 * IDX_W) {1'b0}};
    end else begin
      rec_valid_reg  <= rec_valid;
      rec_lq_idx_reg <= rec_lq_idx;
    end
  end

  // Read the issue rule of the recorded entries
  always @* begin : issue_check
    integer i;
    integer k;

    look_blocked = 2'b00;
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (rec_lq_idx_reg[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          look_blocked[k] = rec_valid_reg[k] & blocked_vec[i];
      end
    end
  end

endmodule
