// Load-address predictor assertions

`include "tky_lsu_defs.vh"

module tky_lap_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] s_disp_ld_valid,
    input logic [ 2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,
    input logic [`TKY_MAX_THREADS-1:0] s_flush_valid,
    input logic [                 1:0] lap_ld_valid,
    input logic [                 1:0] lap_ld_launch,
    input logic [`TKY_LAP_ENTRIES-1:0] synced_reg,
    input logic [`TKY_LAP_ENTRIES-1:0] pending_reg,
    input logic [        LQ_DEPTH-1:0] live_reg,
    input logic [        LQ_DEPTH-1:0] track_reg,
    input logic [        LQ_DEPTH-1:0] mark_reg,
    input logic                        repair_do,
    input logic [                 1:0] t_correct,
    input logic [                 1:0] disp_cancel
);

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Records hold tracking state only while in flight
  a_track_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (track_reg & ~live_reg) == '0);
  a_mark_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (mark_reg & ~live_reg) == '0);

  // A pending entry never predicts
  a_pending_unsynced :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (pending_reg & synced_reg) == '0);

  // Predictions follow a dispatch and are tracked
  a_launch_tracked :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_launch & ~lap_ld_valid) == '0);
  a_pred_after_disp :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_valid & ~$past(
      s_disp_ld_valid
  )) == '0);

  // Marks appear only with a flush, and the repair retires one per cycle
  a_marks_from_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$past(
      |s_flush_valid
  ) |-> $countones(
      mark_reg
  ) <= $past(
      $countones(mark_reg)
  ));
  a_repair_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (|mark_reg) && !(|s_flush_valid) |=> $countones(
      mark_reg
  ) < $past(
      $countones(mark_reg)
  ));

  // Both dispatch slots name distinct records
  a_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    &s_disp_ld_valid |-> disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] != disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]);

  c_repair :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) repair_do);
  c_correct :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |t_correct);
  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |disp_cancel);
  c_launch_pair :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) &lap_ld_launch);

endmodule

bind tky_lap tky_lap_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lap_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_disp_ld_valid(s_disp_ld_valid),
    .disp_ld_lq_idx (disp_ld_lq_idx),
    .s_flush_valid  (s_flush_valid),
    .lap_ld_valid   (lap_ld_valid),
    .lap_ld_launch  (lap_ld_launch),
    .synced_reg     (synced_reg),
    .pending_reg    (pending_reg),
    .live_reg       (live_reg),
    .track_reg      (track_reg),
    .mark_reg       (mark_reg),
    .repair_do      (repair_do),
    .t_correct      (t_correct & trn_valid_reg),
    .disp_cancel    (disp_cancel)
);
