// Allocator assertions

`include "tky_lsu_defs.vh"

module tky_alloc_sva #(
    parameter THREADS    = 2,
    parameter LQ_DEPTH   = 64,
    parameter SQ_DEPTH   = 48,
    parameter MSHR_COUNT = 16
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [                            1:0] s_disp_ld_valid,
    input logic [               2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input logic [            2*`TKY_LQ_IDX_W-1:0] s_disp_ld_lq_idx,
    input logic                                   s_disp_st_valid,
    input logic [                 `TKY_TID_W-1:0] s_disp_st_tid,
    input logic [         2*`TKY_MAX_THREADS-1:0] s_disp_ld_credit,
    input logic [           `TKY_MAX_THREADS-1:0] s_disp_st_credit,
    input logic [                   LQ_DEPTH-1:0] lq_alloc,
    input logic [                   SQ_DEPTH-1:0] sq_alloc,
    input logic [                   LQ_DEPTH-1:0] lq_freed,
    input logic [                   SQ_DEPTH-1:0] sq_release,
    input logic [                            1:0] s_stcmt_valid,
    input logic [           `TKY_MAX_THREADS-1:0] s_stcmt_ready,
    input logic [                            3:0] sq_cmt_count_t0,
    input logic [                            3:0] sq_cmt_count_t1,
    input logic [         `TKY_MAX_THREADS*5-1:0] mshr_used,
    input logic [         `TKY_MAX_THREADS*2-1:0] mshr_credit,
    input logic [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor,
    input logic [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap,
    input logic [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor,
    input logic [               2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input logic [                 `TKY_ROB_W-1:0] s_disp_st_rob,
    input logic [                   LQ_DEPTH-1:0] lq_tid_vec,
    input logic [        LQ_DEPTH*`TKY_ROB_W-1:0] lq_rob_vec,
    input logic [                   SQ_DEPTH-1:0] sq_tid_vec,
    input logic [        SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec
);

  // A thread below its floor gets a credit within this many cycles
  localparam int FLOOR_BOUND = 64;
  localparam int CALM_BOUND = 5;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Shadow of the live entries and per-thread counts
  logic [LQ_DEPTH-1:0] lq_live;
  logic [(1<<`TKY_LQ_IDX_W)-1:0] lq_owner;
  logic [(1<<`TKY_LQ_IDX_W)-1:0] lq_alloc_wide;

  assign lq_alloc_wide = {{((1 << `TKY_LQ_IDX_W) - LQ_DEPTH) {1'b0}}, lq_alloc};
  logic [SQ_DEPTH-1:0] sq_live;
  logic [SQ_DEPTH-1:0] sq_owner;
  int                  lq_used  [2];
  int                  sq_used  [2];
  int                  sq_gone  [2];
  int                  lq_new   [2];
  int                  lq_gone  [2];
  int                  st_new   [2];

  always_comb begin
    for (int t = 0; t < 2; t++) begin
      lq_new[t]  = 0;
      lq_gone[t] = 0;
      st_new[t]  = 0;
      for (int k = 0; k < 2; k++) begin
        if (s_disp_ld_valid[k] && s_disp_ld_tid[k] == t[0]) lq_new[t]++;
      end
      if (s_disp_st_valid && s_disp_st_tid == t[0]) st_new[t]++;
      for (int i = 0; i < LQ_DEPTH; i++) begin
        if (lq_freed[i] && lq_live[i] && lq_owner[i] == t[0]) lq_gone[t]++;
      end
      sq_gone[t] = 0;
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (sq_release[i] && sq_live[i] && sq_owner[i] == t[0]) sq_gone[t]++;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lq_live  <= '0;
      lq_owner <= '0;
      sq_live  <= '0;
      sq_owner <= '0;
      lq_used  <= '{0, 0};
      sq_used  <= '{0, 0};
    end else begin
      lq_live <= (lq_live & ~lq_freed) | lq_alloc;
      sq_live <= (sq_live & ~sq_release) | sq_alloc;
      for (int k = 0; k < 2; k++) begin
        if (s_disp_ld_valid[k])
          lq_owner[s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]] <= s_disp_ld_tid[k];
      end
      for (int i = 0; i < SQ_DEPTH; i++) begin
        if (sq_alloc[i]) sq_owner[i] <= s_disp_st_tid;
      end
      for (int t = 0; t < 2; t++) begin
        lq_used[t] <= lq_used[t] + lq_new[t] - lq_gone[t];
        sq_used[t] <= sq_used[t] + st_new[t] - sq_gone[t];
      end
    end
  end

  // Shadow of the ROB index written at dispatch
  logic [`TKY_ROB_W-1:0] lq_rob_seen[(1<<`TKY_LQ_IDX_W)];
  logic [`TKY_ROB_W-1:0] sq_rob_seen[SQ_DEPTH];

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (s_disp_ld_valid[k])
        lq_rob_seen[s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]] <=
            s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (sq_alloc[i]) sq_rob_seen[i] <= s_disp_st_rob;
    end
  end

  // Compare the queues' entry vectors, which the reclaim search reads, with the dispatches
  logic lq_entries_match;
  logic sq_entries_match;

  always_comb begin
    lq_entries_match = 1'b1;
    sq_entries_match = 1'b1;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (lq_live[i] && ((lq_tid_vec[i] != lq_owner[i]) ||
                         (lq_rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W] != lq_rob_seen[i])))
        lq_entries_match = 1'b0;
    end
    for (int i = 0; i < SQ_DEPTH; i++) begin
      if (sq_live[i] && ((sq_tid_vec[i] != sq_owner[i]) ||
                         (sq_rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W] != sq_rob_seen[i])))
        sq_entries_match = 1'b0;
    end
  end

  a_lq_entry_vec :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lq_entries_match)
  else $error("alloc: LQ thread or ROB index of a live entry differs from its dispatch");
  a_sq_entry_vec :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) sq_entries_match)
  else $error("alloc: SQ thread or ROB index of a live entry differs from its dispatch");

  // Offer a free entry on both slots while a load credit is up, and two entries for two credits
  int ld_credit_sum;
  logic [(1<<`TKY_LQ_IDX_W)-1:0] lq_live_wide;

  assign lq_live_wide  = {{((1 << `TKY_LQ_IDX_W) - LQ_DEPTH) {1'b1}}, lq_live};
  assign ld_credit_sum = int'(s_disp_ld_credit[1:0]) + int'(s_disp_ld_credit[3:2]);

  a_ld_offer_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ld_credit_sum > 0 |->
    !lq_live_wide[s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W]] &&
      !lq_live_wide[s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]])
  else $error("alloc: an LQ index offered under a credit is held");
  a_ld_offer_two :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) ld_credit_sum > 1 |->
    s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] != s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W])
  else $error("alloc: one LQ index offered on both slots under two credits");

  // Core keeps to its credits
  a_ld_credit0 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lq_new[0] <= int'(s_disp_ld_credit[1:0]));
  a_ld_credit1 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) lq_new[1] <= int'(s_disp_ld_credit[3:2]));
  a_st_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_disp_st_valid |-> s_disp_st_credit[s_disp_st_tid]);

  // Each accepted dispatch allocates exactly one new entry
  a_lq_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $countones(
      lq_alloc
  ) == $countones(
      s_disp_ld_valid
  ));
  a_sq_alloc_count :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) $countones(
      sq_alloc
  ) == int'(s_disp_st_valid));
  a_slot0_index :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_disp_ld_valid[0] |-> lq_alloc_wide[s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W]]);
  a_slot1_index :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    s_disp_ld_valid[1] |-> lq_alloc_wide[s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]]);
  a_lq_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lq_alloc & lq_live) == '0);
  a_sq_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (sq_alloc & sq_live) == '0);
  a_lq_release_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lq_freed & ~lq_live) == '0);
  a_sq_release_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (sq_release & ~sq_live) == '0);

  // Credits stay within the cap and leave room for the other floor
  for (genvar gt = 0; gt < 2; gt++) begin : g_thread
    localparam int OTHER = 1 - gt;
    int cap_t;
    int floor_other;
    int deficit_other;
    int credit_t;
    assign cap_t = int'(part_lq_cap[gt*`TKY_CNT_W+:`TKY_CNT_W]);
    assign floor_other = (THREADS > 1) ? int'(part_lq_floor[OTHER*`TKY_CNT_W+:`TKY_CNT_W]) : 0;
    assign deficit_other = (floor_other > lq_used[OTHER]) ? floor_other - lq_used[OTHER] : 0;
    assign credit_t = int'(s_disp_ld_credit[gt*2+:2]);

    a_lq_cap :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $stable(
        part_lq_cap
    ) && credit_t > 0 |-> lq_used[gt] + credit_t <= cap_t);
    a_lq_floor :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) $stable(
        part_lq_floor
    ) && credit_t > 0 |-> LQ_DEPTH - lq_used[0] - lq_used[1] - credit_t >= deficit_other);

    // Count the cycles a thread below its floor goes without a credit
    int   lq_starve;
    int   sq_starve;
    logic lq_below;
    logic sq_below;
    assign lq_below = (gt < THREADS) && (lq_used[gt] < int'(part_lq_floor[gt*`TKY_CNT_W+:`TKY_CNT_W]));
    assign sq_below = (gt < THREADS) && (sq_used[gt] < int'(part_sq_floor[gt*`TKY_CNT_W+:`TKY_CNT_W]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lq_starve <= 0;
        sq_starve <= 0;
      end else begin
        lq_starve <= (lq_below && credit_t == 0) ? lq_starve + 1 : 0;
        sq_starve <= (sq_below && !s_disp_st_credit[gt]) ? sq_starve + 1 : 0;
      end
    end

    a_lq_floor_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) lq_starve <= FLOOR_BOUND);
    a_sq_floor_bound :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) sq_starve <= FLOOR_BOUND);

    // A thread below its floor with enough free entries gets a credit within six cycles
    int   lq_calm;
    int   sq_calm;
    logic lq_short;
    logic sq_short;
    assign lq_short = int'(part_lq_floor[gt*`TKY_CNT_W+:`TKY_CNT_W]) - lq_used[gt] >
        LQ_DEPTH - lq_used[0] - lq_used[1];
    assign sq_short = int'(part_sq_floor[gt*`TKY_CNT_W+:`TKY_CNT_W]) - sq_used[gt] >
        SQ_DEPTH - sq_used[0] - sq_used[1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lq_calm <= 0;
        sq_calm <= 0;
      end else begin
        lq_calm <= (lq_below && credit_t == 0 && !lq_short) ? lq_calm + 1 : 0;
        sq_calm <= (sq_below && !s_disp_st_credit[gt] && !sq_short) ? sq_calm + 1 : 0;
      end
    end

    a_lq_credit_response :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) lq_calm <= CALM_BOUND);
    a_sq_credit_response :
    assert property (@(posedge clk) disable iff (!rst_n || !armed) sq_calm <= CALM_BOUND);

    if (gt >= THREADS) begin : g_absent
      a_absent_idle :
      assert property (@(posedge clk) disable iff (!rst_n || !armed)
        credit_t == 0 && !s_disp_st_credit[gt] && !s_stcmt_ready[gt] &&
          mshr_credit[gt*2+:2] == 2'd0);
    end
  end

  // MSHR credits never exceed the free MSHRs
  a_mshr_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    int'(mshr_credit[1:0]) + int'(mshr_credit[3:2]) + int'(mshr_used[4:0]) +
      int'(mshr_used[9:5]) <= MSHR_COUNT);

  // Committed stores stay within the per-thread limit
  a_cmt_count_t0 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) sq_cmt_count_t0 <= `TKY_CMT_STORE_MAX);
  a_cmt_count_t1 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) sq_cmt_count_t1 <= `TKY_CMT_STORE_MAX);
  a_cmt_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) |s_stcmt_valid |-> |s_stcmt_ready);

endmodule

bind tky_alloc tky_alloc_sva #(
    .THREADS   (THREADS),
    .LQ_DEPTH  (LQ_DEPTH),
    .SQ_DEPTH  (SQ_DEPTH),
    .MSHR_COUNT(MSHR_COUNT)
) u_tky_alloc_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_disp_ld_valid (s_disp_ld_valid),
    .s_disp_ld_tid   (s_disp_ld_tid),
    .s_disp_ld_lq_idx(s_disp_ld_lq_idx),
    .s_disp_st_valid (s_disp_st_valid),
    .s_disp_st_tid   (s_disp_st_tid),
    .s_disp_ld_credit(s_disp_ld_credit),
    .s_disp_st_credit(s_disp_st_credit),
    .lq_alloc        (lq_alloc),
    .sq_alloc        (sq_alloc),
    .lq_freed      (lq_freed),
    .sq_release      (sq_release),
    .s_stcmt_valid   (s_stcmt_valid),
    .s_stcmt_ready   (s_stcmt_ready),
    .sq_cmt_count_t0 (sq_cmt_count_t0),
    .sq_cmt_count_t1 (sq_cmt_count_t1),
    .mshr_used       (mshr_used),
    .mshr_credit     (mshr_credit),
    .part_lq_floor   (part_lq_floor),
    .part_lq_cap     (part_lq_cap),
    .part_sq_floor   (part_sq_floor),
    .s_disp_ld_rob   (s_disp_ld_rob),
    .s_disp_st_rob   (s_disp_st_rob),
    .lq_tid_vec      (lq_tid_vec),
    .lq_rob_vec      (lq_rob_vec),
    .sq_tid_vec      (sq_tid_vec),
    .sq_rob_vec      (sq_rob_vec)
);
