// Dependence predictor lookup

`include "tky_lsu_defs.vh"

module tky_mdp_lookup #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48,
    parameter HASH_W    = 7,
    parameter PC_TAG_W  = 8,
    parameter SET_TAG_W = `TKY_TID_W + `TKY_SSID_W
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [    2*`TKY_PC_W-1:0] s_disp_ld_pc,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Store dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [    `TKY_PC_W-1:0] s_disp_st_pc,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx,

    // Context and controls
    input wire [    `TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [     `TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [                `TKY_MAX_THREADS-1:0] ctx_ready,
    input wire                                        pflush_valid,
    input wire [                      `TKY_TID_W-1:0] pflush_tid,
    input wire [                      `TKY_CTX_W-1:0] pflush_slot,
    input wire [`TKY_MAX_THREADS*(`TKY_PRIV_M+1)-1:0] ssbd,
    input wire [                 `TKY_APB_DATA_W-1:0] clear_interval,

    // Store address resolution and entry release
    input wire                     srch_valid,
    input wire [`TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input wire [     SQ_DEPTH-1:0] sq_release,
    input wire [     LQ_DEPTH-1:0] lq_freed,

    // Training pair from the training read
    input wire                      train1_valid,
    input wire [`TKY_MDP_IDX_W-1:0] train1_load_index,
    input wire [      PC_TAG_W-1:0] train1_load_tag,
    input wire [`TKY_MDP_IDX_W-1:0] train1_store_index,
    input wire [      PC_TAG_W-1:0] train1_store_tag,
    input wire                      train1_trained,
    input wire                      train1_epoch,

    // Entry bits, and the training update merged in this cycle
    input  wire [                 `TKY_MDP_ENTRIES-1:0] set_valid_vec,
    input  wire [                 `TKY_MDP_ENTRIES-1:0] alias_vec,
    input  wire [                 `TKY_MDP_ENTRIES-1:0] epoch_vec,
    input  wire [2*(1<<`TKY_CTX_W)*`TKY_MDP_DIST_W-1:0] ld1_dist_row,
    input  wire [2*(1<<`TKY_CTX_W)*`TKY_MDP_CONF_W-1:0] ld1_conf_row,
    output wire                                         train2_valid,
    output wire [                   `TKY_MDP_IDX_W-1:0] train2_load_index,
    output wire [                   `TKY_MDP_IDX_W-1:0] train2_store_index,
    output wire                                         train2_load_owner,
    output wire                                         train2_load_sticky,
    output wire                                         train2_load_fresh,
    output wire [                         PC_TAG_W-1:0] train2_load_tag,
    output wire [                         PC_TAG_W-1:0] train2_store_tag,

    // Ops in stage 1, for the training records
    output reg [                1:0] ld1_valid_reg,
    output reg [   2*`TKY_TID_W-1:0] ld1_tid_reg,
    output reg [2*`TKY_LQ_IDX_W-1:0] ld1_lq_reg,
    output reg [       2*HASH_W-1:0] ld1_hash_reg,
    output reg [     2*PC_TAG_W-1:0] ld1_tag_reg,
    output reg                       st1_valid_reg,
    output reg [     `TKY_TID_W-1:0] st1_tid_reg,
    output reg [  `TKY_SQ_IDX_W-1:0] st1_sq_reg,
    output reg [         HASH_W-1:0] st1_hash_reg,
    output reg [       PC_TAG_W-1:0] st1_tag_reg,
    output reg [                1:0] ld2_trained_reg,
    output reg [                1:0] ld2_epoch_reg,

    // Predictions delivered last cycle, for the records of the load pipe's learning
    output reg [                  1:0] ld3_valid_reg,
    output reg [  2*`TKY_LQ_IDX_W-1:0] ld3_lq_reg,
    output reg [                  1:0] ld3_held_reg,
    output reg [      2*SET_TAG_W-1:0] ld3_tag_reg,
    output reg [ 2*`TKY_MDP_SEQ_W-1:0] ld3_count_reg,
    output reg [2*`TKY_MDP_DIST_W-1:0] ld3_dist_reg,

    // SQ entry read for the load pipe's learning
    input  wire [                 1:0] learn_read_valid,
    input  wire [ 2*`TKY_SQ_IDX_W-1:0] learn_read_sq_idx,
    output wire [                 1:0] learn_read_member,
    output wire [     2*SET_TAG_W-1:0] learn_read_tag,
    output wire [2*`TKY_MDP_SEQ_W-1:0] learn_read_seq,

    // Prediction to the LQ
    output wire [                1:0] mdp_ld_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    output wire [     2*SQ_DEPTH-1:0] mdp_ld_wait_mask,

    // Hold events
    output wire [             1:0] evt_hold,
    output wire [2*`TKY_TID_W-1:0] evt_hold_tid
);

  localparam PART_W = `TKY_TID_W + `TKY_CTX_W;
  localparam INDEX_W = `TKY_MDP_IDX_W;
  localparam ROW_W = `TKY_TID_W + HASH_W;
  localparam SET_W = `TKY_SSID_W - `TKY_CTX_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;
  localparam DATA_W = `TKY_APB_DATA_W;
  localparam SEQ_W = `TKY_MDP_SEQ_W;
  localparam CONF_W = `TKY_MDP_CONF_W;
  localparam [CONF_W-1:0] CONF_WAIT = `TKY_MDP_CONF_WAIT;
  localparam DIST_W = `TKY_MDP_DIST_W;
  localparam SLOTS = 1 << `TKY_CTX_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Fold PC bits 14:1 into the index inside a partition
  function automatic [HASH_W-1:0] pc_hash;
    input [2*HASH_W:1] pc;
    begin
      pc_hash = pc[HASH_W:1] ^ pc[2*HASH_W:HASH_W+1];
    end
  endfunction

  // Fold PC bits 23:8 into the entry tag
  function automatic [PC_TAG_W-1:0] pc_tag;
    input [23:8] pc;
    begin
      pc_tag = {pc[15] ^ pc[23], pc[14:8] ^ pc[22:16]};
    end
  endfunction

  // Table rows read in the dispatch cycle
  wire [2*ROW_W-1:0] disp_ld_row;
  wire [  ROW_W-1:0] disp_st_row;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_row
      wire [`TKY_TID_W-1:0] tid = (THREADS > 1) ? s_disp_ld_tid[g*`TKY_TID_W+:`TKY_TID_W] : 1'b0;

      assign disp_ld_row[g*ROW_W+:ROW_W] = {tid, pc_hash(s_disp_ld_pc[g*`TKY_PC_W+1+:2*HASH_W])};
    end
  endgenerate

  assign disp_st_row = {(THREADS > 1) ? s_disp_st_tid : 1'b0, pc_hash(s_disp_st_pc[2*HASH_W:1])};

  // Load and store lookup, stage 1
  reg  [2*`TKY_PRIV_W-1:0] ld1_priv_reg;
  reg                      st1_store_reg;
  reg  [              1:0] ld1_st_older_reg;

  // Load lookup, stage 2
  reg  [              1:0] ld2_valid_reg;
  reg  [       2*LQ_W-1:0] ld2_lq_reg;
  reg  [ 2*`TKY_TID_W-1:0] ld2_tid_reg;
  reg  [              1:0] ld2_all_reg;
  reg  [              1:0] ld2_by_set_reg;
  reg  [     2*DIST_W-1:0] ld2_dist_reg;
  reg  [  2*SET_TAG_W-1:0] ld2_tag_reg;
  reg  [      2*SEQ_W-1:0] ld2_count_reg;

  // Stores dispatched per thread and set, the sequence number of the next one
  reg  [        SEQ_W-1:0] count_reg        [0:(1<<(`TKY_TID_W+SET_W))-1];

  // Clear timer
  wire                     clear_now;
  reg  [       DATA_W-1:0] timer_reg;

  // Read the context of each stage-1 op
  wire [     2*PART_W-1:0] ld1_part;
  wire [    2*INDEX_W-1:0] ld1_index;
  wire [              1:0] ld1_ready;
  wire [              1:0] ld1_ssbd;
  wire [       PART_W-1:0] st1_part;
  wire                     st1_ready;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_part
      wire [ `TKY_TID_W-1:0] tid = (THREADS > 1) ? ld1_tid_reg[g*`TKY_TID_W+:`TKY_TID_W] : 1'b0;
      wire [`TKY_PRIV_W-1:0] priv = ld1_priv_reg[g*`TKY_PRIV_W+:`TKY_PRIV_W];

      assign ld1_part[g*PART_W+:PART_W] = {tid, ctx_slot[tid*`TKY_CTX_W+:`TKY_CTX_W]};
      assign ld1_index[g*INDEX_W+:INDEX_W] = {
        ld1_part[g*PART_W+:PART_W], ld1_hash_reg[g*HASH_W+:HASH_W]
      };
      assign ld1_ready[g] = ctx_ready[tid];
      assign ld1_ssbd[g] = ssbd[{tid, priv}];
    end
  endgenerate

  wire [`TKY_TID_W-1:0] st1_tid = (THREADS > 1) ? st1_tid_reg : 1'b0;

  assign st1_part  = {st1_tid, ctx_slot[st1_tid*`TKY_CTX_W+:`TKY_CTX_W]};
  assign st1_ready = ctx_ready[st1_tid];

  // Release vectors widened to the index range
  wire [(1<<LQ_W)-1:0] lq_freed_wide = {{((1 << LQ_W) - LQ_DEPTH) {1'b0}}, lq_freed};
  wire [(1<<SQ_W)-1:0] sq_release_wide = {{((1 << SQ_W) - SQ_DEPTH) {1'b0}}, sq_release};

  // Tables
  wire [          1:0] table_ld_lost;
  wire [          1:0] table_ld_alias;
  wire [          1:0] table_ld_set_valid;
  wire [  2*SET_W-1:0] table_ld_set;
  wire                 table_st_set_valid;
  wire [    SET_W-1:0] table_st_set;

  tky_mdp_table #(
      .ENTRIES(`TKY_MDP_ENTRIES),
      .INDEX_W(INDEX_W),
      .PART_W (PART_W),
      .SET_W  (SET_W),
      .TAG_W  (PC_TAG_W),
      .ROW_W  (ROW_W)
  ) u_table (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ld_read               (s_disp_ld_valid),
      .ld_row                (disp_ld_row),
      .st_read               (s_disp_st_valid),
      .st_row                (disp_st_row),
      .ld_index              (ld1_index),
      .ld_tag                (ld1_tag_reg),
      .ld_lost               (table_ld_lost),
      .ld_alias              (table_ld_alias),
      .ld_set_valid          (table_ld_set_valid),
      .ld_set                (table_ld_set),
      .st_index              ({st1_part, st1_hash_reg}),
      .st_tag                (st1_tag_reg),
      .st_set_valid          (table_st_set_valid),
      .st_set                (table_st_set),
      .train_valid           (train1_valid),
      .train_load_index      (train1_load_index),
      .train_load_tag        (train1_load_tag),
      .train_store_index     (train1_store_index),
      .train_store_tag       (train1_store_tag),
      .train_load_trained    (train1_trained),
      .train_load_epoch      (train1_epoch),
      .flush_valid           (pflush_valid),
      .flush_part            ({pflush_tid, pflush_slot}),
      .clear                 (clear_now),
      .set_valid_vec         (set_valid_vec),
      .alias_vec             (alias_vec),
      .epoch_vec             (epoch_vec),
      .train2_valid_reg      (train2_valid),
      .train2_load_index_reg (train2_load_index),
      .train2_store_index_reg(train2_store_index),
      .train2_load_tag_reg   (train2_load_tag),
      .train2_store_tag_reg  (train2_store_tag),
      .train2_load_owner     (train2_load_owner),
      .train2_load_sticky    (train2_load_sticky),
      .train2_load_fresh     (train2_load_fresh)
  );

  // Read the sequence counts of each stage-1 op's set. A store of the same cycle that is older than
  // a load of the same set counts for that load.
  wire [`TKY_TID_W+SET_W-1:0] st1_count_index = {st1_tid, table_st_set};
  wire st1_live = st1_valid_reg && st1_store_reg && st1_ready && table_st_set_valid;
  wire [SEQ_W-1:0] st1_seq = count_reg[st1_count_index];
  wire [2*SEQ_W-1:0] ld1_count;
  wire [2*DIST_W-1:0] ld1_dist;
  wire [1:0] ld1_by_set;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_count
      wire [`TKY_TID_W-1:0] tid = ld1_part[g*PART_W+`TKY_CTX_W+:`TKY_TID_W];
      wire [`TKY_CTX_W-1:0] slot = ld1_part[g*PART_W+:`TKY_CTX_W];
      wire [SET_W-1:0] set = table_ld_set[g*SET_W+:SET_W];
      wire older_same_set = st1_live && ld1_st_older_reg[g] && table_st_set == set;
      wire [CONF_W-1:0] conf = ld1_conf_row[(g*SLOTS+slot)*CONF_W+:CONF_W];

      assign ld1_count[g*SEQ_W+:SEQ_W] = count_reg[{tid, set}] + {{(SEQ_W - 1) {1'b0}}, older_same_set};
      assign ld1_dist[g*DIST_W+:DIST_W] = ld1_dist_row[(g*SLOTS+slot)*DIST_W+:DIST_W];

      // Wait by the set while the confidence holds or the sticky alias bit is set
      assign ld1_by_set[g] = table_ld_set_valid[g] && (conf >= CONF_WAIT || table_ld_alias[g]);
    end
  endgenerate

  // Count each store with a set in its thread
  always @(posedge clk) begin : update_counts
    integer c;

    if (!rst_n) begin
      for (c = 0; c < (1 << (`TKY_TID_W + SET_W)); c = c + 1) count_reg[c] <= {SEQ_W{1'b0}};
    end else if (st1_live) begin
      count_reg[st1_count_index] <= st1_seq + 1'b1;
    end
  end

  // Store-set tags and sequence numbers of SQ entries, rewritten by every SQ dispatch
  wire st1_write = st1_valid_reg && !sq_release_wide[st1_sq_reg];
  wire [2*SQ_DEPTH-1:0] sq_match;

  tky_mdp_sq #(
      .SQ_DEPTH(SQ_DEPTH),
      .TAG_W   (SET_TAG_W)
  ) u_sq (
      .clk        (clk),
      .rst_n      (rst_n),
      .tag_valid  (st1_write),
      .tag_live   (st1_live),
      .tag_sq_idx (st1_sq_reg),
      .tag        ({st1_part, table_st_set}),
      .tag_seq    (st1_seq),
      .srch_valid (srch_valid),
      .srch_sq_idx(srch_sq_idx),
      .sq_release (sq_release),
      .look_tag   (ld2_tag_reg),
      .look_count (ld2_count_reg),
      .look_dist  (ld2_dist_reg),
      .look_mask  (sq_match),
      .read_valid (learn_read_valid),
      .read_sq_idx(learn_read_sq_idx),
      .read_member(learn_read_member),
      .read_tag   (learn_read_tag),
      .read_seq   (learn_read_seq)
  );

  // Stage 1 and stage 2 registers
  always @(posedge clk) begin : update_lookup
    integer k;

    if (!rst_n) begin
      ld1_valid_reg <= 2'b00;
      st1_valid_reg <= 1'b0;
      ld2_valid_reg <= 2'b00;
    end else begin
      ld1_valid_reg <= s_disp_ld_valid;
      st1_valid_reg <= s_disp_st_valid;
      for (k = 0; k < 2; k = k + 1) begin
        ld2_valid_reg[k] <= ld1_valid_reg[k] && !lq_freed_wide[ld1_lq_reg[k*LQ_W+:LQ_W]];
      end
    end
  end

  always @(posedge clk) begin : update_lookup_data
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      ld1_tid_reg[k*`TKY_TID_W+:`TKY_TID_W] <= s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W];
      ld1_hash_reg[k*HASH_W+:HASH_W] <= disp_ld_row[k*ROW_W+:HASH_W];
      ld1_tag_reg[k*PC_TAG_W+:PC_TAG_W] <= pc_tag(s_disp_ld_pc[k*`TKY_PC_W+8+:16]);
      ld1_priv_reg[k*`TKY_PRIV_W+:`TKY_PRIV_W] <=
          ctx_priv[s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W]*`TKY_PRIV_W+:`TKY_PRIV_W];
      ld2_tid_reg[k*`TKY_TID_W+:`TKY_TID_W] <= ld1_tid_reg[k*`TKY_TID_W+:`TKY_TID_W];

      // Let a valid set entry override the alias bit
      ld2_all_reg[k] <= ld1_ssbd[k] || !ld1_ready[k] || table_ld_lost[k] ||
          (table_ld_alias[k] && !table_ld_set_valid[k]);
      ld2_by_set_reg[k] <= ld1_by_set[k];

      // Tell the records whether the load found its own set entry, and that entry's epoch
      ld2_trained_reg[k] <= table_ld_set_valid[k];
      ld2_epoch_reg[k] <= epoch_vec[ld1_index[k*INDEX_W+:INDEX_W]];
      ld2_dist_reg[k*DIST_W+:DIST_W] <= ld1_dist[k*DIST_W+:DIST_W];
      ld2_tag_reg[k*SET_TAG_W+:SET_TAG_W] <= {
        ld1_part[k*PART_W+:PART_W], table_ld_set[k*SET_W+:SET_W]
      };
      ld2_count_reg[k*SEQ_W+:SEQ_W] <= ld1_count[k*SEQ_W+:SEQ_W];

      // Find a store of the same thread dispatched with the load and older than it
      ld1_st_older_reg[k] <= s_disp_st_valid &&
          s_disp_st_tid == s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W] &&
          (s_disp_st_rob - s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W] >= ROB_HALF);
    end
    ld1_lq_reg <= disp_ld_lq_idx;
    ld2_lq_reg <= ld1_lq_reg;
    st1_store_reg <= s_disp_st_op == `TKY_SOP_STORE;
    st1_tid_reg <= s_disp_st_tid;
    st1_hash_reg <= disp_st_row[HASH_W-1:0];
    st1_tag_reg <= pc_tag(s_disp_st_pc[23:8]);
    st1_sq_reg <= disp_st_sq_idx;
  end

  // Clear both tables every interval, never when the interval is zero
  wire [DATA_W:0] timer_plus = {1'b0, timer_reg} + 1'b1;
  assign clear_now = (clear_interval != {DATA_W{1'b0}}) && (timer_plus >= {1'b0, clear_interval});

  always @(posedge clk) begin : update_timer
    if (!rst_n) timer_reg <= {DATA_W{1'b0}};
    else if (clear_now || clear_interval == {DATA_W{1'b0}}) timer_reg <= {DATA_W{1'b0}};
    else timer_reg <= timer_plus[DATA_W-1:0];
  end

  // Form the wait masks
  wire [1:0] out_valid;
  wire [2*SQ_DEPTH-1:0] out_mask;

  generate
    for (g = 0; g < 2; g = g + 1) begin : g_out
      assign out_valid[g] = ld2_valid_reg[g] && !lq_freed_wide[ld2_lq_reg[g*LQ_W+:LQ_W]];
      assign out_mask[g*SQ_DEPTH+:SQ_DEPTH] = ld2_all_reg[g] ? {SQ_DEPTH{1'b1}} :
          ld2_by_set_reg[g] ? sq_match[g*SQ_DEPTH+:SQ_DEPTH] : {SQ_DEPTH{1'b0}};
    end
  endgenerate

  // Deliver a prediction even for an entry that lq_freed shows in this cycle, which keeps lq_freed
  // off the output path. tky_lq_wait ignores it, because the entry is already free and takes a new
  // mask at its next allocation.
  assign mdp_ld_valid = ld2_valid_reg;
  assign mdp_ld_lq_idx = ld2_lq_reg;
  assign mdp_ld_wait_mask = out_mask;

  // Register the hold events for the counters. A hold waits one more cycle for lq_freed, so that
  // a load released in its delivery cycle counts none.
  reg [1:0] ld3_hold_reg;
  reg [2*`TKY_TID_W-1:0] ld3_tid_reg;
  reg [1:0] hold_reg;
  reg [2*`TKY_TID_W-1:0] hold_tid_reg;

  always @(posedge clk) begin : update_events
    integer k;

    if (!rst_n) begin
      ld3_hold_reg <= 2'b00;
      hold_reg <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        ld3_hold_reg[k] <= out_valid[k] && |out_mask[k*SQ_DEPTH+:SQ_DEPTH];
        hold_reg[k] <= ld3_hold_reg[k] && !lq_freed_wide[ld3_lq_reg[k*LQ_W+:LQ_W]];
      end
    end
    ld3_tid_reg  <= ld2_tid_reg;
    hold_tid_reg <= ld3_tid_reg;
  end

  // Keep what the LQ entry waits for, so that the load pipe's outcome can train its entry
  always @(posedge clk) begin : update_records
    integer k;

    if (!rst_n) begin
      ld3_valid_reg <= 2'b00;
      ld3_held_reg  <= 2'b00;
    end else begin
      ld3_valid_reg <= out_valid;
      for (k = 0; k < 2; k = k + 1) begin
        ld3_held_reg[k] <= out_valid[k] && !ld2_all_reg[k] && ld2_by_set_reg[k] &&
            |sq_match[k*SQ_DEPTH+:SQ_DEPTH];
      end
    end
    ld3_lq_reg <= ld2_lq_reg;
    ld3_tag_reg <= ld2_tag_reg;
    ld3_count_reg <= ld2_count_reg;
    ld3_dist_reg <= ld2_dist_reg;
  end

  assign evt_hold = hold_reg;
  assign evt_hold_tid = hold_tid_reg;

endmodule
