// Load-address predictor

`include "tky_lsu_defs.vh"

module tky_lap #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [    2*`TKY_PC_W-1:0] s_disp_ld_pc,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Load issue, which withdraws a prediction still on its way
    input wire [                1:0] s_ldis_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,

    // Context slots
    input wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [           `TKY_MAX_THREADS-1:0] ctx_ready,
    input wire                                   pflush_valid,
    input wire [                 `TKY_TID_W-1:0] pflush_tid,
    input wire [                 `TKY_CTX_W-1:0] pflush_slot,

    // Commit, and the issued address of each load committed in the previous cycle
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] trn_va,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Address mismatches found at issue
    input wire [                1:0] mis_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] mis_lq_idx,

    // Prediction, two cycles after dispatch
    output wire [                1:0] lap_ld_valid,
    output wire [                1:0] lap_ld_launch,
    output wire [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    output wire [    2*`TKY_VA_W-1:0] lap_ld_va
);

  localparam ENTRY_W = `TKY_LAP_IDX_W;
  localparam COUNT_W = `TKY_LQ_IDX_W + 1;
  localparam THREADS = `TKY_MAX_THREADS;

  // Record state
  wire [                  1:0] mis_known;
  wire [        2*ENTRY_W-1:0] mis_entry;
  wire [                  1:0] look_live;
  wire [          THREADS-1:0] repairing;
  wire [                  1:0] pick_valid;
  wire [        2*ENTRY_W-1:0] pick_entry;
  wire [                  1:0] trn_valid;
  wire [        2*ENTRY_W-1:0] trn_entry;
  wire [                  1:0] trn_counted;

  // Lookup and training results
  wire [                  1:0] look_hit;
  wire [        2*ENTRY_W-1:0] look_entry;
  wire [  2*`TKY_LQ_IDX_W-1:0] look_idx;
  wire [                  1:0] trn_match;
  wire                         trn_pair_match;

  // Counts of the looked-up entries
  wire [THREADS*2*COUNT_W-1:0] look_inflight;
  wire [        THREADS*2-1:0] look_steady;

  tky_lap_record #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .s_disp_ld_tid  (s_disp_ld_tid),
      .s_disp_ld_rob  (s_disp_ld_rob),
      .s_disp_ld_pc   (s_disp_ld_pc),
      .disp_ld_lq_idx (disp_ld_lq_idx),
      .ctx_slot       (ctx_slot),
      .pflush_valid   (pflush_valid),
      .pflush_tid     (pflush_tid),
      .pflush_slot    (pflush_slot),
      .s_ldcmt_valid  (s_ldcmt_valid),
      .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
      .s_flush_valid  (s_flush_valid),
      .s_flush_rob    (s_flush_rob),
      .mis_valid      (mis_valid),
      .mis_lq_idx     (mis_lq_idx),
      .look_hit       (look_hit),
      .look_idx       (look_idx),
      .trn_match      (trn_match),
      .trn_pair_match (trn_pair_match),
      .mis_known      (mis_known),
      .mis_entry      (mis_entry),
      .look_live      (look_live),
      .repairing      (repairing),
      .pick_valid     (pick_valid),
      .pick_entry     (pick_entry),
      .trn_valid      (trn_valid),
      .trn_entry      (trn_entry),
      .trn_counted    (trn_counted)
  );

  tky_lap_lookup #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_lookup (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .s_disp_ld_tid  (s_disp_ld_tid),
      .s_disp_ld_rob  (s_disp_ld_rob),
      .s_disp_ld_pc   (s_disp_ld_pc),
      .disp_ld_lq_idx (disp_ld_lq_idx),
      .s_ldis_valid   (s_ldis_valid),
      .s_ldis_lq_idx  (s_ldis_lq_idx),
      .ctx_slot       (ctx_slot),
      .ctx_ready      (ctx_ready),
      .pflush_valid   (pflush_valid),
      .pflush_tid     (pflush_tid),
      .pflush_slot    (pflush_slot),
      .s_ldcmt_valid  (s_ldcmt_valid),
      .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
      .trn_va         (trn_va),
      .s_flush_valid  (s_flush_valid),
      .s_flush_rob    (s_flush_rob),
      .trn_valid      (trn_valid),
      .look_live      (look_live),
      .repairing      (repairing),
      .mis_known      (mis_known),
      .mis_entry      (mis_entry),
      .look_inflight  (look_inflight),
      .look_steady    (look_steady),
      .look_hit       (look_hit),
      .look_entry     (look_entry),
      .look_idx       (look_idx),
      .trn_match      (trn_match),
      .trn_pair_match (trn_pair_match),
      .lap_ld_valid   (lap_ld_valid),
      .lap_ld_launch  (lap_ld_launch),
      .lap_ld_lq_idx  (lap_ld_lq_idx),
      .lap_ld_va      (lap_ld_va)
  );

  // Count the entries of each thread in its own unit
  genvar thread;
  generate
    for (thread = 0; thread < THREADS; thread = thread + 1) begin : g_count
      tky_lap_count #(
          .THREAD(thread)
      ) u_count (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_disp_ld_tid (s_disp_ld_tid),
          .s_disp_ld_pc  (s_disp_ld_pc),
          .ctx_slot      (ctx_slot),
          .pflush_valid  (pflush_valid),
          .pflush_tid    (pflush_tid),
          .pflush_slot   (pflush_slot),
          .s_flush_valid (s_flush_valid),
          .mis_known     (mis_known),
          .mis_entry     (mis_entry),
          .pick_valid    (pick_valid),
          .pick_entry    (pick_entry),
          .trn_valid     (trn_valid),
          .trn_entry     (trn_entry),
          .trn_counted   (trn_counted),
          .look_hit      (look_hit),
          .look_entry    (look_entry),
          .trn_match     (trn_match),
          .trn_pair_match(trn_pair_match),
          .look_inflight (look_inflight[thread*2*COUNT_W+:2*COUNT_W]),
          .look_steady   (look_steady[thread*2+:2])
      );
    end
  endgenerate

endmodule
