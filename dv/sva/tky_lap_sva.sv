// Load-address predictor assertions

`include "tky_lsu_defs.vh"

module tky_lap_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] s_disp_ld_valid,
    input logic [                 1:0] lap_ld_valid,
    input logic [                 1:0] lap_ld_launch,
    input logic [    2*`TKY_TID_W-1:0] look_tid,
    input logic [`TKY_MAX_THREADS-1:0] repairing
);

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Predictions follow a dispatch two cycles earlier and are counted
  a_launch_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_launch & ~lap_ld_valid) == '0);
  a_pred_after_disp :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (lap_ld_valid & ~$past(
      s_disp_ld_valid, 2
  )) == '0);

  // A thread predicts nothing while it recounts
  logic [`TKY_MAX_THREADS-1:0] repairing_prev;
  logic [    2*`TKY_TID_W-1:0] launch_tid;
  logic                        launch_in_repair;

  always @(posedge clk) begin
    repairing_prev <= repairing;
    launch_tid <= look_tid;
  end

  always_comb begin
    launch_in_repair = 1'b0;
    for (int k = 0; k < 2; k++) begin
      if (lap_ld_launch[k] && repairing_prev[launch_tid[k*`TKY_TID_W+:`TKY_TID_W]])
        launch_in_repair = 1'b1;
    end
  end

  a_no_pred_in_repair :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !launch_in_repair);

  c_launch_pair :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) &lap_ld_launch);

endmodule

// Instance records
module tky_lap_record_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] s_disp_ld_valid,
    input logic [ 2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,
    input logic [`TKY_MAX_THREADS-1:0] s_flush_valid,
    input logic [        LQ_DEPTH-1:0] live_reg,
    input logic [        LQ_DEPTH-1:0] counted_reg,
    input logic [        LQ_DEPTH-1:0] recount_reg,
    input logic [        LQ_DEPTH-1:0] train_reg,
    input logic [                 1:0] pick_valid
);

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Records hold counting state only while in flight
  a_counted_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (counted_reg & ~live_reg) == '0);
  a_recount_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (recount_reg & ~live_reg) == '0);
  a_train_live :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (train_reg & ~live_reg) == '0);
  a_counted_once :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) (counted_reg & recount_reg) == '0);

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

endmodule

// In-flight counts of one thread
module tky_lap_count_sva #(
    parameter LQ_DEPTH = 64
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic [        LQ_DEPTH-1:0] rec_counted,
    input logic [  `TKY_LAP_IDX_W-1:0] rec_entry  [                         LQ_DEPTH],
    input logic [                 1:0] trn_valid,
    input logic [                 1:0] trn_counted,
    input logic [2*`TKY_LAP_IDX_W-1:0] trn_entry,
    input logic [     `TKY_LQ_IDX_W:0] counts0    [`TKY_LAP_ENTRIES/`TKY_MAX_THREADS],
    input logic [     `TKY_LQ_IDX_W:0] counts1    [`TKY_LAP_ENTRIES/`TKY_MAX_THREADS]
);

  localparam COUNT_W = `TKY_LQ_IDX_W + 1;
  localparam LOCALS = `TKY_LAP_ENTRIES / `TKY_MAX_THREADS;

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Count the in-flight records of every entry of both threads
  logic count_exact;

  always_comb begin
    logic [COUNT_W-1:0] expected[`TKY_LAP_ENTRIES];

    for (int n = 0; n < `TKY_LAP_ENTRIES; n++) expected[n] = '0;
    for (int i = 0; i < LQ_DEPTH; i++) begin
      if (rec_counted[i]) expected[rec_entry[i]] += 1'b1;
    end
    for (int k = 0; k < 2; k++) begin
      if (trn_valid[k] && trn_counted[k])
        expected[trn_entry[k*`TKY_LAP_IDX_W+:`TKY_LAP_IDX_W]] += 1'b1;
    end
    count_exact = 1'b1;
    for (int n = 0; n < LOCALS; n++) begin
      if (counts0[n] != expected[n] || counts1[n] != expected[LOCALS+n]) count_exact = 1'b0;
    end
  end

  // Every count equals its counted records
  a_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) count_exact);

endmodule

// Lookup and training
module tky_lap_lookup_sva (
    input logic clk,
    input logic rst_n,
    input logic [1:0] look_count,
    input logic look_step_reg,
    input logic [1:0] trn_valid,
    input logic [1:0] trn_match,
    input logic [`TKY_LAP_IDX_W-1:0] trn_entry[2],
    input logic [`TKY_LAP_TAG_W-1:0] trn_tag[2],
    input logic [`TKY_VA_W-1:0] trn_addr[2],
    input logic [`TKY_LAP_ENTRIES-1:0] valid_reg,
    input logic [4*(`TKY_LAP_TAG_W+`TKY_VA_W+`TKY_LAP_STRIDE_W+`TKY_LAP_STRIDE_W+2)-1:0] rd_data
);

  localparam TAG_W = `TKY_LAP_TAG_W;
  localparam STRIDE_W = `TKY_LAP_STRIDE_W;
  localparam ROW_W = TAG_W + `TKY_VA_W + STRIDE_W + STRIDE_W + 2;

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Train both slots by full subtraction, which the lookup avoids, the younger slot of a pair
  // on one entry seeing the older slot's result
  logic [1:0] match_by_subtract;

  always_comb begin
    logic [STRIDE_W-1:0] older_stride;
    logic same;

    same = &trn_valid && trn_entry[0] == trn_entry[1];
    older_stride = '0;
    for (int k = 0; k < 2; k++) begin
      logic [ROW_W-1:0] row;
      logic [`TKY_VA_W-1:0] last;
      logic [`TKY_VA_W-1:0] delta;
      logic [STRIDE_W-1:0] stride;
      logic fits;
      logic known;

      row = rd_data[(2+k)*ROW_W+:ROW_W];
      if (k == 1 && same) begin
        known  = trn_tag[0] == trn_tag[1];
        last   = trn_addr[0];
        stride = older_stride;
      end else begin
        known  = valid_reg[trn_entry[k]] && row[0+:TAG_W] == trn_tag[k];
        last   = row[TAG_W+:`TKY_VA_W];
        stride = row[TAG_W+`TKY_VA_W+:STRIDE_W];
      end
      delta = trn_addr[k] - last;
      fits = delta[`TKY_VA_W-1:STRIDE_W-1] == '0 || delta[`TKY_VA_W-1:STRIDE_W-1] == '1;
      match_by_subtract[k] = known && fits && delta[STRIDE_W-1:0] == stride;
      if (k == 0)
        older_stride = match_by_subtract[0] ? stride : (known && fits) ? delta[STRIDE_W-1:0] : '0;
    end
  end

  a_match0 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    trn_valid[0] |-> trn_match[0] == match_by_subtract[0]);
  a_match1 :
  assert property (@(posedge clk) disable iff (!rst_n || !armed)
    trn_valid[1] |-> trn_match[1] == match_by_subtract[1]);

  c_step :
  cover property (@(posedge clk) disable iff (!rst_n || !armed) look_step_reg && &look_count);
  c_same_match :
  cover property (@(posedge clk) disable iff (!rst_n || !armed)
    &trn_valid && trn_entry[0] == trn_entry[1] && trn_match[1]);

endmodule

// Write buffer of the training fields
module tky_lap_table_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic [                 1:0] pend_valid_reg,
    input logic [  `TKY_LAP_IDX_W-1:0] pend_entry    [2],
    input logic [4*`TKY_LAP_IDX_W-1:0] rd_entry,
    input logic [                 3:0] rd_en,
    input logic [`TKY_LAP_ENTRIES-1:0] newest_next,
    input logic [                 1:0] wr_keep,
    input logic [2*`TKY_LAP_IDX_W-1:0] wr_entry,
    input logic [                 3:0] set_next,
    input logic [                 7:0] pend_hit_next,
    input logic [                 7:0] done_hit_next
);

  // Find reads served from the buffer, whose rows stay one cycle after their write
  logic [`TKY_LAP_IDX_W-1:0] rd_entry_reg[4];
  logic [1:0] done_valid_reg;
  logic [`TKY_LAP_IDX_W-1:0] done_entry[2];

  always @(posedge clk) begin
    done_valid_reg <= rst_n ? pend_valid_reg : 2'b00;
    done_entry <= pend_entry;
  end

  logic [3:0] pend_hit;
  logic [3:0] done_hit;

  always @(posedge clk) begin
    for (int p = 0; p < 4; p++) begin
      if (rd_en[p]) rd_entry_reg[p] <= rd_entry[p*`TKY_LAP_IDX_W+:`TKY_LAP_IDX_W];
    end
  end

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      pend_hit[p] = (pend_valid_reg[0] && pend_entry[0] == rd_entry_reg[p]) ||
          (pend_valid_reg[1] && pend_entry[1] == rd_entry_reg[p]);
      done_hit[p] = (done_valid_reg[0] && done_entry[0] == rd_entry_reg[p]) ||
          (done_valid_reg[1] && done_entry[1] == rd_entry_reg[p]);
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

  // Every read, also one whose hits the reader worked out, finds the newest copy of its row
  logic [3:0] hits_ok;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      logic [`TKY_LAP_IDX_W-1:0] entry;
      entry = rd_entry[p*`TKY_LAP_IDX_W+:`TKY_LAP_IDX_W];
      hits_ok[p] = set_next[p] == newest_next[entry];
      for (int s = 0; s < 2; s++) begin
        if (pend_hit_next[p*2+s] != (wr_keep[s] && wr_entry[s*`TKY_LAP_IDX_W+:`TKY_LAP_IDX_W] == entry))
          hits_ok[p] = 1'b0;
        if (done_hit_next[p*2+s] != (pend_valid_reg[s] && pend_entry[s] == entry))
          hits_ok[p] = 1'b0;
      end
    end
  end

  a_read_hits :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &(~rd_en | hits_ok));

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
    .lap_ld_valid   (lap_ld_valid),
    .lap_ld_launch  (lap_ld_launch),
    .look_tid       (u_lookup.look_tid_reg),
    .repairing      (repairing)
);

bind tky_lap_record tky_lap_record_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lap_record_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_disp_ld_valid(s_disp_ld_valid),
    .disp_ld_lq_idx (disp_ld_lq_idx),
    .s_flush_valid  (s_flush_valid),
    .live_reg       (live_reg),
    .counted_reg    (counted_reg),
    .recount_reg    (recount_reg),
    .train_reg      (train_reg),
    .pick_valid     (pick_valid)
);

// The count units no longer see the records, so the counts are checked from the parent
bind tky_lap tky_lap_count_sva #(
    .LQ_DEPTH(LQ_DEPTH)
) u_tky_lap_count_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .rec_counted(u_record.counted_reg),
    .rec_entry  (u_record.inst_entry_reg),
    .trn_valid  (trn_valid),
    .trn_counted(trn_counted),
    .trn_entry  (trn_entry),
    .counts0    (g_count[0].u_count.count_reg),
    .counts1    (g_count[1].u_count.count_reg)
);

bind tky_lap_lookup tky_lap_lookup_sva u_tky_lap_lookup_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .look_count   (look_count),
    .look_step_reg(look_step_reg),
    .trn_valid    (trn_valid),
    .trn_match    ({same_train ? trn_pair_match : trn_match[1], trn_match[0]}),
    .trn_entry    (trn_entry_reg),
    .trn_tag      (trn_tag_reg),
    .trn_addr     (trn_addr),
    .valid_reg    (valid_reg),
    .rd_data      (rd_data)
);

bind tky_lap_table tky_lap_table_sva u_tky_lap_table_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .pend_valid_reg(pend_valid_reg),
    .pend_entry    (pend_entry_reg),
    .rd_entry      (rd_entry),
    .rd_en         (rd_en),
    .newest_next   (newest_next),
    .wr_keep       (wr_keep),
    .wr_entry      (wr_entry),
    .set_next      (set_next),
    .pend_hit_next (pend_hit_next),
    .done_hit_next (done_hit_next)
);
