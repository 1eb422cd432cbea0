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
    input wire                       alloc_slot1_older,

    // Entry status
    input wire [           LQ_DEPTH-1:0] ready_vec,
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input wire [           LQ_DEPTH-1:0] kill_vec,

    // Offers
    output wire [           1:0] offer_valid,
    output wire [2*LQ_DEPTH-1:0] offer_onehot,
    input  wire [           1:0] offer_take,
    output wire [  LQ_DEPTH-1:0] taken_vec,

    // Age matrix rows, bit j of row i set when entry j is older
    output reg [LQ_DEPTH*LQ_DEPTH-1:0] older_vec
);

  localparam PAIRS = LQ_DEPTH * (LQ_DEPTH - 1) / 2;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Age matrix, one bit per pair, set when the lower index is older
  reg [   PAIRS-1:0] order_reg;
  reg [   PAIRS-1:0] order_next;
  reg [LQ_DEPTH-1:0] older_row   [0:LQ_DEPTH-1];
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

  // Drop a standing offer when an older entry of its thread is waiting
  reg [1:0] replace;
  reg [1:0] killed;
  reg [`TKY_ROB_W-1:0] offer_rob;
  reg offer_tid;
  reg [LQ_DEPTH-1:0] older_than_offer;

  always @* begin : check_offers
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      offer_rob = {`TKY_ROB_W{1'b0}};
      offer_tid = 1'b0;
      killed[k] = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (offer_onehot_reg[k*LQ_DEPTH+i]) begin
          offer_rob = offer_rob | rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W];
          offer_tid = offer_tid | tid_vec[i];
          killed[k] = killed[k] | kill_vec[i];
        end
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        older_than_offer[i] = (rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W] - offer_rob >= ROB_HALF) &&
            (tid_vec[i] == offer_tid);
      end
      replace[k] = |(pool & older_than_offer);
    end
  end

  // Keep or refill each offer
  wire [1:0] offer_live;

  assign offer_live[0] = offer_valid_reg[0] && |(offer_onehot_reg[0+:LQ_DEPTH] & ready_vec);
  assign offer_live[1] = offer_valid_reg[1] && |(offer_onehot_reg[LQ_DEPTH+:LQ_DEPTH] & ready_vec);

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

  // Update age matrix and offers
  always @(posedge clk) begin : update_offers
    if (!rst_n) begin
      order_reg <= {PAIRS{1'b0}};
      offer_valid_reg <= 2'b00;
      offer_onehot_reg <= {(2 * LQ_DEPTH) {1'b0}};
      prio_reg <= 1'b0;
    end else begin
      order_reg <= order_next;
      offer_valid_reg <= offer_valid_next;
      offer_onehot_reg <= offer_onehot_next;
      prio_reg <= (THREADS > 1) ? !prio_reg : 1'b0;
    end
  end

  // Drive outputs
  assign offer_valid = offer_live;
  assign offer_onehot = offer_onehot_reg;
  assign taken_vec = ({LQ_DEPTH{offer_live[0] && offer_take[0]}} &
      offer_onehot_reg[0+:LQ_DEPTH]) | ({LQ_DEPTH{offer_live[1] && offer_take[1]}} &
      offer_onehot_reg[LQ_DEPTH+:LQ_DEPTH]);

endmodule
