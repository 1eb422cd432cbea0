// Miss status holding registers

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_mshr #(
    parameter THREADS    = 2,
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst_n,

    // Load miss ports, request in E2 and answer in E3
    input  wire [                   1:0] miss_valid,
    input  wire [      2*`TKY_TID_W-1:0] miss_tid,
    input  wire [2*`TKY_LINE_ADDR_W-1:0] miss_line,
    input  wire [                   1:0] miss_kill,
    output reg  [ 2*`TKY_MISS_RSP_W-1:0] miss_rsp_kind,
    output reg  [ 2*`TKY_MSHR_IDX_W-1:0] miss_rsp_idx,

    // Drain miss port, request in C2 and answer in C3
    input  wire                        dmiss_valid,
    input  wire [      `TKY_TID_W-1:0] dmiss_tid,
    input  wire [  `TKY_CSB_IDX_W-1:0] dmiss_csb_idx,
    input  wire [`TKY_LINE_ADDR_W-1:0] dmiss_line,
    input  wire                        dmiss_upgrade,
    input  wire [      `TKY_WAY_W-1:0] dmiss_way,
    output reg  [ `TKY_MISS_RSP_W-1:0] dmiss_rsp_kind,
    output reg  [ `TKY_MSHR_IDX_W-1:0] dmiss_rsp_idx,

    // Hits that use a held line
    input wire [                   1:0] hit_valid,
    input wire [      2*`TKY_TID_W-1:0] hit_tid,
    input wire [2*`TKY_LINE_ADDR_W-1:0] hit_line,
    input wire                          dhit_valid,
    input wire [        `TKY_TID_W-1:0] dhit_tid,
    input wire [  `TKY_LINE_ADDR_W-1:0] dhit_line,

    // Partition
    input  wire [2*`TKY_MAX_THREADS-1:0] mshr_credit,
    output wire [5*`TKY_MAX_THREADS-1:0] mshr_used,
    output wire [2*`TKY_MAX_THREADS-1:0] mshr_req_count,

    // Victim eviction through the control pipe
    output wire                        evict_valid,
    output wire [ `TKY_MSHR_IDX_W-1:0] evict_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] evict_line,
    output wire                        evict_dirty,
    input  wire                        evict_take,
    input  wire                        evict_done_valid,
    input  wire [ `TKY_MSHR_IDX_W-1:0] evict_done_idx,
    input  wire                        evict_done_ok,
    input  wire [      `TKY_WAY_W-1:0] evict_done_way,

    // Reserved ways of one set
    input  wire [`TKY_SET_W-1:0] resv_set,
    output reg  [ `TKY_WAYS-1:0] resv_ways,

    // Entry lookup for fills
    input  wire [ `TKY_MSHR_IDX_W-1:0] lookup_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] lookup_line,
    output wire [      `TKY_WAY_W-1:0] lookup_way,

    // Fill written and errored responses
    input wire                       fill_done_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] fill_done_idx,
    input wire                       rsp_err_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] rsp_err_idx,

    // Write-back buffer contents
    input wire [                 `TKY_WBB_ENTRIES-1:0] wbb_valid,
    input wire [`TKY_WBB_ENTRIES*`TKY_LINE_ADDR_W-1:0] wbb_line,
    input wire                                         wbb_ack_valid,
    input wire [                   `TKY_WBB_IDX_W-1:0] wbb_ack_idx,

    // Read requests
    output wire                        req_valid,
    output reg  [   `TKY_L2_REQ_W-1:0] req_op,
    output wire [ `TKY_MSHR_IDX_W-1:0] req_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] req_line,
    input  wire                        req_take,

    // Grant acks
    output wire                       gack_valid,
    output wire [`TKY_MSHR_IDX_W-1:0] gack_idx,
    input  wire                       gack_take,

    // Fill broadcast
    output wire                       mshr_fill_valid,
    output wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    output wire                       mshr_fill_error,
    output wire                       mshr_free_any,

    // Dropped drain
    output wire                        drain_error_valid,
    output wire [      `TKY_TID_W-1:0] drain_error_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_error_csb_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] drain_error_line
);

  localparam REQS = 3;
  localparam SLOTS = 1 << `TKY_MSHR_IDX_W;
  localparam OP_READ_SHARED = 2'd0;
  localparam OP_READ_UNIQUE = 2'd1;
  localparam OP_UPGRADE = 2'd2;

  // Count hold cycles from the install. An entry leaves HOLD at HOLD_LAST at the latest, and its ack
  // then reaches the port through the L2 interface's output register TKY_GACK_HOLD_MAX cycles after
  // the install, unless an ack of an earlier install still waits there.
  localparam [`TKY_GACK_HOLD_W-1:0] HOLD_LAST = `TKY_GACK_HOLD_MAX - 5'd2;
  localparam [4:0] WAY_COUNT = `TKY_WAYS;

  // Entry state
  reg  [  `TKY_MSHR_ST_W-1:0] state_reg        [           0:SLOTS-1];
  reg  [  `TKY_MSHR_ST_W-1:0] state_next       [           0:SLOTS-1];
  reg  [      `TKY_TID_W-1:0] tid_reg          [           0:SLOTS-1];
  reg  [      `TKY_TID_W-1:0] tid_next         [           0:SLOTS-1];
  reg  [`TKY_LINE_ADDR_W-1:0] line_reg         [           0:SLOTS-1];
  reg  [`TKY_LINE_ADDR_W-1:0] line_next        [           0:SLOTS-1];
  reg  [      `TKY_WAY_W-1:0] way_reg          [           0:SLOTS-1];
  reg  [      `TKY_WAY_W-1:0] way_next         [           0:SLOTS-1];
  reg                         resv_reg         [           0:SLOTS-1];
  reg                         resv_next        [           0:SLOTS-1];
  reg  [                 1:0] op_reg           [           0:SLOTS-1];
  reg  [                 1:0] op_next          [           0:SLOTS-1];
  reg  [`TKY_WBB_ENTRIES-1:0] wbb_wait_reg     [           0:SLOTS-1];
  reg  [`TKY_WBB_ENTRIES-1:0] wbb_wait_next    [           0:SLOTS-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] owner_reg        [           0:SLOTS-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] owner_next       [           0:SLOTS-1];
  reg                         drain_reg        [           0:SLOTS-1];
  reg                         drain_next       [           0:SLOTS-1];
  reg  [  `TKY_CSB_IDX_W-1:0] drain_csb_reg    [           0:SLOTS-1];
  reg  [  `TKY_CSB_IDX_W-1:0] drain_csb_next   [           0:SLOTS-1];
  reg  [`TKY_GACK_HOLD_W-1:0] hold_reg         [           0:SLOTS-1];
  reg  [`TKY_GACK_HOLD_W-1:0] hold_next        [           0:SLOTS-1];
  reg                         used_reg         [           0:SLOTS-1];
  reg                         used_next        [           0:SLOTS-1];
  reg                         dirty_reg        [           0:SLOTS-1];
  reg                         dirty_next       [           0:SLOTS-1];

  // Requests registered at the end of E2 and C2
  reg  [            REQS-1:0] miss_valid_reg;
  reg  [      `TKY_TID_W-1:0] miss_tid_reg     [            0:REQS-1];
  reg  [`TKY_LINE_ADDR_W-1:0] miss_line_reg    [            0:REQS-1];
  reg                         miss_upgrade_reg;
  reg  [      `TKY_WAY_W-1:0] miss_way_reg;
  reg  [  `TKY_CSB_IDX_W-1:0] miss_csb_reg;

  // Hits registered one cycle
  reg  [            REQS-1:0] hit_valid_reg;
  reg  [      `TKY_TID_W-1:0] hit_tid_reg      [            0:REQS-1];
  reg  [`TKY_LINE_ADDR_W-1:0] hit_line_reg     [            0:REQS-1];

  reg                         free_any_reg;
  wire                        wbb_room;
  reg  [                 4:0] used_count_reg   [0:`TKY_MAX_THREADS-1];
  reg  [                 4:0] used_count_next  [0:`TKY_MAX_THREADS-1];
  reg  [                 1:0] req_count_reg    [0:`TKY_MAX_THREADS-1];

  // Per-entry classes
  reg  [           SLOTS-1:0] is_free;
  reg  [           SLOTS-1:0] is_prefill;
  reg  [           SLOTS-1:0] is_shadow;
  reg  [           SLOTS-1:0] is_installed;
  reg  [           SLOTS-1:0] is_evict;
  reg  [           SLOTS-1:0] is_req_ready;
  reg  [           SLOTS-1:0] is_bcast;
  reg  [           SLOTS-1:0] freeing;
  reg  [           SLOTS-1:0] built;
  reg  [           SLOTS-1:0] claim;

  // Broadcast pick
  reg                         bc_valid;
  reg  [ `TKY_MSHR_IDX_W-1:0] bc_idx;
  reg                         bc_error;
  reg                         bc_from_entry;
  reg  [           SLOTS-1:0] bc_onehot;
  reg                         bce_found;
  reg  [ `TKY_MSHR_IDX_W-1:0] bce_pick;

  // Request decisions
  reg  [            REQS-1:0] miss_live;
  reg  [           SLOTS-1:0] match            [            0:REQS-1];
  reg  [            REQS-1:0] miss_retry;
  reg  [            REQS-1:0] miss_join;
  reg  [            REQS-1:0] miss_shadow;
  reg  [ `TKY_MSHR_IDX_W-1:0] miss_join_idx    [            0:REQS-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] miss_owner_idx   [            0:REQS-1];
  reg  [            REQS-1:0] miss_alloc;
  reg  [ `TKY_MSHR_IDX_W-1:0] miss_alloc_idx   [            0:REQS-1];
  reg  [ `TKY_MISS_RSP_W-1:0] miss_kind        [            0:REQS-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] miss_idx         [            0:REQS-1];
  reg  [                 1:0] credit_left      [0:`TKY_MAX_THREADS-1];
  reg  [           SLOTS-1:0] pick_mask;
  reg  [           SLOTS-1:0] pick_onehot      [            0:REQS-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] pick_idx         [            0:REQS-1];
  reg  [            REQS-1:0] pick_ok;
  reg  [                 1:0] pick_used;
  reg  [`TKY_WBB_ENTRIES-1:0] miss_wbb_wait    [            0:REQS-1];
  reg  [                 4:0] miss_claims      [            0:REQS-1];
  reg  [            REQS-1:0] miss_no_way;

  reg                         evict_found;
  reg  [ `TKY_MSHR_IDX_W-1:0] evict_pick;
  reg                         evict_low_found;
  reg  [ `TKY_MSHR_IDX_W-1:0] evict_low_pick;
  reg  [ `TKY_MSHR_IDX_W-1:0] evict_last_reg;
  reg                         req_found;
  reg  [ `TKY_MSHR_IDX_W-1:0] req_pick;

  // Grant acks in install order
  reg  [ `TKY_MSHR_IDX_W-1:0] order_reg        [           0:SLOTS-1];
  reg  [   `TKY_MSHR_IDX_W:0] order_head_reg;
  reg  [   `TKY_MSHR_IDX_W:0] order_tail_reg;
  wire                        order_push;
  wire                        order_empty;
  wire [ `TKY_MSHR_IDX_W-1:0] gack_pick;

  // Register the incoming requests and hits
  always @(posedge clk) begin
    if (!rst_n) begin
      miss_valid_reg <= {REQS{1'b0}};
      hit_valid_reg  <= {REQS{1'b0}};
    end else begin
      miss_valid_reg <= {dmiss_valid, miss_valid};
      hit_valid_reg  <= {dhit_valid, hit_valid};
    end
  end

  // Count each thread's requests, the most MSHRs it can take in the next cycle
  always @(posedge clk) begin : request_count
    integer q;
    for (q = 0; q < `TKY_MAX_THREADS; q = q + 1) begin
      if (!rst_n) begin
        req_count_reg[q] <= 2'd0;
      end else begin
        req_count_reg[q] <= {1'b0, miss_valid[0] & (miss_tid[0+:`TKY_TID_W] == q[`TKY_TID_W-1:0])} +
            {1'b0, miss_valid[1] & (miss_tid[`TKY_TID_W+:`TKY_TID_W] == q[`TKY_TID_W-1:0])} +
            {1'b0, dmiss_valid & (dmiss_tid == q[`TKY_TID_W-1:0])};
      end
    end
  end

  always @(posedge clk) begin
    miss_tid_reg[0]  <= miss_tid[0+:`TKY_TID_W];
    miss_tid_reg[1]  <= miss_tid[`TKY_TID_W+:`TKY_TID_W];
    miss_tid_reg[2]  <= dmiss_tid;
    miss_line_reg[0] <= miss_line[0+:`TKY_LINE_ADDR_W];
    miss_line_reg[1] <= miss_line[`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W];
    miss_line_reg[2] <= dmiss_line;
    miss_upgrade_reg <= dmiss_upgrade;
    miss_way_reg     <= dmiss_way;
    miss_csb_reg     <= dmiss_csb_idx;
    hit_tid_reg[0]   <= hit_tid[0+:`TKY_TID_W];
    hit_tid_reg[1]   <= hit_tid[`TKY_TID_W+:`TKY_TID_W];
    hit_tid_reg[2]   <= dhit_tid;
    hit_line_reg[0]  <= hit_line[0+:`TKY_LINE_ADDR_W];
    hit_line_reg[1]  <= hit_line[`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W];
    hit_line_reg[2]  <= dhit_line;
  end

  // Hold back an eviction that found a dirty victim until the buffer has room
  assign wbb_room = ~&wbb_valid;

  // Classify the entries
  always @(*) begin : entry_classify
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      is_free[i] = (state_reg[i] == `TKY_MSHR_FREE);
      is_prefill[i] = (state_reg[i] == `TKY_MSHR_EVICT) | (state_reg[i] == `TKY_MSHR_EVICTING) |
                      (state_reg[i] == `TKY_MSHR_REQ) | (state_reg[i] == `TKY_MSHR_WAIT) |
                      (state_reg[i] == `TKY_MSHR_ERR);
      is_shadow[i] = (state_reg[i] == `TKY_MSHR_SHADOW);
      is_installed[i] = (state_reg[i] == `TKY_MSHR_HOLD) | (state_reg[i] == `TKY_MSHR_GACK) |
                        (state_reg[i] == `TKY_MSHR_WAKE);
      is_evict[i] = (state_reg[i] == `TKY_MSHR_EVICT) & (~dirty_reg[i] | wbb_room);
      is_req_ready[i] = (state_reg[i] == `TKY_MSHR_REQ) & (wbb_wait_reg[i] == {`TKY_WBB_ENTRIES{1'b0}});
      is_bcast[i] = (state_reg[i] == `TKY_MSHR_ERR) | (state_reg[i] == `TKY_MSHR_WAKE);
      claim[i] = (state_reg[i] == `TKY_MSHR_EVICT) | (state_reg[i] == `TKY_MSHR_EVICTING) |
                 (resv_reg[i] & ~is_free[i]);
    end
  end

  // Pick the lowest entry of each kind, and the eviction after the last one taken.
  // A fixed-priority eviction pick let lower entries of a busy set starve a higher one.
  always @(*) begin : entry_pick
    integer i;
    evict_found     = 1'b0;
    evict_pick      = {`TKY_MSHR_IDX_W{1'b0}};
    evict_low_found = 1'b0;
    evict_low_pick  = {`TKY_MSHR_IDX_W{1'b0}};
    req_found       = 1'b0;
    req_pick        = {`TKY_MSHR_IDX_W{1'b0}};
    bce_found       = 1'b0;
    bce_pick        = {`TKY_MSHR_IDX_W{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (is_evict[i]) begin
        evict_low_found = 1'b1;
        evict_low_pick  = i[`TKY_MSHR_IDX_W-1:0];
      end
      if (is_evict[i] && (i[`TKY_MSHR_IDX_W-1:0] > evict_last_reg)) begin
        evict_found = 1'b1;
        evict_pick  = i[`TKY_MSHR_IDX_W-1:0];
      end
      if (is_req_ready[i]) begin
        req_found = 1'b1;
        req_pick  = i[`TKY_MSHR_IDX_W-1:0];
      end
      if (is_bcast[i]) begin
        bce_found = 1'b1;
        bce_pick  = i[`TKY_MSHR_IDX_W-1:0];
      end
    end

    // Wrap around to the lowest waiting eviction
    if (!evict_found) begin
      evict_found = evict_low_found;
      evict_pick  = evict_low_pick;
    end
  end

  // Remember the last eviction taken
  always @(posedge clk) begin
    if (!rst_n) begin
      evict_last_reg <= {`TKY_MSHR_IDX_W{1'b0}};
    end else if (evict_take) begin
      evict_last_reg <= evict_pick;
    end
  end

  // Choose the fill broadcast, control pipe fills first
  always @(*) begin : fill_pick
    integer i;
    bc_valid      = fill_done_valid | bce_found;
    bc_from_entry = ~fill_done_valid & bce_found;
    bc_idx        = fill_done_valid ? fill_done_idx : bce_pick;
    bc_error      = bc_from_entry & (state_reg[bce_pick] == `TKY_MSHR_ERR);
    bc_onehot     = {SLOTS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      bc_onehot[i] = bc_valid & (bc_idx == i[`TKY_MSHR_IDX_W-1:0]);
    end
  end

  assign mshr_fill_valid     = bc_valid;
  assign mshr_fill_idx       = bc_idx;
  assign mshr_fill_error     = bc_error;

  // Drop the waiting drain of an errored line
  assign drain_error_valid   = bc_error & drain_reg[bce_pick];
  assign drain_error_tid     = tid_reg[bce_pick];
  assign drain_error_csb_idx = drain_csb_reg[bce_pick];
  assign drain_error_line    = line_reg[bce_pick];

  // Match the three requests against the entries
  always @(*) begin : request_match
    integer i;
    integer r;
    miss_live[0] = miss_valid_reg[0] & ~miss_kill[0];
    miss_live[1] = miss_valid_reg[1] & ~miss_kill[1];
    miss_live[2] = miss_valid_reg[2];
    for (r = 0; r < REQS; r = r + 1) begin
      miss_retry[r]     = 1'b0;
      miss_join[r]      = 1'b0;
      miss_shadow[r]    = 1'b0;
      miss_join_idx[r]  = {`TKY_MSHR_IDX_W{1'b0}};
      miss_owner_idx[r] = {`TKY_MSHR_IDX_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        match[r][i] = ~is_free[i] & (line_reg[i] == miss_line_reg[r]);
        if (match[r][i] & (is_installed[i] | bc_onehot[i])) begin
          miss_retry[r] = 1'b1;
        end
        if (match[r][i] & (tid_reg[i] == miss_tid_reg[r]) & (is_prefill[i] | is_shadow[i])) begin
          miss_join[r]     = 1'b1;
          miss_join_idx[r] = i[`TKY_MSHR_IDX_W-1:0];
        end
        if (match[r][i] & (tid_reg[i] != miss_tid_reg[r]) & is_prefill[i]) begin
          miss_shadow[r]    = 1'b1;
          miss_owner_idx[r] = i[`TKY_MSHR_IDX_W-1:0];
        end
      end
    end
  end

  // Note which write-back entries a new miss must wait for
  always @(*) begin : wbb_wait
    integer q;
    integer r;
    for (r = 0; r < REQS; r = r + 1) begin
      for (q = 0; q < `TKY_WBB_ENTRIES; q = q + 1) begin
        miss_wbb_wait[r][q] = wbb_valid[q] &
                            (wbb_line[q*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W] == miss_line_reg[r]) &
                            ~(wbb_ack_valid & (wbb_ack_idx == q[`TKY_WBB_IDX_W-1:0]));
      end
    end
  end

  // Count the ways of each request's set that are reserved or about to be
  always @(*) begin : way_count
    integer i;
    integer r;
    for (r = 0; r < REQS; r = r + 1) begin
      miss_claims[r] = 5'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (claim[i] & (line_reg[i][`TKY_SET_W-1:0] == miss_line_reg[r][`TKY_SET_W-1:0])) begin
          miss_claims[r] = miss_claims[r] + 5'd1;
        end
      end
    end
  end

  // Find the first three free entries
  always @(*) begin : free_find
    integer i;
    integer r;
    for (i = 0; i < SLOTS; i = i + 1) begin
      built[i] = (i < MSHR_COUNT);
    end
    pick_mask = is_free & built;
    for (r = 0; r < REQS; r = r + 1) begin
      pick_ok[r]     = 1'b0;
      pick_idx[r]    = {`TKY_MSHR_IDX_W{1'b0}};
      pick_onehot[r] = {SLOTS{1'b0}};
      for (i = SLOTS - 1; i >= 0; i = i - 1) begin
        if (pick_mask[i]) begin
          pick_ok[r]  = 1'b1;
          pick_idx[r] = i[`TKY_MSHR_IDX_W-1:0];
        end
      end
      if (pick_ok[r]) begin
        pick_onehot[r][pick_idx[r]] = 1'b1;
      end
      pick_mask = pick_mask & ~pick_onehot[r];
    end
  end

  // Decide each request in port order
  always @(*) begin : request_decide
    integer p;
    integer q;
    integer r;
    reg [4:0] set_claims;
    reg earlier_line;
    for (q = 0; q < `TKY_MAX_THREADS; q = q + 1) begin
      credit_left[q] = mshr_credit[2*q+:2];
    end
    pick_used = 2'd0;
    for (r = 0; r < REQS; r = r + 1) begin
      miss_alloc[r]     = 1'b0;
      miss_alloc_idx[r] = {`TKY_MSHR_IDX_W{1'b0}};
      miss_kind[r]      = `TKY_MISS_RETRY;
      miss_idx[r]       = {`TKY_MSHR_IDX_W{1'b0}};

      // Answer FULL when every way of the set is taken, and count same-cycle allocations in it.
      // A shadow entry takes no way.
      set_claims        = miss_claims[r];
      earlier_line      = 1'b0;
      for (p = 0; p < r; p = p + 1) begin
        if (miss_alloc[p] & ~miss_shadow[p] &
            (miss_line_reg[p][`TKY_SET_W-1:0] == miss_line_reg[r][`TKY_SET_W-1:0])) begin
          set_claims = set_claims + 5'd1;
        end
        if (miss_live[p] & (miss_line_reg[p] == miss_line_reg[r])) begin
          earlier_line = 1'b1;
        end
      end
      miss_no_way[r] = ~miss_shadow[r] & (set_claims >= WAY_COUNT);

      // Pipe 1 takes pipe 0's answer for the same line and thread. Any other miss to the line of
      // an earlier port in the same cycle retries.
      if (miss_live[r]) begin
        if ((r == 1) & earlier_line & (miss_tid_reg[1] == miss_tid_reg[0])) begin
          miss_kind[r] = miss_alloc[0] ? `TKY_MISS_JOIN : miss_kind[0];
          miss_idx[r]  = miss_idx[0];
        end else if (earlier_line | miss_retry[r]) begin
          miss_kind[r] = `TKY_MISS_RETRY;
        end else if (miss_join[r]) begin
          miss_kind[r] = `TKY_MISS_JOIN;
          miss_idx[r]  = miss_join_idx[r];
        end else if ((credit_left[miss_tid_reg[r]] != 2'd0) & pick_ok[pick_used] & ~miss_no_way[r]) begin
          miss_alloc[r]                = 1'b1;
          miss_alloc_idx[r]            = pick_idx[pick_used];
          pick_used                    = pick_used + 2'd1;
          credit_left[miss_tid_reg[r]] = credit_left[miss_tid_reg[r]] - 2'd1;
          miss_kind[r]                 = `TKY_MISS_ALLOC;
          miss_idx[r]                  = miss_alloc_idx[r];
        end else begin
          miss_kind[r] = `TKY_MISS_FULL;
        end
      end
    end
  end

  // Answer the ports
  always @(*) begin
    miss_rsp_kind  = {miss_kind[1], miss_kind[0]};
    miss_rsp_idx   = {miss_idx[1], miss_idx[0]};
    dmiss_rsp_kind = miss_kind[2];
    dmiss_rsp_idx  = miss_idx[2];
  end

  // Work out each entry's next state
  always @(*) begin : entry_next
    integer i;
    integer r;
    for (i = 0; i < SLOTS; i = i + 1) begin
      state_next[i]     = state_reg[i];
      tid_next[i]       = tid_reg[i];
      line_next[i]      = line_reg[i];
      way_next[i]       = way_reg[i];
      resv_next[i]      = resv_reg[i];
      op_next[i]        = op_reg[i];
      wbb_wait_next[i]  = wbb_wait_reg[i];
      owner_next[i]     = owner_reg[i];
      drain_next[i]     = drain_reg[i];
      drain_csb_next[i] = drain_csb_reg[i];
      hold_next[i]      = hold_reg[i];
      used_next[i]      = used_reg[i];
      dirty_next[i]     = dirty_reg[i];
      freeing[i]        = 1'b0;

      // Clear write-back waits on their acks
      if (wbb_ack_valid) begin
        wbb_wait_next[i][wbb_ack_idx] = 1'b0;
      end

      case (state_reg[i])
        `TKY_MSHR_EVICT: begin
          if (evict_take & (evict_pick == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_EVICTING;
          end
        end
        `TKY_MSHR_EVICTING: begin
          if (evict_done_valid & (evict_done_idx == i[`TKY_MSHR_IDX_W-1:0])) begin
            if (evict_done_ok) begin
              state_next[i] = `TKY_MSHR_REQ;
              way_next[i]   = evict_done_way;
              resv_next[i]  = 1'b1;
            end else begin
              state_next[i] = `TKY_MSHR_EVICT;
              dirty_next[i] = 1'b1;
            end
          end
        end
        `TKY_MSHR_REQ: begin
          if (req_take & (req_pick == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_WAIT;
          end
        end
        `TKY_MSHR_WAIT: begin
          if (fill_done_valid & (fill_done_idx == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_HOLD;
            hold_next[i]  = {{(`TKY_GACK_HOLD_W - 1) {1'b0}}, 1'b1};
            used_next[i]  = 1'b0;
          end else if (rsp_err_valid & (rsp_err_idx == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_ERR;
          end
        end
        `TKY_MSHR_HOLD: begin
          hold_next[i] = hold_reg[i] + 1'b1;
          for (r = 0; r < REQS; r = r + 1) begin
            if (hit_valid_reg[r] & (hit_tid_reg[r] == tid_reg[i]) & (hit_line_reg[r] == line_reg[i])) begin
              used_next[i] = 1'b1;
            end
          end
          if ((used_reg[i] & (hold_reg[i] >= `TKY_GACK_HOLD_MIN)) | (hold_reg[i] >= HOLD_LAST)) begin
            state_next[i] = `TKY_MSHR_GACK;
          end
        end
        `TKY_MSHR_GACK: begin
          if (gack_take & (gack_pick == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_FREE;
            freeing[i]    = 1'b1;
          end
        end
        `TKY_MSHR_ERR: begin
          if (bc_from_entry & (bce_pick == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_GACK;
          end
        end
        `TKY_MSHR_SHADOW: begin
          if (bc_valid & (bc_idx == owner_reg[i])) begin
            state_next[i] = `TKY_MSHR_WAKE;
          end
        end
        `TKY_MSHR_WAKE: begin
          if (bc_from_entry & (bce_pick == i[`TKY_MSHR_IDX_W-1:0])) begin
            state_next[i] = `TKY_MSHR_FREE;
            freeing[i]    = 1'b1;
          end
        end
        default: begin
        end
      endcase

      // Record a drain that joins
      if (miss_live[2] & (miss_kind[2] == `TKY_MISS_JOIN) & (miss_idx[2] == i[`TKY_MSHR_IDX_W-1:0])) begin
        drain_next[i] = 1'b1;
        drain_csb_next[i] = miss_csb_reg;
      end

      // Forget everything on free
      if (freeing[i]) begin
        resv_next[i]  = 1'b0;
        drain_next[i] = 1'b0;
      end

      // Set up a new entry
      for (r = 0; r < REQS; r = r + 1) begin
        if (miss_alloc[r] & (miss_alloc_idx[r] == i[`TKY_MSHR_IDX_W-1:0])) begin
          tid_next[i]      = miss_tid_reg[r];
          line_next[i]     = miss_line_reg[r];
          way_next[i]      = {`TKY_WAY_W{1'b0}};
          resv_next[i]     = 1'b0;
          op_next[i]       = OP_READ_SHARED;
          wbb_wait_next[i] = miss_wbb_wait[r];
          owner_next[i]    = miss_owner_idx[r];
          drain_next[i]    = 1'b0;
          hold_next[i]     = {`TKY_GACK_HOLD_W{1'b0}};
          used_next[i]     = 1'b0;
          dirty_next[i]    = 1'b0;
          state_next[i]    = miss_shadow[r] ? `TKY_MSHR_SHADOW : `TKY_MSHR_EVICT;
          if (r == 2) begin
            op_next[i]    = miss_upgrade_reg ? OP_UPGRADE : OP_READ_UNIQUE;
            drain_next[i] = 1'b1;
            drain_csb_next[i]  = miss_csb_reg;
            if (miss_upgrade_reg & ~miss_shadow[r]) begin
              state_next[i] = `TKY_MSHR_REQ;
              way_next[i]   = miss_way_reg;
              resv_next[i]  = 1'b1;
            end
          end
        end
      end
    end
  end

  // Queue every install and errored response for its grant ack. Acks leave in this order, so a
  // younger ack that the L2 stalls on the port never holds back an older one past its bound.
  assign order_push  = fill_done_valid | bc_error;
  assign order_empty = (order_head_reg == order_tail_reg);
  assign gack_pick   = order_reg[order_head_reg[`TKY_MSHR_IDX_W-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg <= {(`TKY_MSHR_IDX_W + 1) {1'b0}};
      order_tail_reg <= {(`TKY_MSHR_IDX_W + 1) {1'b0}};
    end else begin
      if (order_push) begin
        order_tail_reg <= order_tail_reg + 1'b1;
      end
      if (gack_take) begin
        order_head_reg <= order_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (order_push) begin
      order_reg[order_tail_reg[`TKY_MSHR_IDX_W-1:0]] <= bc_idx;
    end
  end

  // Count entries per thread after this cycle
  always @(*) begin : thread_count
    integer i;
    integer q;
    for (q = 0; q < `TKY_MAX_THREADS; q = q + 1) begin
      used_count_next[q] = 5'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        if ((q < THREADS) & (state_next[i] != `TKY_MSHR_FREE) &
            (tid_next[i] == q[`TKY_TID_W-1:0])) begin
          used_count_next[q] = used_count_next[q] + 5'd1;
        end
      end
    end
  end

  // Update the entries
  always @(posedge clk) begin : entry_update
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (!rst_n || (i >= MSHR_COUNT)) begin
        state_reg[i]    <= `TKY_MSHR_FREE;
        resv_reg[i]     <= 1'b0;
        drain_reg[i]    <= 1'b0;
        wbb_wait_reg[i] <= {`TKY_WBB_ENTRIES{1'b0}};
        hold_reg[i]     <= {`TKY_GACK_HOLD_W{1'b0}};
        used_reg[i]     <= 1'b0;
        dirty_reg[i]    <= 1'b0;
        tid_reg[i]      <= {`TKY_TID_W{1'b0}};
        line_reg[i]     <= {`TKY_LINE_ADDR_W{1'b0}};
      end else begin
        state_reg[i]    <= state_next[i];
        resv_reg[i]     <= resv_next[i];
        drain_reg[i]    <= drain_next[i];
        wbb_wait_reg[i] <= wbb_wait_next[i];
        hold_reg[i]     <= hold_next[i];
        used_reg[i]     <= used_next[i];
        dirty_reg[i]    <= dirty_next[i];
        tid_reg[i]      <= tid_next[i];
        line_reg[i]     <= line_next[i];
      end
      if (i >= MSHR_COUNT) begin
        way_reg[i]   <= {`TKY_WAY_W{1'b0}};
        op_reg[i]    <= 2'd0;
        owner_reg[i] <= {`TKY_MSHR_IDX_W{1'b0}};
        drain_csb_reg[i]  <= {`TKY_CSB_IDX_W{1'b0}};
      end else begin
        way_reg[i]   <= way_next[i];
        op_reg[i]    <= op_next[i];
        owner_reg[i] <= owner_next[i];
        drain_csb_reg[i]  <= drain_csb_next[i];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      free_any_reg <= 1'b0;
    end else begin
      free_any_reg <= |freeing;
    end
  end

  // Register the per-thread counts
  always @(posedge clk) begin : thread_count_update
    integer q;
    for (q = 0; q < `TKY_MAX_THREADS; q = q + 1) begin
      if (!rst_n) begin
        used_count_reg[q] <= 5'd0;
      end else begin
        used_count_reg[q] <= used_count_next[q];
      end
    end
  end

  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_used
      assign mshr_used[5*thread+:5] = used_count_reg[thread];
      assign mshr_req_count[2*thread+:2] = req_count_reg[thread];
    end
  endgenerate

  assign mshr_free_any = free_any_reg;

  // Report the reserved ways of the asked set
  always @(*) begin : reserved_ways
    integer i;
    resv_ways = {`TKY_WAYS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (resv_reg[i] & ~is_free[i] & (line_reg[i][`TKY_SET_W-1:0] == resv_set)) begin
        resv_ways[way_reg[i]] = 1'b1;
      end
    end
  end

  // Offer work to the control pipe and the L2 interface
  assign evict_valid = evict_found;
  assign evict_idx   = evict_pick;
  assign evict_line  = line_reg[evict_pick];
  assign evict_dirty = dirty_reg[evict_pick];

  assign req_valid   = req_found;
  assign req_idx     = req_pick;
  assign req_line    = line_reg[req_pick];

  always @(*) begin
    case (op_reg[req_pick])
      OP_READ_UNIQUE: req_op = `TKY_L2_READ_UNIQUE;
      OP_UPGRADE:     req_op = `TKY_L2_UPGRADE;
      default:        req_op = `TKY_L2_READ_SHARED;
    endcase
  end

  assign gack_valid  = ~order_empty & (state_reg[gack_pick] == `TKY_MSHR_GACK);
  assign gack_idx    = gack_pick;

  assign lookup_line = line_reg[lookup_idx];
  assign lookup_way  = way_reg[lookup_idx];

endmodule
