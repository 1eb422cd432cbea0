// L1 data bank checker

`include "tky_lsu_defs.vh"

module tky_l1_data_sva (
    input wire                     clk,
    input wire                     rst_n,
    input wire [              1:0] rd_en,
    input wire [2*`TKY_BANK_W-1:0] rd_bank,
    input wire [ 2*`TKY_SET_W-1:0] rd_set,
    input wire [   `TKY_BANKS-1:0] ctrl_rd_en_banks,
    input wire [   `TKY_BANKS-1:0] wr_en,
    input wire [   `TKY_SET_W-1:0] wr_set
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

  wire [`TKY_BANK_W-1:0] bank0 = rd_bank[0+:`TKY_BANK_W];
  wire [`TKY_BANK_W-1:0] bank1 = rd_bank[`TKY_BANK_W+:`TKY_BANK_W];
  wire [`TKY_SET_W-1:0] set0 = rd_set[0+:`TKY_SET_W];
  wire [`TKY_SET_W-1:0] set1 = rd_set[`TKY_SET_W+:`TKY_SET_W];

  // Enables are always known
  a_enables_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {rd_en, ctrl_rd_en_banks, wr_en}
  ));

  // Two pipes on one bank read one set
  a_shared_bank_same_set :
  assert property (@(posedge clk) disable iff (!checking)
      rd_en[0] && rd_en[1] && (bank0 == bank1) |-> set0 == set1);

  // Loads stay off the control pipe's banks
  a_pipe0_off_ctrl_bank :
  assert property (@(posedge clk) disable iff (!checking) rd_en[0] |-> !ctrl_rd_en_banks[bank0]);
  a_pipe1_off_ctrl_bank :
  assert property (@(posedge clk) disable iff (!checking) rd_en[1] |-> !ctrl_rd_en_banks[bank1]);

  // Loads never read the row being written
  a_pipe0_off_written_row :
  assert property (@(posedge clk) disable iff (!checking) rd_en[0] && wr_en[bank0] |-> set0 != wr_set);
  a_pipe1_off_written_row :
  assert property (@(posedge clk) disable iff (!checking) rd_en[1] && wr_en[bank1] |-> set1 != wr_set);

  // Reach both pipes sharing one bank
  c_shared_bank :
  cover property (@(posedge clk) disable iff (!checking) rd_en[0] && rd_en[1] && (bank0 == bank1));

endmodule

bind tky_l1_data tky_l1_data_sva u_tky_l1_data_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rd_en           (rd_en),
    .rd_bank         (rd_bank),
    .rd_set          (rd_set),
    .ctrl_rd_en_banks(ctrl_rd_en_banks),
    .wr_en           (wr_en),
    .wr_set          (wr_set)
);
