// Store-set tags of SQ entries

`include "tky_lsu_defs.vh"

module tky_mdp_sq #(
    parameter SQ_DEPTH = 48,
    parameter TAG_W    = 6
) (
    input wire clk,
    input wire rst_n,

    // Tag write at every SQ dispatch, live only for a store with a set
    input wire                     tag_valid,
    input wire                     tag_live,
    input wire [`TKY_SQ_IDX_W-1:0] tag_sq_idx,
    input wire [        TAG_W-1:0] tag,

    // Store address resolution and entry release
    input wire                     srch_valid,
    input wire [`TKY_SQ_IDX_W-1:0] srch_sq_idx,
    input wire [     SQ_DEPTH-1:0] sq_release,

    // Live stores of a set, one port per load slot
    input  wire [   2*TAG_W-1:0] look_tag,
    output wire [2*SQ_DEPTH-1:0] look_mask
);

  reg                     srch_valid_reg;
  reg [`TKY_SQ_IDX_W-1:0] srch_sq_idx_reg;
  reg [     SQ_DEPTH-1:0] live_reg;
  reg [     SQ_DEPTH-1:0] live_next;
  reg [        TAG_W-1:0] tag_reg         [0:SQ_DEPTH-1];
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

  // Compare tags of stores still live after last cycle's resolutions
  reg [2*SQ_DEPTH-1:0] mask;
  always @* begin : match_sets
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        mask[k*SQ_DEPTH+i] = live_reg[i] && !resolved[i] && (tag_reg[i] == look_tag[k*TAG_W+:TAG_W]);
      end
    end
  end

  always @(posedge clk) begin : update_live
    if (!rst_n) live_reg <= {SQ_DEPTH{1'b0}};
    else live_reg <= live_next;
  end

  always @(posedge clk) begin : update_tags
    integer i;

    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (written[i]) tag_reg[i] <= tag;
    end
  end

  assign look_mask = mask;

endmodule
