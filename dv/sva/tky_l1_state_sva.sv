// L1 MESI and PLRU checker

`include "tky_lsu_defs.vh"

module tky_l1_state_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    mesi_wr_en,
    input wire [  `TKY_SET_W-1:0] mesi_wr_set,
    input wire [  `TKY_WAY_W-1:0] mesi_wr_way,
    input wire [ `TKY_MESI_W-1:0] mesi_wr_state,
    input wire [             1:0] ld_touch_valid,
    input wire [2*`TKY_SET_W-1:0] ld_touch_set,
    input wire [2*`TKY_WAY_W-1:0] ld_touch_way,
    input wire                    ctrl_touch_valid,
    input wire [  `TKY_SET_W-1:0] ctrl_touch_set,
    input wire [  `TKY_WAY_W-1:0] ctrl_touch_way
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

  // Enables are always known
  a_enables_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(
      {mesi_wr_en, ld_touch_valid, ctrl_touch_valid}
  ));

  // A MESI write is fully known
  a_mesi_wr_known :
  assert property (@(posedge clk) disable iff (!checking) mesi_wr_en |-> !$isunknown(
      {mesi_wr_set, mesi_wr_way, mesi_wr_state}
  ));

  // Touches name a known set and way
  a_ld_touch0_known :
  assert property (@(posedge clk) disable iff (!checking) ld_touch_valid[0] |-> !$isunknown(
      {ld_touch_set[0+:`TKY_SET_W], ld_touch_way[0+:`TKY_WAY_W]}
  ));
  a_ld_touch1_known :
  assert property (@(posedge clk) disable iff (!checking) ld_touch_valid[1] |-> !$isunknown(
      {ld_touch_set[`TKY_SET_W+:`TKY_SET_W], ld_touch_way[`TKY_WAY_W+:`TKY_WAY_W]}
  ));
  a_ctrl_touch_known :
  assert property (@(posedge clk) disable iff (!checking) ctrl_touch_valid |-> !$isunknown(
      {ctrl_touch_set, ctrl_touch_way}
  ));

  // Reach a load touch and a fill touch on one set
  c_touch_same_set :
  cover property (@(posedge clk) disable iff (!checking)
      ld_touch_valid[0] && ctrl_touch_valid && (ld_touch_set[0+:`TKY_SET_W] == ctrl_touch_set));

endmodule

bind tky_l1_state tky_l1_state_sva u_tky_l1_state_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .mesi_wr_en      (mesi_wr_en),
    .mesi_wr_set     (mesi_wr_set),
    .mesi_wr_way     (mesi_wr_way),
    .mesi_wr_state   (mesi_wr_state),
    .ld_touch_valid  (ld_touch_valid),
    .ld_touch_set    (ld_touch_set),
    .ld_touch_way    (ld_touch_way),
    .ctrl_touch_valid(ctrl_touch_valid),
    .ctrl_touch_set  (ctrl_touch_set),
    .ctrl_touch_way  (ctrl_touch_way)
);
