// Reclaim search checker

`include "tky_lsu_defs.vh"

module tky_alloc_reclaim_sva #(
    parameter THREADS = 2,
    parameter DEPTH   = 64
) (
    input wire clk,
    input wire rst_n,

    // Entries, needs and flushes
    input wire [                          DEPTH-1:0] ent_valid,
    input wire [                          DEPTH-1:0] ent_tid,
    input wire [               DEPTH*`TKY_ROB_W-1:0] ent_rob,
    input wire [    `TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_rob,
    input wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need,
    input wire [               `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [               `TKY_MAX_THREADS-1:0] cand_valid,
    input wire [    `TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob,

    // Search registers
    input wire [                   1:0] state_reg,
    input wire                          thread_reg,
    input wire [        `TKY_ROB_W-1:0] young_reg,
    input wire [          `TKY_CNT_W:0] need_reg,
    input wire [        `TKY_ROB_W-2:0] dist_reg,
    input wire [                   2:0] step_reg,
    input wire [             DEPTH-1:0] match_reg,
    input wire [`TKY_MAX_THREADS*3-1:0] settle_reg
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam DIST_W = `TKY_ROB_W - 1;
  localparam [2:0] STEP_TOTAL = 3'd7;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_MATCH = 2'd1;
  localparam [1:0] ST_COUNT = 2'd2;
  localparam [1:0] ST_CHECK = 2'd3;
  localparam [4:0] SEARCH_CYCLES = 5'd17;

  reg armed;
  reg reset_seen;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Count the searched thread's entries up to a distance from the youngest op
  function automatic [COUNT_W-1:0] count_within;
    input [DIST_W:0] limit;
    integer i;
    reg [`TKY_ROB_W-1:0] gap;
    begin
      count_within = {COUNT_W{1'b0}};
      for (i = 0; i < DEPTH; i = i + 1) begin
        gap = young_reg - ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W];
        if (ent_valid[i] && (ent_tid[i] == thread_reg) && !gap[DIST_W] &&
            ({1'b0, gap[DIST_W-1:0]} <= limit))
          count_within = count_within + 1'b1;
      end
    end
  endfunction

  // Mark the entries a step's trial covers
  function automatic [DEPTH-1:0] marked;
    input [DIST_W-1:0] trial;
    integer i;
    reg [`TKY_ROB_W-1:0] gap;
    begin
      for (i = 0; i < DEPTH; i = i + 1) begin
        gap = young_reg - ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W];
        marked[i] = ent_valid[i] && (ent_tid[i] == thread_reg) && !gap[DIST_W] &&
            (gap[DIST_W-1:0] <= trial);
      end
    end
  endfunction

  // Track the search from its start
  reg [4:0] since_start;
  reg [COUNT_W-1:0] start_need;
  reg [DEPTH-1:0] start_valid;
  reg [DEPTH-1:0] start_tid;
  reg [DEPTH*`TKY_ROB_W-1:0] start_rob;
  reg stable;
  wire searching = (state_reg != ST_IDLE);
  wire started = (state_reg == ST_MATCH) && (step_reg == STEP_TOTAL);
  wire [DEPTH-1:0] own_now = ent_valid & (thread_reg ? ent_tid : ~ent_tid);
  wire [DEPTH-1:0] own_start = start_valid & (thread_reg ? start_tid : ~start_tid);

  always @(posedge clk) begin
    if (!rst_n) begin
      since_start <= 5'd0;
    end else if (state_reg == ST_IDLE) begin
      since_start <= 5'd1;
    end else if (since_start != 5'd31) begin
      since_start <= since_start + 5'd1;
    end
    if (started && since_start == 5'd1) begin
      start_need  <= need_reg;
      start_valid <= ent_valid;
      start_tid   <= ent_tid;
      start_rob   <= ent_rob;
    end
  end

  // Tell whether the searched thread's entries are those of the search start
  always @(*) begin : entries_stable
    integer i;
    stable = (own_now == own_start);
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (own_now[i] && (ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W] != start_rob[i*`TKY_ROB_W+:`TKY_ROB_W]))
        stable = 1'b0;
    end
  end

  // Search invariants: the answer lies between the distance found so far and its unsearched bits
  reg [DIST_W:0] low_limit;
  reg [DIST_W:0] high_limit;
  reg [DIST_W-1:0] trial;
  reg [COUNT_W-1:0] total;
  reg [COUNT_W-1:0] wanted;
  reg bounds_ok;
  reg timing_ok;
  reg answer_ok;

  always @(*) begin
    total = count_within({1'b0, {DIST_W{1'b1}}});
    wanted = (start_need < total) ? start_need : total;
    low_limit = {1'b0, dist_reg} - 1'b1;
    high_limit = {1'b0, dist_reg} + (({{DIST_W{1'b0}}, 1'b1} << (step_reg + 3'd1)) - 1'b1);
    if (step_reg == STEP_TOTAL) trial = {DIST_W{1'b1}};
    else trial = dist_reg | (({{(DIST_W - 1) {1'b0}}, 1'b1} << step_reg) - 1'b1);

    // Every step takes two cycles and the check one more
    timing_ok = 1'b1;
    if ((state_reg == ST_MATCH) && (since_start != 5'd1 + 5'd2 * (5'd7 - {2'b00, step_reg})))
      timing_ok = 1'b0;
    if ((state_reg == ST_COUNT) && (since_start != 5'd2 + 5'd2 * (5'd7 - {2'b00, step_reg})))
      timing_ok = 1'b0;
    if ((state_reg == ST_CHECK) && (since_start != SEARCH_CYCLES)) timing_ok = 1'b0;

    // Between steps, with the entries unchanged, the answer stays bracketed
    bounds_ok = 1'b1;
    if (searching && (need_reg == {COUNT_W{1'b0}})) bounds_ok = 1'b0;
    if ((state_reg == ST_COUNT) && (match_reg != marked(trial))) bounds_ok = 1'b0;
    if (((state_reg == ST_MATCH) || (state_reg == ST_COUNT)) && (step_reg != STEP_TOTAL)) begin
      if (need_reg != wanted) bounds_ok = 1'b0;
      if ((dist_reg != {DIST_W{1'b0}}) && (count_within(low_limit) >= need_reg)) bounds_ok = 1'b0;
      if (count_within(high_limit) < need_reg) bounds_ok = 1'b0;
      if ((dist_reg & ((({{(DIST_W - 1) {1'b0}}, 1'b1} << step_reg) << 1) - 1'b1)) != {DIST_W{1'b0}})
        bounds_ok = 1'b0;
    end
    if ((state_reg == ST_COUNT) && (step_reg == STEP_TOTAL) && (need_reg != start_need))
      bounds_ok = 1'b0;

    // At the check the distance covers exactly the entries wanted
    answer_ok = 1'b1;
    if (state_reg == ST_CHECK) begin
      if (need_reg != wanted) answer_ok = 1'b0;
      if (count_within({1'b0, dist_reg}) < need_reg) answer_ok = 1'b0;
      if ((dist_reg != {DIST_W{1'b0}}) && (count_within(low_limit) >= need_reg)) answer_ok = 1'b0;
    end
  end

  // A raised candidate names the searched thread's entry at the found distance
  wire [`TKY_ROB_W-1:0] found_rob = young_reg - {1'b0, dist_reg};

  // Tell whether each offered candidate names a live entry of its thread
  reg [`TKY_MAX_THREADS-1:0] cand_live;

  always @(*) begin : find_candidates
    integer t;
    integer i;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      cand_live[t] = 1'b0;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if (ent_valid[i] && (ent_tid[i] == t[0]) &&
            (ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W] == cand_rob[t*`TKY_ROB_W+:`TKY_ROB_W]))
          cand_live[t] = 1'b1;
      end
    end
  end

`ifdef FORMAL

  // Start in reset, then run
  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  // The searched thread's entries hold still during a search
  always @(*) begin
    if (rst_n && searching && !started) assume (stable);
  end

  always @(*) begin
    if (armed) begin
      assert (timing_ok);
      assert (bounds_ok);
      assert (answer_ok);
      if (state_reg == ST_CHECK)
        assert (!stable || (need_reg == {COUNT_W{1'b0}}) || (count_within(
            {1'b0, dist_reg}
        ) != count_within(
            low_limit
        )) || (dist_reg == 0));
    end
  end

  always @(*) begin
    if (armed) begin
      cover (state_reg == ST_CHECK && need_reg == 2 && dist_reg > 0);
      cover (cand_valid[1]);
    end
  end

`else

  // The search always ends in its check on time
  a_timing :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) timing_ok);
  a_idle_after_check :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (state_reg == ST_CHECK) |=> (state_reg == ST_IDLE));

  // While the entries hold still, the search finds the smallest covering distance
  a_bounds :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (searching && !started && stable) |-> bounds_ok);
  a_answer :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (state_reg == ST_CHECK && stable) |-> answer_ok);

  // A candidate names a live entry of its thread and only follows a check
  a_cand_check :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) (cand_valid != 2'b00) |-> $past(
      state_reg == ST_CHECK
  ));
  a_cand_live :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) (cand_valid & ~cand_live) == 2'b00)
  else $error("alloc_reclaim: candidate names an entry that is committed or gone");
  a_cand_rob :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (state_reg == ST_CHECK) |=> (cand_valid == 2'b00) || (cand_rob[`TKY_ROB_W-1:0] == $past(
      found_rob
  )));

`endif

endmodule

bind tky_alloc_reclaim tky_alloc_reclaim_sva #(
    .THREADS(THREADS),
    .DEPTH  (DEPTH)
) u_tky_alloc_reclaim_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ent_valid    (ent_valid),
    .ent_tid      (ent_tid),
    .ent_rob      (ent_rob),
    .young_rob    (young_rob),
    .need         (need),
    .s_flush_valid(s_flush_valid),
    .cand_valid   (cand_valid),
    .cand_rob     (cand_rob),
    .state_reg    (state_reg),
    .thread_reg   (thread_reg),
    .young_reg    (young_reg),
    .need_reg     (need_reg),
    .dist_reg     (dist_reg),
    .step_reg     (step_reg),
    .match_reg    (match_reg),
    .settle_reg   (settle_reg)
);
