// Load-load ordering replay pick

`include "tky_lsu_defs.vh"

module tky_lq_order_pick #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter PICKS    = 5
) (
    input wire clk,
    input wire rst_n,

    // Load queue entries
    input wire [           LQ_DEPTH-1:0] lq_freed,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_mat,

    // Found loads that wait on an older unread one, and their threads, registered by the search
    input wire [LQ_DEPTH-1:0] hit_vec,
    input wire [LQ_DEPTH-1:0] hit_tid,

    // Oldest hits of each thread, oldest first
    output reg [              `TKY_MAX_THREADS*PICKS-1:0] pick_valid,
    output reg [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] pick_lq_idx,
    output reg [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] pick_rob
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam ROB_W = `TKY_ROB_W;

  reg [LQ_DEPTH-1:0] pick_vec[0:PICKS-1];

  // Pick the oldest hits of each thread, round by round. The release of this cycle is seen only
  // in the next one, so up to four picks can commit before the replay port takes one, and the
  // fifth is left.
  always @(*) begin : pick_oldest
    integer i;
    integer r;
    reg [LQ_DEPTH-1:0] same_thread;
    reg [LQ_DEPTH-1:0] rest;

    rest = hit_vec & ~lq_freed;
    for (r = 0; r < PICKS; r = r + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        same_thread = hit_tid[i] ? hit_tid : ~hit_tid;
        pick_vec[r][i] = rest[i] && !(|(rest & same_thread & older_mat[i*LQ_DEPTH+:LQ_DEPTH]));
      end
      rest = rest & ~pick_vec[r];
    end
  end

  // Encode and register each thread's picks
  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_pick
      wire [LQ_DEPTH-1:0] in_thread = (thread == 0) ? ~hit_tid : hit_tid;
      reg [PICKS-1:0] found;
      reg [PICKS*IDX_W-1:0] idx;
      reg [PICKS*ROB_W-1:0] rob;

      always @(*) begin : encode
        integer i;
        integer r;

        for (r = 0; r < PICKS; r = r + 1) begin
          found[r] = (thread < THREADS) && (|(pick_vec[r] & in_thread));
          idx[r*IDX_W+:IDX_W] = {IDX_W{1'b0}};
          rob[r*ROB_W+:ROB_W] = {ROB_W{1'b0}};
          for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            idx[r*IDX_W+:IDX_W] = idx[r*IDX_W+:IDX_W] |
                ({IDX_W{pick_vec[r][i] & in_thread[i]}} & i[IDX_W-1:0]);
            rob[r*ROB_W+:ROB_W] = rob[r*ROB_W+:ROB_W] |
                ({ROB_W{pick_vec[r][i] & in_thread[i]}} & rob_vec[i*ROB_W+:ROB_W]);
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          pick_valid[thread*PICKS+:PICKS] <= {PICKS{1'b0}};
        end else begin
          pick_valid[thread*PICKS+:PICKS] <= found;
        end
        pick_lq_idx[thread*PICKS*IDX_W+:PICKS*IDX_W] <= idx;
        pick_rob[thread*PICKS*ROB_W+:PICKS*ROB_W]    <= rob;
      end
    end
  endgenerate

endmodule
