// Predicted launch offers

`include "tky_lsu_defs.vh"

module tky_lq_pred_offer #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Entries armed for a launch and their threads
    input wire [LQ_DEPTH-1:0] armed,
    input wire [LQ_DEPTH-1:0] entry_tid,

    // Issue rule and issue record
    input wire [       LQ_DEPTH-1:0] blocked_vec,
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,

    // Offers to the arbiter
    output reg  [                1:0] lch_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] offer_idx,
    output wire [2*`TKY_LQ_IDX_W-1:0] next_offer_idx,
    input  wire [                1:0] lch_take,

    // Entries being issued
    output reg [LQ_DEPTH-1:0] issuing
);

  localparam IDX_W = `TKY_LQ_IDX_W;

  // Offer registers
  reg [      1:0] offer_valid_reg;
  reg [IDX_W-1:0] offer_idx_reg   [0:1];

  assign offer_idx = {offer_idx_reg[1], offer_idx_reg[0]};

  // Find the entries ready to launch. The release and the issue of this cycle are left out of
  // the pick, because an entry they end is no longer armed in the next cycle, where its offer is
  // not driven.
  reg [LQ_DEPTH-1:0] launchable;
  reg [LQ_DEPTH-1:0] offered;

  always @* begin : find_ready
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      offered[i] = 1'b0;
      issuing[i] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (offer_valid_reg[k] && offer_idx_reg[k] == i[IDX_W-1:0]) offered[i] = 1'b1;
        if (rec_valid[k] && rec_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) issuing[i] = 1'b1;
      end
      launchable[i] = armed[i] && !blocked_vec[i];
    end
  end

  // Pick the two lowest launches, and the lowest launch of each thread
  reg             pick_launch_valid[0:1];
  reg [IDX_W-1:0] pick_launch_idx  [0:1];
  reg             pick_thread_valid[0:1];
  reg [IDX_W-1:0] pick_thread_idx  [0:1];

  always @* begin : pick_two
    integer i;

    pick_launch_valid[0] = 1'b0;
    pick_launch_valid[1] = 1'b0;
    pick_launch_idx[0]   = {IDX_W{1'b0}};
    pick_launch_idx[1]   = {IDX_W{1'b0}};
    pick_thread_valid[0] = 1'b0;
    pick_thread_valid[1] = 1'b0;
    pick_thread_idx[0]   = {IDX_W{1'b0}};
    pick_thread_idx[1]   = {IDX_W{1'b0}};
    for (i = LQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (launchable[i] && !offered[i]) begin
        pick_launch_valid[1] = pick_launch_valid[0];
        pick_launch_idx[1] = pick_launch_idx[0];
        pick_launch_valid[0] = 1'b1;
        pick_launch_idx[0] = i[IDX_W-1:0];
        pick_thread_valid[entry_tid[i]] = 1'b1;
        pick_thread_idx[entry_tid[i]] = i[IDX_W-1:0];
      end
    end
  end

  // Drive the registered offers while their entry is still armed. The issue rule of an armed
  // entry only ever lets it go, so an offer picked while the entry was free to launch stays free
  // to launch. Reading only local flops here keeps the LQ's release and issue rule off the path
  // into the arbiter.
  always @* begin : drive_offers
    integer k;

    for (k = 0; k < 2; k = k + 1) lch_valid[k] = offer_valid_reg[k] && armed[offer_idx_reg[k]];
  end

  // Keep a refused offer in its slot and fill the free slots from the picks
  // An offer withdrawn by an issue of its entry is replaced at once, to avoid an empty cycle. A
  // free slot goes to the thread that the other slot does not offer, so both threads get launches.
  reg [      1:0] offer_keep;
  reg [      1:0] offer_valid_next;
  reg [IDX_W-1:0] offer_idx_next   [0:1];

  assign next_offer_idx = {offer_idx_next[1], offer_idx_next[0]};

  always @* begin : refill_offers
    integer k;
    integer j;
    reg both_threads;
    reg [1:0] offer_issued;
    reg [1:0] single_valid;
    reg [IDX_W-1:0] single_idx[0:1];
    reg spare_thread;
    reg [IDX_W-1:0] pair_idx;
    reg refill_valid;
    reg [IDX_W-1:0] refill_idx;

    // Withdraw an offer whose entry is issued, comparing indices so that the issue meets no
    // decode and select before the keep
    for (k = 0; k < 2; k = k + 1) begin
      offer_issued[k] = 1'b0;
      for (j = 0; j < 2; j = j + 1) begin
        if (rec_valid[j] && rec_lq_idx[j*IDX_W+:IDX_W] == offer_idx_reg[k]) offer_issued[k] = 1'b1;
      end
      offer_keep[k] = lch_valid[k] && !lch_take[k] && !offer_issued[k];
    end

    // Refill a single free slot from the thread that the kept slot does not offer, found for
    // either slot ahead of the keep
    for (k = 0; k < 2; k = k + 1) begin
      spare_thread = !entry_tid[offer_idx_reg[1-k]];
      single_valid[k] = pick_launch_valid[0];
      single_idx[k] = pick_thread_valid[spare_thread] ? pick_thread_idx[spare_thread] :
          pick_launch_idx[0];
    end

    // Choose each slot's refill ahead of its own keep, so that the late take and issue select
    // only the last two steps
    both_threads = pick_thread_valid[0] && pick_thread_valid[1];
    for (k = 0; k < 2; k = k + 1) begin
      pair_idx = both_threads ? pick_thread_idx[k] : pick_launch_idx[k];
      refill_valid = offer_keep[1-k] ? single_valid[k] : pick_launch_valid[k];
      refill_idx = offer_keep[1-k] ? single_idx[k] : pair_idx;
      offer_valid_next[k] = offer_keep[k] || refill_valid;
      offer_idx_next[k] = offer_keep[k] ? offer_idx_reg[k] : refill_idx;
    end
  end

  // Update the offers
  always @(posedge clk) begin : update_control
    integer k;

    if (!rst_n) begin
      offer_valid_reg <= 2'b00;
      for (k = 0; k < 2; k = k + 1) offer_idx_reg[k] <= {IDX_W{1'b0}};
    end else begin
      offer_valid_reg <= offer_valid_next;
      for (k = 0; k < 2; k = k + 1) offer_idx_reg[k] <= offer_idx_next[k];
    end
  end

endmodule
