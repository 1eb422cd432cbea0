// Load-load ordering replay pick

`include "tky_lsu_defs.vh"

module tky_lq_order_pick #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load queue entries
    input wire [           LQ_DEPTH-1:0] lq_release,
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_mat,

    // Load commit
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,

    // Found loads that wait on an older unread one, registered by the search
    input wire [LQ_DEPTH-1:0] hit_vec,

    // Replay candidates, oldest found per thread
    output reg [           `TKY_MAX_THREADS-1:0] ldld_cand_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] ldld_cand_rob
);

  localparam PICKS = 3;
  localparam IDX_W = `TKY_LQ_IDX_W;

  reg [PICKS-1:0] pick_valid_reg[0:`TKY_MAX_THREADS-1];
  reg [IDX_W-1:0] pick_idx_reg[0:`TKY_MAX_THREADS*PICKS-1];
  reg [`TKY_ROB_W-1:0] pick_rob_reg[0:`TKY_MAX_THREADS*PICKS-1];
  reg [LQ_DEPTH-1:0] pick_vec[0:PICKS-1];

  // Pick the three oldest hits of each thread
  always @(*) begin : pick_oldest
    integer i;
    integer r;
    reg [LQ_DEPTH-1:0] same_thread;
    reg [LQ_DEPTH-1:0] rest;
    rest = hit_vec & ~lq_release;
    for (r = 0; r < PICKS; r = r + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        same_thread = tid_vec[i] ? tid_vec : ~tid_vec;
        pick_vec[r][i] = rest[i] && !(|(rest & same_thread & older_mat[i*LQ_DEPTH+:LQ_DEPTH]));
      end
      rest = rest & ~pick_vec[r];
    end
  end

  // Encode each thread's picks
  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_pick
      wire [LQ_DEPTH-1:0] in_thread = (thread == 0) ? ~tid_vec : tid_vec;
      reg [PICKS-1:0] found;
      reg [IDX_W-1:0] idx[0:PICKS-1];
      reg [`TKY_ROB_W-1:0] rob[0:PICKS-1];
      reg [PICKS-1:0] live;

      always @(*) begin : encode
        integer i;
        integer r;
        for (r = 0; r < PICKS; r = r + 1) begin
          found[r] = (thread < THREADS) && (|(pick_vec[r] & in_thread));
          idx[r]   = {IDX_W{1'b0}};
          rob[r]   = {`TKY_ROB_W{1'b0}};
          for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            idx[r] = idx[r] | ({IDX_W{pick_vec[r][i] & in_thread[i]}} & i[IDX_W-1:0]);
            rob[r] = rob[r] |
                ({`TKY_ROB_W{pick_vec[r][i] & in_thread[i]}} & rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W]);
          end
        end
      end

      always @(posedge clk) begin : load_picks
        integer r;
        if (!rst_n) begin
          pick_valid_reg[thread] <= {PICKS{1'b0}};
        end else begin
          pick_valid_reg[thread] <= found;
        end
        for (r = 0; r < PICKS; r = r + 1) begin
          pick_idx_reg[thread*PICKS+r] <= idx[r];
          pick_rob_reg[thread*PICKS+r] <= rob[r];
        end
      end

      // Offer the oldest pick that does not commit in this cycle. Two loads commit per cycle, so
      // one of three picks, or the searched load itself, is always left. A flush in this cycle
      // needs no check here, because the replay port drops a candidate flushed with it.
      always @(*) begin : offer
        integer r;
        ldld_cand_valid[thread] = 1'b0;
        ldld_cand_rob[thread*`TKY_ROB_W+:`TKY_ROB_W] = {`TKY_ROB_W{1'b0}};
        for (r = PICKS - 1; r >= 0; r = r - 1) begin
          live[r] = pick_valid_reg[thread][r] &
              ~(s_ldcmt_valid[0] & (s_ldcmt_lq_idx[0+:IDX_W] == pick_idx_reg[thread*PICKS+r])) &
              ~(s_ldcmt_valid[1] & (s_ldcmt_lq_idx[IDX_W+:IDX_W] == pick_idx_reg[thread*PICKS+r]));
          if (live[r]) begin
            ldld_cand_valid[thread] = 1'b1;
            ldld_cand_rob[thread*`TKY_ROB_W+:`TKY_ROB_W] = pick_rob_reg[thread*PICKS+r];
          end
        end
      end
    end
  endgenerate

endmodule
