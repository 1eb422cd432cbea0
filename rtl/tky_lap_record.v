// Load-address predictor instance records

`include "tky_lsu_defs.vh"

module tky_lap_record #(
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
    input wire                                   pflush_valid,
    input wire [                 `TKY_TID_W-1:0] pflush_tid,
    input wire [                 `TKY_CTX_W-1:0] pflush_slot,

    // Commit and flush
    input wire [                            1:0] s_ldcmt_valid,
    input wire [            2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Address mismatches found at issue
    input wire [                1:0] mis_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] mis_lq_idx,

    // Lookup and training results
    input wire [                1:0] look_hit,
    input wire [2*`TKY_LQ_IDX_W-1:0] look_idx,
    input wire [                1:0] trn_match,
    input wire                       trn_pair_match,

    // Record state for the other parts
    output reg [                 1:0] mis_known,
    output reg [2*`TKY_LAP_IDX_W-1:0] mis_entry,
    output reg [                 1:0] look_live,
    output reg [`TKY_MAX_THREADS-1:0] repairing,
    output reg [                 1:0] pick_valid,
    output reg [2*`TKY_LAP_IDX_W-1:0] pick_entry,
    output reg [                 1:0] trn_valid,
    output reg [2*`TKY_LAP_IDX_W-1:0] trn_entry,
    output reg [                 1:0] trn_counted
);

  localparam ENTRY_W = `TKY_LAP_IDX_W;
  localparam SET_W = `TKY_LAP_SET_W;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Record fields
  reg  [  LQ_DEPTH-1:0] live_reg;
  reg  [  LQ_DEPTH-1:0] live_next;
  reg  [  LQ_DEPTH-1:0] train_reg;
  reg  [  LQ_DEPTH-1:0] train_next;
  reg  [  LQ_DEPTH-1:0] counted_reg;
  reg  [  LQ_DEPTH-1:0] counted_next;
  reg  [  LQ_DEPTH-1:0] recount_reg;
  reg  [  LQ_DEPTH-1:0] recount_next;
  reg  [  LQ_DEPTH-1:0] inst_tid_reg;
  reg  [   ENTRY_W-1:0] inst_entry_reg  [0:LQ_DEPTH-1];
  reg  [`TKY_ROB_W-1:0] inst_rob_reg    [0:LQ_DEPTH-1];

  // Commit stage
  reg  [           1:0] trn_counted_reg;
  reg  [           1:0] trn_looked_reg;
  reg  [           3:0] trn_same_reg;
  reg  [           1:0] trn_clear_reg;

  // Clear the entries of trainings that did not match. The records need only the clears.
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  same_train;
  wire [           1:0] match;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [           1:0] trn_clear;

  tky_lap_match u_match (
      .trn_valid     (trn_valid),
      .trn_entry     (trn_entry),
      .trn_match     (trn_match),
      .trn_pair_match(trn_pair_match),
      .same_train    (same_train),
      .match         (match),
      .clear         (trn_clear)
  );

  // Find the entry and flush state of both dispatch slots
  reg [   ENTRY_W-1:0] disp_entry   [0:1];
  reg [           1:0] disp_flushed;
  reg [`TKY_CTX_W-1:0] disp_slot;

  always @* begin : find_entries
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      disp_slot = ctx_slot[s_disp_ld_tid[k]*`TKY_CTX_W+:`TKY_CTX_W];
      disp_entry[k] = {
        s_disp_ld_tid[k],
        disp_slot,
        s_disp_ld_pc[k*`TKY_PC_W+1+:SET_W] ^ s_disp_ld_pc[k*`TKY_PC_W+SET_W+1+:SET_W]
      };
      disp_flushed[k] = pflush_valid && pflush_tid == s_disp_ld_tid[k] && pflush_slot == disp_slot;
    end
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

  // Find threads still recounting after a flush
  always @* begin : find_repairs
    integer i;

    repairing = {`TKY_MAX_THREADS{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (live_reg[i] && recount_reg[i]) repairing[inst_tid_reg[i]] = 1'b1;
    end
  end

  // Pick the two lowest records waiting to be counted again
  reg [LQ_DEPTH-1:0] pick_first;
  reg [LQ_DEPTH-1:0] pick_second;

  // Keep only the lowest set bit
  function automatic [LQ_DEPTH-1:0] lowest;
    input [LQ_DEPTH-1:0] vector;
    integer i;
    reg below;
    begin
      below = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        lowest[i] = vector[i] && !below;
        below = below || vector[i];
      end
    end
  endfunction

  always @* begin : pick_recount
    integer i;

    pick_first  = lowest(live_reg & recount_reg);
    pick_second = lowest(live_reg & recount_reg & ~pick_first);
    pick_valid  = {|pick_second, |pick_first};
    pick_entry  = {(2 * ENTRY_W) {1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      pick_entry = pick_entry |
          ({{ENTRY_W{pick_second[i]}}, {ENTRY_W{pick_first[i]}}} & {2{inst_entry_reg[i]}});
    end
  end

  // Find the records of a flushed partition
  reg [LQ_DEPTH-1:0] in_flushed;

  always @* begin : find_partition
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      in_flushed[i] = pflush_valid && inst_entry_reg[i][ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot};
    end
  end

  // Compute the next record state in update order
  reg [LQ_DEPTH-1:0] commit_vec;
  reg [LQ_DEPTH-1:0] disp_vec;
  // The top index bit is unused in a 32-entry LQ build
  /* verilator lint_off UNUSEDSIGNAL */
  reg [   IDX_W-1:0] rec_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : next_state
    integer i;
    integer k;

    disp_vec = {LQ_DEPTH{1'b0}};
    commit_vec = {LQ_DEPTH{1'b0}};
    live_next = live_reg;
    train_next = train_reg;
    counted_next = counted_reg;
    recount_next = recount_reg;

    // Write dispatched records
    for (k = 0; k < 2; k = k + 1) begin
      rec_idx = disp_ld_lq_idx[k*IDX_W+:IDX_W];
      if (s_disp_ld_valid[k]) begin
        disp_vec[rec_idx] = 1'b1;
        live_next[rec_idx] = 1'b1;
        train_next[rec_idx] = !disp_flushed[k];
        counted_next[rec_idx] = 1'b0;
        recount_next[rec_idx] = 1'b0;
      end
    end

    // Count recounted records again
    counted_next = counted_next | pick_first | pick_second;
    recount_next = recount_next & ~(pick_first | pick_second);

    // Forget the counts of records whose entry a training cleared
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (trn_clear[k] && inst_entry_reg[i] == trn_entry[k*ENTRY_W+:ENTRY_W]) begin
          counted_next[i] = 1'b0;
          recount_next[i] = 1'b0;
        end
      end
    end

    // Count looked-up dispatches after the trainings. A hit that a flush removes in this cycle
    // is counted too, because the flush clears it below.
    for (k = 0; k < 2; k = k + 1) begin
      if (look_hit[k]) counted_next[look_idx[k*IDX_W+:IDX_W]] = 1'b1;
    end

    // Recount the surviving records of a flushed thread
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (s_flush_valid[inst_tid_reg[i]] && live_reg[i] && !killed[i] &&
          (counted_next[i] || recount_next[i])) begin
        counted_next[i] = 1'b0;
        recount_next[i] = 1'b1;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (s_ldcmt_valid[k] && s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          commit_vec[i] = 1'b1;
      end
    end

    // Clear the records of a flushed partition last
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (in_flushed[i] && !disp_vec[i]) begin
        train_next[i]   = 1'b0;
        counted_next[i] = 1'b0;
        recount_next[i] = 1'b0;
      end
    end
  end

  // Split the counted state of committing records from the late training clears
  reg [LQ_DEPTH-1:0] counted_kept;
  reg [LQ_DEPTH-1:0] counted_looked;
  reg [LQ_DEPTH-1:0] count_dropped;

  always @* begin : split_counted
    integer i;
    integer k;

    counted_kept   = counted_reg | pick_first | pick_second;
    counted_looked = {LQ_DEPTH{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      if (look_hit[k]) counted_looked[look_idx[k*IDX_W+:IDX_W]] = 1'b1;
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      count_dropped[i] = s_flush_valid[inst_tid_reg[i]] || (in_flushed[i] && !disp_vec[i]);
    end
    counted_kept   = counted_kept & ~count_dropped;
    counted_looked = counted_looked & ~count_dropped;
  end

  // Drop the count of a committed record whose entry a training cleared in its commit cycle
  always @* begin : find_trn_counted
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      trn_counted[k] = trn_looked_reg[k] || (trn_counted_reg[k] &&
          !(trn_same_reg[2*k] && trn_clear_reg[0]) && !(trn_same_reg[2*k+1] && trn_clear_reg[1]));
    end
  end

  // Capture committed records for training in the next cycle
  always @(posedge clk) begin : capture_commits
    integer k;
    integer j;

    if (!rst_n) begin
      trn_valid       <= 2'b00;
      trn_counted_reg <= 2'b00;
      trn_looked_reg  <= 2'b00;
      trn_same_reg    <= 4'b0000;
      trn_clear_reg   <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        trn_valid[k] <= s_ldcmt_valid[k] && live_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]] &&
            train_next[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        trn_counted_reg[k] <= counted_kept[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        trn_looked_reg[k] <= counted_looked[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        for (j = 0; j < 2; j = j + 1) begin
          trn_same_reg[2*k+j] <= trn_valid[j] &&
              inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]] == trn_entry[j*ENTRY_W+:ENTRY_W];
        end
      end
      trn_clear_reg <= trn_clear;
    end
    for (k = 0; k < 2; k = k + 1) begin
      trn_entry[k*ENTRY_W+:ENTRY_W] <= inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
    end
  end

  // Read the record of each mismatch as it stood at the start of the cycle. The count units
  // apply the mismatch from these registers one cycle later.
  always @(posedge clk) begin : read_mismatches
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      if (!rst_n) mis_known[k] <= 1'b0;
      else
        mis_known[k] <= mis_valid[k] && live_reg[mis_lq_idx[k*IDX_W+:IDX_W]] &&
          counted_reg[mis_lq_idx[k*IDX_W+:IDX_W]];
      mis_entry[k*ENTRY_W+:ENTRY_W] <= inst_entry_reg[mis_lq_idx[k*IDX_W+:IDX_W]];
    end
  end

  // Register the live bit of each dispatched record for the lookup in the next cycle
  reg [LQ_DEPTH-1:0] live_after;

  always @* live_after = live_next & ~commit_vec & ~killed;

  always @(posedge clk) begin : read_dispatched
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      if (!rst_n) look_live[k] <= 1'b0;
      else look_live[k] <= live_after[disp_ld_lq_idx[k*IDX_W+:IDX_W]];
    end
  end

  // Update the records
  always @(posedge clk) begin : update_control
    integer i;
    integer k;

    if (!rst_n) begin
      live_reg <= {LQ_DEPTH{1'b0}};
      train_reg <= {LQ_DEPTH{1'b0}};
      counted_reg <= {LQ_DEPTH{1'b0}};
      recount_reg <= {LQ_DEPTH{1'b0}};
      inst_tid_reg <= {LQ_DEPTH{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        inst_entry_reg[i] <= {ENTRY_W{1'b0}};
        inst_rob_reg[i]   <= {`TKY_ROB_W{1'b0}};
      end
    end else begin
      live_reg <= live_after;
      train_reg <= train_next & ~commit_vec & ~killed;
      counted_reg <= counted_next & ~commit_vec & ~killed;
      recount_reg <= recount_next & ~commit_vec & ~killed;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_disp_ld_valid[k]) begin
          inst_tid_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]]   <= s_disp_ld_tid[k];
          inst_entry_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= disp_entry[k];
          inst_rob_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]]   <= s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
        end
      end
    end
  end

endmodule
