// Allocator credit from floors and caps

`include "tky_lsu_defs.vh"

module tky_alloc_credit #(
    parameter THREADS = 2,
    parameter DEPTH   = 64,
    parameter LIMIT   = 2,
    parameter TOTAL   = 2
) (
    input  wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] used,
    input  wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] other_used,
    input  wire [    `TKY_MAX_THREADS*`TKY_CNT_W-1:0] floor_count,
    input  wire [    `TKY_MAX_THREADS*`TKY_CNT_W-1:0] cap_count,
    input  wire [                       `TKY_CNT_W:0] avail,
    input  wire                                       prio,
    output reg  [             `TKY_MAX_THREADS*2-1:0] credit
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam SUM_W = COUNT_W + 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [SUM_W-1:0] POOL = DEPTH_WORD[SUM_W-1:0];

  reg [COUNT_W-1:0] used_t       [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] other_t      [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] floor_t      [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] cap_t        [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] other_need   [0:`TKY_MAX_THREADS-1];
  reg [  SUM_W-1:0] held_bound   [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] cap_room     [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] floor_room   [0:`TKY_MAX_THREADS-1];
  reg [COUNT_W-1:0] room         [0:`TKY_MAX_THREADS-1];
  reg [        1:0] grant        [0:`TKY_MAX_THREADS-1];
  reg [        1:0] below_floor;
  reg               winner;
  reg [        1:0] winner_grant;
  reg [        1:0] left_over;
  reg [COUNT_W-1:0] worst_total;

  always @* begin : credit_calc
    integer t;

    // Unpack the counts and the floors in effect
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      used_t[t] = used[t*COUNT_W+:COUNT_W];
      other_t[t] = other_used[t*COUNT_W+:COUNT_W];
      floor_t[t] = (t < THREADS) ? {1'b0, floor_count[t*`TKY_CNT_W+:`TKY_CNT_W]} : {COUNT_W{1'b0}};
      cap_t[t] = {1'b0, cap_count[t*`TKY_CNT_W+:`TKY_CNT_W]};
      below_floor[t] = (t < THREADS) && (used_t[t] < floor_t[t]);
    end

    // Bound each thread by its cap, the other floor and the free offers
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      other_need[t] = (other_t[t] > floor_t[1-t]) ? other_t[t] : floor_t[1-t];
      held_bound[t] = {1'b0, used_t[t]} + {1'b0, other_need[t]};
      cap_room[t] = (cap_t[t] > used_t[t]) ? cap_t[t] - used_t[t] : {COUNT_W{1'b0}};
      floor_room[t] = (POOL > held_bound[t]) ? POOL[COUNT_W-1:0] - held_bound[t][COUNT_W-1:0] :
          {COUNT_W{1'b0}};
      room[t] = LIMIT[COUNT_W-1:0];
      if (cap_room[t] < room[t]) room[t] = cap_room[t];
      if (floor_room[t] < room[t]) room[t] = floor_room[t];
      if (avail < room[t]) room[t] = avail;
      grant[t] = (t < THREADS) ? room[t][1:0] : 2'd0;
    end

    // Share the offers when one cycle's dispatches could exceed them
    if (below_floor[0] && !below_floor[1]) winner = 1'b0;
    else if (below_floor[1] && !below_floor[0]) winner = 1'b1;
    else winner = prio;
    winner_grant = winner ? grant[1] : grant[0];
    left_over = avail[1:0] - winner_grant;
    worst_total = {{(COUNT_W - 2) {1'b0}}, grant[0]} + {{(COUNT_W - 2) {1'b0}}, grant[1]};
    if (worst_total > TOTAL[COUNT_W-1:0]) worst_total = TOTAL[COUNT_W-1:0];
    if (worst_total > avail) begin
      if (winner) grant[0] = left_over;
      else grant[1] = left_over;
    end

    credit = {grant[1], grant[0]};
  end

endmodule
