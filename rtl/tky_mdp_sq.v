// Store-set tags of SQ entries

`include "tky_lsu_defs.vh"

module tky_mdp_sq #(
    parameter SQ_DEPTH = 48,
    parameter TAG_W    = 8
) (
    input wire clk,
    input wire rst_n,

    // Tag write at every SQ dispatch, live only for a store with a set
    input wire                      tag_valid,
    input wire                      tag_live,
    input wire [ `TKY_SQ_IDX_W-1:0] tag_sq_idx,
    input wire [         TAG_W-1:0] tag,
    input wire [`TKY_MDP_SEQ_W-1:0] tag_seq,

    // Store address resolution and entry release
    input wire                     srch_valid,
    input wire [`TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input wire [     SQ_DEPTH-1:0] sq_release,

    // Live stores of a set at the load's distance or further back, one port per load slot
    input  wire [          2*TAG_W-1:0] look_tag,
    input  wire [ 2*`TKY_MDP_SEQ_W-1:0] look_count,
    input  wire [2*`TKY_MDP_DIST_W-1:0] look_dist,
    output reg  [       2*SQ_DEPTH-1:0] look_mask,

    // Set and sequence number of one entry for each load pipe, registered
    input  wire [                 1:0] read_valid,
    input  wire [ 2*`TKY_SQ_IDX_W-1:0] read_sq_idx,
    output reg  [                 1:0] read_member,
    output reg  [         2*TAG_W-1:0] read_tag,
    output reg  [2*`TKY_MDP_SEQ_W-1:0] read_seq
);

  localparam SEQ_W = `TKY_MDP_SEQ_W;
  localparam DIST_W = `TKY_MDP_DIST_W;

  reg                     srch_valid_reg;
  reg [`TKY_SQ_IDX_W-1:0] srch_sq_idx_reg;
  reg [     SQ_DEPTH-1:0] live_reg;
  reg [     SQ_DEPTH-1:0] live_next;
  reg [     SQ_DEPTH-1:0] member_reg;
  reg [        TAG_W-1:0] tag_reg         [0:SQ_DEPTH-1];
  reg [        SEQ_W-1:0] seq_reg         [0:SQ_DEPTH-1];
  reg [     SQ_DEPTH-1:0] resolved;
  reg [     SQ_DEPTH-1:0] written;

  // Register the resolving store. A store that resolves in the cycle of a lookup stays in that
  // lookup's mask, because the load queue drops it from the wait a cycle later by itself, and
  // this keeps the search port off the mask path.
  always @(posedge clk) begin : update_search
    if (!rst_n) srch_valid_reg <= 1'b0;
    else srch_valid_reg <= srch_valid;
    srch_sq_idx_reg <= srch_sq_idx;
  end

  // Decode writes and clears
  always @* begin : decode_entries
    integer i;

    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      resolved[i] = srch_valid_reg && srch_sq_idx_reg == i[`TKY_SQ_IDX_W-1:0];
      written[i]  = tag_valid && tag_sq_idx == i[`TKY_SQ_IDX_W-1:0];
    end
    live_next = ((live_reg & ~written) | (written & {SQ_DEPTH{tag_live}})) & ~resolved & ~sq_release;
  end

  // Compare tags of stores still live after last cycle's resolutions, and their distance back from
  // the load, where a recorded distance of zero means unknown
  always @* begin : match_sets
    integer i;
    integer k;
    reg [SEQ_W-1:0] distance;
    reg [DIST_W-1:0] recorded;

    for (k = 0; k < 2; k = k + 1) begin
      recorded = look_dist[k*DIST_W+:DIST_W];
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        distance = look_count[k*SEQ_W+:SEQ_W] - seq_reg[i];
        look_mask[k*SQ_DEPTH+i] = live_reg[i] && !resolved[i] &&
            (tag_reg[i] == look_tag[k*TAG_W+:TAG_W]) &&
            (recorded == {DIST_W{1'b0}} || distance >= {{(SEQ_W - DIST_W) {1'b0}}, recorded});
      end
    end
  end

  always @(posedge clk) begin : update_live
    if (!rst_n) begin
      live_reg   <= {SQ_DEPTH{1'b0}};
      member_reg <= {SQ_DEPTH{1'b0}};
    end else begin
      live_reg   <= live_next;
      member_reg <= (member_reg & ~written) | (written & {SQ_DEPTH{tag_live}});
    end
  end

  always @(posedge clk) begin : update_tags
    integer i;

    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (written[i]) begin
        tag_reg[i] <= tag;
        seq_reg[i] <= tag_seq;
      end
    end
  end

  // Read an entry for the distance of a forward or a partial overlap
  reg [        1:0] read_member_next;
  reg [2*TAG_W-1:0] read_tag_next;
  reg [2*SEQ_W-1:0] read_seq_next;

  always @* begin : read_entries
    integer i;
    integer k;

    read_member_next = 2'b00;
    read_tag_next = {(2 * TAG_W) {1'b0}};
    read_seq_next = {(2 * SEQ_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (read_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == i[`TKY_SQ_IDX_W-1:0]) begin
          read_member_next[k] = read_valid[k] && member_reg[i];
          read_tag_next[k*TAG_W+:TAG_W] = tag_reg[i];
          read_seq_next[k*SEQ_W+:SEQ_W] = seq_reg[i];
        end
      end
    end
  end

  always @(posedge clk) begin : update_read
    if (!rst_n) read_member <= 2'b00;
    else read_member <= read_member_next;
    read_tag <= read_tag_next;
    read_seq <= read_seq_next;
  end

endmodule
