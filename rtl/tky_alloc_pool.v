// Allocator pool of queue entries

`include "tky_lsu_defs.vh"

module tky_alloc_pool #(
    parameter THREADS = 2,
    parameter DEPTH   = 64,
    parameter IDX_W   = 6,
    parameter SLOTS   = 2,

    // Register the release here, unless the queue drives it straight from a flop
    parameter REGISTER_RELEASE = 1
) (
    input wire clk,
    input wire rst_n,

    // Dispatch slots
    input  wire [           SLOTS-1:0] take_valid,
    input  wire [SLOTS*`TKY_TID_W-1:0] take_tid,
    output wire [     SLOTS*IDX_W-1:0] offer_idx,
    output wire [           DEPTH-1:0] alloc_vec,

    // Entry release and ownership
    input  wire [DEPTH-1:0] release_vec,
    output wire [DEPTH-1:0] owner_vec,

    // Partition and credit
    input  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] floor_count,
    input  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] cap_count,
    output wire [         `TKY_MAX_THREADS*2-1:0] credit,

    // Entries each thread must give back to the other thread's floor
    output wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [COUNT_W:0] POOL = DEPTH_WORD[COUNT_W:0];

  // Free entries and the offers taken from them
  reg  [                   DEPTH-1:0] free_reg;
  reg  [                   DEPTH-1:0] free_next;
  reg  [                         1:0] offer_valid_reg;
  reg  [                         1:0] offer_valid_next;
  reg  [                 2*IDX_W-1:0] offer_idx_reg;
  reg  [                 2*IDX_W-1:0] offer_idx_next;
  reg  [                   DEPTH-1:0] owner_reg;
  reg  [                   DEPTH-1:0] owner_next;

  // Release and counts
  wire [                   DEPTH-1:0] release_now;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] release_count_reg;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] release_count_next;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] used_reg;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] used_next;
  reg  [      `TKY_MAX_THREADS*2-1:0] credit_reg;
  wire [      `TKY_MAX_THREADS*2-1:0] credit_next;
  reg                                 prio_reg;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] need_reg;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] need_next;

  // Pool search results
  reg  [                   IDX_W-1:0] low_idx;
  reg  [                   IDX_W-1:0] high_idx;
  reg                                 low_any;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] used_bound;
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] other_bound;
  reg  [                 COUNT_W-1:0] kept_count         [0:`TKY_MAX_THREADS-1];
  reg  [                         2:0] other_take;
  reg  [                 COUNT_W-1:0] avail_bound;
  reg  [                         2:0] take_most;
  reg  [                         2:0] offers_now;
  reg  [                         2:0] offers_kept;
  reg  [                         2:0] offers_bound;
  reg  [                   DEPTH-1:0] free_reversed;
  reg  [                   DEPTH-1:0] low_onehot;
  reg  [                   DEPTH-1:0] high_reversed;
  reg  [                 COUNT_W-1:0] tree_sum           [                0:63];
  wire                                two_free;
  reg  [                   DEPTH-1:0] consumed;
  reg                                 use_low;
  reg                                 use_high;
  reg  [                   DEPTH-1:0] alloc_bits;
  reg  [                         1:0] take_ok;
  reg                                 take_shared;
  reg  [              `TKY_TID_W-1:0] slot_tid           [                 0:1];
  reg  [                 COUNT_W-1:0] alloc_count        [0:`TKY_MAX_THREADS-1];

  // Release register
  generate
    if (REGISTER_RELEASE != 0) begin : g_release
      reg [DEPTH-1:0] release_reg;

      always @(posedge clk) begin
        if (!rst_n) release_reg <= {DEPTH{1'b0}};
        else release_reg <= release_vec;
      end

      assign release_now = release_reg;
    end else begin : g_release_direct
      assign release_now = release_vec;
    end
  endgenerate

  // Find the lowest and the highest free entry
  always @* begin : find_free
    integer i;

    // Isolate the lowest set bit, and the highest one on the reversed vector
    for (i = 0; i < DEPTH; i = i + 1) free_reversed[i] = free_reg[DEPTH-1-i];
    low_onehot = free_reg & (~free_reg + 1'b1);
    high_reversed = free_reversed & (~free_reversed + 1'b1);
    low_any = |free_reg;
    low_idx = {IDX_W{1'b0}};
    high_idx = {IDX_W{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      low_idx  = low_idx | ({IDX_W{low_onehot[i]}} & i[IDX_W-1:0]);
      high_idx = high_idx | ({IDX_W{high_reversed[DEPTH-1-i]}} & i[IDX_W-1:0]);
    end
  end

  assign two_free = low_any && (high_idx != low_idx);

  // Refill the offers that were taken
  always @* begin : refill_offers
    take_ok = 2'b00;
    slot_tid[0] = take_tid[0+:`TKY_TID_W];
    slot_tid[1] = {`TKY_TID_W{1'b0}};
    offer_valid_next = offer_valid_reg;
    offer_idx_next = offer_idx_reg;
    use_low = 1'b0;
    use_high = 1'b0;
    take_shared = 1'b0;
    take_ok[0] = take_valid[0] && offer_valid_reg[0];
    if (SLOTS > 1) begin
      // Let slot 1 alone take a single offer, which both slots show
      take_shared = take_valid[SLOTS-1] && !take_valid[0] && offer_valid_reg[0] &&
          !offer_valid_reg[1];
      take_ok[1] = (take_valid[SLOTS-1] && offer_valid_reg[1]) || take_shared;
      slot_tid[1] = take_tid[(SLOTS-1)*`TKY_TID_W+:`TKY_TID_W];
      case ({
        offer_valid_reg[1] && !take_ok[1], offer_valid_reg[0] && !take_ok[0] && !take_shared
      })
        2'b11: ;
        2'b01: begin
          offer_valid_next[1] = low_any;
          offer_idx_next[IDX_W+:IDX_W] = low_idx;
          use_low = low_any;
        end
        2'b10: begin
          offer_valid_next[0] = 1'b1;
          offer_idx_next[0+:IDX_W] = offer_idx_reg[IDX_W+:IDX_W];
          offer_valid_next[1] = low_any;
          offer_idx_next[IDX_W+:IDX_W] = low_idx;
          use_low = low_any;
        end
        default: begin
          offer_valid_next[0] = low_any;
          offer_idx_next[0+:IDX_W] = low_idx;
          offer_valid_next[1] = two_free;
          offer_idx_next[IDX_W+:IDX_W] = high_idx;
          use_low = low_any;
          use_high = two_free;
        end
      endcase

      // Show a single offer on both slots
      if (!offer_valid_next[1]) offer_idx_next[IDX_W+:IDX_W] = offer_idx_next[0+:IDX_W];
    end else begin
      offer_valid_next[1] = 1'b0;
      if (!offer_valid_reg[0] || take_ok[0]) begin
        offer_valid_next[0] = low_any;
        offer_idx_next[0+:IDX_W] = low_idx;
        use_low = low_any;
      end
    end
  end

  // Mark allocations and owners
  always @* begin : mark_allocations
    integer i;

    alloc_bits = {DEPTH{1'b0}};
    owner_next = owner_reg;
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (take_ok[0] && offer_idx_reg[0+:IDX_W] == i[IDX_W-1:0]) begin
        alloc_bits[i] = 1'b1;
        owner_next[i] = slot_tid[0][0];
      end
      if (take_ok[1] && offer_idx_reg[IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
        alloc_bits[i] = 1'b1;
        owner_next[i] = slot_tid[1][0];
      end
    end
    consumed = {DEPTH{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (use_low && low_idx == i[IDX_W-1:0]) consumed[i] = 1'b1;
      if (use_high && high_idx == i[IDX_W-1:0]) consumed[i] = 1'b1;
    end
    free_next = (free_reg & ~consumed) | release_now;
  end

  // Count allocations and releases per thread
  always @* begin : count_entries
    integer i;
    integer t;
    integer width;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      alloc_count[t] = {COUNT_W{1'b0}};
      if (take_ok[0] && slot_tid[0] == t[`TKY_TID_W-1:0]) alloc_count[t] = alloc_count[t] + 1'b1;
      if (take_ok[1] && slot_tid[1] == t[`TKY_TID_W-1:0]) alloc_count[t] = alloc_count[t] + 1'b1;

      // Count releases with an adder tree
      for (i = 0; i < 64; i = i + 1) begin
        tree_sum[i] = {COUNT_W{1'b0}};
        if (i < DEPTH) tree_sum[i][0] = release_now[i] && owner_reg[i] == t[0];
      end
      for (width = 32; width > 0; width = width >> 1) begin
        for (i = 0; i < width; i = i + 1) tree_sum[i] = tree_sum[2*i] + tree_sum[2*i+1];
      end
      release_count_next[t*COUNT_W+:COUNT_W] = tree_sum[0];
      used_next[t*COUNT_W+:COUNT_W] = used_reg[t*COUNT_W+:COUNT_W] + alloc_count[t]
          - release_count_reg[t*COUNT_W+:COUNT_W];

      kept_count[t] = used_reg[t*COUNT_W+:COUNT_W] - release_count_reg[t*COUNT_W+:COUNT_W];
    end

    // Count the most entries this cycle's dispatches can take
    take_most = {1'b0, credit_reg[1:0]} + {1'b0, credit_reg[3:2]};
    if (take_most > SLOTS[2:0]) take_most = SLOTS[2:0];

    // Bound each thread's count by its full credit so that dispatch stays off the credit path.
    // The other thread's count only gets what the slots leave, because crediting it too would hide its
    // floor deficit and could push the two counts past the pool.
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      used_bound[t*COUNT_W+:COUNT_W] = kept_count[t] + {{(COUNT_W - 2) {1'b0}}, credit_reg[t*2+:2]};
      other_take = take_most - {1'b0, credit_reg[t*2+:2]};
      if (other_take > {1'b0, credit_reg[(1-t)*2+:2]}) other_take = {1'b0, credit_reg[(1-t)*2+:2]};
      other_bound[t*COUNT_W+:COUNT_W] = kept_count[1-t] + {{(COUNT_W - 3) {1'b0}}, other_take};
    end

    // Count the offers left if every credit is used, plus the refills
    offers_now   = {2'b00, offer_valid_reg[0]} + {2'b00, offer_valid_reg[1]};
    offers_kept  = (offers_now > take_most) ? offers_now - take_most : 3'd0;
    offers_bound = offers_kept + (two_free ? 3'd2 : {2'b00, low_any});
    if (offers_bound > SLOTS[2:0]) offers_bound = SLOTS[2:0];
    avail_bound = {{(COUNT_W - 3) {1'b0}}, offers_bound};
  end

  // Find the shortfall of a thread below its floor that the free entries cannot cover
  always @* begin : reclaim_need
    integer t;
    reg [COUNT_W:0] free_count;
    reg [COUNT_W-1:0] floor_other;
    reg [COUNT_W-1:0] deficit;

    free_count = POOL - {1'b0, kept_count[0]} - {1'b0, kept_count[1]};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      floor_other = {1'b0, floor_count[(1-t)*`TKY_CNT_W+:`TKY_CNT_W]};
      deficit = (floor_other > kept_count[1-t]) ? floor_other - kept_count[1-t] : {COUNT_W{1'b0}};
      need_next[t*COUNT_W+:COUNT_W] = {COUNT_W{1'b0}};
      if ((THREADS > 1) && !free_count[COUNT_W] && ({1'b0, deficit} > free_count))
        need_next[t*COUNT_W+:COUNT_W] = deficit - free_count[COUNT_W-1:0];
    end
  end

  tky_alloc_credit #(
      .THREADS(THREADS),
      .DEPTH  (DEPTH),
      .LIMIT  (SLOTS),
      .TOTAL  (SLOTS)
  ) u_credit (
      .used       (used_bound),
      .other_used (other_bound),
      .floor_count(floor_count),
      .cap_count  (cap_count),
      .avail      (avail_bound),
      .prio       (prio_reg),
      .credit     (credit_next)
  );

  // Update pool state
  always @(posedge clk) begin : update_pool
    if (!rst_n) begin
      free_reg <= {DEPTH{1'b1}} << SLOTS;
      offer_valid_reg <= (SLOTS > 1) ? 2'b11 : 2'b01;
      offer_idx_reg <= {{(IDX_W - 1) {1'b0}}, 1'b1, {IDX_W{1'b0}}};
      owner_reg <= {DEPTH{1'b0}};
      release_count_reg <= {(`TKY_MAX_THREADS * COUNT_W) {1'b0}};
      used_reg <= {(`TKY_MAX_THREADS * COUNT_W) {1'b0}};
      credit_reg <= (THREADS > 1) ? {2{SLOTS[1:0]}} : {2'd0, SLOTS[1:0]};
      prio_reg <= 1'b0;
      need_reg <= {(`TKY_MAX_THREADS * COUNT_W) {1'b0}};
    end else begin
      free_reg <= free_next;
      offer_valid_reg <= offer_valid_next;
      offer_idx_reg <= offer_idx_next;
      owner_reg <= owner_next;
      release_count_reg <= release_count_next;
      used_reg <= used_next;
      credit_reg <= credit_next;
      prio_reg <= (THREADS > 1) ? !prio_reg : 1'b0;
      need_reg <= need_next;
    end
  end

  // Drive outputs
  assign offer_idx = offer_idx_reg[0+:SLOTS*IDX_W];
  assign alloc_vec = alloc_bits;
  assign owner_vec = owner_reg;
  assign credit = rst_n ? credit_reg : {(`TKY_MAX_THREADS * 2) {1'b0}};
  assign need = need_reg;

endmodule
