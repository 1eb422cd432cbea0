// Reclaim request bound checker

`include "tky_lsu_defs.vh"

module tky_alloc_reclaim_formal_sva #(
    parameter THREADS       = 2,
    parameter DEPTH         = 64,
    parameter REQUEST_BOUND = 35
) (
    input wire clk,
    input wire rst_n,

    // Entries, needs, flushes and the candidate
    input wire [                          DEPTH-1:0] ent_valid,
    input wire [                          DEPTH-1:0] ent_tid,
    input wire [               DEPTH*`TKY_ROB_W-1:0] ent_rob,
    input wire [    `TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_rob,
    input wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need,
    input wire [               `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [               `TKY_MAX_THREADS-1:0] cand_valid,

    // Search registers
    input wire [                   1:0] state_reg,
    input wire                          thread_reg,
    input wire [        `TKY_ROB_W-1:0] young_reg,
    input wire [          `TKY_CNT_W:0] need_reg,
    input wire [                   2:0] step_reg,
    input wire [`TKY_MAX_THREADS*3-1:0] settle_reg
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam ROB_W = `TKY_ROB_W;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_MATCH = 2'd1;
  localparam [1:0] ST_CHECK = 2'd3;
  localparam [2:0] STEP_TOTAL = 3'd7;
  localparam [2:0] SETTLE = 3'd6;

  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Remember the previous cycle's inputs
  reg [                   DEPTH-1:0] valid_1;
  reg [                   DEPTH-1:0] tid_1;
  reg [             DEPTH*ROB_W-1:0] rob_1;
  reg [  `TKY_MAX_THREADS*ROB_W-1:0] young_1;
  reg [`TKY_MAX_THREADS*COUNT_W-1:0] need_1;

  always @(posedge clk) begin
    valid_1 <= ent_valid;
    tid_1   <= ent_tid;
    rob_1   <= ent_rob;
    young_1 <= young_rob;
    need_1  <= need;
  end

  // Tell whether a thread must give entries back while its side holds still
  reg [1:0] calm;
  reg [1:0] held;

  always @* begin : hold_still
    integer             t;
    integer             i;
    reg     [ROB_W-1:0] gap;
    reg                 any;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      calm[t] = rst_n && (t < THREADS) && (need[t*COUNT_W+:COUNT_W] != {COUNT_W{1'b0}}) &&
          (need[(1-t)*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) &&
          (need == need_1) && !s_flush_valid[t] &&
          (young_rob[t*ROB_W+:ROB_W] == young_1[t*ROB_W+:ROB_W]);
      any = 1'b0;
      held[t] = 1'b1;
      for (i = 0; i < DEPTH; i = i + 1) begin
        if ((ent_valid[i] && (ent_tid[i] == t)) != (valid_1[i] && (tid_1[i] == t))) held[t] = 1'b0;
        if (ent_valid[i] && (ent_tid[i] == t) && (ent_rob[i*ROB_W+:ROB_W] != rob_1[i*ROB_W+:ROB_W]))
          held[t] = 1'b0;
        gap = young_rob[t*ROB_W+:ROB_W] - ent_rob[i*ROB_W+:ROB_W];
        if (ent_valid[i] && (ent_tid[i] == t) && (gap < ROB_HALF)) any = 1'b1;
      end
      if (!any || !held[t]) calm[t] = 1'b0;
    end
  end

  // Follow whether the running search started while its thread was calm and stayed calm
  reg calm_search;

  always @(posedge clk) begin
    if (!rst_n) calm_search <= 1'b0;
    else if (state_reg == ST_IDLE) calm_search <= calm[1] ? 1'b1 : calm[0];
    else calm_search <= calm_search && calm[thread_reg];
  end

  // Step checks: a calm thread's search starts once settled, and its check raises the request
  // unless the thread's entries change in the cycle it is offered
  reg [1:0] start_due;
  reg       check_due;
  reg       thread_1;
  reg       start_ok;
  reg       check_ok;
  reg       settle_ok;

  always @(posedge clk) begin : remember_steps
    integer t;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      start_due[t] <= rst_n && (state_reg == ST_IDLE) && calm[t] && (settle_reg[t*3+:3] == 3'd0);
    end
    check_due <= rst_n && (state_reg == ST_CHECK) && calm_search && calm[thread_reg];
    thread_1  <= thread_reg;
  end

  always @* begin : step_checks
    integer t;

    start_ok  = 1'b1;
    settle_ok = 1'b1;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (start_due[t] && !((state_reg == ST_MATCH) && (step_reg == STEP_TOTAL) &&
                            (thread_reg == t)))
        start_ok = 1'b0;
      if (settle_reg[t*3+:3] > SETTLE) settle_ok = 1'b0;
    end
    check_ok = !check_due || cand_valid[thread_1] || !held[thread_1];
  end

  // Tie a calm search to the inputs of its thread for the induction
  reg calm_ok;

  always @* begin
    calm_ok = 1'b1;
    if ((state_reg != ST_IDLE) && calm_search && calm[thread_reg]) begin
      if (young_reg != young_rob[thread_reg*ROB_W+:ROB_W]) calm_ok = 1'b0;
      if (need[thread_reg*COUNT_W+:COUNT_W] == {COUNT_W{1'b0}}) calm_ok = 1'b0;
    end
  end

  // Count the calm cycles without a request
  reg [5:0] wait_count[0:`TKY_MAX_THREADS-1];
  reg       bound_ok;

  always @(posedge clk) begin : count_wait
    integer t;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (!calm[t] || cand_valid[t]) wait_count[t] <= 6'd0;
      else if (wait_count[t] != 6'd63) wait_count[t] <= wait_count[t] + 6'd1;
    end
  end

  always @* begin
    bound_ok = (wait_count[0] <= REQUEST_BOUND) && (wait_count[1] <= REQUEST_BOUND);
  end

`ifdef FORMAL

  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  always @(*) begin
    if (armed) begin
      assert (start_ok);
      assert (check_ok);
      assert (settle_ok);
      assert (calm_ok);
    end
  end

  always @(*) begin
    if (armed) begin
      cover (check_due && cand_valid[1]);
      cover (start_due[0] && (wait_count[0] > 6'd6));
    end
  end

`else

  // Start a settled calm thread's search at once, and raise its request after a calm search
  a_calm_start :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) start_ok)
  else $error("alloc_reclaim: settled search of a calm thread did not start");
  a_calm_request :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) check_ok)
  else $error("alloc_reclaim: calm search ended without a reclaim request");
  a_settle_range :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) settle_ok);

  // Raise a request for a thread that must give entries back while its side holds still
  a_request_bound :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) bound_ok)
  else $error("alloc_reclaim: no reclaim request within %0d calm cycles", REQUEST_BOUND);

`endif

endmodule

bind tky_alloc_reclaim tky_alloc_reclaim_formal_sva #(
    .THREADS(THREADS),
    .DEPTH  (DEPTH)
) u_tky_alloc_reclaim_formal_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .ent_valid    (ent_valid),
    .ent_tid      (ent_tid),
    .ent_rob      (ent_rob),
    .young_rob    (young_rob),
    .need         (need),
    .s_flush_valid(s_flush_valid),
    .cand_valid   (cand_valid),
    .state_reg    (state_reg),
    .thread_reg   (thread_reg),
    .young_reg    (young_reg),
    .need_reg     (need_reg),
    .step_reg     (step_reg),
    .settle_reg   (settle_reg)
);
