// Load queue replay pick

`include "tky_lsu_defs.vh"

module tky_lq_pick #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Allocation order
    input wire [                1:0] alloc_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] alloc_idx,
    input wire [   2*`TKY_ROB_W-1:0] alloc_rob,

    // Entry status
    input wire [           LQ_DEPTH-1:0] ready_vec,
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Offers
    output wire [                1:0] offer_valid,
    output wire [     2*LQ_DEPTH-1:0] offer_onehot,
    output wire [     2*LQ_DEPTH-1:0] offer_next,
    output reg  [2*`TKY_LQ_IDX_W-1:0] offer_lq_idx,
    output reg  [   2*`TKY_TID_W-1:0] offer_tid,
    output reg  [   2*`TKY_ROB_W-1:0] offer_rob,
    input  wire [                1:0] offer_take,

    // Age matrix rows, bit j of row i set when entry j is older
    output reg [LQ_DEPTH*LQ_DEPTH-1:0] older_vec
);

  localparam PAIRS = LQ_DEPTH * (LQ_DEPTH - 1) / 2;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam ROB_W = `TKY_ROB_W;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);

  // Order the two dispatch slots
  wire alloc_slot1_older = alloc_rob[ROB_W+:ROB_W] - alloc_rob[0+:ROB_W] >= ROB_HALF;

  // Age matrix, one bit per pair, set when the lower index is older
  reg [PAIRS-1:0] order_reg;
  reg [PAIRS-1:0] order_next;
  reg [LQ_DEPTH-1:0] older_row[0:LQ_DEPTH-1];
  reg [LQ_DEPTH-1:0] alloc_hit;
  reg [LQ_DEPTH-1:0] alloc_first;
  always @* begin : decode_alloc
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      alloc_hit[i] = (alloc_valid[0] && alloc_idx[0+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0]) ||
          (alloc_valid[1] && alloc_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0]);
      alloc_first[i] = alloc_slot1_older ==
          (alloc_valid[1] && alloc_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0]);
    end
  end

  // Order new entries after every live one and derive each row
  always @* begin : order_matrix
    integer i;
    integer bit_index;
    integer j;

    bit_index = 0;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      older_row[i][i] = 1'b0;
      for (j = i + 1; j < LQ_DEPTH; j = j + 1) begin
        if (alloc_hit[i] && alloc_hit[j]) order_next[bit_index] = alloc_first[i];
        else if (alloc_hit[j]) order_next[bit_index] = 1'b1;
        else if (alloc_hit[i]) order_next[bit_index] = 1'b0;
        else order_next[bit_index] = order_reg[bit_index];
        older_row[j][i] = order_reg[bit_index];
        older_row[i][j] = !order_reg[bit_index];
        bit_index = bit_index + 1;
      end
    end
  end

  always @* begin : export_rows
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) older_vec[i*LQ_DEPTH+:LQ_DEPTH] = older_row[i];
  end

  // Offer registers
  reg  [           1:0] offer_valid_reg;
  reg  [           1:0] offer_valid_next;
  reg  [2*LQ_DEPTH-1:0] offer_onehot_reg;
  reg  [2*LQ_DEPTH-1:0] offer_onehot_next;
  reg                   prio_reg;

  // Gather ready entries not on offer
  wire [  LQ_DEPTH-1:0] pool;
  wire [  LQ_DEPTH-1:0] pool_thread1;
  wire [  LQ_DEPTH-1:0] pool_thread0;
  wire [  LQ_DEPTH-1:0] pool_rest;
  wire [  LQ_DEPTH-1:0] rest_thread1;
  wire [  LQ_DEPTH-1:0] rest_thread0;

  // Leave flushed entries in the pool to keep the flush off the pick path, and drop an offer
  // whose entry is no longer ready in the next cycle instead
  assign pool = ready_vec & ~offer_onehot_reg[0+:LQ_DEPTH] & ~offer_onehot_reg[LQ_DEPTH+:LQ_DEPTH];
  assign pool_thread1 = pool & tid_vec;
  assign pool_thread0 = pool & ~tid_vec;
  // Pick the oldest and second oldest of each thread
  reg [LQ_DEPTH-1:0] first;
  reg [LQ_DEPTH-1:0] second;

  always @* begin : pick_first
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      first[i] = pool[i] && !(|((tid_vec[i] ? pool_thread1 : pool_thread0) & older_row[i]));
    end
  end

  assign pool_rest = pool & ~first;
  assign rest_thread1 = pool_rest & tid_vec;
  assign rest_thread0 = pool_rest & ~tid_vec;

  always @* begin : pick_second
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      second[i] = pool_rest[i] && !(|((tid_vec[i] ? rest_thread1 : rest_thread0) & older_row[i]));
    end
  end

  // Order candidates, preferred thread first
  wire [LQ_DEPTH-1:0] first_pref = prio_reg ? first & tid_vec : first & ~tid_vec;
  wire [LQ_DEPTH-1:0] first_other = prio_reg ? first & ~tid_vec : first & tid_vec;
  wire [LQ_DEPTH-1:0] second_pref = prio_reg ? second & tid_vec : second & ~tid_vec;
  wire [LQ_DEPTH-1:0] second_other = prio_reg ? second & ~tid_vec : second & tid_vec;
  wire has_pref = |first_pref;
  wire has_other = |first_other;
  wire [LQ_DEPTH-1:0] cand_x = has_pref ? first_pref : first_other;
  wire [LQ_DEPTH-1:0] cand_y = (has_pref && has_other) ? first_other :
      has_pref ? second_pref : second_other;
  wire has_x = has_pref || has_other;
  wire has_y = |cand_y;

  // Withdraw an offer that a flush of this or the previous cycle removes
  reg [`TKY_MAX_THREADS-1:0] flush_valid_last;
  reg [`TKY_MAX_THREADS*ROB_W-1:0] flush_rob_last;
  reg [1:0] killed;
  reg [1:0] killed_last;

  always @* begin : check_flush
    integer k;
    reg offer_thread;
    reg [ROB_W-1:0] rob;

    for (k = 0; k < 2; k = k + 1) begin
      offer_thread = offer_tid[k];
      rob = offer_rob[k*ROB_W+:ROB_W];
      killed[k] = s_flush_valid[offer_thread] &&
          (rob - s_flush_rob[offer_thread*ROB_W+:ROB_W] < ROB_HALF);
      killed_last[k] = flush_valid_last[offer_thread] &&
          (rob - flush_rob_last[offer_thread*ROB_W+:ROB_W] < ROB_HALF);
    end
  end

  // An offer filled from the pool is ready unless the flush of its fill cycle freed it, and a
  // kept offer stays ready, so its entry state is not read here
  wire [1:0] offer_live = offer_valid_reg & ~killed_last;

  // Drop a standing offer when an older entry of its thread is waiting
  reg [1:0] replace;
  reg [LQ_DEPTH-1:0] older_than_offer;

  always @* begin : check_offers
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        older_than_offer[i] = (rob_vec[i*ROB_W+:ROB_W] - offer_rob[k*ROB_W+:ROB_W] >= ROB_HALF) &&
            (tid_vec[i] == offer_tid[k]);
      end
      replace[k] = |(pool & older_than_offer);
    end
  end

  // Keep or refill each offer
  wire [1:0] keep = offer_live & ~offer_take & ~killed & ~replace;

  always @* begin : refill_offers
    offer_valid_next  = offer_valid_reg;
    offer_onehot_next = offer_onehot_reg;
    case (keep)
      2'b11: ;
      2'b10: begin
        offer_valid_next[0] = has_x;
        offer_onehot_next[0+:LQ_DEPTH] = cand_x;
      end
      2'b01: begin
        offer_valid_next[1] = has_x;
        offer_onehot_next[LQ_DEPTH+:LQ_DEPTH] = cand_x;
      end
      default: begin
        offer_valid_next[0] = has_x;
        offer_onehot_next[0+:LQ_DEPTH] = cand_x;
        offer_valid_next[1] = has_y;
        offer_onehot_next[LQ_DEPTH+:LQ_DEPTH] = cand_y;
      end
    endcase
  end

  // Select the index, thread and ROB index of the next offers
  reg [2*IDX_W-1:0] select_idx;
  reg [        1:0] select_tid;
  reg [2*ROB_W-1:0] select_rob;

  always @* begin : select_fields
    integer i;
    integer k;

    select_idx = {(2 * IDX_W) {1'b0}};
    select_tid = 2'b00;
    select_rob = {(2 * ROB_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (offer_onehot_next[k*LQ_DEPTH+i]) begin
          select_idx[k*IDX_W+:IDX_W] = select_idx[k*IDX_W+:IDX_W] | i[IDX_W-1:0];
          select_tid[k] = select_tid[k] | tid_vec[i];
          select_rob[k*ROB_W+:ROB_W] = select_rob[k*ROB_W+:ROB_W] | rob_vec[i*ROB_W+:ROB_W];
        end
      end
    end
  end

  // Update age matrix and offers
  always @(posedge clk) begin : update_offers
    if (!rst_n) begin
      order_reg <= {PAIRS{1'b0}};
      offer_valid_reg <= 2'b00;
      offer_onehot_reg <= {(2 * LQ_DEPTH) {1'b0}};
      offer_lq_idx <= {(2 * IDX_W) {1'b0}};
      offer_tid <= 2'b00;
      offer_rob <= {(2 * ROB_W) {1'b0}};
      flush_valid_last <= {`TKY_MAX_THREADS{1'b0}};
      flush_rob_last <= {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
      prio_reg <= 1'b0;
    end else begin
      order_reg <= order_next;
      offer_valid_reg <= offer_valid_next;
      offer_onehot_reg <= offer_onehot_next;
      offer_lq_idx <= select_idx;
      offer_tid <= select_tid;
      offer_rob <= select_rob;
      flush_valid_last <= s_flush_valid;
      flush_rob_last <= s_flush_rob;
      prio_reg <= (THREADS > 1) ? !prio_reg : 1'b0;
    end
  end

  // Drive outputs
  assign offer_valid  = offer_live & ~killed;
  assign offer_onehot = offer_onehot_reg;
  assign offer_next   = offer_onehot_next;

endmodule
