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
    input logic [    2*`TKY_TID_W-1:0] evt_pred_tid,
    input logic [        LQ_DEPTH-1:0] live_reg,
    input logic [        LQ_DEPTH-1:0] counted_reg,
    input logic [        LQ_DEPTH-1:0] recount_reg,
    input logic [        LQ_DEPTH-1:0] train_reg,
    input logic [`TKY_MAX_THREADS-1:0] repairing,
    input logic [                 1:0] pick_valid,
    input logic [                 1:0] look_count,
    input logic                        look_step_reg,
    input logic [                 1:0] trn_valid_reg,
    input logic [                 1:0] trn_counted_reg,
    input logic [  `TKY_LAP_IDX_W-1:0] trn_entry      [               2],
    input logic [  `TKY_LAP_IDX_W-1:0] inst_entry     [        LQ_DEPTH],
    input logic [     `TKY_LQ_IDX_W:0] counts         [`TKY_LAP_ENTRIES]
);

  localparam COUNT_W = `TKY_LQ_IDX_W + 1;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Count the in-flight records of every entry
  logic count_exact;

  always_comb begin
    logic [COUNT_W-1:0] expected[`TKY_LAP_ENTRIES];

    for (int n = 0; n < `TKY_LAP_ENTRIES; n++) expected[n] = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (counted_reg[i]) expected[inst_entry[i]] += 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (trn_valid_reg[k] && trn_counted_reg[k]) expected[trn_entry[k]] += 1'b1;
    end
    count_exact = 1'b1;
    for (int n = 0; n < `TKY_LAP_ENTRIES; n++) begin
      if (counts[n] != expected[n]) count_exact = 1'b0;
    end
  end

  // Every count equals its counted records
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count_exact);

  // Records hold counting state only while in flight
  a_counted_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (counted_reg & ~live_reg) == '0);
  a_recount_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (recount_reg & ~live_reg) == '0);
  a_train_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (train_reg & ~live_reg) == '0);
  a_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (counted_reg & recount_reg) == '0);

  // Predictions follow a dispatch two cycles earlier and are counted
  a_launch_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_launch & ~lap_ld_valid) == '0);
  a_pred_after_disp :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_valid & ~$past(
      s_disp_ld_valid, 2
  )) == '0);

  // A thread predicts nothing while it recounts
  logic [`TKY_MAX_THREADS-1:0] repairing_prev;
  logic                        launch_in_repair;

  always @(posedge clk) repairing_prev <= repairing;

  always_comb begin
    launch_in_repair = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (lap_ld_launch[k] && repairing_prev[evt_pred_tid[k*`TKY_TID_W+:`TKY_TID_W]])
        launch_in_repair = 1'b1;
    end
  end

  a_no_pred_in_repair :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !launch_in_repair);

  // Recounts appear only with a flush and drain while no flush comes
  a_recount_from_flush :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !$past(
      |s_flush_valid
  ) |-> $countones(
      recount_reg
  ) <= $past(
      $countones(recount_reg)
  ));
  a_recount_progress :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    (|recount_reg) && !(|s_flush_valid) |=> $countones(
      recount_reg
  ) < $past(
      $countones(recount_reg)
  ));

  // Both dispatch slots name distinct records
  a_disp_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    &s_disp_ld_valid |-> disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] != disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]);

  c_recount :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) |pick_valid);
  c_step :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) look_step_reg && &look_count);
  c_launch_pair :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) &lap_ld_launch);

endmodule

// Write buffer of the training fields
module tky_lap_table_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic [               1:0] pend_valid_reg,
    input logic [               1:0] done_valid_reg,
    input logic [`TKY_LAP_IDX_W-1:0] pend_entry    [2],
    input logic [`TKY_LAP_IDX_W-1:0] done_entry    [2],
    input logic [`TKY_LAP_IDX_W-1:0] rd_entry      [4],
    input logic [               3:0] rd_en
);

  // Find reads served from the buffer
  logic [3:0] pend_hit;
  logic [3:0] done_hit;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pend_hit[p] = (pend_valid_reg[0] && pend_entry[0] == rd_entry[p]) ||
          (pend_valid_reg[1] && pend_entry[1] == rd_entry[p]);
      done_hit[p] = (done_valid_reg[0] && done_entry[0] == rd_entry[p]) ||
          (done_valid_reg[1] && done_entry[1] == rd_entry[p]);
    end
  end

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // One write per row and cycle
  a_pend_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    &pend_valid_reg |-> pend_entry[0] != pend_entry[1]);

  // Reads take rows still in the buffer
  c_pend_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) $past(rd_en[0]) && pend_hit[0]);
  c_done_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) $past(rd_en[0]) && done_hit[0]);
  c_train_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) $past(
      rd_en[2]
  ) && (pend_hit[2] || done_hit[2]));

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
    .evt_pred_tid   (evt_pred_tid),
    .live_reg       (live_reg),
    .counted_reg    (counted_reg),
    .recount_reg    (recount_reg),
    .train_reg      (train_reg),
    .repairing      (repairing),
    .pick_valid     (pick_valid),
    .look_count     (look_count),
    .look_step_reg  (look_step_reg),
    .trn_valid_reg  (trn_valid_reg),
    .trn_counted_reg(trn_counted),
    .trn_entry      (trn_entry_reg),
    .inst_entry     (inst_entry_reg),
    .counts         (count_reg)
);

bind tky_lap_table tky_lap_table_sva u_tky_lap_table_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pend_valid_reg(pend_valid_reg),
    .done_valid_reg(done_valid_reg),
    .pend_entry    (pend_entry_reg),
    .done_entry    (done_entry_reg),
    .rd_entry      (rd_entry_reg),
    .rd_en         (rd_en)
);
