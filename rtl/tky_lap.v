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

    // Context slots
    input wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [           `TKY_MAX_THREADS-1:0] ctx_ready,
    input wire                                   pflush_valid,
    input wire [                 `TKY_TID_W-1:0] pflush_tid,
    input wire [                 `TKY_CTX_W-1:0] pflush_slot,

    // Commit with the issued address of each committed load
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] cmt_va,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Address mismatches found at issue
    input wire [                1:0] mis_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] mis_lq_idx,

    // Prediction, one cycle after dispatch
    output reg [                1:0] lap_ld_valid,
    output reg [                1:0] lap_ld_launch,
    output reg [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    output reg [    2*`TKY_VA_W-1:0] lap_ld_va,

    // Predicted dispatches for the counters
    output reg [             1:0] evt_pred_valid,
    output reg [2*`TKY_TID_W-1:0] evt_pred_tid
);

  localparam ENTRIES = `TKY_LAP_ENTRIES;
  localparam ENTRY_W = `TKY_LAP_IDX_W;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam TAG_W = 12;
  localparam TAG_LSB = 4;
  localparam SET_W = 3;
  localparam STRIDE_W = 16;
  localparam PARTITION_W = ENTRY_W - SET_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Table entries
  reg [      ENTRIES-1:0] valid_reg;
  reg [      ENTRIES-1:0] valid_next;
  reg [        TAG_W-1:0] tag_reg          [ 0:ENTRIES-1];
  reg [        TAG_W-1:0] tag_next         [ 0:ENTRIES-1];
  reg [    `TKY_VA_W-1:0] last_reg         [ 0:ENTRIES-1];
  reg [    `TKY_VA_W-1:0] last_next        [ 0:ENTRIES-1];
  reg [     STRIDE_W-1:0] stride_reg       [ 0:ENTRIES-1];
  reg [     STRIDE_W-1:0] stride_next      [ 0:ENTRIES-1];
  reg [`TKY_LAP_ST_W-1:0] state_reg        [ 0:ENTRIES-1];
  reg [`TKY_LAP_ST_W-1:0] state_next       [ 0:ENTRIES-1];
  reg [    `TKY_VA_W-1:0] spec_reg         [ 0:ENTRIES-1];
  reg [    `TKY_VA_W-1:0] spec_next        [ 0:ENTRIES-1];
  reg [      ENTRIES-1:0] synced_reg;
  reg [      ENTRIES-1:0] synced_next;
  reg [      ENTRIES-1:0] pending_reg;
  reg [      ENTRIES-1:0] pending_next;
  reg [      ENTRIES-1:0] young_valid_reg;
  reg [      ENTRIES-1:0] young_valid_next;
  reg [        IDX_W-1:0] young_reg        [ 0:ENTRIES-1];
  reg [        IDX_W-1:0] young_next       [ 0:ENTRIES-1];

  // Instance records, one per LQ entry
  reg [     LQ_DEPTH-1:0] live_reg;
  reg [     LQ_DEPTH-1:0] live_next;
  reg [     LQ_DEPTH-1:0] train_reg;
  reg [     LQ_DEPTH-1:0] train_next;
  reg [     LQ_DEPTH-1:0] track_reg;
  reg [     LQ_DEPTH-1:0] track_next;
  reg [     LQ_DEPTH-1:0] mark_reg;
  reg [     LQ_DEPTH-1:0] mark_next;
  reg [     LQ_DEPTH-1:0] link_valid_reg;
  reg [     LQ_DEPTH-1:0] link_valid_next;
  reg [     LQ_DEPTH-1:0] inst_tid_reg;
  reg [     LQ_DEPTH-1:0] inst_tid_next;
  reg [        IDX_W-1:0] link_reg         [0:LQ_DEPTH-1];
  reg [        IDX_W-1:0] link_next        [0:LQ_DEPTH-1];
  reg [      ENTRY_W-1:0] inst_entry_reg   [0:LQ_DEPTH-1];
  reg [      ENTRY_W-1:0] inst_entry_next  [0:LQ_DEPTH-1];
  reg [        TAG_W-1:0] inst_tag_reg     [0:LQ_DEPTH-1];
  reg [        TAG_W-1:0] inst_tag_next    [0:LQ_DEPTH-1];
  reg [   `TKY_ROB_W-1:0] inst_rob_reg     [0:LQ_DEPTH-1];
  reg [   `TKY_ROB_W-1:0] inst_rob_next    [0:LQ_DEPTH-1];
  reg [    `TKY_VA_W-1:0] inst_va_reg      [0:LQ_DEPTH-1];
  reg [    `TKY_VA_W-1:0] inst_va_next     [0:LQ_DEPTH-1];

  // Training stage, one cycle after commit
  reg [              1:0] trn_valid_reg;
  reg [              1:0] trn_track_reg;
  reg [      ENTRY_W-1:0] trn_entry_reg    [         0:1];
  reg [        TAG_W-1:0] trn_tag_reg      [         0:1];
  reg [        IDX_W-1:0] trn_idx_reg      [         0:1];
  reg [    `TKY_VA_W-1:0] trn_pred_reg     [         0:1];
  reg [    `TKY_VA_W-1:0] trn_addr_reg     [         0:1];

  // Index a PC into its partition
  function automatic [ENTRY_W-1:0] entry_of;
    input [`TKY_TID_W-1:0] tid;
    input [`TKY_CTX_W-1:0] slot;
    input [6:1] pc;
    begin
      entry_of = {tid, slot, pc[3:1] ^ pc[6:4]};
    end
  endfunction

  function automatic [`TKY_VA_W-1:0] widen;
    input [STRIDE_W-1:0] stride;
    begin
      widen = {{(`TKY_VA_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
    end
  endfunction

  // Marks present per thread at the start of the cycle
  reg [`TKY_MAX_THREADS-1:0] thread_marked;

  always @* begin : find_marks
    integer i;

    thread_marked = {`TKY_MAX_THREADS{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (mark_reg[i]) thread_marked[inst_tid_reg[i]] = 1'b1;
    end
  end

  // Find the entry of both dispatch slots
  reg [           1:0] disp_hit;
  reg [           1:0] disp_pflush;
  reg [   ENTRY_W-1:0] disp_entry  [0:1];
  reg [     TAG_W-1:0] disp_tag    [0:1];
  reg [`TKY_CTX_W-1:0] disp_slot;

  always @* begin : find_entries
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      disp_slot = ctx_slot[s_disp_ld_tid[k]*`TKY_CTX_W+:`TKY_CTX_W];
      disp_entry[k] = entry_of(s_disp_ld_tid[k], disp_slot, s_disp_ld_pc[k*`TKY_PC_W+1+:6]);
      disp_tag[k] = s_disp_ld_pc[k*`TKY_PC_W+TAG_LSB+:TAG_W];
      disp_pflush[k] = pflush_valid && pflush_tid == s_disp_ld_tid[k] && pflush_slot == disp_slot;
      disp_hit[k] = s_disp_ld_valid[k] && ctx_ready[s_disp_ld_tid[k]] &&
          valid_reg[disp_entry[k]] && tag_reg[disp_entry[k]] == disp_tag[k];
    end
  end

  // Train both commit slots in order
  reg [              1:0] t_alloc;
  reg [              1:0] t_restride;
  reg [              1:0] t_correct;
  reg [              1:0] t_sync;
  reg [              1:0] t_untrack;
  reg [              1:0] t_young_clear;
  reg [     STRIDE_W-1:0] t_stride      [0:1];
  reg [`TKY_LAP_ST_W-1:0] t_state       [0:1];
  reg [    `TKY_VA_W-1:0] t_spec        [0:1];
  reg                     same_train;

  reg                     view_valid;
  reg [        TAG_W-1:0] view_tag;
  reg [    `TKY_VA_W-1:0] view_last;
  reg [     STRIDE_W-1:0] view_stride;
  reg [`TKY_LAP_ST_W-1:0] view_state;
  reg                     view_track;
  reg [    `TKY_VA_W-1:0] delta;
  reg [    `TKY_VA_W-1:0] advance;
  reg [              1:0] advance_count;
  reg                     delta_fits;

  always @* begin : train
    integer k;

    same_train = trn_valid_reg[0] && trn_valid_reg[1] && trn_entry_reg[0] == trn_entry_reg[1];
    for (k = 0; k < 2; k = k + 1) begin
      // Read the entry as the older slot left it
      if (k == 1 && same_train) begin
        view_valid  = 1'b1;
        view_tag    = trn_tag_reg[0];
        view_last   = trn_addr_reg[0];
        view_stride = t_stride[0];
        view_state  = t_state[0];
        view_track  = trn_track_reg[1] && !t_untrack[0];
      end else begin
        view_valid  = valid_reg[trn_entry_reg[k]];
        view_tag    = tag_reg[trn_entry_reg[k]];
        view_last   = last_reg[trn_entry_reg[k]];
        view_stride = stride_reg[trn_entry_reg[k]];
        view_state  = state_reg[trn_entry_reg[k]];
        view_track  = trn_track_reg[k];
      end

      delta = trn_addr_reg[k] - view_last;
      delta_fits = delta[`TKY_VA_W-1:STRIDE_W-1] == {(`TKY_VA_W - STRIDE_W + 1) {1'b0}} ||
          delta[`TKY_VA_W-1:STRIDE_W-1] == {(`TKY_VA_W - STRIDE_W + 1) {1'b1}};

      t_alloc[k] = 1'b0;
      t_restride[k] = 1'b0;
      t_correct[k] = 1'b0;
      t_sync[k] = 1'b0;
      t_stride[k] = view_stride;
      t_state[k] = view_state;
      // Count dispatches that hit the entry, because a correction lets them advance the chain
      advance_count = {1'b0, disp_hit[0] && !disp_pflush[0] && disp_entry[0] == trn_entry_reg[k]} +
          {1'b0, disp_hit[1] && !disp_pflush[1] && disp_entry[1] == trn_entry_reg[k]};
      case (advance_count)
        2'd1: advance = widen(stride_reg[trn_entry_reg[k]]);
        2'd2: advance = widen(stride_reg[trn_entry_reg[k]]) << 1;
        default: advance = {`TKY_VA_W{1'b0}};
      endcase
      t_spec[k] = spec_reg[trn_entry_reg[k]] + trn_addr_reg[k] - trn_pred_reg[k] + advance;
      if (!view_valid || view_tag != trn_tag_reg[k]) begin
        t_alloc[k]  = 1'b1;
        t_stride[k] = {STRIDE_W{1'b0}};
        t_state[k]  = `TKY_LAP_INIT;
      end else if (delta_fits && delta[STRIDE_W-1:0] == view_stride) begin
        t_state[k] = (view_state == `TKY_LAP_INIT) ? `TKY_LAP_TRANSIENT : `TKY_LAP_STEADY;
        if (view_track && !thread_marked[trn_entry_reg[k][ENTRY_W-1]]) begin
          t_sync[k] = 1'b1;
          t_correct[k] = trn_addr_reg[k] != trn_pred_reg[k];
        end
      end else begin
        t_restride[k] = 1'b1;
        t_stride[k] = delta_fits ? delta[STRIDE_W-1:0] : {STRIDE_W{1'b0}};
        t_state[k] = `TKY_LAP_INIT;
      end
      t_untrack[k] = trn_valid_reg[k] && (t_alloc[k] || t_restride[k] || t_correct[k]);
      t_young_clear[k] = trn_valid_reg[k] && young_valid_reg[trn_entry_reg[k]] &&
          young_reg[trn_entry_reg[k]] == trn_idx_reg[k];
    end
  end

  // Entries whose chain a training update rewrites this cycle
  reg [ENTRIES-1:0] train_hit;

  always @* begin : find_train_hits
    integer n;
    integer k;

    for (n = 0; n < ENTRIES; n = n + 1) begin
      train_hit[n] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (t_untrack[k] && trn_entry_reg[k] == n[ENTRY_W-1:0]) train_hit[n] = 1'b1;
      end
    end
  end

  // Pick the lowest marked record for the repair step
  reg               repair_valid;
  reg [  IDX_W-1:0] repair_idx;
  reg [ENTRY_W-1:0] repair_entry;
  reg               repair_do;

  always @* begin : pick_repair
    integer i;

    repair_valid = 1'b0;
    repair_idx   = {IDX_W{1'b0}};
    for (i = LQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (mark_reg[i]) begin
        repair_valid = 1'b1;
        repair_idx   = i[IDX_W-1:0];
      end
    end
    repair_entry = inst_entry_reg[repair_idx];
    repair_do = repair_valid && track_reg[repair_idx] && !train_hit[repair_entry] &&
        pending_reg[repair_entry];
  end

  // Track, predict or cancel each dispatch
  reg [          1:0] disp_track;
  reg [          1:0] disp_pred;
  reg [          1:0] disp_cancel;
  reg [`TKY_VA_W-1:0] disp_va     [0:1];
  reg                 same_disp;

  always @* begin : lookup
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      disp_track[k] = disp_hit[k] && !train_hit[disp_entry[k]] && !disp_pflush[k] &&
          !pending_reg[disp_entry[k]];
      disp_cancel[k] = disp_hit[k] && pending_reg[disp_entry[k]];
      disp_pred[k] = disp_track[k] && state_reg[disp_entry[k]] == `TKY_LAP_STEADY &&
          synced_reg[disp_entry[k]];
    end
    same_disp = disp_track[0] && disp_track[1] && disp_entry[0] == disp_entry[1];
    disp_va[0] = spec_reg[disp_entry[0]];
    disp_va[1] = same_disp ? spec_reg[disp_entry[1]] + widen(stride_reg[disp_entry[1]]) :
        spec_reg[disp_entry[1]];
  end

  // Find removed records
  reg [  LQ_DEPTH-1:0] killed;
  reg [`TKY_ROB_W-1:0] kill_rob;

  always @* begin : find_killed
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      kill_rob = s_flush_rob[inst_tid_reg[i]*`TKY_ROB_W+:`TKY_ROB_W];
      killed[i] = live_reg[i] && s_flush_valid[inst_tid_reg[i]] &&
          (inst_rob_reg[i] - kill_rob < ROB_HALF);
    end
  end

  // Compute the next table and record state in update order
  reg [ENTRIES-1:0] untrack_entry;
  reg [ENTRIES-1:0] lost_young;
  reg [ENTRIES-1:0] flush_untrack;
  reg [LQ_DEPTH-1:0] commit_vec;
  reg [ENTRY_W-1:0] cancel_entry;
  reg [PARTITION_W-1:0] pflush_partition;
  reg [IDX_W-1:0] rec_idx;
  reg [ENTRY_W-1:0] ent;

  always @* begin : next_state
    integer n;
    integer i;
    integer k;

    cancel_entry = {ENTRY_W{1'b0}};
    valid_next = valid_reg;
    synced_next = synced_reg;
    pending_next = pending_reg;
    young_valid_next = young_valid_reg;
    live_next = live_reg;
    train_next = train_reg;
    track_next = track_reg;
    mark_next = mark_reg;
    link_valid_next = link_valid_reg;
    inst_tid_next = inst_tid_reg;
    for (n = 0; n < ENTRIES; n = n + 1) begin
      tag_next[n] = tag_reg[n];
      last_next[n] = last_reg[n];
      stride_next[n] = stride_reg[n];
      state_next[n] = state_reg[n];
      spec_next[n] = spec_reg[n];
      young_next[n] = young_reg[n];
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      link_next[i] = link_reg[i];
      inst_entry_next[i] = inst_entry_reg[i];
      inst_tag_next[i] = inst_tag_reg[i];
      inst_rob_next[i] = inst_rob_reg[i];
      inst_va_next[i] = inst_va_reg[i];
    end

    // Write dispatched records and advance the chain
    for (k = 0; k < 2; k = k + 1) begin
      rec_idx = disp_ld_lq_idx[k*IDX_W+:IDX_W];
      ent = disp_entry[k];
      if (s_disp_ld_valid[k]) begin
        live_next[rec_idx] = 1'b1;
        train_next[rec_idx] = 1'b1;
        track_next[rec_idx] = disp_track[k];
        mark_next[rec_idx] = 1'b0;
        link_valid_next[rec_idx] = 1'b0;
        inst_tid_next[rec_idx] = s_disp_ld_tid[k];
        inst_entry_next[rec_idx] = ent;
        inst_tag_next[rec_idx] = disp_tag[k];
        inst_rob_next[rec_idx] = s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
        inst_va_next[rec_idx] = disp_va[k];
      end
      if (disp_track[k]) begin
        spec_next[ent] = spec_reg[ent] +
            ((k == 1 && same_disp) ? widen(stride_reg[ent]) << 1 : widen(stride_reg[ent]));
        young_valid_next[ent] = 1'b1;
        young_next[ent] = rec_idx;
        if (k == 1 && same_disp) begin
          link_valid_next[disp_ld_lq_idx[0+:IDX_W]] = 1'b1;
          link_next[disp_ld_lq_idx[0+:IDX_W]] = rec_idx;
        end else if (young_valid_reg[ent] && live_reg[young_reg[ent]]) begin
          link_valid_next[young_reg[ent]] = 1'b1;
          link_next[young_reg[ent]] = rec_idx;
        end
      end
    end

    // Apply the trainings, the younger slot last
    for (k = 0; k < 2; k = k + 1) begin
      if (trn_valid_reg[k]) begin
        ent = trn_entry_reg[k];
        valid_next[ent] = 1'b1;
        tag_next[ent] = trn_tag_reg[k];
        last_next[ent] = trn_addr_reg[k];
        stride_next[ent] = t_stride[k];
        state_next[ent] = t_state[k];
        if (t_alloc[k] || t_restride[k]) begin
          synced_next[ent]  = 1'b0;
          pending_next[ent] = 1'b0;
        end
        if (t_alloc[k]) young_valid_next[ent] = 1'b0;
        if (t_sync[k]) synced_next[ent] = 1'b1;
        if (t_correct[k]) spec_next[ent] = t_spec[k];
        if (t_alloc[k]) spec_next[ent] = trn_addr_reg[k];
        if (t_young_clear[k] && !(disp_track[0] && disp_entry[0] == ent) &&
            !(disp_track[1] && disp_entry[1] == ent))
          young_valid_next[ent] = 1'b0;
      end
    end
    for (n = 0; n < ENTRIES; n = n + 1) begin
      untrack_entry[n] = train_hit[n];
      if (train_hit[n]) young_valid_next[n] = 1'b0;
    end

    // Send mispredicted entries back to init
    for (k = 0; k < 2; k = k + 1) begin
      rec_idx = mis_lq_idx[k*IDX_W+:IDX_W];
      ent = inst_entry_reg[rec_idx];
      if (mis_valid[k] && live_reg[rec_idx] && track_reg[rec_idx] && !untrack_entry[ent]) begin
        state_next[ent] = `TKY_LAP_INIT;
      end
    end

    // Repair one entry from its youngest survivor
    if (repair_valid) begin
      mark_next[repair_idx] = 1'b0;
      link_valid_next[repair_idx] = 1'b0;
    end
    if (repair_do) begin
      spec_next[repair_entry] = inst_va_reg[repair_idx] + widen(stride_reg[repair_entry]);
      synced_next[repair_entry] = 1'b1;
      pending_next[repair_entry] = 1'b0;
      young_valid_next[repair_entry] = 1'b1;
      young_next[repair_entry] = repair_idx;
    end

    // Cancel repairs hit by a dispatch, and end repairs that found no survivor
    for (k = 0; k < 2; k = k + 1) begin
      if (disp_cancel[k]) begin
        cancel_entry = disp_entry[k];
        pending_next[cancel_entry] = 1'b0;
        synced_next[cancel_entry] = 1'b0;
        untrack_entry[cancel_entry] = 1'b1;
        young_valid_next[cancel_entry] = 1'b0;
      end
    end
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (pending_reg[n] && !thread_marked[n[ENTRY_W-1]]) begin
        pending_next[n] = 1'b0;
        synced_next[n]  = 1'b0;
      end
    end

    // Flush: hold synced entries for repair, untrack the rest
    for (n = 0; n < ENTRIES; n = n + 1) begin
      lost_young[n] = young_valid_next[n] && killed[young_next[n]];
      flush_untrack[n] = 1'b0;
      if (lost_young[n]) begin
        young_valid_next[n] = 1'b0;
        if (synced_next[n]) begin
          pending_next[n] = 1'b1;
          synced_next[n]  = 1'b0;
        end else begin
          flush_untrack[n] = 1'b1;
        end
      end
    end

    // Update records: untrack, mark survivors, release
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (untrack_entry[inst_entry_next[i]] || flush_untrack[inst_entry_next[i]])
        track_next[i] = 1'b0;
      if (track_next[i] && !killed[i] && link_valid_next[i] && killed[link_next[i]])
        mark_next[i] = 1'b1;
      commit_vec[i] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_ldcmt_valid[k] && s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          commit_vec[i] = 1'b1;
      end
    end

    // Clear a flushed partition last
    pflush_partition = {pflush_tid, pflush_slot};
    if (pflush_valid) begin
      for (n = 0; n < ENTRIES; n = n + 1) begin
        if (n[ENTRY_W-1:SET_W] == pflush_partition) valid_next[n] = 1'b0;
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (inst_entry_next[i][ENTRY_W-1:SET_W] == pflush_partition) begin
          train_next[i] = 1'b0;
          track_next[i] = 1'b0;
        end
      end
    end
  end

  // Capture committed records for training in the next cycle
  always @(posedge clk) begin : capture_commits
    integer k;

    if (!rst_n) begin
      trn_valid_reg <= 2'b00;
      trn_track_reg <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        trn_valid_reg[k] <= s_ldcmt_valid[k] && live_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]] &&
            train_next[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        trn_track_reg[k] <= track_next[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      end
    end
  end

  always @(posedge clk) begin : capture_fields
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      trn_entry_reg[k] <= inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      trn_tag_reg[k]   <= inst_tag_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      trn_idx_reg[k]   <= s_ldcmt_lq_idx[k*IDX_W+:IDX_W];
      trn_pred_reg[k]  <= inst_va_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      trn_addr_reg[k]  <= cmt_va[k*`TKY_VA_W+:`TKY_VA_W];
    end
  end

  // Update control state
  always @(posedge clk) begin : update_control
    integer n;
    integer i;

    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      synced_reg <= {ENTRIES{1'b0}};
      pending_reg <= {ENTRIES{1'b0}};
      young_valid_reg <= {ENTRIES{1'b0}};
      live_reg <= {LQ_DEPTH{1'b0}};
      train_reg <= {LQ_DEPTH{1'b0}};
      track_reg <= {LQ_DEPTH{1'b0}};
      mark_reg <= {LQ_DEPTH{1'b0}};
      link_valid_reg <= {LQ_DEPTH{1'b0}};
      inst_tid_reg <= {LQ_DEPTH{1'b0}};
      for (n = 0; n < ENTRIES; n = n + 1) begin
        state_reg[n] <= `TKY_LAP_INIT;
        young_reg[n] <= {IDX_W{1'b0}};
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        link_reg[i] <= {IDX_W{1'b0}};
        inst_entry_reg[i] <= {ENTRY_W{1'b0}};
        inst_rob_reg[i] <= {`TKY_ROB_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      synced_reg <= synced_next;
      pending_reg <= pending_next;
      young_valid_reg <= young_valid_next;
      live_reg <= live_next & ~commit_vec & ~killed;
      train_reg <= train_next & ~commit_vec & ~killed;
      track_reg <= track_next & ~commit_vec & ~killed;
      mark_reg <= mark_next & ~commit_vec & ~killed;
      link_valid_reg <= link_valid_next;
      inst_tid_reg <= inst_tid_next;
      for (n = 0; n < ENTRIES; n = n + 1) begin
        state_reg[n] <= state_next[n];
        young_reg[n] <= young_next[n];
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        link_reg[i] <= link_next[i];
        inst_entry_reg[i] <= inst_entry_next[i];
        inst_rob_reg[i] <= inst_rob_next[i];
      end
    end
  end

  // Keep addresses, strides and tags without reset because valid bits guard them
  always @(posedge clk) begin : update_fields
    integer n;
    integer i;

    for (n = 0; n < ENTRIES; n = n + 1) begin
      tag_reg[n] <= tag_next[n];
      last_reg[n] <= last_next[n];
      stride_reg[n] <= stride_next[n];
      spec_reg[n] <= spec_next[n];
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      inst_tag_reg[i] <= inst_tag_next[i];
      inst_va_reg[i]  <= inst_va_next[i];
    end
  end

  // Register the predictions
  always @(posedge clk) begin : drive_predictions
    if (!rst_n) begin
      lap_ld_valid <= 2'b00;
      lap_ld_launch <= 2'b00;
      lap_ld_lq_idx <= {(2 * IDX_W) {1'b0}};
      lap_ld_va <= {(2 * `TKY_VA_W) {1'b0}};
      evt_pred_valid <= 2'b00;
      evt_pred_tid <= {(2 * `TKY_TID_W) {1'b0}};
    end else begin
      lap_ld_valid <= disp_track;
      lap_ld_launch <= disp_pred;
      lap_ld_lq_idx <= disp_ld_lq_idx;
      lap_ld_va <= {disp_va[1], disp_va[0]};
      evt_pred_valid <= disp_pred;
      evt_pred_tid <= s_disp_ld_tid;
    end
  end

endmodule
