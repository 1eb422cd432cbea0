// Load pipe arbiter checker

`include "tky_lsu_defs.vh"

module tky_pipe_arb_sva #(
    parameter THREADS = 2
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire [                 1:0] s_ldis_valid,
    input wire [                 1:0] s_ldis_ready,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,
    input wire [    2*`TKY_TID_W-1:0] s_ldis_tid,
    input wire [                 1:0] rec_valid,
    input wire [                 1:0] rec_park,
    input wire [                 1:0] rpl_valid,
    input wire [    2*`TKY_TID_W-1:0] rpl_tid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx,
    input wire [                 1:0] rpl_take,
    input wire [                 1:0] lch_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    input wire [                 1:0] lch_take,
    input wire [                 1:0] sel_pred,
    input wire [      `TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                        ctrl_set_wr_next_valid,
    input wire [      `TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [      `TKY_BANKS-1:0] ctrl_set_wr_next_banks,
    input wire [                 1:0] sel_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] sel_lq_idx,
    input wire [    2*`TKY_TID_W-1:0] sel_tid,
    input wire [    2*`TKY_ROB_W-1:0] sel_rob,
    input wire [                 1:0] sel_split,
    input wire [                 1:0] sel_high,
    input wire [                 1:0] rd_en,
    input wire [    2*`TKY_SET_W-1:0] rd_set,
    input wire [   2*`TKY_BANK_W-1:0] rd_bank,
    input wire [                 3:0] candidate_eligible,
    input wire [`TKY_MAX_THREADS-1:0] starving,
    input wire [`TKY_MAX_THREADS-1:0] thread_grant
);

  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam ROB_W = `TKY_ROB_W;

  // Hold the checks off until a reset has been seen, because inputs start undefined
  reg  seen_reset;
  wire armed = rst_n & seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  reg [`TKY_BANKS-1:0] busy_now;
  reg wr_now_valid;
  reg [`TKY_SET_W-1:0] wr_now_set;
  reg [`TKY_BANKS-1:0] wr_now_banks;
  wire [3:0] candidate_tid = {rpl_tid, s_ldis_tid};
  wire [ROB_W-1:0] rob_distance = sel_rob[ROB_W-1:0] - sel_rob[2*ROB_W-1:ROB_W];
  wire [2:0] grants = {2'b00, rec_valid[0] & ~rec_park[0]} + {2'b00, rec_valid[1] & ~rec_park[1]} +
      {2'b00, rpl_take[0]} + {2'b00, rpl_take[1]} + {2'b00, lch_take[0]} + {2'b00, lch_take[1]};
  wire [2:0] regular_grants = {2'b00, rec_valid[0] & ~rec_park[0]} +
      {2'b00, rec_valid[1] & ~rec_park[1]} + {2'b00, rpl_take[0]} + {2'b00, rpl_take[1]};

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_now <= {`TKY_BANKS{1'b0}};
      wr_now_valid <= 1'b0;
      wr_now_set <= {`TKY_SET_W{1'b0}};
      wr_now_banks <= {`TKY_BANKS{1'b0}};
    end else begin
      busy_now <= ctrl_bank_busy_next;
      wr_now_valid <= ctrl_set_wr_next_valid;
      wr_now_set <= ctrl_set_wr_next_set;
      wr_now_banks <= ctrl_set_wr_next_banks;
    end
  end

  // Keep the issue ports closed in reset
  assert property (@(posedge clk) !rst_n |-> s_ldis_ready == 2'b00)
  else $error("arb: issue ready high in reset");

  // Record only offered loads and take only offered replays
  assert property (@(posedge clk) disable iff (!armed) (rec_valid & ~s_ldis_valid) == 2'b00)
  else $error("arb: record without an issue");

  assert property (@(posedge clk) disable iff (!armed) (rpl_take & ~rpl_valid) == 2'b00)
  else $error("arb: take without a replay offer");

  // Take only offered launches, flag them, and never in place of an issue or replay
  assert property (@(posedge clk) disable iff (!armed) (lch_take & ~lch_valid) == 2'b00)
  else $error("arb: take without a launch offer");

  assert property (@(posedge clk) disable iff (!armed)
                   {2'b00, sel_pred[0] & sel_valid[0]} + {2'b00, sel_pred[1] & sel_valid[1]} ==
                   {2'b00, lch_take[0]} + {2'b00, lch_take[1]})
  else $error("arb: predicted flag does not match the launches taken");

  assert property (@(posedge clk) disable iff (!armed) |lch_take |-> !sel_high[1])
  else $error("arb: launch beside a split load");

  assert property (@(posedge clk) disable iff (!armed)
                   lch_take[0] && lch_take[1] |-> regular_grants == 3'd0)
  else $error("arb: two launches beside an issue or replay");

  // Fill at most two pipes, and pipe 1 only beside a split in pipe 0 or with its own load
  assert property (@(posedge clk) disable iff (!armed) grants == {2'b00, sel_valid[0]} +
                   {2'b00, sel_valid[1] & ~sel_high[1]})
  else $error("arb: grants do not match the pipes filled");

  assert property (@(posedge clk) disable iff (!armed) !sel_high[0] && sel_split[1] == sel_high[1])
  else $error("arb: high part in pipe 0, or a low part in pipe 1");

  assert property (@(posedge clk) disable iff (!armed)
                   sel_valid[1] && sel_high[1] |-> sel_valid[0] && sel_split[0] &&
                   sel_lq_idx[LQ_W-1:0] == sel_lq_idx[2*LQ_W-1:LQ_W])
  else $error("arb: high part without its low part");

  assert property (@(posedge clk) disable iff (!armed)
                   sel_valid[0] && sel_split[0] |-> sel_valid[1] && sel_high[1])
  else $error("arb: low part without its high part");

  // Keep each thread in age order across the pipes
  assert property (@(posedge clk) disable iff (!armed)
                   sel_valid[0] && sel_valid[1] && !sel_high[1] && sel_tid[0] == sel_tid[1] &&
                   sel_pred == 2'b00 |-> rob_distance[ROB_W-1])
  else $error("arb: younger load of a thread in pipe 0");

  // Read one set per bank across the pipes
  assert property (@(posedge clk) disable iff (!armed)
                   rd_en == 2'b11 && rd_bank[2:0] == rd_bank[5:3] |-> rd_set[5:0] == rd_set[11:6])
  else $error("arb: bank conflict between the pipes");

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pipe
      // Stay off banks read by the control pipe and bank rows written in this cycle
      assert property (@(posedge clk) disable iff (!armed) rd_en[p] |-> !busy_now[rd_bank[p*3+:3]])
      else $error("arb: pipe %0d reads a bank the control pipe reads", p);

      assert property (@(posedge clk) disable iff (!armed)
                       rd_en[p] && wr_now_valid && wr_now_banks[rd_bank[p*3+:3]]
                       |-> rd_set[p*6+:6] != wr_now_set)
      else $error("arb: pipe %0d reads a bank row in its write cycle", p);

      // Send an entered issue load down a pipe under its own index
      assert property (@(posedge clk) disable iff (!armed)
                       rec_valid[p] && !rec_park[p] |->
                       (sel_valid[0] && sel_lq_idx[LQ_W-1:0] == s_ldis_lq_idx[p*LQ_W+:LQ_W]) ||
                       (sel_valid[1] && sel_lq_idx[2*LQ_W-1:LQ_W] == s_ldis_lq_idx[p*LQ_W+:LQ_W]))
      else $error("arb: issue port %0d entered no pipe", p);

      assert property (@(posedge clk) disable iff (!armed)
                       rpl_take[p] |->
                       (sel_valid[0] && sel_lq_idx[LQ_W-1:0] == rpl_lq_idx[p*LQ_W+:LQ_W]) ||
                       (sel_valid[1] && sel_lq_idx[2*LQ_W-1:LQ_W] == rpl_lq_idx[p*LQ_W+:LQ_W]))
      else $error("arb: replay %0d entered no pipe", p);

      assert property (@(posedge clk) disable iff (!armed)
                       lch_take[p] |->
                       (sel_valid[0] && sel_pred[0] && sel_lq_idx[LQ_W-1:0] == lch_lq_idx[p*LQ_W+:LQ_W]) ||
                       (sel_valid[1] && sel_pred[1] &&
                        sel_lq_idx[2*LQ_W-1:LQ_W] == lch_lq_idx[p*LQ_W+:LQ_W]))
      else $error("arb: launch %0d entered no pipe", p);
    end
  endgenerate

  // Serve a starving thread that has an eligible load
  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire eligible = |(candidate_eligible & ((t == 0) ? ~candidate_tid : candidate_tid));

      assert property (@(posedge clk) disable iff (!armed)
                       starving[t] && !starving[1-t] && eligible |-> thread_grant[t])
      else $error("arb: starving thread %0d refused", t);
    end
  endgenerate

endmodule

bind tky_pipe_arb tky_pipe_arb_sva #(
    .THREADS(THREADS)
) u_tky_pipe_arb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_ldis_valid(s_ldis_valid),
    .s_ldis_ready(s_ldis_ready),
    .s_ldis_lq_idx(s_ldis_lq_idx),
    .s_ldis_tid(s_ldis_tid),
    .rec_valid(rec_valid),
    .rec_park(rec_park),
    .rpl_valid(rpl_valid),
    .rpl_tid(rpl_tid),
    .rpl_lq_idx(rpl_lq_idx),
    .rpl_take(rpl_take),
    .lch_valid(lch_valid),
    .lch_lq_idx(lch_lq_idx),
    .lch_take(lch_take),
    .sel_pred(sel_pred),
    .ctrl_bank_busy_next(ctrl_bank_busy_next),
    .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
    .ctrl_set_wr_next_set(ctrl_set_wr_next_set),
    .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
    .sel_valid(sel_valid),
    .sel_lq_idx(sel_lq_idx),
    .sel_tid(sel_tid),
    .sel_rob(sel_rob),
    .sel_split(sel_split),
    .sel_high(sel_high),
    .rd_en(rd_en),
    .rd_set(rd_set),
    .rd_bank(rd_bank),
    .candidate_eligible(candidate_eligible[3:0]),
    .starving(starving),
    .thread_grant(thread_grant)
);
