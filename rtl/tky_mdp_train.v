// Dependence predictor training read and load-pipe learning

`include "tky_lsu_defs.vh"

module tky_mdp_train #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48,
    parameter HASH_W   = 7,
    parameter TAG_W    = 8,
    parameter SET_TAG_W = `TKY_TID_W + `TKY_SSID_W
) (
    input wire clk,
    input wire rst_n,

    // Loads and stores in lookup stage 1
    input wire [                1:0] ld1_valid,
    input wire [   2*`TKY_TID_W-1:0] ld1_tid,
    input wire [2*`TKY_LQ_IDX_W-1:0] ld1_lq_idx,
    input wire [       2*HASH_W-1:0] ld1_hash,
    input wire [        2*TAG_W-1:0] ld1_tag,
    input wire                       st1_valid,
    input wire [     `TKY_TID_W-1:0] st1_tid,
    input wire [  `TKY_SQ_IDX_W-1:0] st1_sq_idx,
    input wire [         HASH_W-1:0] st1_hash,
    input wire [          TAG_W-1:0] st1_tag,

    // Whether each stage-2 load found its own set entry, and that entry's epoch
    input wire [1:0] ld2_trained,
    input wire [1:0] ld2_epoch,

    // LQ entries freed in this cycle
    input wire [LQ_DEPTH-1:0] lq_freed,

    // Context slot of each thread
    input wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,

    // Violating pair from the violation pick
    input wire                     train_valid,
    input wire [   `TKY_TID_W-1:0] train_tid,
    input wire [`TKY_LQ_IDX_W-1:0] train_lq_idx,
    input wire [`TKY_SQ_IDX_W-1:0] train_sq_idx,

    // Table indices and tags of the pair, registered
    output reg                      train1_valid,
    output reg [`TKY_MDP_IDX_W-1:0] train1_load_index,
    output reg [         TAG_W-1:0] train1_load_tag,
    output reg [`TKY_MDP_IDX_W-1:0] train1_store_index,
    output reg [         TAG_W-1:0] train1_store_tag,
    output reg                      train1_trained,
    output reg                      train1_epoch,

    // Predictions delivered to the LQ last cycle
    input wire [                  1:0] ld3_valid,
    input wire [  2*`TKY_LQ_IDX_W-1:0] ld3_lq_idx,
    input wire [                  1:0] ld3_held,
    input wire [      2*SET_TAG_W-1:0] ld3_tag,
    input wire [ 2*`TKY_MDP_SEQ_W-1:0] ld3_count,
    input wire [2*`TKY_MDP_DIST_W-1:0] ld3_dist,

    // Table updates that take a set entry from its PC
    input wire                             pflush_valid,
    input wire [`TKY_TID_W+`TKY_CTX_W-1:0] pflush_part,
    input wire [      `TKY_APB_DATA_W-1:0] clear_interval,
    input wire                             train2_valid,
    input wire [       `TKY_MDP_IDX_W-1:0] train2_load_index,
    input wire [                TAG_W-1:0] train2_load_tag,
    input wire [       `TKY_MDP_IDX_W-1:0] train2_store_index,
    input wire [                TAG_W-1:0] train2_store_tag,

    // Load pipe writeback
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_exec,
    input wire [                1:0] wb_park,
    input wire [  2*`TKY_PARK_W-1:0] wb_cause,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_wait,
    input wire [                1:0] wb_fwd0,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx0,
    input wire [                1:0] wb_fwd1,
    input wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx1,

    // SQ entry read of the store a held load met
    output reg  [                 1:0] learn1_store,
    output reg  [ 2*`TKY_SQ_IDX_W-1:0] learn1_sq_idx,
    input  wire [                 1:0] learn2_member,
    input  wire [     2*SET_TAG_W-1:0] learn2_tag,
    input  wire [2*`TKY_MDP_SEQ_W-1:0] learn2_seq,

    // Distance records and confidence lowerings, registered
    output reg [                  1:0] learn_valid,
    output reg [ 2*`TKY_MDP_IDX_W-1:0] learn_index,
    output reg [                  1:0] learn_record,
    output reg [          2*TAG_W-1:0] learn_tag,
    output reg [2*`TKY_MDP_DIST_W-1:0] learn_dist
);

  localparam PART_W = `TKY_TID_W + `TKY_CTX_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;
  localparam SEQ_W = `TKY_MDP_SEQ_W;
  localparam DIST_W = `TKY_MDP_DIST_W;
  localparam INDEX_W = `TKY_MDP_IDX_W;
  localparam LOCAL_W = INDEX_W - PART_W;
  localparam [SEQ_W-1:0] DIST_TOP = (1 << DIST_W) - 1;

  // PC index and tag of every LQ and SQ entry
  reg [INDEX_W-1:0] lq_index_reg[0:LQ_DEPTH-1];
  reg [TAG_W-1:0] lq_tag_reg[0:LQ_DEPTH-1];
  reg [INDEX_W-1:0] sq_index_reg[0:SQ_DEPTH-1];
  reg [TAG_W-1:0] sq_tag_reg[0:SQ_DEPTH-1];

  // Whether each load found its own set entry at lookup, and that entry's epoch then
  reg [LQ_DEPTH-1:0] trained_reg;
  reg [LQ_DEPTH-1:0] epoch_reg;

  // Place each stage-1 op in its thread's current partition
  wire [2*INDEX_W-1:0] ld1_index;
  wire [INDEX_W-1:0] st1_index;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_index
      wire [`TKY_TID_W-1:0] tid = (THREADS > 1) ? ld1_tid[g*`TKY_TID_W+:`TKY_TID_W] : 1'b0;

      assign ld1_index[g*INDEX_W+:INDEX_W] = {
        tid, ctx_slot[tid*`TKY_CTX_W+:`TKY_CTX_W], ld1_hash[g*HASH_W+:HASH_W]
      };
    end
  endgenerate

  wire [`TKY_TID_W-1:0] st1_thread = (THREADS > 1) ? st1_tid : 1'b0;

  assign st1_index = {st1_thread, ctx_slot[st1_thread*`TKY_CTX_W+:`TKY_CTX_W], st1_hash};

  // Record each entry's PC index and tag in stage 1
  always @(posedge clk) begin : update_records
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (ld1_valid[k] && ld1_lq_idx[k*LQ_W+:LQ_W] == i[LQ_W-1:0]) begin
          lq_index_reg[i] <= ld1_index[k*INDEX_W+:INDEX_W];
          lq_tag_reg[i]   <= ld1_tag[k*TAG_W+:TAG_W];
        end
      end
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (st1_valid && st1_sq_idx == i[SQ_W-1:0]) begin
        sq_index_reg[i] <= st1_index;
        sq_tag_reg[i]   <= st1_tag;
      end
    end
  end

  // Read the records of the violating pair with one-hot selects, so that the read is an OR tree
  // rather than a chain of muxes
  reg [INDEX_W-1:0] train_load_index;
  reg [TAG_W-1:0] train_load_tag;
  reg [INDEX_W-1:0] train_store_index;
  reg [TAG_W-1:0] train_store_tag;
  reg [LQ_DEPTH-1:0] load_pick;
  reg [SQ_DEPTH-1:0] store_pick;

  always @* begin : read_records
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) load_pick[i] = train_lq_idx == i[LQ_W-1:0];
    for (i = 0; i < SQ_DEPTH; i = i + 1) store_pick[i] = train_sq_idx == i[SQ_W-1:0];
    train_load_index  = {INDEX_W{1'b0}};
    train_load_tag    = {TAG_W{1'b0}};
    train_store_index = {INDEX_W{1'b0}};
    train_store_tag   = {TAG_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      train_load_index = train_load_index | ({INDEX_W{load_pick[i]}} & lq_index_reg[i]);
      train_load_tag   = train_load_tag | ({TAG_W{load_pick[i]}} & lq_tag_reg[i]);
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      train_store_index = train_store_index | ({INDEX_W{store_pick[i]}} & sq_index_reg[i]);
      train_store_tag   = train_store_tag | ({TAG_W{store_pick[i]}} & sq_tag_reg[i]);
    end
  end

  // Read the lookup record of the violating load
  wire train_load_trained = |(load_pick & trained_reg);
  wire train_load_epoch = |(load_pick & epoch_reg);

  // Train only inside one partition, the load's own
  wire [PART_W-1:0] train_load_part = train_load_index[INDEX_W-1:LOCAL_W];
  wire [PART_W-1:0] train_store_part = train_store_index[INDEX_W-1:LOCAL_W];
  wire train_ok = train_valid && train_load_part == train_store_part &&
      train_load_part[PART_W-1:`TKY_CTX_W] == train_tid;

  always @(posedge clk) begin : update_train
    if (!rst_n) train1_valid <= 1'b0;
    else train1_valid <= train_ok;
    train1_load_index <= train_load_index;
    train1_store_index <= train_store_index;
    train1_load_tag <= train_load_tag;
    train1_store_tag <= train_store_tag;
    train1_trained <= train_load_trained;
    train1_epoch <= train_load_epoch;
  end

  // Count the interval on a copy of the lookup's clear timer, because clear_interval may cross only
  // one unit boundary on its way to these flops
  localparam DATA_W = `TKY_APB_DATA_W;

  reg [DATA_W-1:0] timer_reg;
  wire [DATA_W:0] timer_plus = {1'b0, timer_reg} + 1'b1;
  wire clear_now = (clear_interval != {DATA_W{1'b0}}) && (timer_plus >= {1'b0, clear_interval});

  always @(posedge clk) begin : update_timer
    if (!rst_n) timer_reg <= {DATA_W{1'b0}};
    else if (clear_now || clear_interval == {DATA_W{1'b0}}) timer_reg <= {DATA_W{1'b0}};
    else timer_reg <= timer_plus[DATA_W-1:0];
  end

  // Gather the table updates of this cycle that take a set entry from its PC or give it back
  localparam UPDATE_W = 2 * (INDEX_W + TAG_W) + PART_W + 4;

  wire train_write = train2_valid &&
      !(pflush_valid && train2_load_index[INDEX_W-1:LOCAL_W] == pflush_part);
  wire train_both = train2_load_index != train2_store_index;
  wire [UPDATE_W-1:0] table_update = {
    train_write,
    train_both,
    train2_load_index,
    train2_load_tag,
    train2_store_index,
    train2_store_tag,
    clear_now,
    pflush_valid,
    pflush_part
  };

  // Keep last cycle's updates, which a load looked up in that cycle did not see
  reg [UPDATE_W-1:0] last_update_reg;

  always @(posedge clk) begin : update_last
    if (!rst_n) last_update_reg <= {UPDATE_W{1'b0}};
    else last_update_reg <= table_update;
  end

  // Follow whether a load's set entry still belongs to its PC from its lookup on, as the learning
  // requires. A clear, a flush of the partition or a training write of another PC takes it away,
  // and a training write of the same PC gives it back.
  function automatic owned_after;
    input owned;
    input [INDEX_W-1:0] index;
    input [TAG_W-1:0] tag;
    input [UPDATE_W-1:0] update;
    reg write;
    reg both;
    reg [INDEX_W-1:0] load_index;
    reg [TAG_W-1:0] load_tag;
    reg [INDEX_W-1:0] store_index;
    reg [TAG_W-1:0] store_tag;
    reg cleared;
    reg flushed;
    reg [PART_W-1:0] flushed_part;
    reg store_hit;
    reg load_hit;
    begin
      {write, both, load_index, load_tag, store_index, store_tag, cleared, flushed, flushed_part} =
          update;
      store_hit = write && store_index == index;
      load_hit = write && both && load_index == index;
      if ((store_hit && store_tag == tag) || (load_hit && load_tag == tag)) begin
        owned_after = 1'b1;
      end else begin
        owned_after = owned && !cleared && !store_hit && !load_hit &&
            !(flushed && index[INDEX_W-1:LOCAL_W] == flushed_part);
      end
    end
  endfunction

  // What each LQ entry's prediction waits for
  reg [LQ_DEPTH-1:0] held_reg;
  reg [LQ_DEPTH-1:0] owned_reg;
  reg [SET_TAG_W-1:0] lq_set_reg[0:LQ_DEPTH-1];
  reg [SEQ_W-1:0] lq_count_reg[0:LQ_DEPTH-1];
  reg [DIST_W-1:0] lq_dist_reg[0:LQ_DEPTH-1];

  // Stage 1 of the learning: the load's outcome and the store it met
  reg [1:0] learn1_valid_reg;
  reg [2*LQ_W-1:0] learn1_lq_idx_reg;

  // Stage 2: the load's record read out, the store's entry coming from the SQ tags
  reg [1:0] learn2_valid_reg;
  reg [1:0] learn2_store_reg;
  reg [1:0] learn2_held_reg;
  reg [1:0] learn2_owned_reg;
  reg [2*INDEX_W-1:0] learn2_index_reg;
  reg [2*TAG_W-1:0] learn2_pc_tag_reg;
  reg [2*SET_TAG_W-1:0] learn2_set_reg;
  reg [2*SEQ_W-1:0] learn2_count_reg;
  reg [2*DIST_W-1:0] learn2_dist_reg;

  // Take an executed load, or a load parked on a store it overlaps
  wire [1:0] wb_overlap;
  wire [1:0] wb_outcome;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_outcome
      wire [`TKY_PARK_W-1:0] cause = wb_cause[g*`TKY_PARK_W+:`TKY_PARK_W];

      assign wb_overlap[g] = wb_park[g] &&
          (cause == `TKY_PARK_PARTIAL || cause == `TKY_PARK_FWD_DATA);
      assign wb_outcome[g] = wb_valid[g] && (wb_exec[g] || wb_overlap[g]);
    end
  endgenerate

  always @(posedge clk) begin : update_learn1
    integer k;

    if (!rst_n) begin
      learn1_valid_reg <= 2'b00;
      learn1_store <= 2'b00;
    end else begin
      learn1_valid_reg <= wb_outcome;
      for (k = 0; k < 2; k = k + 1) begin
        learn1_store[k] <= wb_outcome[k] && (wb_overlap[k] || wb_fwd0[k] || wb_fwd1[k]);
      end
    end
    learn1_lq_idx_reg <= wb_lq_idx;
    for (k = 0; k < 2; k = k + 1) begin
      learn1_sq_idx[k*SQ_W+:SQ_W] <= wb_overlap[k] ? wb_wait[k*SQ_W+:SQ_W] :
          wb_fwd0[k] ? wb_fwd_idx0[k*SQ_W+:SQ_W] : wb_fwd_idx1[k*SQ_W+:SQ_W];
    end
  end

  // Start each load's owned mark in stage 2 from its lookup, with the updates of both cycles since
  reg [1:0] ld2_valid_reg;
  reg [2*LQ_W-1:0] ld2_lq_reg;
  reg [2*INDEX_W-1:0] ld2_index_reg;
  reg [2*TAG_W-1:0] ld2_tag_reg;
  wire [1:0] ld2_owned;

  always @(posedge clk) begin : update_stage2
    if (!rst_n) ld2_valid_reg <= 2'b00;
    else ld2_valid_reg <= ld1_valid;
    ld2_lq_reg <= ld1_lq_idx;
    ld2_index_reg <= ld1_index;
    ld2_tag_reg <= ld1_tag;
  end

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_owned
      wire [INDEX_W-1:0] index = ld2_index_reg[g*INDEX_W+:INDEX_W];
      wire [TAG_W-1:0] tag = ld2_tag_reg[g*TAG_W+:TAG_W];
      wire looked_owned = owned_after(ld2_trained[g], index, tag, last_update_reg);

      assign ld2_owned[g] = owned_after(looked_owned, index, tag, table_update);
    end
  endgenerate

  // Record each delivered prediction, and drop the held mark with the load's first outcome. A
  // prediction delivered in the cycle that released its entry shows with lq_freed and is dropped.
  reg [LQ_DEPTH-1:0] record_hit[0:1];

  always @* begin : find_records
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        record_hit[k][i] = ld3_valid[k] && ld3_lq_idx[k*LQ_W+:LQ_W] == i[LQ_W-1:0] && !lq_freed[i];
      end
    end
  end

  always @(posedge clk) begin : update_held
    integer i;
    integer k;
    reg owned;

    if (!rst_n) begin
      held_reg  <= {LQ_DEPTH{1'b0}};
      owned_reg <= {LQ_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        owned = owned_after(owned_reg[i], lq_index_reg[i], lq_tag_reg[i], table_update);
        for (k = 0; k < 2; k = k + 1) begin
          if (learn1_valid_reg[k] && learn1_lq_idx_reg[k*LQ_W+:LQ_W] == i[LQ_W-1:0])
            held_reg[i] <= 1'b0;
          if (record_hit[k][i]) held_reg[i] <= ld3_held[k];
          if (ld2_valid_reg[k] && ld2_lq_reg[k*LQ_W+:LQ_W] == i[LQ_W-1:0]) owned = ld2_owned[k];
        end
        owned_reg[i] <= owned;
      end
    end
  end

  // Record each load's lookup in stage 2. An entry not yet looked up reads as untrained.
  always @(posedge clk) begin : update_lookups
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (!rst_n) begin
          trained_reg[i] <= 1'b0;
        end else if (ld2_valid_reg[k] && ld2_lq_reg[k*LQ_W+:LQ_W] == i[LQ_W-1:0]) begin
          trained_reg[i] <= ld2_trained[k];
          epoch_reg[i]   <= ld2_epoch[k];
        end
      end
    end
  end

  always @(posedge clk) begin : update_waits
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (record_hit[k][i]) begin
          lq_set_reg[i]   <= ld3_tag[k*SET_TAG_W+:SET_TAG_W];
          lq_count_reg[i] <= ld3_count[k*SEQ_W+:SEQ_W];
          lq_dist_reg[i]  <= ld3_dist[k*DIST_W+:DIST_W];
        end
      end
    end
  end

  // Read the load's record
  reg [1:0] read_held;
  reg [1:0] read_owned;
  reg [2*INDEX_W-1:0] read_index;
  reg [2*TAG_W-1:0] read_pc_tag;
  reg [2*SET_TAG_W-1:0] read_set;
  reg [2*SEQ_W-1:0] read_count;
  reg [2*DIST_W-1:0] read_dist;

  always @* begin : read_waits
    integer i;
    integer k;

    read_held   = 2'b00;
    read_owned  = 2'b00;
    read_index  = {(2 * INDEX_W) {1'b0}};
    read_pc_tag = {(2 * TAG_W) {1'b0}};
    read_set    = {(2 * SET_TAG_W) {1'b0}};
    read_count  = {(2 * SEQ_W) {1'b0}};
    read_dist   = {(2 * DIST_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (learn1_lq_idx_reg[k*LQ_W+:LQ_W] == i[LQ_W-1:0]) begin
          read_held[k] = held_reg[i];
          read_owned[k] = owned_reg[i];
          read_index[k*INDEX_W+:INDEX_W] = lq_index_reg[i];
          read_pc_tag[k*TAG_W+:TAG_W] = lq_tag_reg[i];
          read_set[k*SET_TAG_W+:SET_TAG_W] = lq_set_reg[i];
          read_count[k*SEQ_W+:SEQ_W] = lq_count_reg[i];
          read_dist[k*DIST_W+:DIST_W] = lq_dist_reg[i];
        end
      end
    end
  end

  always @(posedge clk) begin : update_learn2
    integer k;

    if (!rst_n) begin
      learn2_valid_reg <= 2'b00;
      learn2_store_reg <= 2'b00;
      learn2_held_reg  <= 2'b00;
      learn2_owned_reg <= 2'b00;
    end else begin
      learn2_valid_reg <= learn1_valid_reg;
      learn2_store_reg <= learn1_store;
      learn2_held_reg  <= read_held;
      for (k = 0; k < 2; k = k + 1) begin
        learn2_owned_reg[k] <= owned_after(read_owned[k], read_index[k*INDEX_W+:INDEX_W],
                                           read_pc_tag[k*TAG_W+:TAG_W], table_update);
      end
    end
    learn2_index_reg  <= read_index;
    learn2_pc_tag_reg <= read_pc_tag;
    learn2_set_reg    <= read_set;
    learn2_count_reg  <= read_count;
    learn2_dist_reg   <= read_dist;
  end

  // Offer the distance of an awaited store of the load's own set that the load met, and lower the
  // confidence for any other outcome of a held load. A store at distance zero changes nothing.
  reg [1:0] learn_valid_next;
  reg [1:0] learn_record_next;
  reg [2*DIST_W-1:0] learn_dist_next;

  always @* begin : decide_learning
    integer k;
    reg [SEQ_W-1:0] distance;
    reg [DIST_W-1:0] recorded;
    reg awaited;
    reg owned;

    for (k = 0; k < 2; k = k + 1) begin
      distance = learn2_count_reg[k*SEQ_W+:SEQ_W] - learn2_seq[k*SEQ_W+:SEQ_W];
      recorded = learn2_dist_reg[k*DIST_W+:DIST_W];
      awaited = learn2_store_reg[k] && learn2_member[k] &&
          learn2_tag[k*SET_TAG_W+:SET_TAG_W] == learn2_set_reg[k*SET_TAG_W+:SET_TAG_W] &&
          (recorded == {DIST_W{1'b0}} || distance >= {{(SEQ_W - DIST_W) {1'b0}}, recorded});
      owned = owned_after(
        learn2_owned_reg[k],
        learn2_index_reg[k*INDEX_W+:INDEX_W],
        learn2_pc_tag_reg[k*TAG_W+:TAG_W],
        table_update
      );
      learn_valid_next[k] = learn2_valid_reg[k] && learn2_held_reg[k] && owned &&
          !(awaited && distance == {SEQ_W{1'b0}});
      learn_record_next[k] = awaited;
      learn_dist_next[k*DIST_W+:DIST_W] = (distance > DIST_TOP) ? DIST_TOP[DIST_W-1:0] :
          distance[DIST_W-1:0];
    end
  end

  always @(posedge clk) begin : update_learn
    if (!rst_n) learn_valid <= 2'b00;
    else learn_valid <= learn_valid_next;
    learn_index  <= learn2_index_reg;
    learn_record <= learn_record_next;
    learn_dist   <= learn_dist_next;
    learn_tag    <= learn2_pc_tag_reg;
  end

endmodule
