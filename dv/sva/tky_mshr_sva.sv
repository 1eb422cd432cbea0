// MSHR checker

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_mshr_sva #(
    parameter MSHR_COUNT = 16,
    parameter SLOTS      = 16
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [    `TKY_MSHR_ST_W-1:0] state_reg       [0:SLOTS-1],
    input wire [        `TKY_TID_W-1:0] tid_reg         [0:SLOTS-1],
    input wire [  `TKY_LINE_ADDR_W-1:0] line_reg        [0:SLOTS-1],
    input wire [        `TKY_WAY_W-1:0] way_reg         [0:SLOTS-1],
    input wire                          resv_reg        [0:SLOTS-1],
    input wire                          dirty_reg       [0:SLOTS-1],
    input wire [  `TKY_GACK_HOLD_W-1:0] hold_reg        [0:SLOTS-1],
    input wire [                   2:0] miss_live,
    input wire [                   2:0] miss_no_way,
    input wire [ 2*`TKY_MISS_RSP_W-1:0] miss_rsp_kind,
    input wire [ 2*`TKY_MSHR_IDX_W-1:0] miss_rsp_idx,
    input wire [   `TKY_MISS_RSP_W-1:0] dmiss_rsp_kind,
    input wire [   `TKY_MSHR_IDX_W-1:0] dmiss_rsp_idx,
    input wire                          evict_valid,
    input wire                          evict_take,
    input wire [   `TKY_MSHR_IDX_W-1:0] evict_idx,
    input wire [  `TKY_WBB_ENTRIES-1:0] wbb_valid,
    input wire                          req_valid,
    input wire                          req_take,
    input wire [   `TKY_MSHR_IDX_W-1:0] req_idx,
    input wire                          gack_valid,
    input wire                          gack_take,
    input wire                          fill_done_valid,
    input wire [   `TKY_MSHR_IDX_W-1:0] fill_done_idx,
    input wire                          rsp_err_valid,
    input wire [   `TKY_MSHR_IDX_W-1:0] rsp_err_idx,
    input wire                          evict_done_valid,
    input wire [   `TKY_MSHR_IDX_W-1:0] evict_done_idx,
    input wire                          evict_done_ok,
    input wire [5*`TKY_MAX_THREADS-1:0] mshr_used,
    input wire [2*`TKY_MAX_THREADS-1:0] mshr_credit,
    input wire [2*`TKY_MAX_THREADS-1:0] mshr_req_count,
    input wire [                   2:0] miss_valid_reg,
    input wire [        `TKY_TID_W-1:0] miss_tid_reg    [      0:2],
    input wire [                   2:0] miss_alloc
);

  // Check only after a reset, because flops start random
  reg  reset_seen;
  wire checks_on = rst_n & reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam [5:0] POOL = MSHR_COUNT[5:0];

  // Takes only follow offers
  a_evict_take :
  assert property (@(posedge clk) disable iff (!checks_on) evict_take |-> evict_valid);
  a_req_take :
  assert property (@(posedge clk) disable iff (!checks_on) req_take |-> req_valid);
  a_gack_take :
  assert property (@(posedge clk) disable iff (!checks_on) gack_take |-> gack_valid);

  // A request leaves only once its victim is out and its way reserved
  a_req_has_way :
  assert property (@(posedge clk) disable iff (!checks_on)
      req_valid |-> (state_reg[req_idx] == `TKY_MSHR_REQ) && resv_reg[req_idx]);

  // Responses and pipe results name entries in the matching state
  a_fill_waits :
  assert property (@(posedge clk) disable iff (!checks_on)
      fill_done_valid |-> state_reg[fill_done_idx] == `TKY_MSHR_WAIT);
  a_error_waits :
  assert property (@(posedge clk) disable iff (!checks_on)
      rsp_err_valid |-> state_reg[rsp_err_idx] == `TKY_MSHR_WAIT);
  a_evict_done_evicting :
  assert property (@(posedge clk) disable iff (!checks_on)
      evict_done_valid |-> state_reg[evict_done_idx] == `TKY_MSHR_EVICTING);

  // A refused eviction is offered again, and only once the buffer has room
  a_evict_refused_again :
  assert property (@(posedge clk) disable iff (!checks_on)
      evict_done_valid && !evict_done_ok |=> state_reg[$past(
      evict_done_idx
  )] == `TKY_MSHR_EVICT);
  a_evict_dirty_room :
  assert property (@(posedge clk) disable iff (!checks_on)
      evict_take && dirty_reg[evict_idx] |-> !(&wbb_valid));

  // New entries come from free ones
  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_port
      a_alloc_free :
      assert property (@(posedge clk) disable iff (!checks_on)
          miss_live[port] && (miss_rsp_kind[port*`TKY_MISS_RSP_W+:`TKY_MISS_RSP_W] == `TKY_MISS_ALLOC)
          |-> state_reg[miss_rsp_idx[port*`TKY_MSHR_IDX_W+:`TKY_MSHR_IDX_W]] == `TKY_MSHR_FREE);
    end
  endgenerate

  a_drain_alloc_free :
  assert property (@(posedge clk) disable iff (!checks_on)
      miss_live[2] && (dmiss_rsp_kind == `TKY_MISS_ALLOC) |-> state_reg[dmiss_rsp_idx] == `TKY_MSHR_FREE);

  // Entry invariants
  genvar first;
  genvar second;
  generate
    for (first = 0; first < MSHR_COUNT; first = first + 1) begin : g_first

      // Leave HOLD two cycles before the limit, one to pick the ack and one to register it
      a_hold_bound :
      assert property (@(posedge clk) disable iff (!checks_on)
          (state_reg[first] == `TKY_MSHR_HOLD) |-> hold_reg[first] <= (`TKY_GACK_HOLD_MAX - 5'd2));

      for (second = first + 1; second < MSHR_COUNT; second = second + 1) begin : g_second

        // One owner per line, so one request per line
        a_one_owner :
        assert property (@(posedge clk) disable iff (!checks_on)
            (state_reg[first] != `TKY_MSHR_FREE) && (state_reg[first] != `TKY_MSHR_SHADOW) &&
            (state_reg[first] != `TKY_MSHR_WAKE) &&
            (state_reg[second] != `TKY_MSHR_FREE) && (state_reg[second] != `TKY_MSHR_SHADOW) &&
            (state_reg[second] != `TKY_MSHR_WAKE)
            |-> line_reg[first] != line_reg[second]);

        // A way is reserved at most once
        a_one_reservation :
        assert property (@(posedge clk) disable iff (!checks_on)
            (state_reg[first] != `TKY_MSHR_FREE) && resv_reg[first] &&
            (state_reg[second] != `TKY_MSHR_FREE) && resv_reg[second] &&
            (line_reg[first][`TKY_SET_W-1:0] == line_reg[second][`TKY_SET_W-1:0])
            |-> way_reg[first] != way_reg[second]);

        // One thread never merges into the other's entry
        a_shadow_thread :
        assert property (@(posedge clk) disable iff (!checks_on)
            (state_reg[first] == `TKY_MSHR_SHADOW) && (state_reg[second] == `TKY_MSHR_SHADOW) &&
            (line_reg[first] == line_reg[second]) |-> tid_reg[first] != tid_reg[second]);
      end
    end
  endgenerate

  // Counts stay within the pool
  a_used_bound :
  assert property (@(posedge clk) disable iff (!checks_on)
      ({1'b0, mshr_used[0+:5]} + {1'b0, mshr_used[5+:5]}) <= POOL);

  // Take a waiting eviction before every other entry has passed it once
  genvar slot;
  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_evict_wait
      wire waiting = (state_reg[slot] == `TKY_MSHR_EVICT) && (!dirty_reg[slot] || !(&wbb_valid));
      reg [4:0] passed_reg;

      always @(posedge clk) begin
        if (!rst_n || !waiting) begin
          passed_reg <= 5'd0;
        end else if (evict_take && evict_idx != slot) begin
          passed_reg <= passed_reg + 5'd1;
        end
      end

      a_evict_wait_bound :
      assert property (@(posedge clk) disable iff (!checks_on) passed_reg <= SLOTS - 1)
      else $error("mshr: eviction of entry %0d passed over %0d times", slot, passed_reg);
    end
  endgenerate

  // Take MSHRs only within the credit and within the requests the allocator counts
  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_credit
      wire [1:0] taken = {1'b0, miss_alloc[0] && miss_tid_reg[0] == thread} +
          {1'b0, miss_alloc[1] && miss_tid_reg[1] == thread} +
          {1'b0, miss_alloc[2] && miss_tid_reg[2] == thread};
      wire [1:0] sent = {1'b0, miss_valid_reg[0] && miss_tid_reg[0] == thread} +
          {1'b0, miss_valid_reg[1] && miss_tid_reg[1] == thread} +
          {1'b0, miss_valid_reg[2] && miss_tid_reg[2] == thread};

      a_alloc_credit :
      assert property (@(posedge clk) disable iff (!checks_on) taken <= mshr_credit[2*thread+:2])
      else
        $error(
            "mshr: thread %0d took %0d MSHRs on a credit of %0d",
            thread,
            taken,
            mshr_credit[2*thread+:2]
        );
      a_req_count :
      assert property (@(posedge clk) disable iff (!checks_on) mshr_req_count[2*thread+:2] == sent)
      else
        $error(
            "mshr: thread %0d request count %0d for %0d requests",
            thread,
            mshr_req_count[2*thread+:2],
            sent
        );
    end
  endgenerate

  // Reach a shadow entry and a set with no way left
  c_shadow :
  cover property (@(posedge clk) disable iff (!checks_on) state_reg[0] == `TKY_MSHR_SHADOW);
  c_no_way :
  cover property (@(posedge clk) disable iff (!checks_on) |(miss_live & miss_no_way));

endmodule

bind tky_mshr tky_mshr_sva #(
    .MSHR_COUNT(MSHR_COUNT),
    .SLOTS     (SLOTS)
) u_tky_mshr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .state_reg       (state_reg),
    .tid_reg         (tid_reg),
    .line_reg        (line_reg),
    .way_reg         (way_reg),
    .resv_reg        (resv_reg),
    .dirty_reg       (dirty_reg),
    .hold_reg        (hold_reg),
    .miss_live       (miss_live),
    .miss_no_way     (miss_no_way),
    .miss_rsp_kind   (miss_rsp_kind),
    .miss_rsp_idx    (miss_rsp_idx),
    .dmiss_rsp_kind  (dmiss_rsp_kind),
    .dmiss_rsp_idx   (dmiss_rsp_idx),
    .evict_valid     (evict_valid),
    .evict_take      (evict_take),
    .evict_idx       (evict_idx),
    .wbb_valid       (wbb_valid),
    .req_valid       (req_valid),
    .req_take        (req_take),
    .req_idx         (req_idx),
    .gack_valid      (gack_valid),
    .gack_take       (gack_take),
    .fill_done_valid (fill_done_valid),
    .fill_done_idx   (fill_done_idx),
    .rsp_err_valid   (rsp_err_valid),
    .rsp_err_idx     (rsp_err_idx),
    .evict_done_valid(evict_done_valid),
    .evict_done_idx  (evict_done_idx),
    .evict_done_ok   (evict_done_ok),
    .mshr_used       (mshr_used),
    .mshr_credit     (mshr_credit),
    .mshr_req_count  (mshr_req_count),
    .miss_valid_reg  (miss_valid_reg),
    .miss_tid_reg    (miss_tid_reg),
    .miss_alloc      (miss_alloc)
);
