// Store pipe checker

`include "tky_lsu_defs.vh"

module tky_st_pipe_sva (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_sta_valid,
    input wire                                   s_sta_ready,
    input wire [              `TKY_SQ_IDX_W-1:0] s_sta_sq_idx,
    input wire [                  `TKY_XLEN-1:0] s_sta_base,
    input wire [              `TKY_OFFSET_W-1:0] s_sta_offset,
    input wire                                   take_sta,
    input wire [                 `TKY_TID_W-1:0] look_tid,
    input wire [                 `TKY_ROB_W-1:0] look_rob,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,
    input wire                                   rpl_valid,
    input wire                                   rpl_take,
    input wire                                   s1_valid_reg,
    input wire                                   s1_two_reg,
    input wire                                   s1_high_reg,
    input wire                                   aw_valid,
    input wire                                   aw_miss,
    input wire [               `TKY_FAULT_W-1:0] aw_fault,
    input wire                                   miss_valid,
    input wire                                   srch_valid,
    input wire                                   ww_valid,
    input wire                                   ww_full,
    input wire                                   ww_done,
    input wire [            `TKY_WALK_IDX_W-1:0] ww_walk_id,
    input wire                                   walk_done_valid,
    input wire [            `TKY_WALK_IDX_W-1:0] walk_done_id
);

  // Arm the checks once reset has been applied, so random start-up values are not checked
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Ready is low in reset
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !s_sta_ready);

  // The core holds an address until it is taken, unless a flush removes its store
  wire [`TKY_ROB_W-1:0] offer_flush_rob = s_flush_rob[look_tid*`TKY_ROB_W+:`TKY_ROB_W];
  wire offer_flushed = s_flush_valid[look_tid] && !(|((look_rob - offer_flush_rob) & 8'h80));

  a_sta_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (s_sta_valid && !s_sta_ready && !offer_flushed) |=>
          (s_sta_valid && $stable(
      s_sta_sq_idx
  ) && $stable(
      s_sta_base
  ) && $stable(
      s_sta_offset
  )));

  // A split store holds the pipe for a second cycle
  a_split_stall :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (s1_valid_reg && s1_two_reg && !s1_high_reg) |-> !s_sta_ready && !rpl_take);

  // Replays go ahead of new addresses
  a_rpl_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rpl_valid |-> !take_sta);

  // A miss request comes with its address write, the search only with a good address
  a_miss_with_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      miss_valid |-> (aw_valid && aw_miss && (aw_fault == `TKY_FAULT_NONE)));
  a_srch_clean :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      srch_valid |-> (aw_valid && !aw_miss && (aw_fault == `TKY_FAULT_NONE)));

  // The walk result follows its miss
  a_ww_after_miss :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ww_valid |-> $past(
      miss_valid
  ));

  // An accepted miss is done only by its slot's answer in S3, because an earlier answer of the
  // slot belongs to the walk that the slot held before
  a_ww_own_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (ww_valid && !ww_full && ww_done) |-> (walk_done_valid && (walk_done_id == ww_walk_id)));

  // Reach a split store
  c_split :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) s1_valid_reg && s1_two_reg && s1_high_reg);

endmodule

bind tky_st_pipe tky_st_pipe_sva u_tky_st_pipe_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_sta_valid    (s_sta_valid),
    .s_sta_ready    (s_sta_ready),
    .s_sta_sq_idx   (s_sta_sq_idx),
    .s_sta_base     (s_sta_base),
    .s_sta_offset   (s_sta_offset),
    .take_sta       (take_sta),
    .look_tid       (look_tid),
    .look_rob       (look_rob),
    .s_flush_valid  (s_flush_valid),
    .s_flush_rob    (s_flush_rob),
    .rpl_valid      (rpl_valid),
    .rpl_take       (rpl_take),
    .s1_valid_reg   (s1_valid_reg),
    .s1_two_reg     (s1_two_reg),
    .s1_high_reg    (s1_high_reg),
    .aw_valid       (aw_valid),
    .aw_miss        (aw_miss),
    .aw_fault       (aw_fault),
    .miss_valid     (miss_valid),
    .srch_valid     (srch_valid),
    .ww_valid       (ww_valid),
    .ww_full        (ww_full),
    .ww_done        (ww_done),
    .ww_walk_id     (ww_walk_id),
    .walk_done_valid(walk_done_valid),
    .walk_done_id   (walk_done_id)
);
