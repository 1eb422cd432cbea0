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

    // Prediction, two cycles after dispatch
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
  localparam SET_W = `TKY_LAP_SET_W;
  localparam TAG_W = `TKY_LAP_TAG_W;
  localparam STRIDE_W = `TKY_LAP_STRIDE_W;
  localparam TRIPLE_W = STRIDE_W + 2;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam COUNT_W = IDX_W + 1;
  localparam PRODUCT_W = STRIDE_W + COUNT_W + 1;
  localparam HIGH_W = `TKY_VA_W - PRODUCT_W;
  localparam DIGITS = (COUNT_W + 2) / 2;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Table row fields
  localparam TAG_LSB = 0;
  localparam LAST_LSB = TAG_LSB + TAG_W;
  localparam STRIDE_LSB = LAST_LSB + `TKY_VA_W;
  localparam TRIPLE_LSB = STRIDE_LSB + STRIDE_W;
  localparam ROW_W = TRIPLE_LSB + TRIPLE_W;

  // Table read ports
  localparam READS = 4;
  localparam PORT_TRAIN = 2;

  // Entry state kept in flops
  reg [      ENTRIES-1:0] valid_reg;
  reg [      ENTRIES-1:0] valid_next;
  reg [      ENTRIES-1:0] synced_reg;
  reg [      ENTRIES-1:0] synced_next;
  reg [`TKY_LAP_ST_W-1:0] state_reg       [ 0:ENTRIES-1];
  reg [`TKY_LAP_ST_W-1:0] state_next      [ 0:ENTRIES-1];
  reg [      COUNT_W-1:0] count_reg       [ 0:ENTRIES-1];
  reg [      COUNT_W-1:0] count_next      [ 0:ENTRIES-1];

  // Instance records, one per LQ entry
  reg [     LQ_DEPTH-1:0] live_reg;
  reg [     LQ_DEPTH-1:0] live_next;
  reg [     LQ_DEPTH-1:0] train_reg;
  reg [     LQ_DEPTH-1:0] train_next;
  reg [     LQ_DEPTH-1:0] counted_reg;
  reg [     LQ_DEPTH-1:0] counted_next;
  reg [     LQ_DEPTH-1:0] recount_reg;
  reg [     LQ_DEPTH-1:0] recount_next;
  reg [     LQ_DEPTH-1:0] inst_tid_reg;
  reg [      ENTRY_W-1:0] inst_entry_reg  [0:LQ_DEPTH-1];
  reg [        TAG_W-1:0] inst_tag_reg    [0:LQ_DEPTH-1];
  reg [   `TKY_ROB_W-1:0] inst_rob_reg    [0:LQ_DEPTH-1];

  // Lookup stage, one cycle after dispatch
  reg [              1:0] look_valid_reg;
  reg [              1:0] look_ready_reg;
  reg [              1:0] look_issued_reg;
  reg                     look_step_reg;
  reg [ 2*`TKY_TID_W-1:0] look_tid_reg;
  reg [        IDX_W-1:0] look_idx_reg    [         0:1];
  reg [      ENTRY_W-1:0] look_entry_reg  [         0:1];
  reg [        TAG_W-1:0] look_tag_reg    [         0:1];

  // Training stage, one cycle after commit
  reg [              1:0] trn_valid_reg;
  reg [              1:0] trn_counted_reg;
  reg [              1:0] trn_looked_reg;
  reg [              3:0] trn_same_reg;
  reg [              1:0] trn_clear_reg;
  reg [              1:0] trn_counted;
  reg [      ENTRY_W-1:0] trn_entry_reg   [         0:1];
  reg [        TAG_W-1:0] trn_tag_reg     [         0:1];
  reg [    `TKY_VA_W-1:0] trn_addr_reg    [         0:1];

  // Index a PC into its partition
  function automatic [ENTRY_W-1:0] entry_of;
    input [`TKY_TID_W-1:0] tid;
    input [`TKY_CTX_W-1:0] slot;
    input [2*SET_W:1] pc;
    begin
      entry_of = {tid, slot, pc[SET_W:1] ^ pc[2*SET_W:SET_W+1]};
    end
  endfunction

  // Pick one of 0, 1, 2 or 3 strides by a two-bit digit
  function automatic [PRODUCT_W-1:0] multiple;
    input [1:0] digit;
    input [STRIDE_W-1:0] stride;
    input [TRIPLE_W-1:0] triple;
    begin
      case (digit)
        2'd1: multiple = {{(PRODUCT_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
        2'd2: multiple = {{(PRODUCT_W - STRIDE_W - 1) {stride[STRIDE_W-1]}}, stride, 1'b0};
        2'd3: multiple = {{(PRODUCT_W - TRIPLE_W) {triple[TRIPLE_W-1]}}, triple};
        default: multiple = {PRODUCT_W{1'b0}};
      endcase
    end
  endfunction

  // Form last + stride x count from two-bit digits of the count
  function automatic [`TKY_VA_W-1:0] advance;
    input [`TKY_VA_W-1:0] last;
    input [STRIDE_W-1:0] stride;
    input [TRIPLE_W-1:0] triple;
    input [COUNT_W:0] count;
    reg [PRODUCT_W-1:0] product;
    reg [PRODUCT_W:0] low;
    reg [2*DIGITS-1:0] digits;
    integer j;
    begin
      digits = {(2 * DIGITS) {1'b0}};
      digits[COUNT_W:0] = count;
      product = {PRODUCT_W{1'b0}};
      for (j = 0; j < DIGITS; j = j + 1) begin
        product = product + (multiple(digits[2*j+:2], stride, triple) << (2 * j));
      end

      // Add the low part, then step the high part by the carry and the sign
      low = {1'b0, last[PRODUCT_W-1:0]} + {1'b0, product};
      case ({
        low[PRODUCT_W], product[PRODUCT_W-1]
      })
        2'b10:
        advance = {last[`TKY_VA_W-1:PRODUCT_W] + {{(HIGH_W - 1) {1'b0}}, 1'b1}, low[PRODUCT_W-1:0]};
        2'b01:
        advance = {last[`TKY_VA_W-1:PRODUCT_W] - {{(HIGH_W - 1) {1'b0}}, 1'b1}, low[PRODUCT_W-1:0]};
        default: advance = {last[`TKY_VA_W-1:PRODUCT_W], low[PRODUCT_W-1:0]};
      endcase
    end
  endfunction

  // Table of training-written fields
  reg  [        READS-1:0] rd_en;
  reg  [READS*ENTRY_W-1:0] rd_entry;
  wire [  READS*ROW_W-1:0] rd_data;
  reg  [              1:0] wr_valid;
  reg  [    2*ENTRY_W-1:0] wr_entry;
  reg  [      2*ROW_W-1:0] wr_data;

  tky_lap_table #(
      .READS(READS),
      .ROW_W(ROW_W)
  ) u_table (
      .clk     (clk),
      .rst_n   (rst_n),
      .rd_en   (rd_en),
      .rd_entry(rd_entry),
      .rd_data (rd_data),
      .wr_valid(wr_valid),
      .wr_entry(wr_entry),
      .wr_data (wr_data)
  );

  // Find the entry of both dispatch slots
  reg [   ENTRY_W-1:0] disp_entry   [0:1];
  reg [     TAG_W-1:0] disp_tag     [0:1];
  reg [           1:0] disp_ready;
  reg [           1:0] disp_flushed;
  reg [           1:0] disp_issued;
  reg                  disp_step;
  reg [`TKY_CTX_W-1:0] disp_slot;

  always @* begin : find_entries
    integer k;
    integer j;

    for (k = 0; k < 2; k = k + 1) begin
      disp_slot = ctx_slot[s_disp_ld_tid[k]*`TKY_CTX_W+:`TKY_CTX_W];
      disp_entry[k] = entry_of(s_disp_ld_tid[k], disp_slot, s_disp_ld_pc[k*`TKY_PC_W+1+:2*SET_W]);
      disp_tag[k] = s_disp_ld_pc[k*`TKY_PC_W+SET_W+1+:TAG_W];
      disp_flushed[k] = pflush_valid && pflush_tid == s_disp_ld_tid[k] && pflush_slot == disp_slot;
      disp_ready[k] = ctx_ready[s_disp_ld_tid[k]] && !disp_flushed[k];
      disp_issued[k] = 1'b0;
      for (j = 0; j < 2; j = j + 1) begin
        if (s_ldis_valid[j] && s_ldis_lq_idx[j*IDX_W+:IDX_W] == disp_ld_lq_idx[k*IDX_W+:IDX_W])
          disp_issued[k] = 1'b1;
      end
    end
    disp_step = &s_disp_ld_valid && disp_entry[0] == disp_entry[1] && disp_tag[0] == disp_tag[1];
  end

  // Read the table for dispatches and commits
  always @* begin : drive_reads
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      rd_en[k] = s_disp_ld_valid[k];
      rd_entry[k*ENTRY_W+:ENTRY_W] = disp_entry[k];
      rd_en[PORT_TRAIN+k] = s_ldcmt_valid[k];
      rd_entry[(PORT_TRAIN+k)*ENTRY_W+:ENTRY_W] = inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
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

  // Threads still recounting after a flush
  reg [`TKY_MAX_THREADS-1:0] repairing;

  always @* begin : find_repairs
    integer i;

    repairing = {`TKY_MAX_THREADS{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (live_reg[i] && recount_reg[i]) repairing[inst_tid_reg[i]] = 1'b1;
    end
  end

  // Count, predict and form the address of each looked-up dispatch
  reg [          1:0] look_count;
  reg [          1:0] look_pred;
  reg [          1:0] look_issue;
  reg [`TKY_VA_W-1:0] look_va    [0:1];
  reg [  ENTRY_W-1:0] look_entry;
  reg [    ROW_W-1:0] look_row;
  reg [    COUNT_W:0] look_mult;

  always @* begin : lookup
    integer k;
    integer j;

    for (k = 0; k < 2; k = k + 1) begin
      look_entry = look_entry_reg[k];
      look_row = rd_data[k*ROW_W+:ROW_W];
      look_issue[k] = look_issued_reg[k];
      for (j = 0; j < 2; j = j + 1) begin
        if (s_ldis_valid[j] && s_ldis_lq_idx[j*IDX_W+:IDX_W] == look_idx_reg[k])
          look_issue[k] = 1'b1;
      end
      look_count[k] = look_valid_reg[k] && look_ready_reg[k] && valid_reg[look_entry] &&
          look_row[TAG_LSB+:TAG_W] == look_tag_reg[k] && !killed[look_idx_reg[k]] &&
          !(pflush_valid && look_entry[ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot});
      look_pred[k] = look_count[k] && state_reg[look_entry] == `TKY_LAP_STEADY && synced_reg[look_entry] &&
          !repairing[look_tid_reg[k*`TKY_TID_W+:`TKY_TID_W]] && !look_issue[k];
      look_mult = {1'b0, count_reg[look_entry]} + ((k == 1 && look_step_reg) ? 2 : 1);
      look_va[k] = advance(
        look_row[LAST_LSB+:`TKY_VA_W],
        look_row[STRIDE_LSB+:STRIDE_W],
        look_row[TRIPLE_LSB+:TRIPLE_W],
        look_mult
      );
    end
  end

  // Train both commit slots in order
  reg [              1:0] t_clear;
  reg [              1:0] t_match;
  reg [              1:0] t_counted;
  reg [     STRIDE_W-1:0] t_stride         [0:1];
  reg [     TRIPLE_W-1:0] t_triple         [0:1];
  reg [`TKY_LAP_ST_W-1:0] t_state          [0:1];
  reg                     same_train;
  reg [     TRIPLE_W-1:0] triple_addr      [0:1];

  reg                     view_valid;
  reg [        TAG_W-1:0] view_tag;
  reg [    `TKY_VA_W-1:0] view_last;
  reg [     STRIDE_W-1:0] view_stride;
  reg [     TRIPLE_W-1:0] view_triple;
  reg [`TKY_LAP_ST_W-1:0] view_state;
  reg [        ROW_W-1:0] train_row;
  reg [    `TKY_VA_W-1:0] delta;
  reg [     TRIPLE_W-1:0] view_triple_last;
  reg                     delta_fits;

  always @* begin : train
    integer k;

    same_train = &trn_valid_reg && trn_entry_reg[0] == trn_entry_reg[1];
    for (k = 0; k < 2; k = k + 1) begin
      triple_addr[k] = {trn_addr_reg[k][TRIPLE_W-2:0], 1'b0} + trn_addr_reg[k][TRIPLE_W-1:0];
    end
    for (k = 0; k < 2; k = k + 1) begin
      // Read the entry as the older slot left it
      train_row = rd_data[(PORT_TRAIN+k)*ROW_W+:ROW_W];
      if (k == 1 && same_train) begin
        view_valid   = 1'b1;
        view_tag     = trn_tag_reg[0];
        view_last    = trn_addr_reg[0];
        view_stride  = t_stride[0];
        view_triple  = t_triple[0];
        view_state   = t_state[0];
        t_counted[k] = trn_counted[1] && !t_clear[0];
      end else begin
        view_valid   = valid_reg[trn_entry_reg[k]];
        view_tag     = train_row[TAG_LSB+:TAG_W];
        view_last    = train_row[LAST_LSB+:`TKY_VA_W];
        view_stride  = train_row[STRIDE_LSB+:STRIDE_W];
        view_triple  = train_row[TRIPLE_LSB+:TRIPLE_W];
        view_state   = state_reg[trn_entry_reg[k]];
        t_counted[k] = trn_counted[k];
      end

      delta = trn_addr_reg[k] - view_last;
      view_triple_last = {view_last[TRIPLE_W-2:0], 1'b0} + view_last[TRIPLE_W-1:0];
      delta_fits = delta[`TKY_VA_W-1:STRIDE_W-1] == {(`TKY_VA_W - STRIDE_W + 1) {1'b0}} ||
          delta[`TKY_VA_W-1:STRIDE_W-1] == {(`TKY_VA_W - STRIDE_W + 1) {1'b1}};

      t_match[k] = 1'b0;
      t_clear[k] = 1'b1;
      t_stride[k] = {STRIDE_W{1'b0}};
      t_triple[k] = {TRIPLE_W{1'b0}};
      t_state[k] = `TKY_LAP_INIT;
      if (view_valid && view_tag == trn_tag_reg[k]) begin
        if (delta_fits && delta[STRIDE_W-1:0] == view_stride) begin
          t_match[k]  = 1'b1;
          t_clear[k]  = 1'b0;
          t_stride[k] = view_stride;
          t_triple[k] = view_triple;
          t_state[k]  = (view_state == `TKY_LAP_INIT) ? `TKY_LAP_TRANSIENT : `TKY_LAP_STEADY;
        end else if (delta_fits) begin
          t_stride[k] = delta[STRIDE_W-1:0];
          t_triple[k] = triple_addr[k] - view_triple_last;
        end
      end
      t_clear[k] = t_clear[k] && trn_valid_reg[k];

      wr_valid[k] = trn_valid_reg[k];
      wr_entry[k*ENTRY_W+:ENTRY_W] = trn_entry_reg[k];
      wr_data[k*ROW_W+:ROW_W] = {t_triple[k], t_stride[k], trn_addr_reg[k], trn_tag_reg[k]};
    end
  end

  // Pick the two lowest records waiting to be counted again
  reg [        1:0] pick_valid;
  reg [  IDX_W-1:0] pick_idx   [0:1];
  reg [ENTRY_W-1:0] pick_entry [0:1];

  always @* begin : pick_recount
    integer i;

    pick_valid  = 2'b00;
    pick_idx[0] = {IDX_W{1'b0}};
    pick_idx[1] = {IDX_W{1'b0}};
    for (i = LQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (live_reg[i] && recount_reg[i]) begin
        pick_valid[1] = pick_valid[0];
        pick_idx[1]   = pick_idx[0];
        pick_valid[0] = 1'b1;
        pick_idx[0]   = i[IDX_W-1:0];
      end
    end
    pick_entry[0] = inst_entry_reg[pick_idx[0]];
    pick_entry[1] = inst_entry_reg[pick_idx[1]];
  end

  // Compute the next entry and record state in update order
  reg [LQ_DEPTH-1:0] commit_vec;
  reg [LQ_DEPTH-1:0] disp_vec;
  // The top index bit is unused in a 32-entry LQ build
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] rec_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [ENTRY_W-1:0] ent;
  reg [COUNT_W-1:0] count_keep;
  reg [1:0] look_add;
  reg [1:0] add_count;
  reg [1:0] sub_count;
  reg clear_count;
  reg drop_count;

  always @* begin : next_state
    integer n;
    integer i;
    integer k;

    disp_vec = {LQ_DEPTH{1'b0}};
    commit_vec = {LQ_DEPTH{1'b0}};
    ent = {ENTRY_W{1'b0}};
    valid_next = valid_reg;
    synced_next = synced_reg;
    live_next = live_reg;
    train_next = train_reg;
    counted_next = counted_reg;
    recount_next = recount_reg;
    for (n = 0; n < ENTRIES; n = n + 1) state_next[n] = state_reg[n];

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
    for (k = 0; k < 2; k = k + 1) begin
      if (pick_valid[k]) begin
        counted_next[pick_idx[k]] = 1'b1;
        recount_next[pick_idx[k]] = 1'b0;
      end
    end

    // Apply the trainings, the younger slot last
    for (k = 0; k < 2; k = k + 1) begin
      if (trn_valid_reg[k]) begin
        ent = trn_entry_reg[k];
        valid_next[ent] = 1'b1;
        state_next[ent] = t_state[k];
        if (t_clear[k]) synced_next[ent] = 1'b0;
        if (t_match[k] && t_counted[k]) synced_next[ent] = 1'b1;
      end
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (t_clear[k] && inst_entry_reg[i] == trn_entry_reg[k]) begin
          counted_next[i] = 1'b0;
          recount_next[i] = 1'b0;
        end
      end
    end

    // Count looked-up dispatches after the trainings
    for (k = 0; k < 2; k = k + 1) begin
      if (look_count[k]) counted_next[look_idx_reg[k]] = 1'b1;
    end

    // Send mispredicted entries back to init
    for (k = 0; k < 2; k = k + 1) begin
      rec_idx = mis_lq_idx[k*IDX_W+:IDX_W];
      if (mis_valid[k] && live_reg[rec_idx] && counted_reg[rec_idx])
        state_next[inst_entry_reg[rec_idx]] = `TKY_LAP_INIT;
    end

    // Flush: recount the surviving records of the thread
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (s_flush_valid[inst_tid_reg[i]] && live_reg[i] && !killed[i] &&
          (counted_next[i] || recount_next[i])) begin
        counted_next[i] = 1'b0;
        recount_next[i] = 1'b1;
      end
      commit_vec[i] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_ldcmt_valid[k] && s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          commit_vec[i] = 1'b1;
      end
    end

    // Clear a flushed partition last
    if (pflush_valid) begin
      for (n = 0; n < ENTRIES; n = n + 1) begin
        if (n[ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot}) valid_next[n] = 1'b0;
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (!disp_vec[i] && inst_entry_reg[i][ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot}) begin
          train_next[i]   = 1'b0;
          counted_next[i] = 1'b0;
          recount_next[i] = 1'b0;
        end
      end
    end
  end

  // Move the in-flight counts. Each decremented count is formed ahead, so the late training
  // result only selects one.
  always @* begin : next_counts
    integer n;
    integer k;

    for (n = 0; n < ENTRIES; n = n + 1) begin
      add_count = 2'd0;
      look_add = 2'd0;
      sub_count = 2'd0;
      clear_count = 1'b0;
      drop_count = s_flush_valid[n[ENTRY_W-1:ENTRY_W-`TKY_TID_W]] ||
          (pflush_valid && n[ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot});
      for (k = 0; k < 2; k = k + 1) begin
        if (pick_valid[k] && pick_entry[k] == n[ENTRY_W-1:0]) add_count = add_count + 2'd1;
        if (look_count[k] && look_entry_reg[k] == n[ENTRY_W-1:0]) look_add = look_add + 2'd1;
        if (trn_valid_reg[k] && trn_entry_reg[k] == n[ENTRY_W-1:0]) begin
          if (t_clear[k]) clear_count = 1'b1;
          if (t_match[k] && t_counted[k]) sub_count = sub_count + 2'd1;
        end
      end
      count_keep = count_reg[n] + {{(COUNT_W - 2) {1'b0}}, add_count} +
          {{(COUNT_W - 2) {1'b0}}, look_add};
      case (sub_count)
        2'd1: count_next[n] = count_keep - {{(COUNT_W - 1) {1'b0}}, 1'b1};
        2'd2: count_next[n] = count_keep - {{(COUNT_W - 2) {1'b0}}, 2'd2};
        default: count_next[n] = count_keep;
      endcase
      if (clear_count) count_next[n] = {{(COUNT_W - 2) {1'b0}}, look_add};
      if (drop_count) count_next[n] = {COUNT_W{1'b0}};
    end
  end

  // Split the counted state of committing records from the late training clears
  reg [LQ_DEPTH-1:0] counted_kept;
  reg [LQ_DEPTH-1:0] counted_looked;
  reg [LQ_DEPTH-1:0] count_dropped;

  always @* begin : split_counted
    integer i;
    integer k;

    counted_kept   = counted_reg;
    counted_looked = {LQ_DEPTH{1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      if (pick_valid[k]) counted_kept[pick_idx[k]] = 1'b1;
      if (look_count[k]) counted_looked[look_idx_reg[k]] = 1'b1;
    end
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      count_dropped[i] = s_flush_valid[inst_tid_reg[i]] || (pflush_valid && !disp_vec[i] &&
          inst_entry_reg[i][ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot});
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

  // Capture dispatches for the lookup in the next cycle
  always @(posedge clk) begin : capture_dispatches
    integer k;

    if (!rst_n) begin
      look_valid_reg <= 2'b00;
    end else begin
      look_valid_reg <= s_disp_ld_valid;
    end
    for (k = 0; k < 2; k = k + 1) begin
      look_ready_reg[k]  <= disp_ready[k];
      look_issued_reg[k] <= disp_issued[k];
      look_tid_reg[k*`TKY_TID_W+:`TKY_TID_W] <= s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W];
      look_idx_reg[k]    <= disp_ld_lq_idx[k*IDX_W+:IDX_W];
      look_entry_reg[k]  <= disp_entry[k];
      look_tag_reg[k]    <= disp_tag[k];
    end
    look_step_reg <= disp_step;
  end

  // Capture committed records for training in the next cycle
  always @(posedge clk) begin : capture_commits
    integer k;
    integer j;

    if (!rst_n) begin
      trn_valid_reg   <= 2'b00;
      trn_counted_reg <= 2'b00;
      trn_looked_reg  <= 2'b00;
      trn_same_reg    <= 4'b0000;
      trn_clear_reg   <= 2'b00;
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        trn_valid_reg[k] <= s_ldcmt_valid[k] && live_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]] &&
            train_next[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        trn_counted_reg[k] <= counted_kept[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        trn_looked_reg[k] <= counted_looked[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
        for (j = 0; j < 2; j = j + 1) begin
          trn_same_reg[2*k+j] <= trn_valid_reg[j] &&
              inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]] == trn_entry_reg[j];
        end
      end
      trn_clear_reg <= t_clear;
    end
    for (k = 0; k < 2; k = k + 1) begin
      trn_entry_reg[k] <= inst_entry_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      trn_tag_reg[k]   <= inst_tag_reg[s_ldcmt_lq_idx[k*IDX_W+:IDX_W]];
      trn_addr_reg[k]  <= cmt_va[k*`TKY_VA_W+:`TKY_VA_W];
    end
  end

  // Update entry and record state
  always @(posedge clk) begin : update_control
    integer n;
    integer i;
    integer k;

    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
      synced_reg <= {ENTRIES{1'b0}};
      live_reg <= {LQ_DEPTH{1'b0}};
      train_reg <= {LQ_DEPTH{1'b0}};
      counted_reg <= {LQ_DEPTH{1'b0}};
      recount_reg <= {LQ_DEPTH{1'b0}};
      inst_tid_reg <= {LQ_DEPTH{1'b0}};
      for (n = 0; n < ENTRIES; n = n + 1) begin
        state_reg[n] <= `TKY_LAP_INIT;
        count_reg[n] <= {COUNT_W{1'b0}};
      end
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        inst_entry_reg[i] <= {ENTRY_W{1'b0}};
        inst_rob_reg[i]   <= {`TKY_ROB_W{1'b0}};
      end
    end else begin
      valid_reg <= valid_next;
      synced_reg <= synced_next;
      live_reg <= live_next & ~commit_vec & ~killed;
      train_reg <= train_next & ~commit_vec & ~killed;
      counted_reg <= counted_next & ~commit_vec & ~killed;
      recount_reg <= recount_next & ~commit_vec & ~killed;
      for (n = 0; n < ENTRIES; n = n + 1) begin
        state_reg[n] <= state_next[n];
        count_reg[n] <= count_next[n];
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (s_disp_ld_valid[k]) begin
          inst_tid_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]]   <= s_disp_ld_tid[k];
          inst_entry_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= disp_entry[k];
          inst_rob_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]]   <= s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
        end
      end
    end
  end

  // Keep record tags without reset because the live bits guard them
  always @(posedge clk) begin : update_tags
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      if (s_disp_ld_valid[k]) inst_tag_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= disp_tag[k];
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
      lap_ld_valid <= look_count;
      lap_ld_launch <= look_pred;
      lap_ld_lq_idx <= {look_idx_reg[1], look_idx_reg[0]};
      lap_ld_va <= {look_va[1], look_va[0]};
      evt_pred_valid <= look_pred;
      evt_pred_tid <= look_tid_reg;
    end
  end

endmodule
