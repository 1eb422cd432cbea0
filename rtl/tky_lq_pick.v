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
    output wire [2*`TKY_LQ_IDX_W-1:0] offer_lq_idx,
    output wire [   2*`TKY_TID_W-1:0] offer_tid,
    output wire [   2*`TKY_ROB_W-1:0] offer_rob,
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
      alloc_hit[i] = (alloc_valid[0] && alloc_idx[0+:IDX_W] == i[IDX_W-1:0]) ||
          (alloc_valid[1] && alloc_idx[IDX_W+:IDX_W] == i[IDX_W-1:0]);
      alloc_first[i] = alloc_slot1_older ==
          (alloc_valid[1] && alloc_idx[IDX_W+:IDX_W] == i[IDX_W-1:0]);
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

  // Offer and candidate records: one-hot entry, index, thread and ROB index
  localparam ROB_LSB = 0;
  localparam TID_BIT = ROB_LSB + ROB_W;
  localparam IDX_LSB = TID_BIT + 1;
  localparam ONEHOT_LSB = IDX_LSB + IDX_W;
  localparam RECORD_W = ONEHOT_LSB + LQ_DEPTH;

  reg [1:0] offer_valid_reg;
  reg [RECORD_W-1:0] offer_reg[0:1];
  reg [1:0] hold_reg;
  reg [1:0] cand_valid_reg;
  reg [RECORD_W-1:0] cand_reg[0:1];
  reg prio_reg;

  wire [2*LQ_DEPTH-1:0] cand_onehot = {
    cand_reg[1][ONEHOT_LSB+:LQ_DEPTH], cand_reg[0][ONEHOT_LSB+:LQ_DEPTH]
  };
  wire [LQ_DEPTH-1:0] offered = offer_onehot[0+:LQ_DEPTH] | offer_onehot[LQ_DEPTH+:LQ_DEPTH];
  wire [LQ_DEPTH-1:0] chosen = cand_onehot[0+:LQ_DEPTH] | cand_onehot[LQ_DEPTH+:LQ_DEPTH];

  // Gather ready entries that are neither offered nor candidates. Flushed entries stay in the
  // pool to keep the flush off the pick path, and a candidate is checked against the flush of
  // its pick cycle in the next cycle instead.
  wire [LQ_DEPTH-1:0] pool = ready_vec & ~offered & ~chosen;

  // Keep the oldest entry of each thread in a set
  function automatic [LQ_DEPTH-1:0] oldest;
    input [LQ_DEPTH-1:0] set;
    input [LQ_DEPTH-1:0] threads;
    input [LQ_DEPTH*LQ_DEPTH-1:0] rows;
    integer i;
    begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        oldest[i] = set[i] &&
            !(|(set & (threads[i] ? threads : ~threads) & rows[i*LQ_DEPTH+:LQ_DEPTH]));
      end
    end
  endfunction

  // Pick the oldest and second oldest of each thread
  wire [LQ_DEPTH-1:0] first = oldest(pool, tid_vec, older_vec);
  wire [LQ_DEPTH-1:0] second = oldest(pool & ~first, tid_vec, older_vec);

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

  // Read the record of a one-hot pick
  function automatic [RECORD_W-1:0] record_of;
    input [LQ_DEPTH-1:0] onehot;
    input [LQ_DEPTH-1:0] threads;
    input [LQ_DEPTH*ROB_W-1:0] robs;
    integer i;
    begin
      record_of = {RECORD_W{1'b0}};
      record_of[ONEHOT_LSB+:LQ_DEPTH] = onehot;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (onehot[i]) begin
          record_of[IDX_LSB+:IDX_W] = record_of[IDX_LSB+:IDX_W] | i[IDX_W-1:0];
          record_of[TID_BIT] = record_of[TID_BIT] | threads[i];
          record_of[ROB_LSB+:ROB_W] = record_of[ROB_LSB+:ROB_W] | robs[i*ROB_W+:ROB_W];
        end
      end
    end
  endfunction

  wire [RECORD_W-1:0] x_record = record_of(pick_x, tid_vec, rob_vec);
  wire [RECORD_W-1:0] y_record = record_of(pick_y, tid_vec, rob_vec);

  // Find offers and candidates that a flush removes
  reg [`TKY_MAX_THREADS-1:0] flush_valid_last;
  reg [`TKY_MAX_THREADS*ROB_W-1:0] flush_rob_last;
  reg [1:0] offer_killed;
  reg [1:0] cand_live;

  always @* begin : check_flush
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      offer_killed[k] = flushed(s_flush_valid, s_flush_rob, offer_reg[k]);
      cand_live[k] = cand_valid_reg[k] && !flushed(s_flush_valid, s_flush_rob, cand_reg[k]) &&
          !flushed(flush_valid_last, flush_rob_last, cand_reg[k]);
    end
  end

  // Drop a standing offer when an older entry of its thread waits, one cycle later
  reg [1:0] replace;
  reg [LQ_DEPTH-1:0] older_than_offer;
  wire [LQ_DEPTH-1:0] waiting = pool | chosen;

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
  wire [1:0] keep;
  wire [1:0] consumed;

  assign keep = hold_reg & ~offer_take;
  assign consumed = {~keep[0] & ~keep[1], ~keep[0] | ~keep[1]};

  // Refill free offer slots, the first free slot from candidate 0
  reg [         1:0] offer_valid_next;
  reg [RECORD_W-1:0] offer_next       [0:1];
  reg [         1:0] hold_next;

  always @* begin : refill_offers
    integer k;
    reg source;

    for (k = 0; k < 2; k = k + 1) begin
      source = k == 1 && !keep[0];
      if (keep[k]) begin
        offer_valid_next[k] = offer_valid_reg[k] && !offer_killed[k];
        offer_next[k] = offer_reg[k];
      end else begin
        offer_valid_next[k] = cand_live[source];
        offer_next[k] = cand_reg[source];
      end
      hold_next[k] = offer_valid_next[k] && !(keep[k] && replace[k]);
    end
  end

  // Refill the candidates, moving a remaining candidate 1 ahead of the new picks
  reg [         1:0] cand_valid_next;
  reg [RECORD_W-1:0] cand_next       [0:1];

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
      cand_next[0] = cand_reg[0];
    end else if (second_to_first) begin
      cand_valid_next[0] = 1'b1;
      cand_next[0] = cand_reg[1];
    end else begin
      cand_valid_next[0] = has_x;
      cand_next[0] = x_record;
    end

    // Candidate 1
    if (keep_first && keep_second) begin
      cand_valid_next[1] = 1'b1;
      cand_next[1] = cand_reg[1];
    end else if (keep_first || second_to_first) begin
      cand_valid_next[1] = has_x;
      cand_next[1] = x_record;
    end else begin
      cand_valid_next[1] = has_y;
      cand_next[1] = y_record;
    end
  end

  // Tell whether a flush removes the entry of a record
  function automatic flushed;
    input [`TKY_MAX_THREADS-1:0] valid;
    input [`TKY_MAX_THREADS*ROB_W-1:0] rob;
    input [RECORD_W-1:0] record;
    reg thread;
    begin
      thread  = record[TID_BIT];
      flushed = valid[thread] && (record[ROB_LSB+:ROB_W] - rob[thread*ROB_W+:ROB_W] < ROB_HALF);
    end
  endfunction

  // Update age matrix, offers and candidates
  always @(posedge clk) begin : update_offers
    integer k;

    if (!rst_n) begin
      order_reg <= {PAIRS{1'b0}};
      offer_valid_reg <= 2'b00;
      hold_reg <= 2'b00;
      cand_valid_reg <= 2'b00;
      for (k = 0; k < 2; k = k + 1) begin
        offer_reg[k] <= {RECORD_W{1'b0}};
        cand_reg[k]  <= {RECORD_W{1'b0}};
      end
      flush_valid_last <= {`TKY_MAX_THREADS{1'b0}};
      flush_rob_last <= {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
      prio_reg <= 1'b0;
    end else begin
      order_reg <= order_next;
      offer_valid_reg <= offer_valid_next;
      hold_reg <= hold_next;
      cand_valid_reg <= cand_valid_next;
      for (k = 0; k < 2; k = k + 1) begin
        offer_reg[k] <= offer_next[k];
        cand_reg[k]  <= cand_next[k];
      end
      flush_valid_last <= s_flush_valid;
      flush_rob_last <= s_flush_rob;
      prio_reg <= (THREADS > 1) ? !prio_reg : 1'b0;
    end
  end

  // Drive outputs. A flush in the cycle of an offer is left to the arbiter, which drops every
  // candidate that the flush removes.
  assign offer_valid  = offer_valid_reg;
  assign offer_onehot = {offer_reg[1][ONEHOT_LSB+:LQ_DEPTH], offer_reg[0][ONEHOT_LSB+:LQ_DEPTH]};
  assign offer_lq_idx = {offer_reg[1][IDX_LSB+:IDX_W], offer_reg[0][IDX_LSB+:IDX_W]};
  assign offer_tid    = {offer_reg[1][TID_BIT], offer_reg[0][TID_BIT]};
  assign offer_rob    = {offer_reg[1][ROB_LSB+:ROB_W], offer_reg[0][ROB_LSB+:ROB_W]};
  assign offer_hold   = hold_reg;
  assign cand_lq_idx  = {cand_reg[1][IDX_LSB+:IDX_W], cand_reg[0][IDX_LSB+:IDX_W]};

endmodule
