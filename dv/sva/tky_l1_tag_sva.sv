// L1 tag array checker

`include "tky_lsu_defs.vh"

module tky_l1_tag_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire [             2:0] rd_en,
    input wire [3*`TKY_SET_W-1:0] rd_set,
    input wire                    wr_en,
    input wire [  `TKY_SET_W-1:0] wr_set,
    input wire [   `TKY_WAYS-1:0] wr_way_mask
);

  // Check only after the first reset, because inputs are random before it
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n & reset_seen;

  // Load pipes never read the row being written
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_pipe
      a_no_load_read_of_written_row :
      assert property (@(posedge clk) disable iff (!checking)
          rd_en[pipe] && wr_en |-> rd_set[pipe*`TKY_SET_W+:`TKY_SET_W] != wr_set);
    end
  endgenerate

  // A write names at least one known way
  a_wr_way_mask :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> !$isunknown(
      wr_way_mask
  ) && (wr_way_mask != '0));

  // Reach the control pipe reading the row being written
  c_ctrl_read_written_row :
  cover property (@(posedge clk) disable iff (!checking)
      rd_en[2] && wr_en && (rd_set[2*`TKY_SET_W+:`TKY_SET_W] == wr_set));

endmodule

bind tky_l1_tag tky_l1_tag_sva u_tky_l1_tag_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .rd_en      (rd_en),
    .rd_set     (rd_set),
    .wr_en      (wr_en),
    .wr_set     (wr_set),
    .wr_way_mask(wr_way_mask)
);
