// Store-set and alias table checker

`include "tky_lsu_defs.vh"

module tky_mdp_table_sva #(
    parameter ENTRIES = `TKY_MDP_ENTRIES,
    parameter INDEX_W = `TKY_MDP_IDX_W,
    parameter PART_W  = `TKY_TID_W + `TKY_CTX_W,
    parameter SET_W   = 5,
    parameter TAG_W   = 8,
    parameter ROW_W   = INDEX_W - `TKY_CTX_W
) (
    input wire                 clk,
    input wire                 rst_n,
    input wire [          1:0] ld_read,
    input wire [  2*ROW_W-1:0] ld_row,
    input wire                 st_read,
    input wire [    ROW_W-1:0] st_row,
    input wire [2*INDEX_W-1:0] ld_index,
    input wire [  2*TAG_W-1:0] ld_tag,
    input wire [          1:0] ld_alias,
    input wire [          1:0] ld_set_valid,
    input wire [  2*SET_W-1:0] ld_set,
    input wire [          1:0] ld_lost,
    input wire [  INDEX_W-1:0] st_index,
    input wire [    TAG_W-1:0] st_tag,
    input wire                 st_set_valid,
    input wire [    SET_W-1:0] st_set,
    input wire                 train_valid,
    input wire                 train_take,
    input wire                 train2_valid_reg,
    input wire                 train_write,
    input wire [  INDEX_W-1:0] train_load_index,
    input wire [  INDEX_W-1:0] train_store_index,
    input wire [  INDEX_W-1:0] load_index,
    input wire [    TAG_W-1:0] train2_load_tag_reg,
    input wire [  INDEX_W-1:0] store_index,
    input wire [    TAG_W-1:0] train2_store_tag_reg,
    input wire [    SET_W-1:0] merged_set,
    input wire [          1:0] buffer_valid_reg,
    input wire                 flush_valid,
    input wire [   PART_W-1:0] flush_part,
    input wire                 clear,
    input wire [  ENTRIES-1:0] set_valid_reg,
    input wire [  ENTRIES-1:0] alias_reg
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam PART_ENTRIES = ENTRIES >> PART_W;
  localparam TID_LSB = LOCAL_W + `TKY_CTX_W;

  // Check nothing before the first reset, because the state starts random
  reg armed_reg;
  initial armed_reg = 1'b0;
  always @(posedge clk) if (!rst_n) armed_reg <= 1'b1;
  wire              off = !rst_n || !armed_reg;

  // Shadow the flush and clear of the last cycle
  reg               flush_d1_reg;
  reg  [PART_W-1:0] flush_part_d1_reg;
  reg               clear_d1_reg;
  reg               live_d1_reg;
  always @(posedge clk) begin
    flush_d1_reg <= flush_valid;
    flush_part_d1_reg <= flush_part;
    clear_d1_reg <= clear;
    live_d1_reg <= rst_n;
  end

  wire [ENTRIES-1:0] part_mask = {{(ENTRIES - PART_ENTRIES) {1'b0}}, {PART_ENTRIES{1'b1}}} <<
      (flush_part_d1_reg * PART_ENTRIES);

  // Count the bits left after a clear
  integer valid_count;
  integer alias_count;
  always @* begin : count_bits
    integer i;

    valid_count = 0;
    alias_count = 0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      valid_count = valid_count + set_valid_reg[i];
      alias_count = alias_count + alias_reg[i];
    end
  end

  // Shadow last cycle's reads
  reg [1:0] ld_read_d1_reg;
  reg [2*ROW_W-1:0] ld_row_d1_reg;
  reg st_read_d1_reg;
  reg [ROW_W-1:0] st_row_d1_reg;
  reg take_d1_reg;
  always @(posedge clk) begin
    ld_read_d1_reg <= ld_read;
    ld_row_d1_reg <= ld_row;
    st_read_d1_reg <= st_read;
    st_row_d1_reg <= st_row;
    take_d1_reg <= train_take;
  end

  // Shadow the set numbers and tags, the store's written last, and the first tag of each alias bit
  reg [SET_W-1:0] set_shadow_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] set_tag_shadow_reg[0:ENTRIES-1];
  reg [TAG_W-1:0] alias_tag_shadow_reg[0:ENTRIES-1];
  reg train_d1_reg;
  reg [INDEX_W-1:0] train_load_d1_reg;
  reg second_d1_reg;
  wire first_tag = alias_tag_shadow_reg[load_index] == train2_load_tag_reg;
  wire fresh = !alias_reg[load_index] || clear;
  always @(posedge clk) begin
    if (train_write) begin
      set_shadow_reg[load_index] <= merged_set;
      set_shadow_reg[store_index] <= merged_set;
      set_tag_shadow_reg[load_index] <= train2_load_tag_reg;
      set_tag_shadow_reg[store_index] <= train2_store_tag_reg;
      if (fresh) alias_tag_shadow_reg[load_index] <= train2_load_tag_reg;
    end
    train_d1_reg <= train_write;
    train_load_d1_reg <= load_index;
    second_d1_reg <= train_write && !fresh && !first_tag;
  end

  // Report a hit only for the PC that trained the entry
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld
      wire [INDEX_W-1:0] index = ld_index[g*INDEX_W+:INDEX_W];
      wire [  TAG_W-1:0] tag = ld_tag[g*TAG_W+:TAG_W];

      assert property (@(posedge clk) disable iff (off)
                       ld_read_d1_reg[g] && ld_alias[g] |->
                       alias_tag_shadow_reg[index] == tag)
      else $error("mdp table: load port %0d alias hit on entry %0d of another tag", g, index);

      assert property (@(posedge clk) disable iff (off)
                       ld_read_d1_reg[g] && ld_set_valid[g] |-> set_tag_shadow_reg[index] == tag &&
                       ld_set[g*SET_W+:SET_W] == set_shadow_reg[index])
      else $error("mdp table: load port %0d set hit on entry %0d of another tag or set", g, index);

      // Look up the row read in the cycle before
      assert property (@(posedge clk) disable iff (off)
                       live_d1_reg && ld_read_d1_reg[g] |->
                       {index[INDEX_W-1:TID_LSB], index[LOCAL_W-1:0]} == ld_row_d1_reg[g*ROW_W+:ROW_W])
      else $error("mdp table: load port %0d looks up another row than it read", g);

      // Lose a lookup only to a training read
      assert property (@(posedge clk) disable iff (off)
                       live_d1_reg |-> ld_lost[g] == (ld_read_d1_reg[g] && take_d1_reg))
      else $error("mdp table: load port %0d lost its lookup without a training read", g);
    end
  endgenerate

  assert property (@(posedge clk) disable iff (off)
                   st_read_d1_reg && st_set_valid |-> set_tag_shadow_reg[st_index] == st_tag &&
                   st_set == set_shadow_reg[st_index])
  else $error("mdp table: store port hit on entry %0d of another tag or set", st_index);

  assert property (@(posedge clk) disable iff (off)
                   live_d1_reg && st_read_d1_reg |->
                   {st_index[INDEX_W-1:TID_LSB], st_index[LOCAL_W-1:0]} == st_row_d1_reg)
  else $error("mdp table: store port looks up another row than it read");

  // Accept a training update only in a cycle after none was accepted
  assert property (@(posedge clk) disable iff (off) train_take |-> !train2_valid_reg)
  else $error("mdp table: training accepted in two cycles in a row");

  assert property (@(posedge clk) disable iff (off) train_valid && !train2_valid_reg |-> train_take)
  else $error("mdp table: training refused in a free cycle");

  // Never overrun the write buffer
  assert property (@(posedge clk) disable iff (off) train_write |-> !buffer_valid_reg[1])
  else $error("mdp table: update queued over an unwritten row");

  // Keep the alias bit of another PC through a second PC's violation
  assert property (@(posedge clk) disable iff (off)
                   live_d1_reg && second_d1_reg |-> alias_reg[train_load_d1_reg])
  else $error("mdp table: alias bit %0d of another PC lost to a violation", train_load_d1_reg);

  // Set an alias bit only with a training update of its load entry
  reg [ENTRIES-1:0] alias_d1_reg;
  always @(posedge clk) alias_d1_reg <= alias_reg;
  wire [ENTRIES-1:0] alias_rise = alias_reg & ~alias_d1_reg;
  wire [ENTRIES-1:0] load_hot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << train_load_d1_reg;

  assert property (@(posedge clk) disable iff (off)
                   live_d1_reg |-> (alias_rise & ~(load_hot & {ENTRIES{train_d1_reg}})) == 0)
  else $error("mdp table: alias bit set without a violation of its load");

  // Train inside one partition
  assert property (@(posedge clk) disable iff (off)
                   train_valid |-> train_load_index[INDEX_W-1:LOCAL_W] == train_store_index[INDEX_W-1:LOCAL_W])
  else $error("mdp table: training pair spans two partitions");

  // Drop an update to a partition in its flush cycle
  assert property (@(posedge clk) disable iff (off)
                   train_write && flush_valid |-> load_index[INDEX_W-1:LOCAL_W] != flush_part)
  else $error("mdp table: update written into a partition being flushed");

  // Finish a flush in its own cycle
  assert property (@(posedge clk) disable iff (off)
                   live_d1_reg && flush_d1_reg |-> !(|(set_valid_reg & part_mask)) && !(|(alias_reg & part_mask)))
  else $error("mdp table: partition %0d still holds entries after its flush", flush_part_d1_reg);

  // Keep only the update of the clear cycle
  assert property (@(posedge clk) disable iff (off)
                   live_d1_reg && clear_d1_reg |-> valid_count <= 2 && alias_count <= 1)
  else
    $error("mdp table: %0d set and %0d alias entries survived a clear", valid_count, alias_count);

endmodule

bind tky_mdp_table tky_mdp_table_sva #(
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W),
    .PART_W (PART_W),
    .SET_W  (SET_W),
    .TAG_W  (TAG_W),
    .ROW_W  (ROW_W)
) u_tky_mdp_table_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ld_read             (ld_read),
    .ld_row              (ld_row),
    .st_read             (st_read),
    .st_row              (st_row),
    .ld_index            (ld_index),
    .ld_tag              (ld_tag),
    .ld_alias            (ld_alias),
    .ld_set_valid        (ld_set_valid),
    .ld_set              (ld_set),
    .ld_lost             (ld_lost),
    .st_index            (st_index),
    .st_tag              (st_tag),
    .st_set_valid        (st_set_valid),
    .st_set              (st_set),
    .train_valid         (train_valid),
    .train_take          (train_take),
    .train2_valid_reg    (train2_valid_reg),
    .train_write         (train_write),
    .train_load_index    (train_load_index),
    .train_store_index   (train_store_index),
    .load_index          (load_index),
    .train2_load_tag_reg (train2_load_tag_reg),
    .store_index         (store_index),
    .train2_store_tag_reg(train2_store_tag_reg),
    .merged_set          (merged_set),
    .buffer_valid_reg    (buffer_valid_reg),
    .flush_valid         (flush_valid),
    .flush_part          (flush_part),
    .clear               (clear),
    .set_valid_reg       (set_valid_vec),
    .alias_reg           (alias_vec)
);
