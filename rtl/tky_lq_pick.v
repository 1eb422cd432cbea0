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
    output reg  [2*`TKY_LQ_IDX_W-1:0] offer_lq_idx,
    output reg  [   2*`TKY_TID_W-1:0] offer_tid,
    output reg  [   2*`TKY_ROB_W-1:0] offer_rob,
    input  wire [                1:0] offer_take,

    // Offers kept unless taken, and the candidates that refill the others
    output wire [                1:0] offer_hold,
    output wire [2*`TKY_LQ_IDX_W-1:0] cand_lq_idx,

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

  // Offer and candidate registers
  reg  [           1:0] offer_valid_reg;
  reg  [2*LQ_DEPTH-1:0] offer_onehot_reg;
  reg  [           1:0] hold_reg;
  reg  [           1:0] cand_valid_reg;
  reg  [2*LQ_DEPTH-1:0] cand_onehot_reg;
  reg  [   2*IDX_W-1:0] cand_idx_reg;
  reg  [           1:0] cand_tid_reg;
  reg  [   2*ROB_W-1:0] cand_rob_reg;
  reg                   prio_reg;

  // Gather ready entries that are neither offered nor candidates
  wire [  LQ_DEPTH-1:0] pool;
  wire [  LQ_DEPTH-1:0] pool_thread1;
  wire [  LQ_DEPTH-1:0] pool_thread0;
  wire [  LQ_DEPTH-1:0] pool_rest;
  wire [  LQ_DEPTH-1:0] rest_thread1;
  wire [  LQ_DEPTH-1:0] rest_thread0;

  // Leave flushed entries in the pool to keep the flush off the pick path. A candidate is
  // checked against the flush of its pick cycle in the next cycle instead.
  assign pool = ready_vec & ~offer_onehot_reg[0+:LQ_DEPTH] & ~offer_onehot_reg[LQ_DEPTH+:LQ_DEPTH] &
      ~cand_onehot_reg[0+:LQ_DEPTH] & ~cand_onehot_reg[LQ_DEPTH+:LQ_DEPTH];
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

  // Order the picks, preferred thread first
  wire [LQ_DEPTH-1:0] first_pref = prio_reg ? first & tid_vec : first & ~tid_vec;
  wire [LQ_DEPTH-1:0] first_other = prio_reg ? first & ~tid_vec : first & tid_vec;
  wire [LQ_DEPTH-1:0] second_pref = prio_reg ? second & tid_vec : second & ~tid_vec;
  wire [LQ_DEPTH-1:0] second_other = prio_reg ? second & ~tid_vec : second & tid_vec;
  wire has_pref = |first_pref;
  wire has_other = |first_other;
  wire [LQ_DEPTH-1:0] pick_x = has_pref ? first_pref : first_other;
  wire [LQ_DEPTH-1:0] pick_y = (has_pref && has_other) ? first_other :
      has_pref ? second_pref : second_other;
  wire has_x = has_pref || has_other;
  wire has_y = |pick_y;

  // Read the index, thread and ROB index of both picks
  reg [IDX_W-1:0] x_idx;
  reg [IDX_W-1:0] y_idx;
  reg x_tid;
  reg y_tid;
  reg [ROB_W-1:0] x_rob;
  reg [ROB_W-1:0] y_rob;

  always @* begin : read_picks
    integer i;

    x_idx = {IDX_W{1'b0}};
    y_idx = {IDX_W{1'b0}};
    x_tid = 1'b0;
    y_tid = 1'b0;
    x_rob = {ROB_W{1'b0}};
    y_rob = {ROB_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (pick_x[i]) begin
        x_idx = x_idx | i[IDX_W-1:0];
        x_tid = x_tid | tid_vec[i];
        x_rob = x_rob | rob_vec[i*ROB_W+:ROB_W];
      end
      if (pick_y[i]) begin
        y_idx = y_idx | i[IDX_W-1:0];
        y_tid = y_tid | tid_vec[i];
        y_rob = y_rob | rob_vec[i*ROB_W+:ROB_W];
      end
    end
  end

  // Find offers and candidates that a flush removes
  reg [`TKY_MAX_THREADS-1:0] flush_valid_last;
  reg [`TKY_MAX_THREADS*ROB_W-1:0] flush_rob_last;
  reg [1:0] offer_killed;
  reg [1:0] cand_live;

  always @* begin : check_flush
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      offer_killed[k] =
          flushed(s_flush_valid, s_flush_rob, offer_tid[k], offer_rob[k*ROB_W+:ROB_W]);
      cand_live[k] = cand_valid_reg[k] &&
          !flushed(s_flush_valid, s_flush_rob, cand_tid_reg[k], cand_rob_reg[k*ROB_W+:ROB_W]) &&
          !flushed(flush_valid_last, flush_rob_last, cand_tid_reg[k], cand_rob_reg[k*ROB_W+:ROB_W]);
    end
  end

  // Drop a standing offer when an older entry of its thread waits, one cycle later
  reg [1:0] replace;
  reg [LQ_DEPTH-1:0] older_than_offer;
  wire [LQ_DEPTH-1:0] waiting = pool | cand_onehot_reg[0+:LQ_DEPTH] | cand_onehot_reg[LQ_DEPTH+:LQ_DEPTH];

  always @* begin : check_offers
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        older_than_offer[i] = (rob_vec[i*ROB_W+:ROB_W] - offer_rob[k*ROB_W+:ROB_W] >= ROB_HALF) &&
            (tid_vec[i] == offer_tid[k]);
      end
      replace[k] = |(waiting & older_than_offer);
    end
  end

  // Keep each held offer that the arbiter did not take. The entry and address units load their
  // offer fields with the same rule from hold_reg, so the take is the only late input.
  wire [           1:0] keep = hold_reg & ~offer_take;
  wire [           1:0] consumed = {~keep[0] & ~keep[1], ~keep[0] | ~keep[1]};

  // Refill free offer slots, the first free slot from candidate 0
  reg  [           1:0] offer_valid_next;
  reg  [2*LQ_DEPTH-1:0] offer_onehot_next;
  reg  [   2*IDX_W-1:0] offer_idx_next;
  reg  [           1:0] offer_tid_next;
  reg  [   2*ROB_W-1:0] offer_rob_next;
  reg  [           1:0] hold_next;

  always @* begin : refill_offers
    integer k;
    integer source;

    for (k = 0; k < 2; k = k + 1) begin
      source = (k == 1 && keep[0]) ? 0 : k;
      if (keep[k]) begin
        offer_valid_next[k] = offer_valid_reg[k] && !offer_killed[k];
        offer_onehot_next[k*LQ_DEPTH+:LQ_DEPTH] = offer_onehot_reg[k*LQ_DEPTH+:LQ_DEPTH];
        offer_idx_next[k*IDX_W+:IDX_W] = offer_lq_idx[k*IDX_W+:IDX_W];
        offer_tid_next[k] = offer_tid[k];
        offer_rob_next[k*ROB_W+:ROB_W] = offer_rob[k*ROB_W+:ROB_W];
      end else begin
        offer_valid_next[k] = cand_live[source];
        offer_onehot_next[k*LQ_DEPTH+:LQ_DEPTH] = cand_onehot_reg[source*LQ_DEPTH+:LQ_DEPTH];
        offer_idx_next[k*IDX_W+:IDX_W] = cand_idx_reg[source*IDX_W+:IDX_W];
        offer_tid_next[k] = cand_tid_reg[source];
        offer_rob_next[k*ROB_W+:ROB_W] = cand_rob_reg[source*ROB_W+:ROB_W];
      end
      hold_next[k] = offer_valid_next[k] && !(keep[k] && replace[k]);
    end
  end

  // Refill the candidates, moving a remaining candidate 1 ahead of the new picks
  reg [           1:0] cand_valid_next;
  reg [2*LQ_DEPTH-1:0] cand_onehot_next;
  reg [   2*IDX_W-1:0] cand_idx_next;
  reg [           1:0] cand_tid_next;
  reg [   2*ROB_W-1:0] cand_rob_next;

  always @* begin : refill_candidates
    reg keep_first;
    reg keep_second;
    reg second_to_first;

    keep_first = !consumed[0] && cand_live[0];
    keep_second = !consumed[1] && cand_live[1];
    second_to_first = !keep_first && keep_second;

    // Candidate 0
    if (keep_first) begin
      cand_valid_next[0] = 1'b1;
      cand_onehot_next[0+:LQ_DEPTH] = cand_onehot_reg[0+:LQ_DEPTH];
      cand_idx_next[0+:IDX_W] = cand_idx_reg[0+:IDX_W];
      cand_tid_next[0] = cand_tid_reg[0];
      cand_rob_next[0+:ROB_W] = cand_rob_reg[0+:ROB_W];
    end else if (second_to_first) begin
      cand_valid_next[0] = 1'b1;
      cand_onehot_next[0+:LQ_DEPTH] = cand_onehot_reg[LQ_DEPTH+:LQ_DEPTH];
      cand_idx_next[0+:IDX_W] = cand_idx_reg[IDX_W+:IDX_W];
      cand_tid_next[0] = cand_tid_reg[1];
      cand_rob_next[0+:ROB_W] = cand_rob_reg[ROB_W+:ROB_W];
    end else begin
      cand_valid_next[0] = has_x;
      cand_onehot_next[0+:LQ_DEPTH] = pick_x;
      cand_idx_next[0+:IDX_W] = x_idx;
      cand_tid_next[0] = x_tid;
      cand_rob_next[0+:ROB_W] = x_rob;
    end

    // Candidate 1
    if (keep_first && keep_second) begin
      cand_valid_next[1] = 1'b1;
      cand_onehot_next[LQ_DEPTH+:LQ_DEPTH] = cand_onehot_reg[LQ_DEPTH+:LQ_DEPTH];
      cand_idx_next[IDX_W+:IDX_W] = cand_idx_reg[IDX_W+:IDX_W];
      cand_tid_next[1] = cand_tid_reg[1];
      cand_rob_next[ROB_W+:ROB_W] = cand_rob_reg[ROB_W+:ROB_W];
    end else if (keep_first || second_to_first) begin
      cand_valid_next[1] = has_x;
      cand_onehot_next[LQ_DEPTH+:LQ_DEPTH] = pick_x;
      cand_idx_next[IDX_W+:IDX_W] = x_idx;
      cand_tid_next[1] = x_tid;
      cand_rob_next[ROB_W+:ROB_W] = x_rob;
    end else begin
      cand_valid_next[1] = has_y;
      cand_onehot_next[LQ_DEPTH+:LQ_DEPTH] = pick_y;
      cand_idx_next[IDX_W+:IDX_W] = y_idx;
      cand_tid_next[1] = y_tid;
      cand_rob_next[ROB_W+:ROB_W] = y_rob;
    end
  end

  // Tell whether a flush removes an entry of the given thread and ROB index
  function automatic flushed;
    input [`TKY_MAX_THREADS-1:0] valid;
    input [`TKY_MAX_THREADS*ROB_W-1:0] rob;
    input thread;
    input [ROB_W-1:0] entry_rob;
    begin
      flushed = valid[thread] && (entry_rob - rob[thread*ROB_W+:ROB_W] < ROB_HALF);
    end
  endfunction

  // Update age matrix, offers and candidates
  always @(posedge clk) begin : update_offers
    if (!rst_n) begin
      order_reg <= {PAIRS{1'b0}};
      offer_valid_reg <= 2'b00;
      offer_onehot_reg <= {(2 * LQ_DEPTH) {1'b0}};
      offer_lq_idx <= {(2 * IDX_W) {1'b0}};
      offer_tid <= 2'b00;
      offer_rob <= {(2 * ROB_W) {1'b0}};
      hold_reg <= 2'b00;
      cand_valid_reg <= 2'b00;
      cand_onehot_reg <= {(2 * LQ_DEPTH) {1'b0}};
      cand_idx_reg <= {(2 * IDX_W) {1'b0}};
      cand_tid_reg <= 2'b00;
      cand_rob_reg <= {(2 * ROB_W) {1'b0}};
      flush_valid_last <= {`TKY_MAX_THREADS{1'b0}};
      flush_rob_last <= {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
      prio_reg <= 1'b0;
    end else begin
      order_reg <= order_next;
      offer_valid_reg <= offer_valid_next;
      offer_onehot_reg <= offer_onehot_next;
      offer_lq_idx <= offer_idx_next;
      offer_tid <= offer_tid_next;
      offer_rob <= offer_rob_next;
      hold_reg <= hold_next;
      cand_valid_reg <= cand_valid_next;
      cand_onehot_reg <= cand_onehot_next;
      cand_idx_reg <= cand_idx_next;
      cand_tid_reg <= cand_tid_next;
      cand_rob_reg <= cand_rob_next;
      flush_valid_last <= s_flush_valid;
      flush_rob_last <= s_flush_rob;
      prio_reg <= (THREADS > 1) ? !prio_reg : 1'b0;
    end
  end

  // Drive outputs. A flush in the cycle of an offer is left to the arbiter, which drops every
  // candidate that the flush removes.
  assign offer_valid  = offer_valid_reg;
  assign offer_onehot = offer_onehot_reg;
  assign offer_hold   = hold_reg;
  assign cand_lq_idx  = cand_idx_reg;

endmodule
