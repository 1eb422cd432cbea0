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

    // Record writes of this cycle, and releases of the previous one
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_exec,
    input wire [       LQ_DEPTH-1:0] lq_freed,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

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

  // Store fields packed into one word, for this cycle and the previous one
  localparam STORE_W = 1 + 2 * (PA_W + MASK_W) + ROB_W + `TKY_TID_W;
  localparam PA0_LSB = ROB_W + `TKY_TID_W;
  localparam MASK0_LSB = PA0_LSB + PA_W;
  localparam PA1_LSB = MASK0_LSB + MASK_W;
  localparam MASK1_LSB = PA1_LSB + PA_W;
  localparam TWO_BIT = MASK1_LSB + MASK_W;

  wire [STORE_W-1:0] store_now = {
    srch_two_words, srch_mask1, srch_pa1, srch_mask0, srch_pa0, srch_rob, srch_tid
  };
  reg [STORE_W-1:0] store_last_reg;

  // Test one load part against both words of a store
  function automatic overlaps;
    input [PA_W-1:0] pa;
    input [MASK_W-1:0] mask;
    input [STORE_W-1:0] store;
    begin
      overlaps = ((pa == store[PA0_LSB+:PA_W]) && (|(mask & store[MASK0_LSB+:MASK_W]))) ||
          (store[TWO_BIT] && (pa == store[PA1_LSB+:PA_W]) && (|(mask & store[MASK1_LSB+:MASK_W])));
    end
  endfunction

  // Test one load part of a thread against a store of that thread
  function automatic violates;
    input [`TKY_TID_W-1:0] tid;
    input [ROB_W-1:0] rob;
    input [PA_W-1:0] pa;
    input [MASK_W-1:0] mask;
    input [STORE_W-1:0] store;
    begin
      violates = (tid == store[0+:`TKY_TID_W]) && younger(rob, store[`TKY_TID_W+:ROB_W]) &&
          overlaps(pa, mask, store);
    end
  endfunction

  // Compare the store with every executed load of its thread
  reg part0_hit;
  reg part1_hit;

  always @* begin : search_record
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      part0_hit = overlaps(exec_pa0[i*PA_W+:PA_W], exec_mask0[i*MASK_W+:MASK_W], store_now) &&
          !(exec_fwd0[i] && younger(exec_fwd_rob0[i*ROB_W+:ROB_W], srch_rob));
      part1_hit = exec_split[i] &&
          overlaps(exec_pa1[i*PA_W+:PA_W], exec_mask1[i*MASK_W+:MASK_W], store_now) &&
          !(exec_fwd1[i] && younger(exec_fwd_rob1[i*ROB_W+:ROB_W], srch_rob));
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

  // Compare the store with the loads in E3, and retry E2 loads that met a store now or in the
  // previous cycle
  reg [           1:0] e3_hit;
  reg                  e3_source_young;
  reg [           1:0] e2_retry;
  reg [`TKY_TID_W-1:0] e2_tid;
  reg [     ROB_W-1:0] e2_rob;
  reg [      PA_W-1:0] e2_pa;
  reg [    MASK_W-1:0] e2_mask;

  always @* begin : search_stages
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
        store_now
      );
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (e3_hit[p] && stg_e3_lq_idx[p*IDX_W+:IDX_W] == i[IDX_W-1:0]) stage_hit[i] = 1'b1;
      end

      e2_tid = stg_e2_tid[p*`TKY_TID_W+:`TKY_TID_W];
      e2_rob = stg_e2_rob[p*ROB_W+:ROB_W];
      e2_pa = stg_e2_pa[p*PA_W+:PA_W];
      e2_mask = stg_e2_mask[p*MASK_W+:MASK_W];
      e2_retry[p] = stg_e2_valid[p] &&
          ((srch_valid && violates(e2_tid, e2_rob, e2_pa, e2_mask, store_now)) ||
           (last_valid_reg && violates(e2_tid, e2_rob, e2_pa, e2_mask, store_last_reg)));
    end
  end

  // Work out the record of the next cycle. The S2 hits are masked with it here instead of
  // reading exec_vec in S3, so that no path runs from the record through the pick to the
  // replay port. A load in E3 that parks, or an entry released in the previous cycle, drops
  // out.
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
      if (lq_freed[i]) exec_next[i] = 1'b0;
    end
  end

  // Drop the hits that the flush of this cycle removes, which lq_freed shows only in S3. A hit
  // cannot commit in S2 or S3, because it is younger than the store, and the store completes
  // two cycles after S2 at the earliest and commits after that.
  reg [LQ_DEPTH-1:0] flushed;
  reg [ROB_W-1:0] flush_distance;

  always @* begin : find_flushed
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      flush_distance = rob_vec[i*ROB_W+:ROB_W] - s_flush_rob[srch_tid*ROB_W+:ROB_W];
      flushed[i] = s_flush_valid[srch_tid] && flush_distance < ROB_HALF;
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
      s3_hit_reg <= (record_hit | stage_hit) & exec_next & ~flushed;
    end
  end

  always @(posedge clk) begin
    store_last_reg <= store_now;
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
