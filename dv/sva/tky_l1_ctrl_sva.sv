// Cache control pipe checker

`include "tky_lsu_defs.vh"

module tky_l1_ctrl_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        grant_valid,
    input wire [      `TKY_COP_W-1:0] grant_op,
    input wire [      `TKY_SET_W-1:0] grant_set,
    input wire [                 2:0] stage_valid_reg,
    input wire [                 2:0] stage_drain,
    input wire [    3*`TKY_SET_W-1:0] stage_set,
    input wire                        fill_take,
    input wire                        snoop_take,
    input wire                        evict_take,
    input wire [`TKY_MAX_THREADS-1:0] drain_take,
    input wire                        atom_take,
    input wire                        atom_write,
    input wire                        tag_wr_en,
    input wire [      `TKY_SET_W-1:0] tag_wr_set,
    input wire [      `TKY_BANKS-1:0] data_wr_en,
    input wire [      `TKY_SET_W-1:0] data_wr_set,
    input wire                        mesi_wr_en,
    input wire [      `TKY_SET_W-1:0] mesi_wr_set,
    input wire [     `TKY_MESI_W-1:0] mesi_wr_state,
    input wire [      `TKY_BANKS-1:0] data_rd_en_banks,
    input wire [      `TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                        ctrl_set_wr_next_valid,
    input wire [      `TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [      `TKY_BANKS-1:0] ctrl_set_wr_next_banks,
    input wire                        drain_done_valid,
    input wire                        drain_retry_valid,
    input wire                        c1_is_evict,
    input wire [       `TKY_WAYS-1:0] resv_ways,
    input wire [       `TKY_WAYS-1:0] lock_ways,
    input wire                        c2_is_evict,
    input wire                        c2_victim_ok,
    input wire [     `TKY_MESI_W-1:0] c2_victim_state,
    input wire                        c2_evict_go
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

  wire writes = tag_wr_en | (|data_wr_en) | mesi_wr_en;

  // One op enters per cycle
  a_one_take :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0(
      {fill_take, snoop_take, evict_take, drain_take, atom_take}
  ));
  a_grant_take :
  assert property (@(posedge clk) disable iff (!checks_on)
      grant_valid == (fill_take | snoop_take | evict_take | (|drain_take) | atom_take));

  // Set interlock: fills, snoops and evictions wait for every op to the set
  genvar stage;
  generate
    for (stage = 0; stage < 3; stage = stage + 1) begin : g_stage
      a_interlock :
      assert property (@(posedge clk) disable iff (!checks_on)
          grant_valid && (grant_op != `TKY_COP_DRAIN) && stage_valid_reg[stage]
          |-> stage_set[stage*`TKY_SET_W+:`TKY_SET_W] != grant_set);
      a_drain_interlock :
      assert property (@(posedge clk) disable iff (!checks_on)
          grant_valid && (grant_op == `TKY_COP_DRAIN) && stage_valid_reg[stage] && !stage_drain[stage]
          |-> stage_set[stage*`TKY_SET_W+:`TKY_SET_W] != grant_set);
    end
  endgenerate

  // Every array write was published the cycle before
  a_write_published :
  assert property (@(posedge clk) disable iff (!checks_on) writes |-> $past(
      ctrl_set_wr_next_valid
  ) && ($past(
      ctrl_set_wr_next_set
  ) == mesi_wr_set));
  a_write_one_set :
  assert property (@(posedge clk) disable iff (!checks_on)
      writes |-> (tag_wr_set == mesi_wr_set) && (data_wr_set == mesi_wr_set));
  a_publish_written :
  assert property (@(posedge clk) disable iff (!checks_on) ctrl_set_wr_next_valid |=> writes);

  // Cover every written bank, and all banks unless a drain or atomic only turns E into M
  a_banks_published :
  assert property (@(posedge clk) disable iff (!checks_on) (data_wr_en & ~$past(
      ctrl_set_wr_next_banks
  )) == {`TKY_BANKS{1'b0}});
  a_banks_all :
  assert property (@(posedge clk) disable iff (!checks_on)
      tag_wr_en || (mesi_wr_en && !((drain_done_valid || atom_write) && (mesi_wr_state == `TKY_MESI_M)))
      |-> $past(
      ctrl_set_wr_next_banks
  ) == {`TKY_BANKS{1'b1}});
  a_banks_quiet :
  assert property (@(posedge clk) disable iff (!checks_on)
      !ctrl_set_wr_next_valid |-> ctrl_set_wr_next_banks == {`TKY_BANKS{1'b0}});

  // Every bank read was published the cycle before
  a_read_published :
  assert property (@(posedge clk) disable iff (!checks_on) data_rd_en_banks == $past(
      ctrl_bank_busy_next
  ));

  // A drain is written or retried, never both
  a_drain_result :
  assert property (@(posedge clk) disable iff (!checks_on) !(drain_done_valid && drain_retry_valid));

  // Every eviction has a way that no fill has reserved, because a miss to a set with no way left
  // answers FULL. The LR or AMO lock is not counted there, so an eviction finds no way only while
  // the lock holds the one way left, and it waits for the lock.
  a_evict_unreserved_way :
  assert property (@(posedge clk) disable iff (!checks_on) c1_is_evict |-> ~resv_ways != {`TKY_WAYS{1'b0}});
  a_evict_finds_way :
  assert property (@(posedge clk) disable iff (!checks_on) c2_is_evict && !c2_victim_ok |-> $past(
      (lock_ways & ~resv_ways) != {`TKY_WAYS{1'b0}}
  ));
  c_evict_waits_lock :
  cover property (@(posedge clk) disable iff (!checks_on) c2_is_evict && !c2_victim_ok);

  // A chosen clean victim never waits for a buffer entry
  a_clean_victim_goes :
  assert property (@(posedge clk) disable iff (!checks_on)
      c2_is_evict && c2_victim_ok && (c2_victim_state != `TKY_MESI_M) |-> c2_evict_go);

  // Reach back-to-back ops to one set
  c_fill_after_drain :
  cover property (@(posedge clk) disable iff (!checks_on)
      grant_valid && (grant_op == `TKY_COP_FILL) && stage_valid_reg[2] && stage_drain[2]
      && (stage_set[2*`TKY_SET_W+:`TKY_SET_W] == grant_set));

endmodule

bind tky_l1_ctrl tky_l1_ctrl_sva u_tky_l1_ctrl_sva (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .grant_valid           (grant_valid),
    .grant_op              (grant_op),
    .grant_set             (tag_rd_set),
    .stage_valid_reg       (stage_valid_reg),
    .stage_drain           (stage_drain),
    .stage_set             (stage_set),
    .fill_take             (fill_take),
    .snoop_take            (snoop_take),
    .evict_take            (evict_take),
    .drain_take            (drain_take),
    .atom_take             (atom_take),
    .atom_write            (c3_atom_write_reg),
    .tag_wr_en             (tag_wr_en),
    .tag_wr_set            (tag_wr_set),
    .data_wr_en            (data_wr_en),
    .data_wr_set           (data_wr_set),
    .mesi_wr_en            (mesi_wr_en),
    .mesi_wr_set           (mesi_wr_set),
    .mesi_wr_state         (mesi_wr_state),
    .data_rd_en_banks      (data_rd_en_banks),
    .ctrl_bank_busy_next   (ctrl_bank_busy_next),
    .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
    .ctrl_set_wr_next_set  (ctrl_set_wr_next_set),
    .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
    .drain_done_valid      (drain_done_valid),
    .drain_retry_valid     (drain_retry_valid),
    .c1_is_evict           (c1_is_evict),
    .resv_ways             (resv_ways),
    .lock_ways             (lock_ways),
    .c2_is_evict           (c2_is_evict),
    .c2_victim_ok          (c2_victim_ok_reg),
    .c2_victim_state       (c2_victim_state_reg),
    .c2_evict_go           (c2_evict_go)
);
