// Reclaim search for one queue

`include "tky_lsu_defs.vh"

module tky_alloc_reclaim #(
    parameter THREADS = 2,
    parameter DEPTH   = 64
) (
    input wire clk,
    input wire rst_n,

    // Entries that a flush can free
    input wire [           DEPTH-1:0] ent_valid,
    input wire [           DEPTH-1:0] ent_tid,
    input wire [DEPTH*`TKY_ROB_W-1:0] ent_rob,

    // Youngest dispatched ROB index per thread
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_rob,

    // Entries to give back per thread
    input wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need,

    // Flush per thread
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,

    // Reclaim candidate
    output wire [           `TKY_MAX_THREADS-1:0] cand_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam DIST_W = `TKY_ROB_W - 1;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam STEP_W = 3;
  localparam [31:0] DIST_WORD = DIST_W;
  localparam [STEP_W-1:0] STEP_TOTAL = DIST_WORD[STEP_W-1:0];
  localparam SETTLE_W = 3;

  // Counts stay stale for a few cycles after a flush, so a search waits this long to avoid
  // reclaiming the same shortfall twice
  localparam [SETTLE_W-1:0] SETTLE = 3'd6;

  // Search states
  localparam ST_IDLE = 2'd0;
  localparam ST_MATCH = 2'd1;
  localparam ST_COUNT = 2'd2;
  localparam ST_CHECK = 2'd3;

  reg [                          1:0] state_reg;
  reg [                          1:0] state_next;
  reg                                 thread_reg;
  reg                                 thread_next;
  reg [               `TKY_ROB_W-1:0] young_reg;
  reg [               `TKY_ROB_W-1:0] young_next;
  reg [                  COUNT_W-1:0] need_reg;
  reg [                  COUNT_W-1:0] need_next;
  reg [                   DIST_W-1:0] dist_reg;
  reg [                   DIST_W-1:0] dist_next;
  reg [                   STEP_W-1:0] step_reg;
  reg [                   STEP_W-1:0] step_next;
  reg [                    DEPTH-1:0] match_reg;
  reg [                    DEPTH-1:0] match_next;
  reg [`TKY_MAX_THREADS*SETTLE_W-1:0] settle_reg;
  reg [`TKY_MAX_THREADS*SETTLE_W-1:0] settle_next;
  reg [         `TKY_MAX_THREADS-1:0] cand_valid_reg;
  reg [         `TKY_MAX_THREADS-1:0] cand_valid_next;
  reg [               `TKY_ROB_W-1:0] cand_rob_reg;
  reg [               `TKY_ROB_W-1:0] cand_rob_next;
  reg [                    DEPTH-1:0] cand_entry_reg;
  reg [                    DEPTH-1:0] cand_entry_next;

  reg [                  COUNT_W-1:0] need_t          [0:`TKY_MAX_THREADS-1];
  reg [                   DIST_W-1:0] trial;
  reg [               `TKY_ROB_W-1:0] entry_dist;
  reg [                  COUNT_W-1:0] match_count;
  reg [                  COUNT_W-1:0] tree_sum        [                0:63];
  reg                                 start;
  reg                                 start_thread;
  reg                                 flushed;
  reg [                    DEPTH-1:0] hit;

  // Pick the thread that must give entries back
  always @* begin : pick_thread
    integer t;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      need_t[t] = (t < THREADS) ? need[t*COUNT_W+:COUNT_W] : {COUNT_W{1'b0}};
    end
    start_thread = (need_t[0] == {COUNT_W{1'b0}});
    start = (need_t[start_thread] != {COUNT_W{1'b0}}) &&
        (settle_reg[start_thread*SETTLE_W+:SETTLE_W] == {SETTLE_W{1'b0}});
  end

  // Mark the thread's entries within the trial distance of its youngest op
  always @* begin : match_entries
    integer i;
    reg in_thread;

    if (step_reg == STEP_TOTAL) trial = DIST_MAX;
    else trial = dist_reg | (({{(DIST_W - 1) {1'b0}}, 1'b1} << step_reg) - 1'b1);
    for (i = 0; i < DEPTH; i = i + 1) begin
      entry_dist = young_reg - ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W];
      in_thread = ent_valid[i] && (ent_tid[i] == thread_reg) && !entry_dist[DIST_W];
      match_next[i] = in_thread && (entry_dist[DIST_W-1:0] <= trial);
      hit[i] = in_thread && (entry_dist[DIST_W-1:0] == dist_reg);
    end
  end

  // Count the marked entries with an adder tree
  always @* begin : count_matches
    integer i;
    integer width;

    for (i = 0; i < 64; i = i + 1) begin
      tree_sum[i] = {COUNT_W{1'b0}};
      if (i < DEPTH) tree_sum[i][0] = match_reg[i];
    end
    for (width = 32; width > 0; width = width >> 1) begin
      for (i = 0; i < width; i = i + 1) tree_sum[i] = tree_sum[2*i] + tree_sum[2*i+1];
    end
    match_count = tree_sum[0];
  end

  // Step the search one distance bit at a time, from the total count down to bit 0
  always @* begin : search
    integer t;

    state_next = state_reg;
    thread_next = thread_reg;
    young_next = young_reg;
    need_next = need_reg;
    dist_next = dist_reg;
    step_next = step_reg;
    cand_valid_next = {`TKY_MAX_THREADS{1'b0}};
    cand_rob_next = cand_rob_reg;
    cand_entry_next = hit;
    flushed = s_flush_valid[thread_reg];

    // Count down the settle time after each flush
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (s_flush_valid[t]) settle_next[t*SETTLE_W+:SETTLE_W] = SETTLE;
      else if (settle_reg[t*SETTLE_W+:SETTLE_W] != {SETTLE_W{1'b0}})
        settle_next[t*SETTLE_W+:SETTLE_W] = settle_reg[t*SETTLE_W+:SETTLE_W] - 1'b1;
      else settle_next[t*SETTLE_W+:SETTLE_W] = {SETTLE_W{1'b0}};
    end

    case (state_reg)
      ST_IDLE: begin
        if (start) begin
          state_next  = ST_MATCH;
          thread_next = start_thread;
          young_next  = young_rob[start_thread*`TKY_ROB_W+:`TKY_ROB_W];
          need_next   = need_t[start_thread];
          dist_next   = {DIST_W{1'b0}};
          step_next   = STEP_TOTAL;
        end
      end
      ST_MATCH: begin
        state_next = ST_COUNT;
      end
      ST_CHECK: begin
        // Raise the request only if its entry is still live and the need is still there. A thread
        // that dispatched during the search has had credits again, and a flush would also take its
        // new entries, so search again instead.
        state_next = ST_IDLE;
        cand_valid_next[thread_reg] = !flushed && (|hit) &&
            (young_rob[thread_reg*`TKY_ROB_W+:`TKY_ROB_W] == young_reg) &&
            (need_t[thread_reg] != {COUNT_W{1'b0}});
        cand_rob_next = young_reg - {1'b0, dist_reg};
      end
      ST_COUNT: begin
        // Run on through a flush, which only removes entries, so that a shortfall that grows
        // while an earlier request is answered is not delayed by a restart
        state_next = ST_MATCH;
        if (step_reg == STEP_TOTAL) begin
          // Give back no more entries than the thread can free
          if (match_count == {COUNT_W{1'b0}}) state_next = ST_IDLE;
          else if (match_count < need_reg) need_next = match_count;
          step_next = step_reg - 1'b1;
        end else begin
          if (match_count < need_reg) dist_next = trial + 1'b1;
          if (step_reg == {STEP_W{1'b0}}) state_next = ST_CHECK;
          else step_next = step_reg - 1'b1;
        end
      end
    endcase
  end

  // Update registers
  always @(posedge clk) begin : update_registers
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      thread_reg <= 1'b0;
      young_reg <= {`TKY_ROB_W{1'b0}};
      need_reg <= {COUNT_W{1'b0}};
      dist_reg <= {DIST_W{1'b0}};
      step_reg <= {STEP_W{1'b0}};
      match_reg <= {DEPTH{1'b0}};
      settle_reg <= {(`TKY_MAX_THREADS * SETTLE_W) {1'b0}};
      cand_valid_reg <= {`TKY_MAX_THREADS{1'b0}};
      cand_rob_reg <= {`TKY_ROB_W{1'b0}};
      cand_entry_reg <= {DEPTH{1'b0}};
    end else begin
      state_reg <= state_next;
      thread_reg <= thread_next;
      young_reg <= young_next;
      need_reg <= need_next;
      dist_reg <= dist_next;
      step_reg <= step_next;
      match_reg <= match_next;
      settle_reg <= settle_next;
      cand_valid_reg <= cand_valid_next;
      cand_rob_reg <= cand_rob_next;
      cand_entry_reg <= cand_entry_next;
    end
  end

  // Withdraw a candidate whose entry commits or leaves in the cycle it is offered. The replay port
  // registers it, so the core could otherwise commit it before the request is visible.
  wire cand_live = |(cand_entry_reg & ent_valid);

  // Drive outputs
  assign cand_valid = cand_valid_reg & {`TKY_MAX_THREADS{cand_live}};
  assign cand_rob   = {2{cand_rob_reg}};

endmodule
