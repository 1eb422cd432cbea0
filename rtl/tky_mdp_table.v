// Store-set and alias tables

`include "tky_lsu_defs.vh"

module tky_mdp_table #(
    parameter ENTRIES = `TKY_MDP_ENTRIES,
    parameter INDEX_W = `TKY_MDP_IDX_W,
    parameter PART_W  = `TKY_TID_W + `TKY_CTX_W,
    parameter SET_W   = 3,
    parameter TAG_W   = 8
) (
    input wire clk,
    input wire rst_n,

    // Dispatch lookups, two loads and one store
    input  wire [2*INDEX_W-1:0] ld_index,
    input  wire [  2*TAG_W-1:0] ld_tag,
    output wire [          1:0] ld_alias,
    output wire [          1:0] ld_set_valid,
    output wire [  2*SET_W-1:0] ld_set,
    input  wire [  INDEX_W-1:0] st_index,
    input  wire [    TAG_W-1:0] st_tag,
    output wire                 st_set_valid,
    output wire [    SET_W-1:0] st_set,

    // Training, read and written in one cycle
    input wire               train_valid,
    input wire [INDEX_W-1:0] train_load_index,
    input wire [  TAG_W-1:0] train_load_tag,
    input wire [INDEX_W-1:0] train_store_index,
    input wire [  TAG_W-1:0] train_store_tag,

    // Partition flush and interval clear
    input wire              flush_valid,
    input wire [PART_W-1:0] flush_part,
    input wire              clear
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam PART_ENTRIES = ENTRIES >> PART_W;

  // Valid bits and alias bits are flops so that a flush or clear takes one cycle
  reg  [ENTRIES-1:0] set_valid_reg;
  reg  [ENTRIES-1:0] set_valid_next;
  reg  [  SET_W-1:0] set_reg                                  [0:ENTRIES-1];
  reg  [  TAG_W-1:0] set_tag_reg                              [0:ENTRIES-1];
  reg  [ENTRIES-1:0] alias_reg;
  reg  [ENTRIES-1:0] alias_next;
  reg  [ENTRIES-1:0] shared_reg;
  reg  [ENTRIES-1:0] shared_next;
  reg  [  TAG_W-1:0] alias_tag_reg                            [0:ENTRIES-1];

  // Read the dispatch ports, where an entry of another PC reads as empty
  wire               st_hit = set_tag_reg[st_index] == st_tag;

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld
      wire [INDEX_W-1:0] index = ld_index[g*INDEX_W+:INDEX_W];
      wire [  TAG_W-1:0] tag = ld_tag[g*TAG_W+:TAG_W];

      assign ld_alias[g] = alias_reg[index] && (shared_reg[index] || alias_tag_reg[index] == tag);
      assign ld_set_valid[g] = set_valid_reg[index] && set_tag_reg[index] == tag;
      assign ld_set[g*SET_W+:SET_W] = set_reg[index];
    end
  endgenerate

  assign st_set_valid = set_valid_reg[st_index] && st_hit;
  assign st_set = set_reg[st_index];

  // Merge the load and the store into the lower of their sets, or a new set named by the load
  wire load_valid = set_valid_reg[train_load_index] && set_tag_reg[train_load_index] == train_load_tag;
  wire store_valid = set_valid_reg[train_store_index] &&
      set_tag_reg[train_store_index] == train_store_tag;
  wire [SET_W-1:0] load_set = set_reg[train_load_index];
  wire [SET_W-1:0] store_set = set_reg[train_store_index];
  reg [SET_W-1:0] merged_set;
  always @* begin : merge_sets
    if (load_valid && store_valid) merged_set = (load_set < store_set) ? load_set : store_set;
    else if (load_valid) merged_set = load_set;
    else if (store_valid) merged_set = store_set;
    else merged_set = train_load_index[SET_W-1:0];
  end

  // Share an alias entry that a second PC trains while the first one's bit is set
  wire load_alias = alias_reg[train_load_index];
  wire load_owner = alias_tag_reg[train_load_index] == train_load_tag;
  wire load_shared = load_alias && (shared_reg[train_load_index] || !load_owner);

  // Drop an update that lands on a partition being flushed
  wire train_write = train_valid &&
      !(flush_valid && train_load_index[INDEX_W-1:LOCAL_W] == flush_part);

  // Clear and flush first, then apply the update, so an update in the clear cycle survives
  always @* begin : next_bits
    integer i;

    set_valid_next = clear ? {ENTRIES{1'b0}} : set_valid_reg;
    alias_next = clear ? {ENTRIES{1'b0}} : alias_reg;
    shared_next = clear ? {ENTRIES{1'b0}} : shared_reg;
    if (flush_valid) begin
      for (i = 0; i < PART_ENTRIES; i = i + 1) begin
        set_valid_next[{flush_part, i[LOCAL_W-1:0]}] = 1'b0;
        alias_next[{flush_part, i[LOCAL_W-1:0]}] = 1'b0;
        shared_next[{flush_part, i[LOCAL_W-1:0]}] = 1'b0;
      end
    end

    // A clear in the update cycle has already dropped the bit, so the entry is not shared
    if (train_write) begin
      set_valid_next[train_load_index] = 1'b1;
      set_valid_next[train_store_index] = 1'b1;
      alias_next[train_load_index] = 1'b1;
      shared_next[train_load_index] = load_shared && !clear;
    end
  end

  always @(posedge clk) begin : update_bits
    if (!rst_n) begin
      set_valid_reg <= {ENTRIES{1'b0}};
      alias_reg <= {ENTRIES{1'b0}};
      shared_reg <= {ENTRIES{1'b0}};
    end else begin
      set_valid_reg <= set_valid_next;
      alias_reg <= alias_next;
      shared_reg <= shared_next;
    end
  end

  // Set numbers and tags are datapath, written only with their valid bits
  always @(posedge clk) begin : update_sets
    if (train_write) begin
      set_reg[train_load_index]  <= merged_set;
      set_reg[train_store_index] <= merged_set;
    end
  end

  // Write the store's set tag last, because the load is held by its alias bit anyway
  always @(posedge clk) begin : update_tags
    if (train_write) begin
      set_tag_reg[train_load_index]  <= train_load_tag;
      set_tag_reg[train_store_index] <= train_store_tag;
      if (!load_shared || clear) alias_tag_reg[train_load_index] <= train_load_tag;
    end
  end

endmodule
