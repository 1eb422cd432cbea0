// L1 tag array

`include "tky_lsu_defs.vh"

module tky_l1_tag (
    input wire clk,
    input wire rst_n,

    // Read ports: load pipe 0, load pipe 1, control pipe
    input  wire [                    2:0] rd_en,
    input  wire [       3*`TKY_SET_W-1:0] rd_set,
    output wire [3*`TKY_ROW_TAG_BITS-1:0] rd_tags,

    // Write port, all three copies
    input wire                  wr_en,
    input wire [`TKY_SET_W-1:0] wr_set,
    input wire [ `TKY_WAYS-1:0] wr_way_mask,
    input wire [`TKY_TAG_W-1:0] wr_tag
);

  localparam COPIES = 3;

  wire [`TKY_ROW_TAG_BITS-1:0] row_mask;
  wire [`TKY_ROW_TAG_BITS-1:0] row_data;

  // Spread the way mask and tag over the row
  genvar way;
  generate
    for (way = 0; way < `TKY_WAYS; way = way + 1) begin : g_way
      assign row_mask[way*`TKY_TAG_W+:`TKY_TAG_W] = {`TKY_TAG_W{wr_way_mask[way]}};
      assign row_data[way*`TKY_TAG_W+:`TKY_TAG_W] = wr_tag;
    end
  endgenerate

  // One copy per reader
  genvar copy;
  generate
    for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
      tky_ram_1r1w #(
          .DEPTH(`TKY_SETS),
          .WIDTH(`TKY_ROW_TAG_BITS)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (rd_en[copy]),
          .rd_addr(rd_set[copy*`TKY_SET_W+:`TKY_SET_W]),
          .rd_data(rd_tags[copy*`TKY_ROW_TAG_BITS+:`TKY_ROW_TAG_BITS]),
          .wr_en  (wr_en),
          .wr_addr(wr_set),
          .wr_mask(row_mask),
          .wr_data(row_data)
      );
    end
  endgenerate

endmodule
