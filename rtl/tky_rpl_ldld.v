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

    // Candidate of each thread, and the pick it comes from
    output reg [           `TKY_MAX_THREADS-1:0] cand_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob,
    output reg [     `TKY_MAX_THREADS*PICKS-1:0] offer_valid
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam ROB_W = `TKY_ROB_W;

  // Offer the oldest pick that neither commits in this cycle nor was released in the pick
  // cycle. Commits take the oldest loads of a thread, so at most four picks go, and the fifth,
  // or the searched load itself, is left. A flush in this cycle needs no check here, because
  // the replay port drops a candidate flushed with it. The commit compare only qualifies each
  // pick, so that the replay port can compare the picks' ROB indices before the commit ports
  // settle.
  reg open;
  reg leaves;
  reg passed;

  always @(*) begin : offer
    integer t;
    integer r;
    integer n;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      passed = 1'b1;
      cand_valid[t] = 1'b0;
      cand_rob[t*ROB_W+:ROB_W] = {ROB_W{1'b0}};
      for (r = 0; r < PICKS; r = r + 1) begin
        n = t * PICKS + r;
        open = pick_valid[n];
        if (lq_freed[pick_lq_idx[n*IDX_W+:IDX_W]]) open = 1'b0;
        leaves = (s_ldcmt_valid[0] && s_ldcmt_lq_idx[0+:IDX_W] == pick_lq_idx[n*IDX_W+:IDX_W]) ||
            (s_ldcmt_valid[1] && s_ldcmt_lq_idx[IDX_W+:IDX_W] == pick_lq_idx[n*IDX_W+:IDX_W]);
        offer_valid[n] = passed && open && !leaves;
        passed = passed && (!open || leaves);
        cand_valid[t] = cand_valid[t] || offer_valid[n];
        if (offer_valid[n]) cand_rob[t*ROB_W+:ROB_W] = pick_rob[n*ROB_W+:ROB_W];
      end
    end
  end

endmodule
