// Load-address predictor lookup and training

`include "tky_lsu_defs.vh"

module tky_lap_lookup #(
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

    // Registered trainings, and the looked-up records still live
    input wire [                 1:0] trn_valid,
    input wire [                 1:0] look_live,
    input wire [`TKY_MAX_THREADS-1:0] repairing,

    // Counted records that mismatched in the previous cycle, whose entries are not steady now
    input wire [                 1:0] mis_known,
    input wire [2*`TKY_LAP_IDX_W-1:0] mis_entry,

    // Counts of the looked-up entries, per thread
    input wire [`TKY_MAX_THREADS*2*(`TKY_LQ_IDX_W+1)-1:0] look_inflight,
    input wire [                  `TKY_MAX_THREADS*2-1:0] look_steady,

    // Lookup and training results
    output reg  [                 1:0] look_hit,
    output wire [2*`TKY_LAP_IDX_W-1:0] look_entry,
    output wire [ 2*`TKY_LQ_IDX_W-1:0] look_idx,
    output reg  [                 1:0] trn_match,
    output reg                         trn_pair_match,

    // Prediction, two cycles after dispatch
    output reg [                1:0] lap_ld_valid,
    output reg [                1:0] lap_ld_launch,
    output reg [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    output reg [    2*`TKY_VA_W-1:0] lap_ld_va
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

  // Entry valid bits
  reg  [     ENTRIES-1:0] valid_reg;
  reg  [     ENTRIES-1:0] valid_next;

  // Record tags and entries
  reg  [       TAG_W-1:0] inst_tag_reg    [0:LQ_DEPTH-1];
  reg  [     ENTRY_W-1:0] inst_entry_reg  [0:LQ_DEPTH-1];

  // Newest write set of each record's entry, as the table's newest set will be at the next edge
  reg  [    LQ_DEPTH-1:0] inst_newest_reg;
  reg  [    LQ_DEPTH-1:0] inst_newest;

  // Lookup stage, one cycle after dispatch
  reg  [             1:0] look_valid_reg;
  reg  [             1:0] look_ready_reg;
  reg  [             1:0] look_issued_reg;
  reg                     look_step_reg;
  reg  [2*`TKY_TID_W-1:0] look_tid_reg;
  reg  [       IDX_W-1:0] look_idx_reg    [         0:1];
  reg  [     ENTRY_W-1:0] look_entry_reg  [         0:1];
  reg  [       TAG_W-1:0] look_tag_reg    [         0:1];
  reg  [  `TKY_ROB_W-1:0] look_rob_reg    [         0:1];

  // Training stage, one cycle after commit
  reg  [     ENTRY_W-1:0] trn_entry_reg   [         0:1];
  reg  [       TAG_W-1:0] trn_tag_reg     [         0:1];

  wire [   `TKY_VA_W-1:0] trn_addr        [         0:1];

  assign trn_addr[0] = trn_va[0+:`TKY_VA_W];
  assign trn_addr[1] = trn_va[`TKY_VA_W+:`TKY_VA_W];

  assign look_entry = {look_entry_reg[1], look_entry_reg[0]};
  assign look_idx = {look_idx_reg[1], look_idx_reg[0]};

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

  // Tell whether first + second equals sum without a carry chain. Every bit's carry-in is
  // implied by its sum bit and must equal the carry-out of the bit below.
  function automatic sum_equal;
    input [`TKY_VA_W-1:0] first;
    input [`TKY_VA_W-1:0] second;
    input [`TKY_VA_W-1:0] sum;
    reg [`TKY_VA_W-1:0] carry_in;
    reg [`TKY_VA_W-2:0] carry_out;
    begin
      carry_in = first ^ second ^ sum;
      carry_out = (first[`TKY_VA_W-2:0] & second[`TKY_VA_W-2:0]) |
          ((first[`TKY_VA_W-2:0] ^ second[`TKY_VA_W-2:0]) & ~sum[`TKY_VA_W-2:0]);
      sum_equal = carry_in == {carry_out, 1'b0};
    end
  endfunction

  // Tell whether address minus last fits a signed stride. The carry out of the low bits picks
  // which high differences of 0, +1 or -1 fit, and each is checked without a carry chain.
  localparam [`TKY_VA_W-1:0] HIGH_ONE = 1 << (STRIDE_W - 1);

  function automatic stride_fits;
    input [`TKY_VA_W-1:0] address;
    input [`TKY_VA_W-1:0] last;
    reg [`TKY_VA_W-1:0] address_high;
    reg [`TKY_VA_W-1:0] last_high;
    reg low_carry;
    begin
      address_high = {address[`TKY_VA_W-1:STRIDE_W-1], {(STRIDE_W - 1) {1'b0}}};
      last_high = {last[`TKY_VA_W-1:STRIDE_W-1], {(STRIDE_W - 1) {1'b0}}};
      low_carry = address[STRIDE_W-2:0] >= last[STRIDE_W-2:0];
      stride_fits = address_high == last_high ||
          (low_carry ? sum_equal(address_high, HIGH_ONE, last_high) :
           sum_equal(last_high, HIGH_ONE, address_high));
    end
  endfunction

  // Sign-extend a stride to an address
  function automatic [`TKY_VA_W-1:0] widen;
    input [STRIDE_W-1:0] stride;
    begin
      widen = {{(`TKY_VA_W - STRIDE_W) {stride[STRIDE_W-1]}}, stride};
    end
  endfunction

  // Table of training-written fields
  reg  [        READS-1:0] rd_en;
  reg  [READS*ENTRY_W-1:0] rd_entry;
  wire [  READS*ROW_W-1:0] rd_data;
  reg  [              1:0] wr_valid;
  reg  [    2*ENTRY_W-1:0] wr_entry;
  reg  [      2*ROW_W-1:0] wr_data;
  reg  [              1:0] hint_set;
  reg  [              3:0] hint_pend;
  reg  [              3:0] hint_done;
  wire [              1:0] pend_valid;
  wire [    2*ENTRY_W-1:0] pend_entry;
  wire [              1:0] write_keep;
  wire [        READS-1:0] read_set;

  tky_lap_table #(
      .READS(READS),
      .HINTS(READS - PORT_TRAIN),
      .ROW_W(ROW_W)
  ) u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en     (rd_en),
      .rd_entry  (rd_entry),
      .rd_data   (rd_data),
      .hint_set  (hint_set),
      .hint_pend (hint_pend),
      .hint_done (hint_done),
      .pend_valid(pend_valid),
      .pend_entry(pend_entry),
      .write_keep(write_keep),
      .read_set  (read_set),
      .wr_valid  (wr_valid),
      .wr_entry  (wr_entry),
      .wr_data   (wr_data)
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
      disp_entry[k] = {
        s_disp_ld_tid[k],
        disp_slot,
        s_disp_ld_pc[k*`TKY_PC_W+1+:SET_W] ^ s_disp_ld_pc[k*`TKY_PC_W+SET_W+1+:SET_W]
      };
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

  // Compare every record's entry with the write buffer, so that a commit only selects
  reg [LQ_DEPTH-1:0] pend_match [0:1];
  reg [LQ_DEPTH-1:0] write_match[0:1];

  always @* begin : match_records
    integer i;
    integer s;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (s = 0; s < 2; s = s + 1) begin
        pend_match[s][i]  = pend_valid[s] && pend_entry[s*ENTRY_W+:ENTRY_W] == inst_entry_reg[i];
        write_match[s][i] = write_keep[s] && wr_entry[s*ENTRY_W+:ENTRY_W] == inst_entry_reg[i];
      end
      inst_newest[i] = pend_match[1][i] ? 1'b1 : (pend_match[0][i] ? 1'b0 : inst_newest_reg[i]);
    end
  end

  // Select each committed record's entry, tag and buffer hints through a decoded index, so that
  // no index bit fans out to every record
  reg [ENTRY_W-1:0] cmt_entry[0:1];
  reg [  TAG_W-1:0] cmt_tag  [0:1];
  reg [        4:0] cmt_hint [0:1];

  always @* begin : select_commits
    integer k;
    integer i;
    reg hot;

    for (k = 0; k < 2; k = k + 1) begin
      cmt_entry[k] = {ENTRY_W{1'b0}};
      cmt_tag[k]   = {TAG_W{1'b0}};
      cmt_hint[k]  = 5'd0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        hot = s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0];
        cmt_entry[k] = cmt_entry[k] | ({ENTRY_W{hot}} & inst_entry_reg[i]);
        cmt_tag[k] = cmt_tag[k] | ({TAG_W{hot}} & inst_tag_reg[i]);
        cmt_hint[k] = cmt_hint[k] | ({5{hot}} & {
          inst_newest[i], write_match[1][i], write_match[0][i], pend_match[1][i], pend_match[0][i]
        });
      end
    end
  end

  // Read the table for dispatches and commits
  always @* begin : drive_reads
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      rd_en[k] = s_disp_ld_valid[k];
      rd_entry[k*ENTRY_W+:ENTRY_W] = disp_entry[k];
      rd_en[PORT_TRAIN+k] = s_ldcmt_valid[k];
      rd_entry[(PORT_TRAIN+k)*ENTRY_W+:ENTRY_W] = cmt_entry[k];
      hint_set[k] = cmt_hint[k][4];
      hint_pend[k*2+:2] = cmt_hint[k][3:2];
      hint_done[k*2+:2] = cmt_hint[k][1:0];
    end
  end

  // Check, count, predict and form the address of each looked-up dispatch
  reg [           1:0] look_count;
  reg [           1:0] look_pred;
  reg [           1:0] look_issue;
  reg [           1:0] look_missed;
  reg [           1:0] look_killed;
  reg [ `TKY_VA_W-1:0] look_va     [0:1];
  reg [   ENTRY_W-1:0] entry;
  reg [     ROW_W-1:0] look_row;
  reg [   COUNT_W-1:0] count;
  reg [     COUNT_W:0] look_mult;
  reg [`TKY_ROB_W-1:0] kill_rob;
  reg [`TKY_TID_W-1:0] look_tid;

  always @* begin : lookup
    integer k;
    integer j;

    for (k = 0; k < 2; k = k + 1) begin
      entry = look_entry_reg[k];
      look_row = rd_data[k*ROW_W+:ROW_W];
      look_issue[k] = look_issued_reg[k];
      for (j = 0; j < 2; j = j + 1) begin
        if (s_ldis_valid[j] && s_ldis_lq_idx[j*IDX_W+:IDX_W] == look_idx_reg[k])
          look_issue[k] = 1'b1;
      end
      look_tid = look_tid_reg[k*`TKY_TID_W+:`TKY_TID_W];
      kill_rob = s_flush_rob[look_tid*`TKY_ROB_W+:`TKY_ROB_W];
      look_killed[k] = look_live[k] && s_flush_valid[look_tid] &&
          (look_rob_reg[k] - kill_rob < ROB_HALF);
      look_hit[k] = look_valid_reg[k] && look_ready_reg[k] && valid_reg[entry] &&
          look_row[TAG_LSB+:TAG_W] == look_tag_reg[k];
      look_count[k] = look_hit[k] && !look_killed[k] &&
          !(pflush_valid && entry[ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot});
      look_missed[k] = 1'b0;
      for (j = 0; j < 2; j = j + 1) begin
        if (mis_known[j] && mis_entry[j*ENTRY_W+:ENTRY_W] == entry) look_missed[k] = 1'b1;
      end
      look_pred[k] = look_count[k] && look_steady[look_tid*2+k] && !look_missed[k] &&
          !repairing[look_tid] && !look_issue[k];
      count = look_inflight[(look_tid*2+k)*COUNT_W+:COUNT_W];
      look_mult = {1'b0, count} + ((k == 1 && look_step_reg) ? 2 : 1);
      look_va[k] = advance(
        look_row[LAST_LSB+:`TKY_VA_W],
        look_row[STRIDE_LSB+:STRIDE_W],
        look_row[TRIPLE_LSB+:TRIPLE_W],
        look_mult
      );
    end
  end

  // Train both commit slots in order
  reg [  STRIDE_W-1:0] train_stride     [0:1];
  reg [  TRIPLE_W-1:0] train_triple     [0:1];
  reg                  same_train;
  reg [  TRIPLE_W-1:0] triple_addr      [0:1];
  reg                  older_fits;

  reg [ `TKY_VA_W-1:0] view_last;
  reg [  STRIDE_W-1:0] delta;
  reg [  TRIPLE_W-1:0] view_triple_last;
  reg                  delta_fits;
  reg                  known;
  reg [ `TKY_VA_W-1:0] last_older;
  reg [ `TKY_VA_W-1:0] stride_older;

  // Match each slot against its own row, and the younger slot of a pair on one entry against
  // each new stride the older slot can leave. The younger slot takes the row's stride, the older
  // address minus the row's last, or zero, so each case is checked on the row without the
  // subtraction, and the older slot's result only selects.
  reg [           1:0] row_known;
  reg [           1:0] row_match;
  reg                  pair_known;
  reg [           2:0] pair_case;
  reg [TRIPLE_LSB-1:0] match_row;

  always @* begin : match_rows
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      match_row = rd_data[(PORT_TRAIN+k)*ROW_W+:TRIPLE_LSB];
      row_known[k] = valid_reg[trn_entry_reg[k]] && match_row[TAG_LSB+:TAG_W] == trn_tag_reg[k];
      row_match[k] = row_known[k] && sum_equal(match_row[LAST_LSB+:`TKY_VA_W],
                                               widen(match_row[STRIDE_LSB+:STRIDE_W]), trn_addr[k]);
    end
    last_older   = rd_data[PORT_TRAIN*ROW_W+LAST_LSB+:`TKY_VA_W];
    stride_older = widen(rd_data[PORT_TRAIN*ROW_W+STRIDE_LSB+:STRIDE_W]);
    older_fits   = stride_fits(trn_addr[0], last_older);
    pair_known   = trn_tag_reg[0] == trn_tag_reg[1];
    pair_case[0] = sum_equal(trn_addr[0], stride_older, trn_addr[1]);
    pair_case[1] = sum_equal(trn_addr[1], last_older, {trn_addr[0][`TKY_VA_W-2:0], 1'b0});
    pair_case[2] = trn_addr[1] == trn_addr[0];

    if (row_match[0]) trn_pair_match = pair_known && pair_case[0];
    else if (row_known[0] && older_fits) trn_pair_match = pair_known && pair_case[1];
    else trn_pair_match = pair_known && pair_case[2];
    trn_match  = row_match;
    same_train = &trn_valid && trn_entry_reg[0] == trn_entry_reg[1];
  end

  // Form the trained rows, the younger slot of a pair seeing the older one's row
  always @* begin : train
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      triple_addr[k] = {trn_addr[k][TRIPLE_W-2:0], 1'b0} + trn_addr[k][TRIPLE_W-1:0];
    end
    for (k = 0; k < 2; k = k + 1) begin
      if (k == 1 && same_train) begin
        view_last = trn_addr[0];
        known     = pair_known;
      end else begin
        view_last = rd_data[(PORT_TRAIN+k)*ROW_W+LAST_LSB+:`TKY_VA_W];
        known     = row_known[k];
      end

      delta = trn_addr[k][STRIDE_W-1:0] - view_last[STRIDE_W-1:0];
      delta_fits = stride_fits(trn_addr[k], view_last);
      view_triple_last = {view_last[TRIPLE_W-2:0], 1'b0} + view_last[TRIPLE_W-1:0];

      // A matching training leaves the stride as it was, and its delta equals that stride, so
      // the match result stays off the write data and drives only the ports.
      train_stride[k] = {STRIDE_W{1'b0}};
      train_triple[k] = {TRIPLE_W{1'b0}};
      if (known && delta_fits) begin
        train_stride[k] = delta;
        train_triple[k] = triple_addr[k] - view_triple_last;
      end

      wr_valid[k] = trn_valid[k];
      wr_entry[k*ENTRY_W+:ENTRY_W] = trn_entry_reg[k];
      wr_data[k*ROW_W+:ROW_W] = {train_triple[k], train_stride[k], trn_addr[k], trn_tag_reg[k]};
    end
  end

  // Set trained entries valid and clear a flushed partition
  always @* begin : next_valid
    integer n;
    integer k;

    valid_next = valid_reg;
    for (k = 0; k < 2; k = k + 1) begin
      if (trn_valid[k]) valid_next[trn_entry_reg[k]] = 1'b1;
    end
    if (pflush_valid) begin
      for (n = 0; n < ENTRIES; n = n + 1) begin
        if (n[ENTRY_W-1:SET_W] == {pflush_tid, pflush_slot}) valid_next[n] = 1'b0;
      end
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
      look_rob_reg[k]    <= s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
      look_idx_reg[k]    <= disp_ld_lq_idx[k*IDX_W+:IDX_W];
      look_entry_reg[k]  <= disp_entry[k];
      look_tag_reg[k]    <= disp_tag[k];
    end
    look_step_reg <= disp_step;
  end

  // Capture committed records for training in the next cycle
  always @(posedge clk) begin : capture_commits
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      trn_entry_reg[k] <= cmt_entry[k];
      trn_tag_reg[k]   <= cmt_tag[k];
    end
  end

  // Follow the newest write set of every record's entry, taking a dispatched record's from its
  // table read
  always @(posedge clk) begin : update_newest
    integer k;

    if (!rst_n) begin
      inst_newest_reg <= {LQ_DEPTH{1'b0}};
    end else begin
      inst_newest_reg <= inst_newest;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_disp_ld_valid[k]) inst_newest_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= read_set[k];
      end
    end
  end

  // Update the valid bits
  always @(posedge clk) begin : update_control
    if (!rst_n) begin
      valid_reg <= {ENTRIES{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  // Keep record tags and entries without reset because the record live bits guard them
  always @(posedge clk) begin : update_tags
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      if (s_disp_ld_valid[k]) begin
        inst_tag_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]]   <= disp_tag[k];
        inst_entry_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= disp_entry[k];
      end
    end
  end

  // Register the predictions
  always @(posedge clk) begin : drive_predictions
    if (!rst_n) begin
      lap_ld_valid <= 2'b00;
      lap_ld_launch <= 2'b00;
      lap_ld_lq_idx <= {(2 * IDX_W) {1'b0}};
      lap_ld_va <= {(2 * `TKY_VA_W) {1'b0}};
    end else begin
      lap_ld_valid <= look_count;
      lap_ld_launch <= look_pred;
      lap_ld_lq_idx <= {look_idx_reg[1], look_idx_reg[0]};
      lap_ld_va <= {look_va[1], look_va[0]};
    end
  end

endmodule
