// Load queue violation search

`include "tky_lsu_defs.vh"

module tky_lq_viol #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Resolving store address (S2)
    input wire                       srch_valid,
    input wire [     `TKY_TID_W-1:0] srch_tid,
    input wire [     `TKY_ROB_W-1:0] srch_rob,
    input wire [  `TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input wire [ `TKY_PA_WORD_W-1:0] srch_pa0,
    input wire [`TKY_WORD_BYTES-1:0] srch_mask0,
    input wire [ `TKY_PA_WORD_W-1:0] srch_pa1,
    input wire [`TKY_WORD_BYTES-1:0] srch_mask1,
    input wire                       srch_two_words,

    // Load queue entries
    input wire [           LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    // Only the lower triangle of the age matrix is read, because each pair is one bit
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [  LQ_DEPTH*LQ_DEPTH-1:0] older_vec,
    /* verilator lint_on UNUSEDSIGNAL */

    // Executed-load record
    input wire [                LQ_DEPTH-1:0] exec_vec,
    input wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    input wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask0,
    input wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    input wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask1,
    input wire [                LQ_DEPTH-1:0] exec_split,
    input wire [                LQ_DEPTH-1:0] exec_fwd0,
    input wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob0,
    input wire [                LQ_DEPTH-1:0] exec_fwd1,
    input wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob1,

    // Record writes and releases of this cycle
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_exec,
    input wire [       LQ_DEPTH-1:0] lq_release,

    // Loads in E2, one per pipe
    input wire [                  1:0] stg_e2_valid,
    input wire [     2*`TKY_TID_W-1:0] stg_e2_tid,
    input wire [     2*`TKY_ROB_W-1:0] stg_e2_rob,
    input wire [ 2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input wire [2*`TKY_WORD_BYTES-1:0] stg_e2_mask,

    // Loads in E3, one per pipe
    input wire [                  1:0] stg_e3_valid,
    input wire [     2*`TKY_TID_W-1:0] stg_e3_tid,
    input wire [     2*`TKY_ROB_W-1:0] stg_e3_rob,
    input wire [  2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input wire [ 2*`TKY_PA_WORD_W-1:0] stg_e3_pa,
    input wire [2*`TKY_WORD_BYTES-1:0] stg_e3_mask,
    input wire [                  1:0] stg_e3_fwd,
    input wire [  2*`TKY_SQ_IDX_W-1:0] stg_e3_fwd_idx,

    // Store queue state for the E3 forward sources
    input wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,

    // Retry of the load now in E3, which met a store in its E2 or the cycle before
    output reg [1:0] e3_retry,

    // Oldest violator per thread (S3)
    output reg [           `TKY_MAX_THREADS-1:0] viol_cand_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob,

    // Predictor training
    output reg                     train_valid,
    output reg [   `TKY_TID_W-1:0] train_tid,
    output reg [`TKY_LQ_IDX_W-1:0] train_lq_idx,
    output reg [`TKY_SQ_IDX_W-1:0] train_sq_idx
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam SQ_IDX_W = `TKY_SQ_IDX_W;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam ROB_W = `TKY_ROB_W;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);

  // Previous-cycle store for the E2 check
  reg                   last_valid_reg;
  reg  [`TKY_TID_W-1:0] last_tid_reg;
  reg  [     ROB_W-1:0] last_rob_reg;
  reg  [      PA_W-1:0] last_pa0_reg;
  reg  [    MASK_W-1:0] last_mask0_reg;
  reg  [      PA_W-1:0] last_pa1_reg;
  reg  [    MASK_W-1:0] last_mask1_reg;
  reg                   last_two_reg;

  // S3 registers
  reg                   s3_valid_reg;
  reg  [`TKY_TID_W-1:0] s3_tid_reg;
  reg  [  SQ_IDX_W-1:0] s3_sq_idx_reg;
  reg  [  LQ_DEPTH-1:0] s3_hit_reg;

  // S2 results
  reg  [  LQ_DEPTH-1:0] record_hit;
  reg  [  LQ_DEPTH-1:0] stage_hit;

  // S3 pick
  wire [  LQ_DEPTH-1:0] violators;
  reg  [  LQ_DEPTH-1:0] oldest;
  reg  [     ROB_W-1:0] pick_rob;
  reg  [     IDX_W-1:0] pick_idx;
  wire                  pick_valid;


  // Test one ROB index for being younger than a reference
  function automatic younger;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] reference;
    reg [ROB_W-1:0] distance;
    begin
      distance = rob - reference;
      younger  = (distance != {ROB_W{1'b0}}) && (distance < ROB_HALF);
    end
  endfunction

  // Test one load part against both words of a store
  function automatic overlaps;
    input [PA_W-1:0] pa;
    input [MASK_W-1:0] mask;
    input [PA_W-1:0] store_pa0;
    input [MASK_W-1:0] store_mask0;
    input [PA_W-1:0] store_pa1;
    input [MASK_W-1:0] store_mask1;
    input store_two;
    begin
      overlaps = ((pa == store_pa0) && (|(mask & store_mask0))) ||
          (store_two && (pa == store_pa1) && (|(mask & store_mask1)));
    end
  endfunction

  // Test one load part of a thread against a store of that thread
  function automatic violates;
    input [`TKY_TID_W-1:0] tid;
    input [ROB_W-1:0] rob;
    input [PA_W-1:0] pa;
    input [MASK_W-1:0] mask;
    input [`TKY_TID_W-1:0] store_tid;
    input [ROB_W-1:0] store_rob;
    input [PA_W-1:0] store_pa0;
    input [MASK_W-1:0] store_mask0;
    input [PA_W-1:0] store_pa1;
    input [MASK_W-1:0] store_mask1;
    input store_two;
    begin
      violates = (tid == store_tid) && younger(rob, store_rob) &&
          overlaps(pa, mask, store_pa0, store_mask0, store_pa1, store_mask1, store_two);
    end
  endfunction

  // Compare the store with every executed load of its thread
  reg part0_hit;
  reg part1_hit;

  always @* begin : search_record
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      part0_hit = overlaps(
        exec_pa0[i*PA_W+:PA_W],
        exec_mask0[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd0[i] && younger(
        exec_fwd_rob0[i*ROB_W+:ROB_W], srch_rob
      ));
      part1_hit = exec_split[i] && overlaps(
        exec_pa1[i*PA_W+:PA_W],
        exec_mask1[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd1[i] && younger(
        exec_fwd_rob1[i*ROB_W+:ROB_W], srch_rob
      ));
      record_hit[i] = srch_valid && exec_vec[i] && (tid_vec[i] == srch_tid) &&
          younger(rob_vec[i*ROB_W+:ROB_W], srch_rob) && (part0_hit || part1_hit);
    end
  end

  // Read the state of each E3 load's forward source
  wire [1:0] e3_source_committed;
  wire [ROB_W-1:0] e3_source_rob[0:1];

  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_e3_source
      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(1)
      ) u_committed (
          .vector(sq_cmt_vec),
          .index (stg_e3_fwd_idx[gp*SQ_IDX_W+:SQ_IDX_W]),
          .value (e3_source_committed[gp])
      );

      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(ROB_W)
      ) u_rob (
          .vector(sq_rob_vec),
          .index (stg_e3_fwd_idx[gp*SQ_IDX_W+:SQ_IDX_W]),
          .value (e3_source_rob[gp])
      );
    end
  endgenerate

  // Compare the store with the loads in E3
  reg [1:0] e3_hit;
  reg       e3_source_young;

  always @* begin : search_e3
    integer p;
    integer i;

    stage_hit = {LQ_DEPTH{1'b0}};
    for (p = 0; p < 2; p = p + 1) begin
      e3_source_young = stg_e3_fwd[p] && !e3_source_committed[p] &&
          younger(e3_source_rob[p], srch_rob);
      e3_hit[p] = srch_valid && stg_e3_valid[p] && !e3_source_young && violates(
        stg_e3_tid[p*`TKY_TID_W+:`TKY_TID_W],
        stg_e3_rob[p*ROB_W+:ROB_W],
        stg_e3_pa[p*PA_W+:PA_W],
        stg_e3_mask[p*MASK_W+:MASK_W],
        srch_tid,
        srch_rob,
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      );
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (e3_hit[p] && stg_e3_lq_idx[p*IDX_W+:IDX_W] == i[IDX_W-1:0]) stage_hit[i] = 1'b1;
      end
    end
  end

  // Retry E2 loads that met a store now or in the previous cycle
  reg [1:0] e2_retry;

  always @* begin : search_e2
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      e2_retry[p] = stg_e2_valid[p] && ((srch_valid && violates(
        stg_e2_tid[p*`TKY_TID_W+:`TKY_TID_W],
        stg_e2_rob[p*ROB_W+:ROB_W],
        stg_e2_pa[p*PA_W+:PA_W],
        stg_e2_mask[p*MASK_W+:MASK_W],
        srch_tid,
        srch_rob,
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      )) || (last_valid_reg && violates(
        stg_e2_tid[p*`TKY_TID_W+:`TKY_TID_W],
        stg_e2_rob[p*ROB_W+:ROB_W],
        stg_e2_pa[p*PA_W+:PA_W],
        stg_e2_mask[p*MASK_W+:MASK_W],
        last_tid_reg,
        last_rob_reg,
        last_pa0_reg,
        last_mask0_reg,
        last_pa1_reg,
        last_mask1_reg,
        last_two_reg
      )));
    end
  end

  // Work out the record of the next cycle. The S2 hits are masked with it here instead of
  // reading exec_vec in S3, so that no path runs from the record through the pick to the
  // replay port. A load in E3 that parks, or an entry released now, drops out as before.
  reg [LQ_DEPTH-1:0] exec_next;

  always @* begin : next_record
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      exec_next[i] = exec_vec[i];
      for (k = 0; k < 2; k = k + 1) begin
        if (wb_valid[k] && wb_exec[k] && wb_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          exec_next[i] = 1'b1;
      end
      if (lq_release[i]) exec_next[i] = 1'b0;
    end
  end

  // Register the store and the hits
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
      e3_retry <= 2'b00;
      s3_valid_reg <= 1'b0;
      s3_tid_reg <= {`TKY_TID_W{1'b0}};
      s3_sq_idx_reg <= {SQ_IDX_W{1'b0}};
      s3_hit_reg <= {LQ_DEPTH{1'b0}};
    end else begin
      last_valid_reg <= srch_valid;
      e3_retry <= e2_retry;
      s3_valid_reg <= srch_valid;
      s3_tid_reg <= srch_tid;
      s3_sq_idx_reg <= srch_sq_idx;
      s3_hit_reg <= (record_hit | stage_hit) & exec_next;
    end
  end

  always @(posedge clk) begin
    last_tid_reg   <= srch_tid;
    last_rob_reg   <= srch_rob;
    last_pa0_reg   <= srch_pa0;
    last_mask0_reg <= srch_mask0;
    last_pa1_reg   <= srch_pa1;
    last_mask1_reg <= srch_mask1;
    last_two_reg   <= srch_two_words;
  end

  // Copy the age order and the ROB indices for the S3 pick. The copy is a cycle old, which
  // cannot change the pick, because a violator was allocated at least two cycles before S3.
  localparam PAIRS = LQ_DEPTH * (LQ_DEPTH - 1) / 2;

  reg [PAIRS-1:0] order_reg;
  reg [ROB_W-1:0] rob_reg[0:LQ_DEPTH-1];

  always @(posedge clk) begin : copy_ages
    integer i;
    integer j;
    integer pair;

    pair = 0;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      rob_reg[i] <= rob_vec[i*ROB_W+:ROB_W];
      for (j = i + 1; j < LQ_DEPTH; j = j + 1) begin
        order_reg[pair] <= older_vec[j*LQ_DEPTH+i];
        pair = pair + 1;
      end
    end
  end

  // Rebuild the rows of the age matrix, bit j of row i set when entry j is older
  reg [LQ_DEPTH-1:0] older_row[0:LQ_DEPTH-1];

  always @* begin : expand_ages
    integer i;
    integer j;
    integer pair;

    pair = 0;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      older_row[i][i] = 1'b0;
      for (j = i + 1; j < LQ_DEPTH; j = j + 1) begin
        older_row[j][i] = order_reg[pair];
        older_row[i][j] = !order_reg[pair];
        pair = pair + 1;
      end
    end
  end

  assign violators  = {LQ_DEPTH{s3_valid_reg}} & s3_hit_reg;
  assign pick_valid = |violators;

  // Pick the oldest violator
  always @* begin : pick_oldest
    integer i;

    pick_rob = {ROB_W{1'b0}};
    pick_idx = {IDX_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      oldest[i] = violators[i] && !(|(violators & older_row[i]));
      if (oldest[i]) begin
        pick_rob = pick_rob | rob_reg[i];
        pick_idx = pick_idx | i[IDX_W-1:0];
      end
    end
  end

  // Drive the replay candidate and the training update
  always @* begin : drive_outputs
    integer t;

    viol_cand_valid = {`TKY_MAX_THREADS{1'b0}};
    viol_cand_rob   = {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (t < THREADS && s3_tid_reg == t[`TKY_TID_W-1:0]) begin
        viol_cand_valid[t] = pick_valid;
        viol_cand_rob[t*ROB_W+:ROB_W] = pick_rob;
      end
    end
    train_valid  = pick_valid;
    train_tid    = s3_tid_reg;
    train_lq_idx = pick_idx;
    train_sq_idx = s3_sq_idx_reg;
  end

endmodule
