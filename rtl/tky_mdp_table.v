// Store-set and alias tables

`include "tky_lsu_defs.vh"

module tky_mdp_table #(
    parameter ENTRIES = `TKY_MDP_ENTRIES,
    parameter INDEX_W = `TKY_MDP_IDX_W,
    parameter PART_W  = `TKY_TID_W + `TKY_CTX_W,
    parameter SET_W   = 5,
    parameter TAG_W   = 8,
    parameter ROW_W   = INDEX_W - `TKY_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // Dispatch reads, two loads and one store
    input wire [        1:0] ld_read,
    input wire [2*ROW_W-1:0] ld_row,
    input wire               st_read,
    input wire [  ROW_W-1:0] st_row,

    // Lookups of last cycle's reads
    input  wire [2*INDEX_W-1:0] ld_index,
    input  wire [  2*TAG_W-1:0] ld_tag,
    output wire [          1:0] ld_lost,
    output wire [          1:0] ld_alias,
    output wire [          1:0] ld_set_valid,
    output wire [  2*SET_W-1:0] ld_set,
    input  wire [  INDEX_W-1:0] st_index,
    input  wire [    TAG_W-1:0] st_tag,
    output wire                 st_set_valid,
    output wire [    SET_W-1:0] st_set,

    // Training, read in this cycle and merged in the next
    input wire               train_valid,
    input wire [INDEX_W-1:0] train_load_index,
    input wire [  TAG_W-1:0] train_load_tag,
    input wire [INDEX_W-1:0] train_store_index,
    input wire [  TAG_W-1:0] train_store_tag,
    input wire               train_load_trained,
    input wire               train_load_epoch,

    // Partition flush and interval clear
    input wire              flush_valid,
    input wire [PART_W-1:0] flush_part,
    input wire              clear,

    // Entry bits, and the update merged in this cycle
    input  wire [ENTRIES-1:0] set_valid_vec,
    input  wire [ENTRIES-1:0] alias_vec,
    input  wire [ENTRIES-1:0] epoch_vec,
    output reg                train2_valid_reg,
    output reg  [INDEX_W-1:0] train2_load_index_reg,
    output reg  [INDEX_W-1:0] train2_store_index_reg,
    output reg  [  TAG_W-1:0] train2_load_tag_reg,
    output reg  [  TAG_W-1:0] train2_store_tag_reg,
    output wire               train2_load_owner,
    output wire               train2_load_sticky,
    output wire               train2_load_fresh
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam PARTS = 1 << PART_W;
  localparam SLOTS = 1 << `TKY_CTX_W;
  localparam ROWS = 1 << ROW_W;
  localparam FIELD_W = SET_W + TAG_W;
  localparam SET_ROW_W = SLOTS * FIELD_W;
  localparam ALIAS_ROW_W = SLOTS * TAG_W;
  localparam PORTS = 5;
  localparam TRAIN_LOAD = 3;
  localparam TRAIN_STORE = 4;
  localparam TID_LSB = LOCAL_W + `TKY_CTX_W;

  // Write buffer, drained one row per cycle from entry 0. A store-set field holds the set number
  // above the PC tag, as in the RAM row.
  reg [1:0] buffer_valid_reg;
  reg [INDEX_W-1:0] buffer_index_reg[0:1];
  reg [FIELD_W-1:0] buffer_field_reg[0:1];
  reg [1:0] buffer_alias_write_reg;
  reg [TAG_W-1:0] buffer_alias_tag_reg[0:1];

  // Row written in the last cycle, which a read in that cycle missed
  reg written_valid_reg;
  reg [INDEX_W-1:0] written_index_reg;
  reg [FIELD_W-1:0] written_field_reg;
  reg written_alias_write_reg;
  reg [TAG_W-1:0] written_alias_tag_reg;

  // Drop the slot bits of an index to form its row
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ROW_W-1:0] row_of;
    input [INDEX_W-1:0] index;
    begin
      row_of = {index[INDEX_W-1:TID_LSB], index[LOCAL_W-1:0]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  wire [ROW_W-1:0] write_row = row_of(buffer_index_reg[0]);

  // Take both load read ports for an accepted training update
  wire train_take = train_valid && !train2_valid_reg;
  reg [1:0] lost_reg;

  always @(posedge clk) begin : update_lost
    if (!rst_n) lost_reg <= 2'b00;
    else lost_reg <= ld_read & {2{train_take}};
  end

  assign ld_lost = lost_reg;

  // Table RAMs, one copy per read port
  wire [      ROW_W-1:0] set_read_row  [0:2];
  wire [            2:0] set_read_en;
  wire [  SET_ROW_W-1:0] set_row_data  [0:2];
  wire [      ROW_W-1:0] alias_read_row[0:1];
  wire [            1:0] alias_read_en;
  wire [ALIAS_ROW_W-1:0] alias_row_data[0:1];

  assign set_read_en[0] = ld_read[0] || train_take;
  assign set_read_row[0] = train_take ? row_of(train_load_index) : ld_row[0+:ROW_W];
  assign set_read_en[1] = ld_read[1] || train_take;
  assign set_read_row[1] = train_take ? row_of(train_store_index) : ld_row[ROW_W+:ROW_W];
  assign set_read_en[2] = st_read;
  assign set_read_row[2] = st_row;
  assign alias_read_en[0] = set_read_en[0];
  assign alias_read_row[0] = set_read_row[0];
  assign alias_read_en[1] = ld_read[1] && !train_take;
  assign alias_read_row[1] = ld_row[ROW_W+:ROW_W];

  // Write the head of the buffer into the slot's field of every copy
  wire [`TKY_CTX_W-1:0] write_slot = buffer_index_reg[0][LOCAL_W+:`TKY_CTX_W];
  wire [  SET_ROW_W-1:0] set_write_mask = {{(SET_ROW_W - FIELD_W) {1'b0}}, {FIELD_W{1'b1}}} <<
      (write_slot * FIELD_W);
  wire [ALIAS_ROW_W-1:0] alias_write_mask = {{(ALIAS_ROW_W - TAG_W) {1'b0}}, {TAG_W{1'b1}}} <<
      (write_slot * TAG_W);
  wire [SET_ROW_W-1:0] set_write_data = {SLOTS{buffer_field_reg[0]}};
  wire [ALIAS_ROW_W-1:0] alias_write_data = {SLOTS{buffer_alias_tag_reg[0]}};

  genvar g;
  generate
    for (g = 0; g < 3; g = g + 1) begin : g_set_ram
      tky_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(SET_ROW_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (set_read_en[g]),
          .rd_addr(set_read_row[g]),
          .rd_data(set_row_data[g]),
          .wr_en  (buffer_valid_reg[0]),
          .wr_addr(write_row),
          .wr_mask(set_write_mask),
          .wr_data(set_write_data)
      );
    end

    for (g = 0; g < 2; g = g + 1) begin : g_alias_ram
      tky_ram_1r1w #(
          .DEPTH(ROWS),
          .WIDTH(ALIAS_ROW_W)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (alias_read_en[g]),
          .rd_addr(alias_read_row[g]),
          .rd_data(alias_row_data[g]),
          .wr_en  (buffer_valid_reg[0] && buffer_alias_write_reg[0]),
          .wr_addr(write_row),
          .wr_mask(alias_write_mask),
          .wr_data(alias_write_data)
      );
    end
  endgenerate

  // Index of each read port in the cycle its data returns
  wire [INDEX_W-1:0] port_index[0:PORTS-1];

  assign port_index[0] = ld_index[0+:INDEX_W];
  assign port_index[1] = ld_index[INDEX_W+:INDEX_W];
  assign port_index[2] = st_index;
  assign port_index[TRAIN_LOAD] = train2_load_index_reg;
  assign port_index[TRAIN_STORE] = train2_store_index_reg;

  // Pick each port's field, newest first: write buffer, last write, then the RAM row
  wire [SET_W-1:0] port_set      [0:PORTS-1];
  wire [TAG_W-1:0] port_set_tag  [0:PORTS-1];
  wire [TAG_W-1:0] port_alias_tag[0:PORTS-1];

  generate
    for (g = 0; g < PORTS; g = g + 1) begin : g_port
      localparam SET_COPY = (g == TRAIN_LOAD) ? 0 : (g == TRAIN_STORE) ? 1 : g;
      localparam ALIAS_COPY = (g == 1) ? 1 : 0;

      wire [INDEX_W-1:0] index = port_index[g];
      wire [`TKY_CTX_W-1:0] slot = index[LOCAL_W+:`TKY_CTX_W];
      wire [FIELD_W-1:0] ram_field = set_row_data[SET_COPY][slot*FIELD_W+:FIELD_W];
      wire [TAG_W-1:0] ram_alias_tag = alias_row_data[ALIAS_COPY][slot*TAG_W+:TAG_W];
      wire hit_buffer0 = buffer_valid_reg[0] && buffer_index_reg[0] == index;
      wire hit_buffer1 = buffer_valid_reg[1] && buffer_index_reg[1] == index;
      wire hit_written = written_valid_reg && written_index_reg == index;

      wire [FIELD_W-1:0] field = hit_buffer1 ? buffer_field_reg[1] :
          hit_buffer0 ? buffer_field_reg[0] : hit_written ? written_field_reg : ram_field;

      assign port_set[g] = field[TAG_W+:SET_W];
      assign port_set_tag[g] = field[0+:TAG_W];
      assign port_alias_tag[g] = (hit_buffer1 && buffer_alias_write_reg[1]) ? buffer_alias_tag_reg[1] :
          (hit_buffer0 && buffer_alias_write_reg[0]) ? buffer_alias_tag_reg[0] :
          (hit_written && written_alias_write_reg) ? written_alias_tag_reg : ram_alias_tag;
    end
  endgenerate

  // Read the dispatch lookups, where an entry of another PC reads as empty and a lost read as neither
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_ld
      wire [INDEX_W-1:0] index = port_index[g];
      wire [  TAG_W-1:0] tag = ld_tag[g*TAG_W+:TAG_W];

      assign ld_alias[g] = !lost_reg[g] && alias_vec[index] && port_alias_tag[g] == tag;
      assign ld_set_valid[g] = !lost_reg[g] && set_valid_vec[index] && port_set_tag[g] == tag;
      assign ld_set[g*SET_W+:SET_W] = port_set[g];
    end
  endgenerate

  assign st_set_valid = set_valid_vec[st_index] && port_set_tag[2] == st_tag;
  assign st_set = port_set[2];

  // Next new set number of each partition
  reg [SET_W-1:0] next_set_reg[0:PARTS-1];

  // Merge the load and the store into the lower of their sets, or open the partition's next set. A
  // merge in the clear cycle finds both entries empty, as after the clear.
  wire [INDEX_W-1:0] load_index = train2_load_index_reg;
  wire [INDEX_W-1:0] store_index = train2_store_index_reg;
  wire [PART_W-1:0] load_part = load_index[INDEX_W-1:LOCAL_W];
  wire load_valid = !clear && set_valid_vec[load_index] && port_set_tag[TRAIN_LOAD] == train2_load_tag_reg;
  wire store_valid = !clear && set_valid_vec[store_index] && port_set_tag[TRAIN_STORE] == train2_store_tag_reg;
  wire [SET_W-1:0] load_set = port_set[TRAIN_LOAD];
  wire [SET_W-1:0] store_set = port_set[TRAIN_STORE];
  reg [SET_W-1:0] merged_set;

  always @* begin : merge_sets
    if (load_valid && store_valid) merged_set = (load_set < store_set) ? load_set : store_set;
    else if (load_valid) merged_set = load_set;
    else if (store_valid) merged_set = store_set;
    else merged_set = next_set_reg[load_part];
  end

  // Let the violating load take the alias entry over, unless another PC's alias bit holds it
  wire load_alias = alias_vec[load_index];
  wire load_owner = port_alias_tag[TRAIN_LOAD] == train2_load_tag_reg;

  assign train2_load_owner  = load_owner;

  // Find a load whose own alias bit was set before this violation. The receiver drops it in a
  // clear cycle, which keeps clear_interval off this output.
  assign train2_load_sticky = load_alias && load_owner;

  // Find a violation of an instance looked up with its own set entry in the entry's current epoch
  reg train2_trained_reg;
  reg train2_epoch_reg;

  assign train2_load_fresh = train2_trained_reg && train2_epoch_reg == epoch_vec[load_index];

  // Drop an update that lands on a partition being flushed
  wire train_write = train2_valid_reg && !(flush_valid && load_part == flush_part);
  wire same_entry = load_index == store_index;

  // Hand out set numbers in turn, so that a number comes back only after 32 new sets
  always @(posedge clk) begin : update_next_set
    integer p;

    if (!rst_n) begin
      for (p = 0; p < PARTS; p = p + 1) next_set_reg[p] <= {SET_W{1'b0}};
    end else if (train_write && !load_valid && !store_valid) begin
      next_set_reg[load_part] <= next_set_reg[load_part] + 1'b1;
    end
  end

  // Accept one training update every other cycle, because each one writes two rows
  always @(posedge clk) begin : update_train
    if (!rst_n) train2_valid_reg <= 1'b0;
    else train2_valid_reg <= train_take;
    train2_load_index_reg <= train_load_index;
    train2_load_tag_reg <= train_load_tag;
    train2_store_index_reg <= train_store_index;
    train2_store_tag_reg <= train_store_tag;
    train2_trained_reg <= train_load_trained;
    train2_epoch_reg <= train_load_epoch;
  end

  // Queue the load's row, then the store's, and write one per cycle
  always @(posedge clk) begin : update_buffer
    if (!rst_n) begin
      buffer_valid_reg <= 2'b00;
    end else if (train_write) begin
      buffer_valid_reg <= {!same_entry, 1'b1};
    end else begin
      buffer_valid_reg <= {1'b0, buffer_valid_reg[1]};
    end
  end

  // A store and load of one entry leave the store's set tag, as two writes in order would
  always @(posedge clk) begin : update_buffer_data
    if (train_write) begin
      buffer_index_reg[0] <= load_index;
      buffer_field_reg[0] <= {merged_set, same_entry ? train2_store_tag_reg : train2_load_tag_reg};
      buffer_alias_write_reg[0] <= !load_alias || load_owner || clear;
      buffer_alias_tag_reg[0] <= train2_load_tag_reg;
      buffer_index_reg[1] <= store_index;
      buffer_field_reg[1] <= {merged_set, train2_store_tag_reg};
      buffer_alias_write_reg[1] <= 1'b0;
      buffer_alias_tag_reg[1] <= train2_store_tag_reg;
    end else begin
      buffer_index_reg[0] <= buffer_index_reg[1];
      buffer_field_reg[0] <= buffer_field_reg[1];
      buffer_alias_write_reg[0] <= buffer_alias_write_reg[1];
      buffer_alias_tag_reg[0] <= buffer_alias_tag_reg[1];
    end
  end

  // Keep the row written this cycle for the reads that missed it
  always @(posedge clk) begin : update_written
    if (!rst_n) written_valid_reg <= 1'b0;
    else written_valid_reg <= buffer_valid_reg[0];
    written_index_reg <= buffer_index_reg[0];
    written_field_reg <= buffer_field_reg[0];
    written_alias_write_reg <= buffer_alias_write_reg[0];
    written_alias_tag_reg <= buffer_alias_tag_reg[0];
  end

endmodule
