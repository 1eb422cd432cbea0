// Dependence predictor training read

`include "tky_lsu_defs.vh"

module tky_mdp_train #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48,
    parameter HASH_W   = 7,
    parameter TAG_W    = 8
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
    output reg [         TAG_W-1:0] train1_store_tag
);

  localparam PART_W = `TKY_TID_W + `TKY_CTX_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;

  // PC index, tag and partition of every LQ and SQ entry
  reg [HASH_W-1:0] lq_hash_reg[0:LQ_DEPTH-1];
  reg [TAG_W-1:0] lq_tag_reg[0:LQ_DEPTH-1];
  reg [PART_W-1:0] lq_part_reg[0:LQ_DEPTH-1];
  reg [HASH_W-1:0] sq_hash_reg[0:SQ_DEPTH-1];
  reg [TAG_W-1:0] sq_tag_reg[0:SQ_DEPTH-1];
  reg [PART_W-1:0] sq_part_reg[0:SQ_DEPTH-1];

  // Look up the partition of each stage-1 op
  wire [2*PART_W-1:0] ld1_part;
  wire [PART_W-1:0] st1_part;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld_part
      wire [`TKY_TID_W-1:0] tid = (THREADS > 1) ? ld1_tid[g*`TKY_TID_W+:`TKY_TID_W] : 1'b0;

      assign ld1_part[g*PART_W+:PART_W] = {tid, ctx_slot[tid*`TKY_CTX_W+:`TKY_CTX_W]};
    end
  endgenerate

  wire [`TKY_TID_W-1:0] st1_thread = (THREADS > 1) ? st1_tid : 1'b0;

  assign st1_part = {st1_thread, ctx_slot[st1_thread*`TKY_CTX_W+:`TKY_CTX_W]};

  // Record each entry's PC index and partition in stage 1
  always @(posedge clk) begin : update_records
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (ld1_valid[k] && ld1_lq_idx[k*LQ_W+:LQ_W] == i[LQ_W-1:0]) begin
          lq_hash_reg[i] <= ld1_hash[k*HASH_W+:HASH_W];
          lq_tag_reg[i]  <= ld1_tag[k*TAG_W+:TAG_W];
          lq_part_reg[i] <= ld1_part[k*PART_W+:PART_W];
        end
      end
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (st1_valid && st1_sq_idx == i[SQ_W-1:0]) begin
        sq_hash_reg[i] <= st1_hash;
        sq_tag_reg[i]  <= st1_tag;
        sq_part_reg[i] <= st1_part;
      end
    end
  end

  // Read the records of the violating pair with one-hot selects, so that the read is an OR tree
  // rather than a chain of muxes
  reg [HASH_W-1:0] train_load_hash;
  reg [TAG_W-1:0] train_load_tag;
  reg [PART_W-1:0] train_load_part;
  reg [HASH_W-1:0] train_store_hash;
  reg [TAG_W-1:0] train_store_tag;
  reg [PART_W-1:0] train_store_part;
  reg [LQ_DEPTH-1:0] load_pick;
  reg [SQ_DEPTH-1:0] store_pick;

  always @* begin : read_records
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) load_pick[i] = train_lq_idx == i[LQ_W-1:0];
    for (i = 0; i < SQ_DEPTH; i = i + 1) store_pick[i] = train_sq_idx == i[SQ_W-1:0];
    train_load_hash  = {HASH_W{1'b0}};
    train_load_tag   = {TAG_W{1'b0}};
    train_load_part  = {PART_W{1'b0}};
    train_store_hash = {HASH_W{1'b0}};
    train_store_tag  = {TAG_W{1'b0}};
    train_store_part = {PART_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      train_load_hash = train_load_hash | ({HASH_W{load_pick[i]}} & lq_hash_reg[i]);
      train_load_tag  = train_load_tag | ({TAG_W{load_pick[i]}} & lq_tag_reg[i]);
      train_load_part = train_load_part | ({PART_W{load_pick[i]}} & lq_part_reg[i]);
    end
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      train_store_hash = train_store_hash | ({HASH_W{store_pick[i]}} & sq_hash_reg[i]);
      train_store_tag  = train_store_tag | ({TAG_W{store_pick[i]}} & sq_tag_reg[i]);
      train_store_part = train_store_part | ({PART_W{store_pick[i]}} & sq_part_reg[i]);
    end
  end

  // Train only inside one partition, the load's own
  wire train_ok = train_valid && train_load_part == train_store_part &&
      train_load_part[PART_W-1:`TKY_CTX_W] == train_tid;

  always @(posedge clk) begin : update_train
    if (!rst_n) train1_valid <= 1'b0;
    else train1_valid <= train_ok;
    train1_load_index <= {train_load_part, train_load_hash};
    train1_store_index <= {train_store_part, train_store_hash};
    train1_load_tag <= train_load_tag;
    train1_store_tag <= train_store_tag;
  end

endmodule
