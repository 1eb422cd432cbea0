// Replay pick assertions

`include "tky_lsu_defs.vh"

module tky_lq_pick_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [                    1:0] offer_valid,
    input logic [         2*LQ_DEPTH-1:0] offer_onehot,
    input logic [    2*`TKY_LQ_IDX_W-1:0] offer_lq_idx,
    input logic [       2*`TKY_TID_W-1:0] offer_tid,
    input logic [       2*`TKY_ROB_W-1:0] offer_rob,
    input logic [                    1:0] offer_take,
    input logic [                    1:0] offer_hold,
    input logic [                    1:0] cand_valid,
    input logic [         2*LQ_DEPTH-1:0] cand_onehot,
    input logic [           LQ_DEPTH-1:0] ready_vec,
    input logic [           LQ_DEPTH-1:0] tid_vec,
    input logic [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec
);

  localparam int IDX_W = `TKY_LQ_IDX_W;
  localparam int ROB_W = `TKY_ROB_W;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Find the entry of each offer
  logic [IDX_W-1:0] entry[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      entry[k] = '0;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (offer_onehot[k*LQ_DEPTH+i]) entry[k] = i[IDX_W-1:0];
      end
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_offer
    // Offer a single ready entry
    a_offer_onehot :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) offer_valid[k] |-> $onehot(
        offer_onehot[k*LQ_DEPTH+:LQ_DEPTH]
    ) && (offer_onehot[k*LQ_DEPTH+:LQ_DEPTH] & ready_vec) != '0)
    else $error("lq_pick: offer %0d names no ready entry", k);

    // Carry the index, thread and ROB index of that entry
    a_offer_fields :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) offer_valid[k] |->
        offer_lq_idx[k*IDX_W+:IDX_W] == entry[k] && offer_tid[k] == tid_vec[entry[k]] &&
        offer_rob[k*ROB_W+:ROB_W] == rob_vec[entry[k]*ROB_W+:ROB_W])
    else $error("lq_pick: offer %0d fields differ from its entry", k);

    // Take only valid offers
    a_take_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) offer_take[k] |-> offer_valid[k])
    else $error("lq_pick: offer %0d taken while not valid", k);
  end

  for (genvar k = 0; k < 2; k++) begin : g_cand
    // Hold only valid offers
    a_hold_valid :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) offer_hold[k] |-> offer_valid[k])
    else $error("lq_pick: offer %0d held while not valid", k);

    // Keep candidates apart from the offers and from each other
    a_cand_apart :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) cand_valid[k] |->
        (cand_onehot[k*LQ_DEPTH+:LQ_DEPTH] & (offer_onehot[0+:LQ_DEPTH] |
        offer_onehot[LQ_DEPTH+:LQ_DEPTH] | cand_onehot[(1-k)*LQ_DEPTH+:LQ_DEPTH])) == '0)
    else $error("lq_pick: candidate %0d is also on offer or the other candidate", k);
  end

  // Never offer one entry twice
  a_offer_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
      &offer_valid |-> (offer_onehot[0+:LQ_DEPTH] & offer_onehot[LQ_DEPTH+:LQ_DEPTH]) == '0)
  else $error("lq_pick: both offers name one entry");

endmodule

bind tky_lq_pick tky_lq_pick_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lq_pick_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .offer_valid (offer_valid),
    .offer_onehot(offer_onehot),
    .offer_lq_idx(offer_lq_idx),
    .offer_tid   (offer_tid),
    .offer_rob   (offer_rob),
    .offer_take  (offer_take),
    .offer_hold  (offer_hold),
    .cand_valid  (cand_valid_reg),
    .cand_onehot (cand_onehot),
    .ready_vec   (ready_vec),
    .tid_vec     (tid_vec),
    .rob_vec     (rob_vec)
);
