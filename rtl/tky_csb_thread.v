// Committed store buffer, one thread

`include "tky_lsu_defs.vh"

module tky_csb_thread #(
    parameter ENABLE = 1,
    parameter THREAD = 0
) (
    input wire clk,
    input wire rst_n,

    // Copy from the SQ
    input  wire                         copy_valid,
    input  wire [ `TKY_LINE_ADDR_W-1:0] copy_line,
    input  wire [                  2:0] copy_word,
    input  wire [2*`TKY_WORD_BYTES-1:0] copy_mask,
    input  wire [      2*`TKY_XLEN-1:0] copy_data,
    output wire                         copy_ready,

    // Forward search, one per load pipe
    input  wire [                      1:0] fwd_e1_valid,
    input  wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input  wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input  wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    output wire [                      1:0] fwd_cand,
    output wire [         2*`TKY_PPN_W-1:0] fwd_ppn,
    output wire [                      1:0] fwd_covers,
    output wire [          2*`TKY_XLEN-1:0] fwd_data,
    output wire [     2*`TKY_CSB_IDX_W-1:0] fwd_csb_idx,

    // Drain to the control pipe
    output reg                         drain_valid,
    output reg  [  `TKY_CSB_IDX_W-1:0] drain_csb_idx,
    output reg  [`TKY_LINE_ADDR_W-1:0] drain_line,
    output reg  [ `TKY_LINE_BYTES-1:0] drain_mask,
    output reg  [  `TKY_LINE_BITS-1:0] drain_data,
    input  wire                        drain_take,

    // Drain results
    input wire                       drain_done_valid,
    input wire [     `TKY_TID_W-1:0] drain_done_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] done_csb_idx,
    input wire                       drain_retry_valid,
    input wire [     `TKY_TID_W-1:0] drain_retry_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] retry_csb_idx,
    input wire                       retry_mshr_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] retry_mshr_idx,
    input wire                       drain_error_valid,
    input wire [     `TKY_TID_W-1:0] drain_error_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] error_csb_idx,
    input wire                       mshr_fill_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                       mshr_fill_error,

    // Wake and status
    output wire                      free_valid,
    output reg  [`TKY_CSB_IDX_W-1:0] free_idx,
    output wire                      empty
);

  localparam E = `TKY_CSB_PER_THREAD;
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_QUEUED = 2'd0;
  localparam [ST_W-1:0] ST_SENT = 2'd1;
  localparam [ST_W-1:0] ST_WRITTEN = 2'd2;
  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;
  localparam LINE_OFF_W = 6;
  localparam SET_OFF_W = `TKY_PAGE_OFF_W - LINE_OFF_W;
  localparam [`TKY_TID_W-1:0] OWN_TID = THREAD;

  // Results of this thread's drains
  wire                          done_valid = drain_done_valid && (drain_done_tid == OWN_TID);
  wire                          retry_valid = drain_retry_valid && (drain_retry_tid == OWN_TID);
  wire                          error_valid = drain_error_valid && (drain_error_tid == OWN_TID);

  // Control state
  reg  [                 E-1:0] valid_reg;
  reg  [                 E-1:0] valid_next;
  reg  [            E*ST_W-1:0] state_reg;
  reg  [            E*ST_W-1:0] state_next;
  reg  [                 E-1:0] wait_reg;
  reg  [                 E-1:0] wait_next;
  reg  [ E*`TKY_MSHR_IDX_W-1:0] wait_idx_reg;
  reg  [ E*`TKY_MSHR_IDX_W-1:0] wait_idx_next;
  reg  [               E*E-1:0] age_reg;
  reg  [               E*E-1:0] age_next;
  reg  [    `TKY_CSB_IDX_W-1:0] young_idx_reg;
  reg  [    `TKY_CSB_IDX_W-1:0] young_idx_next;

  // Entry payload
  reg  [E*`TKY_LINE_ADDR_W-1:0] line_reg;
  reg  [E*`TKY_LINE_ADDR_W-1:0] line_next;
  reg  [ E*`TKY_LINE_BYTES-1:0] mask_reg;
  reg  [ E*`TKY_LINE_BYTES-1:0] mask_next;
  reg  [  E*`TKY_LINE_BITS-1:0] data_reg;
  reg  [  E*`TKY_LINE_BITS-1:0] data_next;

  // Per-cycle events
  reg  [                 E-1:0] pending;
  reg  [                 E-1:0] send_hot;
  reg  [                 E-1:0] free_hot;
  reg  [                 E-1:0] write_hot;
  reg  [                 E-1:0] retry_hot;
  reg  [                 E-1:0] younger_than_retry;
  reg  [    `TKY_CSB_IDX_W-1:0] alloc_idx;
  reg                           young_mergeable;
  reg  [  `TKY_LINE_ADDR_W-1:0] young_line;
  reg  [              ST_W-1:0] young_state;
  wire [   `TKY_LINE_BYTES-1:0] copy_mask_line;
  wire [    `TKY_LINE_BITS-1:0] copy_data_line;
  wire [    `TKY_LINE_BITS-1:0] copy_bit_mask;
  wire                          copy_fire;
  wire                          merge;
  wire                          young_valid;
  wire                          fill_wake;


  // Pick the next drain in age order
  always @(*) begin : drain_pick
    integer i;
    integer j;
    for (i = 0; i < E; i = i + 1) begin
      pending[i] = valid_reg[i] && (state_reg[i*ST_W+:ST_W] == ST_QUEUED);
    end
    for (i = 0; i < E; i = i + 1) begin
      send_hot[i] = pending[i];
      for (j = 0; j < E; j = j + 1) begin
        if (pending[j] && age_reg[i*E+j]) send_hot[i] = 1'b0;
      end
    end
    drain_csb_idx = {`TKY_CSB_IDX_W{1'b0}};
    drain_valid   = 1'b0;
    drain_line    = {`TKY_LINE_ADDR_W{1'b0}};
    drain_mask    = {`TKY_LINE_BYTES{1'b0}};
    drain_data    = {`TKY_LINE_BITS{1'b0}};
    for (i = 0; i < E; i = i + 1) begin
      if (send_hot[i]) begin
        drain_csb_idx = i[`TKY_CSB_IDX_W-1:0];
        drain_valid   = !wait_reg[i];
        drain_line    = line_reg[i*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W];
        drain_mask    = mask_reg[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES];
        drain_data    = data_reg[i*`TKY_LINE_BITS+:`TKY_LINE_BITS];
      end
    end
  end

  // Free written entries one cycle after the write
  always @(*) begin : free_pick
    integer i;
    for (i = 0; i < E; i = i + 1) begin
      free_hot[i] = valid_reg[i] && (state_reg[i*ST_W+:ST_W] == ST_WRITTEN);
    end
    free_idx = {`TKY_CSB_IDX_W{1'b0}};
    for (i = 0; i < E; i = i + 1) begin
      if (free_hot[i]) free_idx = i[`TKY_CSB_IDX_W-1:0];
    end
  end

  assign free_valid = |free_hot;
  assign empty = ~|valid_reg;

  // Find the lowest free slot for a new entry
  always @(*) begin : alloc_pick
    integer i;
    alloc_idx = {`TKY_CSB_IDX_W{1'b0}};
    for (i = E - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) alloc_idx = i[`TKY_CSB_IDX_W-1:0];
    end
  end

  assign copy_ready = (ENABLE != 0) && rst_n && !(&valid_reg);
  assign copy_fire  = copy_valid && copy_ready;

  // Merge only into the youngest entry, and only while it is neither offered nor sent
  always @(*) begin : merge_check
    integer i;
    young_line  = {`TKY_LINE_ADDR_W{1'b0}};
    young_state = ST_QUEUED;
    for (i = 0; i < E; i = i + 1) begin
      if (young_idx_reg == i[`TKY_CSB_IDX_W-1:0]) begin
        young_line  = line_reg[i*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W];
        young_state = state_reg[i*ST_W+:ST_W];
      end
    end
    young_mergeable = (young_state == ST_QUEUED) &&
        !(drain_valid && (drain_csb_idx == young_idx_reg));
  end

  assign young_valid = valid_reg[young_idx_reg];
  assign merge = young_valid && young_mergeable && (young_line == copy_line);

  // Place the 16-byte window in the line
  assign copy_mask_line = {{(`TKY_LINE_BYTES - 2 * `TKY_WORD_BYTES) {1'b0}}, copy_mask} <<
      {copy_word, 3'b000};
  assign copy_data_line = {{(`TKY_LINE_BITS - 2 * `TKY_XLEN) {1'b0}}, copy_data} <<
      {copy_word, 6'b000000};
  genvar g;
  generate
    for (g = 0; g < `TKY_LINE_BYTES; g = g + 1) begin : g_bit_mask
      assign copy_bit_mask[g*8+:8] = {8{copy_mask_line[g]}};
    end
  endgenerate

  assign fill_wake = mshr_fill_valid && !mshr_fill_error;

  // Find drains that a retry has dropped
  always @(*) begin : retry_scope
    integer i;
    integer j;
    for (i = 0; i < E; i = i + 1) begin
      retry_hot[i] = retry_valid && (retry_csb_idx == i[`TKY_CSB_IDX_W-1:0]);
    end
    younger_than_retry = {E{1'b0}};
    for (i = 0; i < E; i = i + 1) begin
      if (retry_hot[i] && valid_reg[i]) begin
        for (j = 0; j < E; j = j + 1) begin
          if (age_reg[j*E+i]) younger_than_retry[j] = 1'b1;
        end
      end
    end
  end

  // Next entry state
  always @(*) begin : entry_next
    integer i;
    integer j;
    integer b;
    valid_next = valid_reg;
    state_next = state_reg;
    wait_next = wait_reg;
    wait_idx_next = wait_idx_reg;
    age_next = age_reg;
    young_idx_next = young_idx_reg;
    line_next = line_reg;
    mask_next = mask_reg;
    data_next = data_reg;
    write_hot = {E{1'b0}};

    for (i = 0; i < E; i = i + 1) begin

      // Ownership fill wakes a waiting entry
      if (wait_reg[i] && fill_wake &&
          (wait_idx_reg[i*`TKY_MSHR_IDX_W+:`TKY_MSHR_IDX_W] == mshr_fill_idx)) begin
        wait_next[i] = 1'b0;
      end

      // Offer taken
      if (drain_take && drain_valid && send_hot[i]) state_next[i*ST_W+:ST_W] = ST_SENT;

      // The control pipe drops the younger drains of the thread without a report
      if (younger_than_retry[i] && (state_reg[i*ST_W+:ST_W] == ST_SENT)) begin
        state_next[i*ST_W+:ST_W] = ST_QUEUED;
      end

      // Retry rewinds the entry
      if (retry_hot[i] && valid_reg[i] && (state_reg[i*ST_W+:ST_W] == ST_SENT)) begin
        state_next[i*ST_W+:ST_W] = ST_QUEUED;
        wait_next[i] = retry_mshr_valid && !(fill_wake && (mshr_fill_idx == retry_mshr_idx));
        wait_idx_next[i*`TKY_MSHR_IDX_W+:`TKY_MSHR_IDX_W] = retry_mshr_idx;
      end

      // Written or dropped
      if (valid_reg[i] &&
          ((done_valid && (done_csb_idx == i[`TKY_CSB_IDX_W-1:0])) ||
           (error_valid && (error_csb_idx == i[`TKY_CSB_IDX_W-1:0])))) begin
        state_next[i*ST_W+:ST_W] = ST_WRITTEN;
        wait_next[i] = 1'b0;
      end

      // Free
      if (free_hot[i]) valid_next[i] = 1'b0;
    end

    // Merge or allocate
    if (copy_fire && merge) begin
      for (i = 0; i < E; i = i + 1) begin
        if (young_idx_reg == i[`TKY_CSB_IDX_W-1:0]) begin
          write_hot[i] = 1'b1;
          mask_next[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES] =
              mask_reg[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES] | copy_mask_line;
        end
      end
    end else if (copy_fire) begin
      young_idx_next = alloc_idx;
      for (i = 0; i < E; i = i + 1) begin
        write_hot[i] = (alloc_idx == i[`TKY_CSB_IDX_W-1:0]);
        if (write_hot[i]) begin
          valid_next[i] = 1'b1;
          state_next[i*ST_W+:ST_W] = ST_QUEUED;
          wait_next[i] = 1'b0;
          line_next[i*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W] = copy_line;
          mask_next[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES] = copy_mask_line;
          age_next[i*E+:E] = valid_reg;
          for (j = 0; j < E; j = j + 1) age_next[j*E+i] = 1'b0;
        end
      end
    end

    // Write only the copied bytes, for a new entry as for a merge. The bytes outside its mask
    // are never read, so a new entry need not clear them.
    for (i = 0; i < E; i = i + 1) begin
      for (b = 0; b < `TKY_LINE_BITS; b = b + 1) begin
        if (write_hot[i] && copy_bit_mask[b]) data_next[i*`TKY_LINE_BITS+b] = copy_data_line[b];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {E{1'b0}};
      state_reg <= {(E * ST_W) {1'b0}};
      wait_reg <= {E{1'b0}};
      wait_idx_reg <= {(E * `TKY_MSHR_IDX_W) {1'b0}};
      age_reg <= {(E * E) {1'b0}};
      young_idx_reg <= {`TKY_CSB_IDX_W{1'b0}};
      line_reg <= {(E * `TKY_LINE_ADDR_W) {1'b0}};
      mask_reg <= {(E * `TKY_LINE_BYTES) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      state_reg <= state_next;
      wait_reg <= wait_next;
      wait_idx_reg <= wait_idx_next;
      age_reg <= age_next;
      young_idx_reg <= young_idx_next;
      line_reg <= line_next;
      mask_reg <= mask_next;
    end
  end

  always @(posedge clk) begin
    data_reg <= data_next;
  end

  // Forward search per load pipe
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_fwd
      reg  [              E-1:0] match;
      reg  [              E-1:0] youngest;
      reg                        e2_valid_reg;
      reg  [              E-1:0] e2_pick_reg;
      reg  [                2:0] e2_word_reg;
      reg  [`TKY_WORD_BYTES-1:0] e2_mask_reg;
      reg  [     `TKY_PPN_W-1:0] sel_upper;
      reg  [`TKY_WORD_BYTES-1:0] sel_mask;
      reg  [      `TKY_XLEN-1:0] sel_data;
      reg  [ `TKY_CSB_IDX_W-1:0] sel_idx;
      reg  [`TKY_LINE_BYTES-1:0] e1_entry_mask;
      reg  [`TKY_LINE_BYTES-1:0] e2_entry_mask;
      reg  [ `TKY_LINE_BITS-1:0] e2_entry_data;
      wire [                2:0] e1_word;
      wire [      SET_OFF_W-1:0] e1_set;
      wire                       e1_valid;

      assign e1_valid = fwd_e1_valid[g] && (fwd_e1_tid[g*`TKY_TID_W+:`TKY_TID_W] == OWN_TID);
      assign e1_word  = fwd_e1_va[g*WORD_OFF_W+:3];
      assign e1_set   = fwd_e1_va[g*WORD_OFF_W+3+:SET_OFF_W];

      // Match on VA[11:3] and bytes, pick the youngest
      always @(*) begin : e1_match
        integer i;
        integer j;
        for (i = 0; i < E; i = i + 1) begin
          e1_entry_mask = mask_reg[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES];
          match[i] = e1_valid && valid_reg[i] &&
              (line_reg[i*`TKY_LINE_ADDR_W+:SET_OFF_W] == e1_set) &&
              (|(e1_entry_mask[e1_word*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] &
                 fwd_e1_mask[g*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]));
        end
        for (i = 0; i < E; i = i + 1) begin
          youngest[i] = match[i];
          for (j = 0; j < E; j = j + 1) begin
            if (match[j] && age_reg[j*E+i]) youngest[i] = 1'b0;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          e2_valid_reg <= 1'b0;
          e2_pick_reg  <= {E{1'b0}};
          e2_word_reg  <= 3'd0;
          e2_mask_reg  <= {`TKY_WORD_BYTES{1'b0}};
        end else begin
          e2_valid_reg <= |match;
          e2_pick_reg  <= youngest;
          e2_word_reg  <= e1_word;
          e2_mask_reg  <= fwd_e1_mask[g*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
        end
      end

      // Select the picked entry's word
      always @(*) begin : e2_select
        integer i;
        sel_upper = {`TKY_PPN_W{1'b0}};
        sel_mask  = {`TKY_WORD_BYTES{1'b0}};
        sel_data  = {`TKY_XLEN{1'b0}};
        sel_idx   = {`TKY_CSB_IDX_W{1'b0}};
        for (i = 0; i < E; i = i + 1) begin
          e2_entry_mask = mask_reg[i*`TKY_LINE_BYTES+:`TKY_LINE_BYTES];
          e2_entry_data = data_reg[i*`TKY_LINE_BITS+:`TKY_LINE_BITS];
          if (e2_pick_reg[i]) begin
            sel_upper = sel_upper | line_reg[i*`TKY_LINE_ADDR_W+SET_OFF_W+:`TKY_PPN_W];
            sel_mask  = sel_mask | e2_entry_mask[e2_word_reg*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
            sel_data  = sel_data | e2_entry_data[e2_word_reg*`TKY_XLEN+:`TKY_XLEN];
            sel_idx   = sel_idx | i[`TKY_CSB_IDX_W-1:0];
          end
        end
      end

      // An entry freed since E1 was written to the cache before this load read it. The load pipe
      // compares the page, so that the result crosses one unit boundary.
      assign fwd_cand[g] = e2_valid_reg && (|(e2_pick_reg & valid_reg));
      assign fwd_ppn[g*`TKY_PPN_W+:`TKY_PPN_W] = sel_upper;
      assign fwd_covers[g] = ~|(e2_mask_reg & ~sel_mask);
      assign fwd_data[g*`TKY_XLEN+:`TKY_XLEN] = sel_data;
      assign fwd_csb_idx[g*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] = sel_idx;
    end
  endgenerate

endmodule
