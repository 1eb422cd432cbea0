// Allocator credit, floor and commit-limit checker

`include "tky_lsu_defs.vh"

module tky_alloc_formal_sva #(
    parameter CNT_W        = `TKY_CNT_W,
    parameter THREADS      = 2,
    parameter LQ_DEPTH     = 64,
    parameter SQ_DEPTH     = 48,
    parameter MSHR_COUNT   = 16,
    parameter FLOOR_BOUND  = 64,
    parameter RELEASE_WAIT = 56
) (
    input wire clk,
    input wire rst_n,

    // Dispatch and credits
    input wire [                   1:0] s_disp_ld_valid,
    input wire [      2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire                          s_disp_st_valid,
    input wire [        `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [   2*`TKY_LQ_IDX_W-1:0] s_disp_ld_lq_idx,
    input wire [     `TKY_SQ_IDX_W-1:0] s_disp_st_sq_idx,
    input wire [2*`TKY_MAX_THREADS-1:0] s_disp_ld_credit,
    input wire [  `TKY_MAX_THREADS-1:0] s_disp_st_credit,
    input wire [          LQ_DEPTH-1:0] lq_alloc,
    input wire [          SQ_DEPTH-1:0] sq_alloc,

    // Release and commit
    input wire [        LQ_DEPTH-1:0] lq_freed,
    input wire [        SQ_DEPTH-1:0] sq_release,
    input wire [                 1:0] s_stcmt_valid,
    input wire [ 2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [                 3:0] sq_cmt_count_t0,
    input wire [                 3:0] sq_cmt_count_t1,
    input wire [`TKY_MAX_THREADS-1:0] s_stcmt_ready,

    // MSHR share
    input wire [`TKY_MAX_THREADS*5-1:0] mshr_used,
    input wire [`TKY_MAX_THREADS*2-1:0] mshr_req_count,
    input wire [`TKY_MAX_THREADS*2-1:0] mshr_credit,

    // Floors and caps
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_cap,

    // ROB indices, flush and reclaim requests
    input wire [               2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [                 `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [           `TKY_MAX_THREADS-1:0] recl_cand_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] recl_cand_rob,

    // Pool registers, used only by the induction invariants
    input wire [                  LQ_DEPTH-1:0] lq_free_reg,
    input wire [                           1:0] lq_offer_valid,
    input wire [           2*`TKY_LQ_IDX_W-1:0] lq_offer_idx,
    input wire [                  LQ_DEPTH-1:0] lq_owner_reg,
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] lq_release_count,
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] lq_used_reg,
    input wire [                  SQ_DEPTH-1:0] sq_free_reg,
    input wire                                  sq_offer_valid,
    input wire [             `TKY_SQ_IDX_W-1:0] sq_offer_idx,
    input wire [                  SQ_DEPTH-1:0] sq_owner_reg,
    input wire [                  SQ_DEPTH-1:0] sq_release_reg,
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] sq_release_count,
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] sq_used_reg,

    // Reclaim needs of the pools
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] lq_need,
    input wire [`TKY_MAX_THREADS*(CNT_W+1)-1:0] sq_need
);

  localparam WAIT_W = 8;

  // Reference pools, kept from the port traffic
  reg [LQ_DEPTH-1:0] lq_held;
  reg [LQ_DEPTH-1:0] lq_owner;
  reg [LQ_DEPTH-1:0] lq_gone_1;
  reg [SQ_DEPTH-1:0] sq_held;
  reg [SQ_DEPTH-1:0] sq_owner;
  reg [SQ_DEPTH-1:0] sq_cmt;
  reg [SQ_DEPTH-1:0] sq_gone_1;
  reg [`TKY_MAX_THREADS*5-1:0] mshr_used_1;
  reg [`TKY_MAX_THREADS*2-1:0] mshr_credit_1;
  reg [`TKY_MAX_THREADS*2-1:0] mshr_req_count_1;
  reg [`TKY_MAX_THREADS*WAIT_W-1:0] lq_wait;
  reg [`TKY_MAX_THREADS*WAIT_W-1:0] sq_wait;
  reg [`TKY_MAX_THREADS*WAIT_W-1:0] lq_idle;
  reg [`TKY_MAX_THREADS*WAIT_W-1:0] sq_idle;
  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Count the entries of one thread
  function automatic [CNT_W:0] count_lq;
    input [LQ_DEPTH-1:0] held;
    input [LQ_DEPTH-1:0] owner;
    input thread;
    integer i;
    begin
      count_lq = {(CNT_W + 1) {1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (held[i] && (owner[i] == thread)) count_lq = count_lq + 1'b1;
      end
    end
  endfunction

  function automatic [CNT_W:0] count_sq;
    input [SQ_DEPTH-1:0] held;
    input [SQ_DEPTH-1:0] owner;
    input thread;
    integer i;
    begin
      count_sq = {(CNT_W + 1) {1'b0}};
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (held[i] && (owner[i] == thread)) count_sq = count_sq + 1'b1;
      end
    end
  endfunction

  // Per-thread counts, credits and limits
  reg [CNT_W:0] lq_used[0:1];
  reg [CNT_W:0] sq_used[0:1];
  reg [CNT_W:0] sq_committed[0:1];
  reg [CNT_W:0] lq_floor[0:1];
  reg [CNT_W:0] lq_cap[0:1];
  reg [CNT_W:0] sq_floor[0:1];
  reg [CNT_W:0] sq_cap[0:1];
  reg [CNT_W:0] m_floor[0:1];
  reg [CNT_W:0] m_cap[0:1];
  reg [CNT_W:0] m_used[0:1];
  reg [CNT_W:0] lq_credit[0:1];
  reg [CNT_W:0] sq_credit[0:1];
  reg [CNT_W:0] m_credit[0:1];
  reg [1:0] lq_other_release;
  reg [1:0] sq_other_release;
  reg [1:0] lq_below;
  reg [1:0] sq_below;
  reg [1:0] lq_over;
  reg [1:0] sq_over;

  always @(*) begin : counts
    integer t;
    integer i;
    for (t = 0; t < 2; t = t + 1) begin
      lq_used[t] = count_lq(lq_held, lq_owner, t[0]);
      sq_used[t] = count_sq(sq_held, sq_owner, t[0]);
      sq_committed[t] = count_sq(sq_held & sq_cmt, sq_owner, t[0]);
      lq_floor[t] = {1'b0, part_lq_floor[t*CNT_W+:CNT_W]};
      lq_cap[t] = {1'b0, part_lq_cap[t*CNT_W+:CNT_W]};
      sq_floor[t] = {1'b0, part_sq_floor[t*CNT_W+:CNT_W]};
      sq_cap[t] = {1'b0, part_sq_cap[t*CNT_W+:CNT_W]};
      m_floor[t] = {1'b0, part_mshr_floor[t*CNT_W+:CNT_W]};
      m_cap[t] = {1'b0, part_mshr_cap[t*CNT_W+:CNT_W]};
      m_used[t] = {3'b000, mshr_used[t*5+:5]};
      lq_credit[t] = {{(CNT_W - 1) {1'b0}}, s_disp_ld_credit[t*2+:2]};
      sq_credit[t] = {{CNT_W{1'b0}}, s_disp_st_credit[t]};
      m_credit[t] = {{(CNT_W - 1) {1'b0}}, mshr_credit[t*2+:2]};
      lq_below[t] = (t < THREADS) && (lq_used[t] < lq_floor[t]);
      sq_below[t] = (t < THREADS) && (sq_used[t] < sq_floor[t]);
      lq_over[t] = (t < THREADS) && (lq_used[t] > lq_floor[t]);
      sq_over[t] = (t < THREADS) && (sq_used[t] > sq_floor[t]);
      lq_other_release[t] = 1'b0;
      sq_other_release[t] = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (lq_freed[i] && lq_held[i] && (lq_owner[i] != t[0])) lq_other_release[t] = 1'b1;
      end
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (sq_release[i] && sq_held[i] && (sq_owner[i] != t[0])) sq_other_release[t] = 1'b1;
      end
    end
  end

  // Update the reference pools
  always @(posedge clk) begin : reference_update
    integer i;
    integer k;
    integer t;
    if (!rst_n) begin
      lq_held <= {LQ_DEPTH{1'b0}};
      sq_held <= {SQ_DEPTH{1'b0}};
      sq_cmt <= {SQ_DEPTH{1'b0}};
      lq_gone_1 <= {LQ_DEPTH{1'b0}};
      sq_gone_1 <= {SQ_DEPTH{1'b0}};
      mshr_used_1 <= {(`TKY_MAX_THREADS * 5) {1'b0}};
      mshr_credit_1 <= {(`TKY_MAX_THREADS * 2) {1'b0}};
      mshr_req_count_1 <= {(`TKY_MAX_THREADS * 2) {1'b0}};
      lq_wait <= {(`TKY_MAX_THREADS * WAIT_W) {1'b0}};
      sq_wait <= {(`TKY_MAX_THREADS * WAIT_W) {1'b0}};
      lq_idle <= {(`TKY_MAX_THREADS * WAIT_W) {1'b0}};
      sq_idle <= {(`TKY_MAX_THREADS * WAIT_W) {1'b0}};
    end else begin
      lq_gone_1 <= lq_freed & lq_held;
      sq_gone_1 <= sq_release & sq_held;
      mshr_used_1 <= mshr_used;
      mshr_credit_1 <= mshr_credit;
      mshr_req_count_1 <= mshr_req_count;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (lq_freed[i]) lq_held[i] <= 1'b0;
        for (k = 0; k < 2; k = k + 1) begin
          if (s_disp_ld_valid[k] && (s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] ==
              i[`TKY_LQ_IDX_W-1:0])) begin
            lq_held[i]  <= 1'b1;
            lq_owner[i] <= s_disp_ld_tid[k];
          end
        end
      end
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (sq_release[i]) sq_held[i] <= 1'b0;
        for (k = 0; k < 2; k = k + 1) begin
          if (s_stcmt_valid[k] && (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] ==
              i[`TKY_SQ_IDX_W-1:0])) begin
            sq_cmt[i] <= 1'b1;
          end
        end
        if (s_disp_st_valid && (s_disp_st_sq_idx == i[`TKY_SQ_IDX_W-1:0])) begin
          sq_held[i]  <= 1'b1;
          sq_owner[i] <= s_disp_st_tid;
          sq_cmt[i]   <= 1'b0;
        end
      end

      // Count the cycles a thread below its floor waits, and those the other side holds on
      for (t = 0; t < 2; t = t + 1) begin
        if (lq_below[t] && (lq_credit[t] == 0))
          lq_wait[t*WAIT_W+:WAIT_W] <= lq_wait[t*WAIT_W+:WAIT_W] + 1'b1;
        else lq_wait[t*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        if (sq_below[t] && (sq_credit[t] == 0))
          sq_wait[t*WAIT_W+:WAIT_W] <= sq_wait[t*WAIT_W+:WAIT_W] + 1'b1;
        else sq_wait[t*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        if (lq_below[t] && (lq_credit[t] == 0) && lq_over[1-t] && !lq_other_release[t])
          lq_idle[t*WAIT_W+:WAIT_W] <= lq_idle[t*WAIT_W+:WAIT_W] + 1'b1;
        else lq_idle[t*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
        if (sq_below[t] && (sq_credit[t] == 0) && sq_over[1-t] && !sq_other_release[t])
          sq_idle[t*WAIT_W+:WAIT_W] <= sq_idle[t*WAIT_W+:WAIT_W] + 1'b1;
        else sq_idle[t*WAIT_W+:WAIT_W] <= {WAIT_W{1'b0}};
      end
    end
  end

  // Environment rules from the port specification
  reg env_dispatch_ok;
  reg env_release_ok;
  reg env_commit_ok;
  reg env_mshr_ok;
  reg env_part_ok;

  always @(*) begin : environment_rules
    integer t;
    integer k;
    integer i;
    reg [2:0] loads;
    reg [`TKY_SQ_IDX_W-1:0] idx;

    // Dispatch within the credits, on either slot
    env_dispatch_ok = 1'b1;
    for (t = 0; t < 2; t = t + 1) begin
      loads = 3'd0;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_disp_ld_valid[k] && (s_disp_ld_tid[k] == t[0])) loads = loads + 3'd1;
      end
      if (loads > {1'b0, s_disp_ld_credit[t*2+:2]}) env_dispatch_ok = 1'b0;
      if (s_disp_st_valid && (s_disp_st_tid == t[0]) && !s_disp_st_credit[t])
        env_dispatch_ok = 1'b0;
    end

    // Release only held entries
    env_release_ok = ~|(lq_freed & ~lq_held) && ~|(sq_release & ~sq_held);

    // Commit held, uncommitted entries while the thread is ready, and report the count
    env_commit_ok  = 1'b1;
    if (s_stcmt_valid[0] && s_stcmt_valid[1] &&
        (s_stcmt_sq_idx[0+:`TKY_SQ_IDX_W] == s_stcmt_sq_idx[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]))
      env_commit_ok = 1'b0;
    for (k = 0; k < 2; k = k + 1) begin
      idx = s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W];
      if (s_stcmt_valid[k]) begin
        if (idx >= SQ_DEPTH) env_commit_ok = 1'b0;
        for (i = 0; i < SQ_DEPTH; i = i + 1) begin
          if (idx == i[`TKY_SQ_IDX_W-1:0]) begin
            if (!sq_held[i] || sq_cmt[i] || sq_release[i] || !s_stcmt_ready[sq_owner[i]])
              env_commit_ok = 1'b0;
          end
        end
      end
    end
    if (({1'b0, sq_cmt_count_t0} != sq_committed[0][4:0]) ||
        ({1'b0, sq_cmt_count_t1} != sq_committed[1][4:0]) ||
        (sq_committed[0] > 15) || (sq_committed[1] > 15))
      env_commit_ok = 1'b0;

    // MSHRs are taken in the cycle before only within its credit and its requests
    env_mshr_ok = 1'b1;
    for (t = 0; t < 2; t = t + 1) begin
      if ({1'b0, mshr_used[t*5+:5]} > {1'b0, mshr_used_1[t*5+:5]} + {4'd0, mshr_credit_1[t*2+:2]})
        env_mshr_ok = 1'b0;
      if ({1'b0, mshr_used[t*5+:5]} > {1'b0, mshr_used_1[t*5+:5]} +
          {4'd0, mshr_req_count_1[t*2+:2]})
        env_mshr_ok = 1'b0;
      if ((t >= THREADS) && (mshr_used[t*5+:5] != 5'd0)) env_mshr_ok = 1'b0;
    end

    // Floors and caps that the register port accepts
    env_part_ok = 1'b1;
    for (t = 0; t < THREADS; t = t + 1) begin
      if ((lq_floor[t] > lq_cap[t]) || (lq_cap[t] > LQ_DEPTH)) env_part_ok = 1'b0;
      if ((sq_floor[t] > sq_cap[t]) || (sq_cap[t] > SQ_DEPTH) ||
          (sq_floor[t] > SQ_DEPTH - `TKY_CMT_STORE_MAX))
        env_part_ok = 1'b0;
      if ((m_floor[t] > m_cap[t]) || (m_cap[t] > MSHR_COUNT)) env_part_ok = 1'b0;
    end
    if (lq_floor[0] + lq_floor[1] > LQ_DEPTH) env_part_ok = 1'b0;
    if (sq_floor[0] + sq_floor[1] > SQ_DEPTH) env_part_ok = 1'b0;
    if (m_floor[0] + m_floor[1] > MSHR_COUNT) env_part_ok = 1'b0;
  end

  // Checks
  reg credit_ok;
  reg offer_ok;
  reg commit_limit_ok;

  always @(*) begin : checks
    integer t;
    integer k;
    integer i;
    reg [CNT_W:0] lq_deficit;
    reg [CNT_W:0] sq_deficit;
    reg [CNT_W:0] m_deficit;
    reg [CNT_W+1:0] lq_slots;

    credit_ok = 1'b1;
    for (t = 0; t < 2; t = t + 1) begin
      lq_deficit = (lq_floor[1-t] > lq_used[1-t]) ? lq_floor[1-t] - lq_used[1-t] : 0;
      sq_deficit = (sq_floor[1-t] > sq_used[1-t]) ? sq_floor[1-t] - sq_used[1-t] : 0;
      m_deficit  = (m_floor[1-t] > m_used[1-t]) ? m_floor[1-t] - m_used[1-t] : 0;

      // A single-thread build keeps no room for the absent thread
      if (1 - t >= THREADS) begin
        lq_deficit = 0;
        sq_deficit = 0;
        m_deficit  = 0;
      end
      if ((t >= THREADS) && ((lq_credit[t] != 0) || (sq_credit[t] != 0) || (m_credit[t] != 0)))
        credit_ok = 1'b0;

      // Stay within the cap and leave the other thread room to reach its floor
      if ((lq_credit[t] != 0) && ((lq_used[t] + lq_credit[t] > lq_cap[t]) ||
          (lq_used[t] + lq_credit[t] + lq_used[1-t] + lq_deficit > LQ_DEPTH)))
        credit_ok = 1'b0;
      if ((sq_credit[t] != 0) && ((sq_used[t] + sq_credit[t] > sq_cap[t]) ||
          (sq_used[t] + sq_credit[t] + sq_used[1-t] + sq_deficit > SQ_DEPTH)))
        credit_ok = 1'b0;
      if ((m_credit[t] != 0) && ((m_used[t] + m_credit[t] > m_cap[t]) ||
          (m_used[t] + m_credit[t] + m_used[1-t] + m_deficit > MSHR_COUNT)))
        credit_ok = 1'b0;
    end
    if (m_used[0] + m_used[1] + m_credit[0] + m_credit[1] > MSHR_COUNT) credit_ok = 1'b0;

    // Every dispatch within the credits gets its own free, settled entry
    offer_ok = 1'b1;
    for (k = 0; k < 2; k = k + 1) begin
      if (s_disp_ld_valid[k]) begin
        if (s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] >= LQ_DEPTH) offer_ok = 1'b0;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
          if ((s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0]) &&
              (lq_held[i] || lq_gone_1[i]))
            offer_ok = 1'b0;
        end
      end
    end
    if ((&s_disp_ld_valid) && (s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] ==
        s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]))
      offer_ok = 1'b0;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (lq_alloc[i] != ((s_disp_ld_valid[0] && (s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0])) ||
          (s_disp_ld_valid[1] && (s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0]))))
        offer_ok = 1'b0;
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (sq_alloc[i] != (s_disp_st_valid && (s_disp_st_sq_idx == i[`TKY_SQ_IDX_W-1:0])))
        offer_ok = 1'b0;
    end
    if (s_disp_st_valid) begin
      if (s_disp_st_sq_idx >= SQ_DEPTH) offer_ok = 1'b0;
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if ((s_disp_st_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && (sq_held[i] || sq_gone_1[i]))
          offer_ok = 1'b0;
      end
    end

    // At most eight committed stores per thread
    commit_limit_ok = (sq_committed[0] <= `TKY_CMT_STORE_MAX) &&
        (sq_committed[1] <= `TKY_CMT_STORE_MAX);

  end

  // Count the cycles a thread below its floor waits without a credit while the pool is not short
  localparam [3:0] CALM_BOUND = 4'd5;

  reg [3:0] lq_calm[0:1];
  reg [3:0] sq_calm[0:1];
  reg [1:0] lq_short;
  reg [1:0] sq_short;
  reg calm_ok;

  always @(*) begin : shortage
    integer t;
    calm_ok = 1'b1;
    for (t = 0; t < 2; t = t + 1) begin
      lq_short[t] = (lq_floor[t] > lq_used[t]) &&
          (lq_floor[t] - lq_used[t] > LQ_DEPTH - lq_used[0] - lq_used[1]);
      sq_short[t] = (sq_floor[t] > sq_used[t]) &&
          (sq_floor[t] - sq_used[t] > SQ_DEPTH - sq_used[0] - sq_used[1]);
      if ((lq_calm[t] > CALM_BOUND) || (sq_calm[t] > CALM_BOUND)) calm_ok = 1'b0;
    end
  end

  always @(posedge clk) begin : calm_count
    integer t;
    for (t = 0; t < 2; t = t + 1) begin
      if (!rst_n || !lq_below[t] || (lq_credit[t] != 0) || lq_short[t]) lq_calm[t] <= 4'd0;
      else if (lq_calm[t] != 4'hF) lq_calm[t] <= lq_calm[t] + 4'd1;
      if (!rst_n || !sq_below[t] || (sq_credit[t] != 0) || sq_short[t]) sq_calm[t] <= 4'd0;
      else if (sq_calm[t] != 4'hF) sq_calm[t] <= sq_calm[t] + 4'd1;
    end
  end

  // Count the cycles a short thread waits for the other thread's reclaim need
  localparam [3:0] SEEN_BOUND = 4'd2;

  reg [3:0] lq_unseen[0:1];
  reg [3:0] sq_unseen[0:1];
  reg seen_ok;

  always @(posedge clk) begin : unseen_count
    integer t;
    for (t = 0; t < 2; t = t + 1) begin
      if (!rst_n || (THREADS < 2) || !lq_short[t] || (lq_need[(1-t)*(CNT_W+1)+:CNT_W+1] != 0))
        lq_unseen[t] <= 4'd0;
      else if (lq_unseen[t] != 4'hF) lq_unseen[t] <= lq_unseen[t] + 4'd1;
      if (!rst_n || (THREADS < 2) || !sq_short[t] || (sq_need[(1-t)*(CNT_W+1)+:CNT_W+1] != 0))
        sq_unseen[t] <= 4'd0;
      else if (sq_unseen[t] != 4'hF) sq_unseen[t] <= sq_unseen[t] + 4'd1;
    end
  end

  always @(*) begin
    seen_ok = (lq_unseen[0] <= SEEN_BOUND) && (lq_unseen[1] <= SEEN_BOUND) &&
        (sq_unseen[0] <= SEEN_BOUND) && (sq_unseen[1] <= SEEN_BOUND) &&
        ((lq_need[0+:CNT_W+1] == 0) || (lq_need[CNT_W+1+:CNT_W+1] == 0)) &&
        ((sq_need[0+:CNT_W+1] == 0) || (sq_need[CNT_W+1+:CNT_W+1] == 0));
  end

  // Induction invariants: every entry is held, just released, free or offered. The LQ pool takes
  // lq_freed as it comes, so an LQ entry is never in a release register.
  reg pool_ok;

  always @(*) begin : invariants
    integer i;
    integer t;
    reg [2:0] states;
    reg [CNT_W:0] gone;
    pool_ok = (sq_release_reg == sq_gone_1);
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      states = {2'b00, lq_held[i]} + {2'b00, lq_free_reg[i]} +
          {2'b00, lq_offer_valid[0] && (lq_offer_idx[0+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0])} +
          {2'b00, lq_offer_valid[1] && (lq_offer_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == i[`TKY_LQ_IDX_W-1:0])};
      if (states != 3'd1) pool_ok = 1'b0;
      if (lq_held[i] && (lq_owner_reg[i] != lq_owner[i])) pool_ok = 1'b0;
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      states = {2'b00, sq_held[i]} + {2'b00, sq_release_reg[i]} + {2'b00, sq_free_reg[i]} +
          {2'b00, sq_offer_valid && (sq_offer_idx == i[`TKY_SQ_IDX_W-1:0])};
      if (states != 3'd1) pool_ok = 1'b0;
      if ((sq_held[i] || sq_release_reg[i]) && (sq_owner_reg[i] != sq_owner[i])) pool_ok = 1'b0;
    end
    if (lq_offer_valid[0] && (lq_offer_idx[0+:`TKY_LQ_IDX_W] >= LQ_DEPTH)) pool_ok = 1'b0;

    // Keep offer 1 behind offer 0, and show a single offer on both slots
    if (lq_offer_valid[1] && !lq_offer_valid[0]) pool_ok = 1'b0;
    if (lq_offer_valid[0] && !lq_offer_valid[1] &&
        (lq_offer_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] != lq_offer_idx[0+:`TKY_LQ_IDX_W]))
      pool_ok = 1'b0;
    if (lq_offer_valid[1] && (lq_offer_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] >= LQ_DEPTH))
      pool_ok = 1'b0;
    if (sq_offer_valid && (sq_offer_idx >= SQ_DEPTH)) pool_ok = 1'b0;
    for (t = 0; t < 2; t = t + 1) begin
      if (lq_used_reg[t*(CNT_W+1)+:CNT_W+1] != lq_used[t] + lq_release_count[t*(CNT_W+1)+:CNT_W+1])
        pool_ok = 1'b0;
      gone = count_sq(sq_release_reg, sq_owner_reg, t[0]);
      if (sq_used_reg[t*(CNT_W+1)+:CNT_W+1] != sq_used[t] + gone + sq_release_count[t*(CNT_W+1)+:CNT_W+1])
        pool_ok = 1'b0;
      if ((t >= THREADS) && ((lq_used[t] != 0) || (sq_used[t] != 0))) pool_ok = 1'b0;
    end
  end

  // The other thread gives back an entry while this one waits below its floor
  wire [1:0] lq_fair;
  wire [1:0] sq_fair;

  assign lq_fair[0] = lq_idle[0+:WAIT_W] < RELEASE_WAIT;
  assign lq_fair[1] = lq_idle[WAIT_W+:WAIT_W] < RELEASE_WAIT;
  assign sq_fair[0] = sq_idle[0+:WAIT_W] < RELEASE_WAIT;
  assign sq_fair[1] = sq_idle[WAIT_W+:WAIT_W] < RELEASE_WAIT;

`ifdef FORMAL

  // Start in reset, then run
  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  // Floors and caps hold one legal setting
  reg [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_1[0:5];
  always @(posedge clk) begin
    part_1[0] <= part_lq_floor;
    part_1[1] <= part_lq_cap;
    part_1[2] <= part_sq_floor;
    part_1[3] <= part_sq_cap;
    part_1[4] <= part_mshr_floor;
    part_1[5] <= part_mshr_cap;
  end

  // Allow one change of the whole partition after reset
  reg part_changed;
  wire part_change = (part_lq_floor != part_1[0]) || (part_lq_cap != part_1[1]) ||
      (part_sq_floor != part_1[2]) || (part_sq_cap != part_1[3]) ||
      (part_mshr_floor != part_1[4]) || (part_mshr_cap != part_1[5]);

  initial part_changed = 1'b0;
  always @(posedge clk) if (start_count != 2'd0 && part_change) part_changed <= 1'b1;

  always @(*) begin
    assume (env_part_ok);
`ifdef TKY_PART_CHANGE
    if (start_count != 2'd0 && part_changed) assume (!part_change);
`else
    if (start_count != 2'd0) begin
      assume (part_lq_floor == part_1[0]);
      assume (part_lq_cap == part_1[1]);
      assume (part_sq_floor == part_1[2]);
      assume (part_sq_cap == part_1[3]);
      assume (part_mshr_floor == part_1[4]);
      assume (part_mshr_cap == part_1[5]);
    end
`endif
`ifdef TKY_RESET_PARTITION
    assume (part_lq_floor == {2{7'd8}});
    assume (part_lq_cap == {2{LQ_DEPTH[6:0]}});
    assume (part_sq_floor == {2{7'd8}});
    assume (part_sq_cap == {2{SQ_DEPTH[6:0] - 7'd8}});
    assume (part_mshr_floor == {2{7'd2}});
    assume (part_mshr_cap == {2{MSHR_COUNT[6:0]}});
`endif
  end

  // Environment
  always @(*) begin
    if (rst_n) begin
      assume (env_dispatch_ok);
      assume (env_release_ok);
      assume (env_commit_ok);
      assume (env_mshr_ok);
      assume (!s_disp_st_valid || (s_disp_st_tid < THREADS));
      assume (!s_disp_ld_valid[0] || (s_disp_ld_tid[0] < THREADS));
      assume (!s_disp_ld_valid[1] || (s_disp_ld_tid[1] < THREADS));
    end
  end

  // Properties
  always @(*) begin
    if (armed) begin
`ifdef TKY_SEEN_PROOF
      assert (seen_ok);
      assert (offer_ok);
      assert (commit_limit_ok);
      assert (pool_ok);
`elsif TKY_CREDIT_PROOF
      assert (calm_ok);
      assert (offer_ok);
      assert (commit_limit_ok);
      assert (pool_ok);
`else
      assert (credit_ok);
      assert (offer_ok);
      assert (commit_limit_ok);
      assert (pool_ok);
`endif
    end
  end

  // Reach a long wait, a full commit limit, both credits at once and slot 1 alone on a single offer
  always @(*) begin
    if (armed) begin
      cover (lq_wait[0+:WAIT_W] == 8'd4);
      cover (sq_committed[0] == `TKY_CMT_STORE_MAX);
      cover ((lq_credit[0] != 0) && (lq_credit[1] != 0) && (&s_disp_ld_valid));
      cover ((s_disp_ld_valid == 2'b10) && !lq_offer_valid[1]);
    end
  end

`else

  // Hold the credit checks for two cycles after a floor or cap write, which takes effect in the
  // cycle after it
  reg [6*`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_1;
  reg [6*`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_2;
  wire [6*`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_now;
  wire part_settled;

  assign part_now = {
    part_lq_floor, part_lq_cap, part_sq_floor, part_sq_cap, part_mshr_floor, part_mshr_cap
  };
  assign part_settled = (part_now == part_1) && (part_1 == part_2);

  always @(posedge clk) begin
    part_1 <= part_now;
    part_2 <= part_1;
  end

  // Dispatch and release rules, checked against the testbench
  a_env_dispatch :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) env_dispatch_ok);
  a_env_release :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) env_release_ok);

  // Credits stay within the caps, the pools and the other thread's floor
  a_credit_limits :
  assert property (@(posedge clk) disable iff (!armed || !rst_n || !part_settled) credit_ok);
  a_offer_free :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) offer_ok);

  // Commit ready keeps at most eight committed stores per thread
  a_commit_limit :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (s_stcmt_valid != 2'b00) |=> commit_limit_ok);

  // A short thread's shortfall becomes the other thread's reclaim need within three cycles
  a_shortfall_seen :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) seen_ok);

  // A thread below its floor, while the other side gives back entries, gets a credit in time
  genvar gt;
  generate
    for (gt = 0; gt < THREADS; gt = gt + 1) begin : g_thread
      a_lq_floor_bound :
      assert property (@(posedge clk) disable iff (!armed || !rst_n || !env_part_ok || !part_settled)
          not ((lq_below[gt] && (lq_credit[gt] == 0) && lq_fair[gt])[*FLOOR_BOUND]));
      a_sq_floor_bound :
      assert property (@(posedge clk) disable iff (!armed || !rst_n || !env_part_ok || !part_settled)
          not ((sq_below[gt] && (sq_credit[gt] == 0) && sq_fair[gt])[*FLOOR_BOUND]));
    end
  endgenerate

`endif

endmodule

bind tky_alloc tky_alloc_formal_sva #(
    .THREADS   (THREADS),
    .LQ_DEPTH  (LQ_DEPTH),
    .SQ_DEPTH  (SQ_DEPTH),
    .MSHR_COUNT(MSHR_COUNT)
) u_tky_alloc_formal_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_disp_ld_valid (s_disp_ld_valid),
    .s_disp_ld_tid   (s_disp_ld_tid),
    .s_disp_st_valid (s_disp_st_valid),
    .s_disp_st_tid   (s_disp_st_tid),
    .s_disp_ld_lq_idx(s_disp_ld_lq_idx),
    .s_disp_st_sq_idx(s_disp_st_sq_idx),
    .s_disp_ld_credit(s_disp_ld_credit),
    .s_disp_st_credit(s_disp_st_credit),
    .lq_alloc        (lq_alloc),
    .sq_alloc        (sq_alloc),
    .lq_freed      (lq_freed),
    .sq_release      (sq_release),
    .s_stcmt_valid   (s_stcmt_valid),
    .s_stcmt_sq_idx  (s_stcmt_sq_idx),
    .sq_cmt_count_t0 (sq_cmt_count_t0),
    .sq_cmt_count_t1 (sq_cmt_count_t1),
    .s_stcmt_ready   (s_stcmt_ready),
    .mshr_used       (mshr_used),
    .mshr_req_count  (mshr_req_count),
    .mshr_credit     (mshr_credit),
    .part_lq_floor   (part_lq_floor),
    .part_lq_cap     (part_lq_cap),
    .part_sq_floor   (part_sq_floor),
    .part_sq_cap     (part_sq_cap),
    .part_mshr_floor (part_mshr_floor),
    .part_mshr_cap   (part_mshr_cap),
    .s_disp_ld_rob   (s_disp_ld_rob),
    .s_disp_st_rob   (s_disp_st_rob),
    .s_flush_valid   (s_flush_valid),
    .recl_cand_valid (recl_cand_valid),
    .recl_cand_rob   (recl_cand_rob),
    .lq_free_reg     (u_lq_pool.free_reg),
    .lq_offer_valid  (u_lq_pool.offer_valid_reg),
    .lq_offer_idx    (u_lq_pool.offer_idx_reg),
    .lq_owner_reg    (u_lq_pool.owner_reg),
    .lq_release_count(u_lq_pool.release_count_reg),
    .lq_used_reg     (u_lq_pool.used_reg),
    .sq_free_reg     (u_sq_pool.free_reg),
    .sq_offer_valid  (u_sq_pool.offer_valid_reg[0]),
    .sq_offer_idx    (u_sq_pool.offer_idx_reg[`TKY_SQ_IDX_W-1:0]),
    .sq_owner_reg    (u_sq_pool.owner_reg),
    .sq_release_reg  (u_sq_pool.g_release.release_reg),
    .sq_release_count(u_sq_pool.release_count_reg),
    .sq_used_reg     (u_sq_pool.used_reg),
    .lq_need         (lq_recl_need),
    .sq_need         (sq_recl_need)
);
