// Load-address predictor in-flight counts of one thread

`include "tky_lsu_defs.vh"

module tky_lap_count #(
    parameter THREAD = 0
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch, for the counts that the lookup reads in the next cycle
    input wire [               2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [                2*`TKY_PC_W-1:0] s_disp_ld_pc,
    input wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,

    // Partition flush and thread flush
    input wire                        pflush_valid,
    input wire [      `TKY_TID_W-1:0] pflush_tid,
    input wire [      `TKY_CTX_W-1:0] pflush_slot,
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,

    // Counted records that mismatched in the previous cycle, and their entries
    input wire [                 1:0] mis_known,
    input wire [2*`TKY_LAP_IDX_W-1:0] mis_entry,

    // Record state
    input wire [                 1:0] pick_valid,
    input wire [2*`TKY_LAP_IDX_W-1:0] pick_entry,
    input wire [                 1:0] trn_valid,
    input wire [2*`TKY_LAP_IDX_W-1:0] trn_entry,
    input wire [                 1:0] trn_counted,

    // Lookup and training results
    input wire [                 1:0] look_hit,
    input wire [2*`TKY_LAP_IDX_W-1:0] look_entry,
    input wire [                 1:0] trn_match,
    input wire                        trn_pair_match,

    // Count and steady state of each dispatch slot's entry, one cycle later
    output reg [2*(`TKY_LQ_IDX_W+1)-1:0] look_inflight,
    output reg [                    1:0] look_steady
);

  localparam ENTRY_W = `TKY_LAP_IDX_W;
  localparam SET_W = `TKY_LAP_SET_W;
  localparam LOCAL_W = ENTRY_W - `TKY_TID_W;
  localparam LOCALS = 1 << LOCAL_W;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam COUNT_W = IDX_W + 1;
  localparam [`TKY_TID_W-1:0] OWN = THREAD;

  // Entry state
  reg [       LOCALS-1:0] synced_reg;
  reg [       LOCALS-1:0] synced_next;
  reg [`TKY_LAP_ST_W-1:0] state_reg   [0:LOCALS-1];
  reg [`TKY_LAP_ST_W-1:0] state_next  [0:LOCALS-1];
  reg [      COUNT_W-1:0] count_reg   [0:LOCALS-1];
  reg [      COUNT_W-1:0] count_next  [0:LOCALS-1];

  // Send the entries of last cycle's mismatches back to init before any use
  reg [`TKY_LAP_ST_W-1:0] state_now   [0:LOCALS-1];

  always @* begin : apply_mismatches
    integer n;
    integer k;

    for (n = 0; n < LOCALS; n = n + 1) begin
      state_now[n] = state_reg[n];
      for (k = 0; k < 2; k = k + 1) begin
        if (mis_known[k] && mis_entry[k*ENTRY_W+:ENTRY_W] == {OWN, n[LOCAL_W-1:0]})
          state_now[n] = `TKY_LAP_INIT;
      end
    end
  end

  // Clear the entries of trainings that did not match
  wire [1:0] match;
  wire [1:0] trn_clear;
  wire       same_train;

  tky_lap_match u_match (
      .trn_valid     (trn_valid),
      .trn_entry     (trn_entry),
      .trn_match     (trn_match),
      .trn_pair_match(trn_pair_match),
      .same_train    (same_train),
      .match         (match),
      .clear         (trn_clear)
  );

  // Find the training state of both slots, the younger slot seeing the older one's result
  reg [1:0] train_counted;
  reg [`TKY_LAP_ST_W-1:0] train_state[0:1];
  reg [`TKY_LAP_ST_W-1:0] view_state;
  reg [LOCAL_W-1:0] trn_local[0:1];

  always @* begin : find_training
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      trn_local[k] = trn_entry[k*ENTRY_W+:LOCAL_W];
      if (k == 1 && same_train) begin
        view_state = train_state[0];
        train_counted[k] = trn_counted[1] && !trn_clear[0];
      end else begin
        view_state = state_now[trn_local[k]];
        train_counted[k] = trn_counted[k];
      end
      train_state[k] = `TKY_LAP_INIT;
      if (match[k])
        train_state[k] = (view_state == `TKY_LAP_INIT) ? `TKY_LAP_TRANSIENT : `TKY_LAP_STEADY;
    end
  end

  // Apply the trainings, the younger slot last
  always @* begin : next_state
    integer n;
    integer k;

    synced_next = synced_reg;
    for (n = 0; n < LOCALS; n = n + 1) state_next[n] = state_now[n];

    for (k = 0; k < 2; k = k + 1) begin
      if (trn_valid[k] && trn_entry[k*ENTRY_W+LOCAL_W+:`TKY_TID_W] == OWN) begin
        state_next[trn_local[k]] = train_state[k];
        if (trn_clear[k]) synced_next[trn_local[k]] = 1'b0;
        if (match[k] && train_counted[k]) synced_next[trn_local[k]] = 1'b1;
      end
    end
  end

  // Move the in-flight counts. Each decremented count is formed ahead, so the late training
  // result only selects one.
  reg [COUNT_W-1:0] count_keep;
  reg [        1:0] look_add;
  reg [        1:0] add_count;
  reg [        1:0] sub_count;
  reg               clear_count;
  reg               drop_count;

  always @* begin : next_counts
    integer n;
    integer k;

    for (n = 0; n < LOCALS; n = n + 1) begin
      add_count = 2'd0;
      look_add = 2'd0;
      sub_count = 2'd0;
      clear_count = 1'b0;
      drop_count = s_flush_valid[THREAD] ||
          (pflush_valid && {OWN, n[LOCAL_W-1:SET_W]} == {pflush_tid, pflush_slot});
      for (k = 0; k < 2; k = k + 1) begin
        if (pick_valid[k] && pick_entry[k*ENTRY_W+:ENTRY_W] == {OWN, n[LOCAL_W-1:0]})
          add_count = add_count + 2'd1;
        if (look_hit[k] && look_entry[k*ENTRY_W+:ENTRY_W] == {OWN, n[LOCAL_W-1:0]})
          look_add = look_add + 2'd1;
        if (trn_valid[k] && trn_entry[k*ENTRY_W+:ENTRY_W] == {OWN, n[LOCAL_W-1:0]}) begin
          if (trn_clear[k]) clear_count = 1'b1;
          if (match[k] && train_counted[k]) sub_count = sub_count + 2'd1;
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

  // Find the local entry of both dispatch slots
  reg [LOCAL_W-1:0] disp_local[0:1];

  always @* begin : find_entries
    integer k;
    reg [`TKY_CTX_W-1:0] slot;

    for (k = 0; k < 2; k = k + 1) begin
      slot = ctx_slot[s_disp_ld_tid[k]*`TKY_CTX_W+:`TKY_CTX_W];
      disp_local[k] = {
        slot, s_disp_ld_pc[k*`TKY_PC_W+1+:SET_W] ^ s_disp_ld_pc[k*`TKY_PC_W+SET_W+1+:SET_W]
      };
    end
  end

  // Update entry state
  always @(posedge clk) begin : update_control
    integer n;

    if (!rst_n) begin
      synced_reg <= {LOCALS{1'b0}};
      for (n = 0; n < LOCALS; n = n + 1) begin
        state_reg[n] <= `TKY_LAP_INIT;
        count_reg[n] <= {COUNT_W{1'b0}};
      end
    end else begin
      synced_reg <= synced_next;
      for (n = 0; n < LOCALS; n = n + 1) begin
        state_reg[n] <= state_next[n];
        count_reg[n] <= count_next[n];
      end
    end
  end

  // Read the next state of the dispatched entries, which equals the lookup's view a cycle later.
  // The lookup takes these from flops, so the count read stays out of its address add.
  always @(posedge clk) begin : read_dispatched
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      look_inflight[k*COUNT_W+:COUNT_W] <= count_next[disp_local[k]];
      look_steady[k] <= state_next[disp_local[k]] == `TKY_LAP_STEADY && synced_next[disp_local[k]];
    end
  end

endmodule
