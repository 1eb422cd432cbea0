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
    input wire [                 1:0] rec_valid,
    input wire [                 1:0] rec_park,
    input wire [                 1:0] rpl_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx,
    input wire [                 1:0] rpl_take,
    input wire [                 1:0] lch_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    input wire [     2*`TKY_VA_W-1:0] lch_va,
    input wire [   2*`TKY_SIZE_W-1:0] lch_size,
    input wire [                 1:0] lch_take,
    input wire [      `TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                        ctrl_set_wr_next_valid,
    input wire [      `TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [      `TKY_BANKS-1:0] ctrl_set_wr_next_banks,
    input wire [                 1:0] pick_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] pick_lq_idx,
    input wire [    2*`TKY_TID_W-1:0] pick_tid,
    input wire [    2*`TKY_ROB_W-1:0] pick_rob,
    input wire [                 1:0] pick_split,
    input wire [                 1:0] pick_high,
    input wire [                 1:0] pick_pred,
    input wire [                 1:0] e1_valid,
    input wire [                 1:0] e1_high,
    input wire [                 1:0] rd_en,
    input wire [    2*`TKY_SET_W-1:0] rd_set,
    input wire [   2*`TKY_BANK_W-1:0] rd_bank,
    input wire [                 1:0] rpl_hold_valid,
    input wire [                 1:0] rpl_hold_next,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] rpl_hold_lq_idx,
    input wire [                 1:0] replay_kill,
    input wire [                 5:0] regular_eligible,
    input wire [                 5:0] regular_tid,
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
  wire [ROB_W-1:0] rob_distance = pick_rob[ROB_W-1:0] - pick_rob[2*ROB_W-1:ROB_W];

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

  // Tell whether a pick sends the load at an LQ index down a pipe
  function automatic entered;
    input [LQ_W-1:0] lq_idx;
    input pred;
    begin
      entered = (pick_valid[0] && pick_pred[0] == pred && pick_lq_idx[LQ_W-1:0] == lq_idx) ||
          (pick_valid[1] && pick_pred[1] == pred && pick_lq_idx[2*LQ_W-1:LQ_W] == lq_idx);
    end
  endfunction

  // Keep the issue ports closed in reset
  assert property (@(posedge clk) !rst_n |-> s_ldis_ready == 2'b00)
  else $error("arb: issue ready high in reset");

  // Record only offered loads and take only offered replays and launches
  assert property (@(posedge clk) disable iff (!armed) (rec_valid & ~s_ldis_valid) == 2'b00)
  else $error("arb: record without an issue");

  assert property (@(posedge clk) disable iff (!armed) (rpl_take & ~rpl_valid) == 2'b00)
  else $error("arb: take without a replay offer");

  assert property (@(posedge clk) disable iff (!armed) (lch_take & ~lch_valid) == 2'b00)
  else $error("arb: take without a launch offer");

  // Take no replay while its holding register is full
  assert property (@(posedge clk) disable iff (!armed) (rpl_take & rpl_hold_valid) == 2'b00)
  else $error("arb: replay taken over a held one");

  // Flag exactly the launches taken, and keep them out of pipe 1 beside a split load
  assert property (@(posedge clk) disable iff (!armed)
                   {1'b0, pick_pred[0] & pick_valid[0]} + {1'b0, pick_pred[1] & pick_valid[1]} ==
                   {1'b0, lch_take[0]} + {1'b0, lch_take[1]})
  else $error("arb: predicted flag does not match the launches taken");

  assert property (@(posedge clk) disable iff (!armed) |(pick_valid & pick_pred) |-> !pick_high[1])
  else $error("arb: launch beside a split load");

  // Fill pipe 1 with a high part only beside its low part in pipe 0
  assert property (@(posedge clk) disable iff (!armed) !pick_high[0] && pick_split[1] == pick_high[1])
  else $error("arb: high part in pipe 0, or a low part in pipe 1");

  assert property (@(posedge clk) disable iff (!armed)
                   pick_valid[1] && pick_high[1] |-> pick_valid[0] && pick_split[0] &&
                   pick_lq_idx[LQ_W-1:0] == pick_lq_idx[2*LQ_W-1:LQ_W])
  else $error("arb: high part without its low part");

  assert property (@(posedge clk) disable iff (!armed)
                   pick_valid[0] && pick_split[0] |-> pick_valid[1] && pick_high[1])
  else $error("arb: low part without its high part");

  // Keep each thread in age order across the pipes
  assert property (@(posedge clk) disable iff (!armed)
                   pick_valid[0] && pick_valid[1] && !pick_high[1] && pick_tid[0] == pick_tid[1] &&
                   pick_pred == 2'b00 |-> rob_distance[ROB_W-1])
  else $error("arb: younger load of a thread in pipe 0");

  // Read one set per bank across the pipes
  assert property (@(posedge clk) disable iff (!armed)
                   rd_en == 2'b11 && rd_bank[2:0] == rd_bank[5:3] |-> rd_set[5:0] == rd_set[11:6])
  else $error("arb: bank conflict between the pipes");

  // Drive the wakeup of a split load from pipe 0 alone
  assert property (@(posedge clk) disable iff (!armed) e1_valid[1] && e1_high[1] |-> e1_valid[0])
  else $error("arb: E1 high part without its low part");

  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_pipe
      wire [3:0] launch_end = {1'b0, lch_va[p*`TKY_VA_W+:3]} +
          (4'd1 << lch_size[p*`TKY_SIZE_W+:`TKY_SIZE_W]);

      // Stay off banks read by the control pipe and bank rows written in this cycle
      assert property (@(posedge clk) disable iff (!armed) rd_en[p] |-> !busy_now[rd_bank[p*3+:3]])
      else $error("arb: pipe %0d reads a bank the control pipe reads", p);

      assert property (@(posedge clk) disable iff (!armed)
                       rd_en[p] && wr_now_valid && wr_now_banks[rd_bank[p*3+:3]]
                       |-> rd_set[p*6+:6] != wr_now_set)
      else $error("arb: pipe %0d reads a bank row in its write cycle", p);

      // Send an entered issue load down a pipe under its own index
      assert property (@(posedge clk) disable iff (!armed) rec_valid[p] && !rec_park[p] |-> entered(
          s_ldis_lq_idx[p*LQ_W+:LQ_W], 1'b0
      ))
      else $error("arb: issue port %0d entered no pipe", p);

      // Send every taken replay down a pipe or into its holding register, unless flushed
      assert property (@(posedge clk) disable iff (!armed)
                       rpl_take[p] && !replay_kill[p] |->
                       entered(
          rpl_lq_idx[p*LQ_W+:LQ_W], 1'b0
      ) ^ rpl_hold_next[p])
      else $error("arb: taken replay %0d lost", p);

      assert property (@(posedge clk) disable iff (!armed)
                       rpl_hold_valid[p] && !replay_kill[p] |->
                       entered(
          rpl_hold_lq_idx[p*LQ_W+:LQ_W], 1'b0
      ) ^ rpl_hold_next[p])
      else $error("arb: held replay %0d lost", p);

      assert property (@(posedge clk) disable iff (!armed)
                       rpl_hold_valid[p] && replay_kill[p] |-> !rpl_hold_next[p])
      else $error("arb: held replay %0d kept through its flush", p);

      // Send a taken launch down a pipe in the cycle of its take
      assert property (@(posedge clk) disable iff (!armed) lch_take[p] |-> launch_end <= 4'd8)
      else $error("arb: launch %0d taken across a word", p);

      assert property (@(posedge clk) disable iff (!armed) lch_take[p] |-> entered(
          lch_lq_idx[p*LQ_W+:LQ_W], 1'b1
      ))
      else $error("arb: launch %0d entered no pipe", p);
    end
  endgenerate

  // Serve a starving thread that has an eligible load
  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      wire eligible = |(regular_eligible & ((t == 0) ? ~regular_tid : regular_tid));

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
    .rec_valid(rec_valid),
    .rec_park(rec_park),
    .rpl_valid(rpl_valid),
    .rpl_lq_idx(rpl_lq_idx),
    .rpl_take(rpl_take),
    .lch_valid(lch_valid),
    .lch_lq_idx(lch_lq_idx),
    .lch_va(lch_va),
    .lch_size(lch_size),
    .lch_take(lch_take),
    .ctrl_bank_busy_next(ctrl_bank_busy_next),
    .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
    .ctrl_set_wr_next_set(ctrl_set_wr_next_set),
    .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
    .pick_valid(e1_valid_next),
    .pick_lq_idx(e1_lq_idx_next),
    .pick_tid(e1_tid_next),
    .pick_rob(e1_rob_next),
    .pick_split(e1_split_next),
    .pick_high(e1_high_next),
    .pick_pred(e1_pred_next),
    .e1_valid(e1_valid),
    .e1_high(e1_high),
    .rd_en(rd_en),
    .rd_set(rd_set),
    .rd_bank(rd_bank),
    .rpl_hold_valid(rpl_hold_valid_reg),
    .rpl_hold_next(rpl_hold_valid_next),
    .rpl_hold_lq_idx({rpl_hold_lq_idx_reg[1], rpl_hold_lq_idx_reg[0]}),
    .replay_kill(candidate_kill[3:2]),
    .regular_eligible({
      candidate_eligible[5:2] & ~candidate_late[5:2], candidate_eligible[1:0] & s_ldis_valid
    }),
    .regular_tid({
      candidate_tid[5],
      candidate_tid[4],
      candidate_tid[3],
      candidate_tid[2],
      candidate_tid[1],
      candidate_tid[0]
    }),
    .starving(starving),
    .thread_grant(thread_grant)
);
