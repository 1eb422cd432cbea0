// Predicted-launch assertions

`include "tky_lsu_defs.vh"

module tky_lq_pred_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] lch_valid,
    input logic [                 1:0] lch_take,
    input logic [ 2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    input logic [        LQ_DEPTH-1:0] blocked_vec,
    input logic [                 1:0] rec_valid,
    input logic [ 2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input logic [        LQ_DEPTH-1:0] lq_freed,
    input logic [        LQ_DEPTH-1:0] vf_done_vec,
    input logic [        LQ_DEPTH-1:0] vf_rerun_vec,
    input logic [        LQ_DEPTH-1:0] unread_reg,
    input logic [        LQ_DEPTH-1:0] verify_reg,
    input logic [        LQ_DEPTH-1:0] stale_reg,
    input logic [        LQ_DEPTH-1:0] ord_discard_vec,
    input logic [                 1:0] offer_valid_reg,
    input logic [   `TKY_LQ_IDX_W-1:0] offer_idx_port [       2],
    input logic [                 1:0] m_ldvf_valid,
    input logic [ 2*`TKY_LQ_IDX_W-1:0] m_ldvf_lq_idx,
    input logic [`TKY_MAX_THREADS-1:0] addr_cand_valid,
    input logic [                 1:0] resolve_replay,
    input logic [                 1:0] resolve_done,
    input logic [                 2:0] pstate_port    [LQ_DEPTH]
);

  localparam logic [2:0] PS_NONE = 3'd0;
  localparam logic [2:0] PS_ARMED = 3'd1;
  localparam logic [2:0] PS_FLIGHT = 3'd2;
  localparam logic [2:0] PS_SENT = 3'd3;
  localparam logic [2:0] PS_FILL = 3'd5;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // The arbiter takes only live offers of entries free to issue
  a_take0_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lch_take[0] |-> lch_valid[0]);
  a_take1_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lch_take[1] |-> lch_valid[1]);
  a_take0_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    lch_take[0] |-> !blocked_vec[lch_lq_idx[0+:`TKY_LQ_IDX_W]]);
  a_take1_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    lch_take[1] |-> !blocked_vec[lch_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]]);

  // No offer or completion names an entry committed or flushed in the cycle before
  a_offer0_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    lch_valid[0] |-> !lq_freed[lch_lq_idx[0+:`TKY_LQ_IDX_W]]);
  a_offer1_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    lch_valid[1] |-> !lq_freed[lch_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]]);
  a_done0_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    m_ldvf_valid[0] |-> !lq_freed[m_ldvf_lq_idx[0+:`TKY_LQ_IDX_W]]);
  a_done1_not_freed :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    m_ldvf_valid[1] |-> !lq_freed[m_ldvf_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]]);

  // A refused offer stays in its slot unless an issue of its entry withdraws it
  logic [1:0] offer_refused;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [`TKY_LQ_IDX_W-1:0] idx;
      idx = lch_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      offer_refused[k] = lch_valid[k] && !lch_take[k] &&
          !(rec_valid[0] && rec_lq_idx[0+:`TKY_LQ_IDX_W] == idx) &&
          !(rec_valid[1] && rec_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == idx);
    end
  end

  a_offer0_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    offer_refused[0] |=> offer_valid_reg[0] && offer_idx_port[0] == $past(
      lch_lq_idx[0+:`TKY_LQ_IDX_W]
  ));
  a_offer1_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    offer_refused[1] |=> offer_valid_reg[1] && offer_idx_port[1] == $past(
      lch_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]
  ));

  a_take_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    &lch_take |-> lch_lq_idx[0+:`TKY_LQ_IDX_W] != lch_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]);

  // A load completes or runs again, never both
  a_done_rerun_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (vf_done_vec & vf_rerun_vec) == '0);

  // A replay is raised only for data that was sent, and a completion only on a match
  a_replay_sent :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) |addr_cand_valid |-> $past(
      |resolve_replay
  ));
  a_ldvf_done :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) m_ldvf_valid == $past(
      resolve_done
  ));

  genvar gi;
  generate
    for (gi = 0; gi < LQ_DEPTH; gi++) begin : g_entry
      logic [2:0] state_now;
      logic [2:0] state_last;

      assign state_now = pstate_port[gi];

      always_ff @(posedge clk) state_last <= state_now;

      // A load is launched from the armed state, and armed again only after a miss of its launch
      a_flight_from_armed :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        state_now == PS_FLIGHT && state_last != PS_FLIGHT |-> state_last == PS_ARMED);
      a_armed_from :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        state_now == PS_ARMED && state_last != PS_ARMED |->
          state_last == PS_NONE || state_last == PS_FLIGHT || state_last == PS_FILL);
      a_fill_from_flight :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        state_now == PS_FILL && state_last != PS_FILL |-> state_last == PS_FLIGHT);

      // Only a launch that may send data is marked stale, and a stale or discarded launch never
      // completes
      a_stale_launch :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        stale_reg[gi] |-> state_now == PS_FLIGHT || state_now == PS_SENT);
      a_stale_not_done :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) vf_done_vec[gi] |-> !$past(
          stale_reg[gi]
      ) && !$past(
          ord_discard_vec[gi]
      ));

      // An unread launch keeps its mark until it matches or leaves
      a_unread_launched :
      assert property (@(posedge clk) disable iff (!rst_n || !armed) unread_reg[gi] && !$past(
          unread_reg[gi]
      ) |-> state_now == PS_FLIGHT);

      // A verified entry waits on a launch that was taken. A flush ends the launch state a cycle
      // before lq_freed clears the verify bit.
      a_verify_launched :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        verify_reg[gi] && !lq_freed[gi] |-> state_now != PS_NONE && state_now != PS_ARMED);

      // Released entries forget their launch
      a_release_clears :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        lq_freed[gi] |=> state_now == PS_NONE && !verify_reg[gi]);
    end
  endgenerate

  c_ldvf :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |m_ldvf_valid);
  c_addr_replay :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |addr_cand_valid);
  c_rerun :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |vf_rerun_vec);
  c_two_launches :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) &lch_take);

endmodule

bind tky_lq_pred tky_lq_pred_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lq_pred_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .lch_valid      (lch_valid),
    .lch_take       (lch_take),
    .lch_lq_idx     (lch_lq_idx),
    .blocked_vec    (blocked_vec),
    .rec_valid      (rec_valid),
    .rec_lq_idx     (rec_lq_idx),
    .lq_freed     (lq_freed),
    .vf_done_vec    (vf_done_vec),
    .vf_rerun_vec   (vf_rerun_vec),
    .unread_reg     (pred_unread_vec),
    .verify_reg     (verify),
    .stale_reg      (stale),
    .ord_discard_vec(ord_discard_vec),
    .offer_valid_reg(u_launch.u_offer.offer_valid_reg),
    .offer_idx_port (u_launch.u_offer.offer_idx_reg),
    .m_ldvf_valid   (m_ldvf_valid),
    .m_ldvf_lq_idx  (m_ldvf_lq_idx),
    .addr_cand_valid(addr_cand_valid),
    .resolve_replay (u_verify.resolve_replay),
    .resolve_done   (u_verify.resolve_done),
    .pstate_port    (u_launch.pstate_reg)
);
