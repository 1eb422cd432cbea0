// Load-load replay candidate

`include "tky_lsu_defs.vh"

module tky_rpl_ldld #(
    parameter LQ_DEPTH = 64,
    parameter PICKS    = 5
) (
    // Oldest found loads of each thread, oldest first, from the ordering search
    input wire [              `TKY_MAX_THREADS*PICKS-1:0] pick_valid,
    input wire [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] pick_lq_idx,
    input wire [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] pick_rob,

    // Load commit, and entries released in the previous cycle
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [       LQ_DEPTH-1:0] lq_freed,

    // Candidate of each thread
    output reg [           `TKY_MAX_THREADS-1:0] cand_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam ROB_W = `TKY_ROB_W;

  // Offer the oldest pick that neither commits in this cycle nor was released in the pick
  // cycle. Commits take the oldest loads of a thread, so at most four picks go, and the fifth,
  // or the searched load itself, is left. A flush in this cycle needs no check here, because
  // the replay port drops a candidate flushed with it.
  localparam KEPT = 3;

  // Find the three oldest picks that lq_freed does not show, ahead of the late commit ports.
  // Two loads commit per cycle, so the offer is always one of them.
  reg [      KEPT-1:0] kept_valid[0:`TKY_MAX_THREADS-1];
  reg [KEPT*IDX_W-1:0] kept_idx  [0:`TKY_MAX_THREADS-1];
  reg [KEPT*ROB_W-1:0] kept_rob  [0:`TKY_MAX_THREADS-1];
  reg [     PICKS-1:0] open;

  always @(*) begin : keep_picks
    integer t;
    integer r;
    integer j;
    integer n;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      for (r = 0; r < PICKS; r = r + 1) begin
        n = t * PICKS + r;
        open[r] = pick_valid[n];
        if (lq_freed[pick_lq_idx[n*IDX_W+:IDX_W]]) open[r] = 1'b0;
      end
      for (j = 0; j < KEPT; j = j + 1) begin
        kept_valid[t][j] = 1'b0;
        kept_idx[t][j*IDX_W+:IDX_W] = {IDX_W{1'b0}};
        kept_rob[t][j*ROB_W+:ROB_W] = {ROB_W{1'b0}};
        for (r = PICKS - 1; r >= 0; r = r - 1) begin
          if (open[r]) begin
            kept_valid[t][j] = 1'b1;
            kept_idx[t][j*IDX_W+:IDX_W] = pick_lq_idx[(t*PICKS+r)*IDX_W+:IDX_W];
            kept_rob[t][j*ROB_W+:ROB_W] = pick_rob[(t*PICKS+r)*ROB_W+:ROB_W];
          end
        end
        for (r = 0; r < PICKS; r = r + 1) begin
          if (kept_valid[t][j] && open[r] &&
              pick_lq_idx[(t*PICKS+r)*IDX_W+:IDX_W] == kept_idx[t][j*IDX_W+:IDX_W])
            open[r] = 1'b0;
        end
      end
    end
  end

  // Skip the kept picks that commit now
  reg [KEPT-1:0] leaves;

  always @(*) begin : offer
    integer t;
    integer j;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      for (j = 0; j < KEPT; j = j + 1) begin
        leaves[j] = (s_ldcmt_valid[0] &&
                     s_ldcmt_lq_idx[0+:IDX_W] == kept_idx[t][j*IDX_W+:IDX_W]) ||
            (s_ldcmt_valid[1] && s_ldcmt_lq_idx[IDX_W+:IDX_W] == kept_idx[t][j*IDX_W+:IDX_W]);
      end
      cand_valid[t] = kept_valid[t][0] && (!leaves[0] || (kept_valid[t][1] &&
          (!leaves[1] || (kept_valid[t][2] && !leaves[2]))));
      if (!leaves[0]) cand_rob[t*ROB_W+:ROB_W] = kept_rob[t][0+:ROB_W];
      else if (!leaves[1]) cand_rob[t*ROB_W+:ROB_W] = kept_rob[t][ROB_W+:ROB_W];
      else cand_rob[t*ROB_W+:ROB_W] = kept_rob[t][2*ROB_W+:ROB_W];
    end
  end

endmodule
