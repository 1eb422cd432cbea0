// Write-back buffer checker

`include "tky_lsu_defs.vh"

module tky_wbb_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire [`TKY_WBB_ENTRIES-1:0] valid_reg,
    input wire [`TKY_WBB_ENTRIES-1:0] sent_reg,
    input wire [`TKY_LINE_ADDR_W-1:0] line_reg     [0:`TKY_WBB_ENTRIES-1],
    input wire                        alloc_valid,
    input wire [                 2:0] free_count,
    input wire                        wbreq_valid,
    input wire                        wbreq_take,
    input wire                        ack_valid,
    input wire [  `TKY_WBB_IDX_W-1:0] ack_idx,
    input wire                        snoop_hit,
    input wire                        snoop_shared,
    input wire                        snoop_take,
    input wire [`TKY_WBB_ENTRIES-1:0] snoop_vec_reg
);

  // Check only after a reset, because flops start random
  reg  reset_seen;
  wire checks_on = rst_n & reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // A victim always finds room
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!checks_on) alloc_valid |-> free_count != 3'd0);

  // Sends follow offers and acks follow sends
  a_take :
  assert property (@(posedge clk) disable iff (!checks_on) wbreq_take |-> wbreq_valid);
  a_ack_sent :
  assert property (@(posedge clk) disable iff (!checks_on)
      ack_valid |-> valid_reg[ack_idx] && sent_reg[ack_idx]);

  // One entry per line
  genvar first;
  genvar second;
  generate
    for (first = 0; first < `TKY_WBB_ENTRIES; first = first + 1) begin : g_first
      for (second = first + 1; second < `TKY_WBB_ENTRIES; second = second + 1) begin : g_second
        a_one_line :
        assert property (@(posedge clk) disable iff (!checks_on)
            valid_reg[first] && valid_reg[second] |-> line_reg[first] != line_reg[second]);
      end
    end
  endgenerate

  // A buffered copy answers as dirty or as shared, and a snoop takes at most one entry
  a_snoop_one_state :
  assert property (@(posedge clk) disable iff (!checks_on) !(snoop_hit && snoop_shared));
  a_snoop_one_entry :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(snoop_vec_reg));

  // Reach a snoop of a copy that an earlier snoop shared
  c_shared_snooped :
  cover property (@(posedge clk) disable iff (!checks_on) snoop_shared ##1 snoop_take);

  // Reach a full buffer
  c_full :
  cover property (@(posedge clk) disable iff (!checks_on) &valid_reg);

endmodule

bind tky_wbb tky_wbb_sva u_tky_wbb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid_reg    (valid_reg),
    .sent_reg     (sent_reg),
    .line_reg     (line_reg),
    .alloc_valid  (alloc_valid),
    .free_count   (free_count),
    .wbreq_valid  (wbreq_valid),
    .wbreq_take   (wbreq_take),
    .ack_valid    (ack_valid),
    .ack_idx      (ack_idx),
    .snoop_hit    (snoop_hit),
    .snoop_shared (snoop_shared),
    .snoop_take   (snoop_take),
    .snoop_vec_reg(snoop_vec_reg)
);
