// Queue and MSHR allocator

`include "tky_lsu_defs.vh"

module tky_alloc #(
    parameter THREADS    = 2,
    parameter LQ_DEPTH   = 64,
    parameter SQ_DEPTH   = 48,
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input  wire [                   1:0] s_disp_ld_valid,
    input  wire [      2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input  wire [      2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input  wire                          s_disp_st_valid,
    input  wire [        `TKY_TID_W-1:0] s_disp_st_tid,
    input  wire [        `TKY_ROB_W-1:0] s_disp_st_rob,
    input  wire [        `TKY_SOP_W-1:0] s_disp_st_op,
    output wire [   2*`TKY_LQ_IDX_W-1:0] s_disp_ld_lq_idx,
    output wire [     `TKY_SQ_IDX_W-1:0] s_disp_st_sq_idx,
    output wire [2*`TKY_MAX_THREADS-1:0] s_disp_ld_credit,
    output wire [  `TKY_MAX_THREADS-1:0] s_disp_st_credit,
    output wire [          LQ_DEPTH-1:0] lq_alloc,
    output wire [          SQ_DEPTH-1:0] sq_alloc,

    // Entry release and load commit
    input wire [LQ_DEPTH-1:0] lq_freed,
    input wire [SQ_DEPTH-1:0] sq_release,
    input wire [1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,

    // Thread and ROB index of every queue entry
    input wire [           LQ_DEPTH-1:0] lq_tid_vec,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] lq_rob_vec,
    input wire [           SQ_DEPTH-1:0] sq_tid_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,

    // Store commit
    input  wire [                 1:0] s_stcmt_valid,
    input  wire [ 2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input  wire [                 3:0] sq_cmt_count_t0,
    input  wire [                 3:0] sq_cmt_count_t1,
    output wire [`TKY_MAX_THREADS-1:0] s_stcmt_ready,

    // Flush and reclaim replay candidates
    input  wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    output reg  [           `TKY_MAX_THREADS-1:0] recl_cand_valid,
    output reg  [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] recl_cand_rob,
    output wire [         `TKY_MAX_THREADS*2-1:0] store_cmt_count,

    // MSHR share
    input  wire [`TKY_MAX_THREADS*5-1:0] mshr_used,
    input  wire [`TKY_MAX_THREADS*2-1:0] mshr_req_count,
    output wire [`TKY_MAX_THREADS*2-1:0] mshr_credit,
    output wire [  `TKY_MAX_THREADS-1:0] mshr_credit_wake,
    output wire [  `TKY_MAX_THREADS-1:0] mshr_floor_pending,

    // Floors and caps
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_cap
);

  localparam COUNT_W = `TKY_CNT_W + 1;
  localparam [31:0] MSHR_WORD = MSHR_COUNT;
  localparam [COUNT_W-1:0] MSHR_TOTAL = MSHR_WORD[COUNT_W-1:0];
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);
  localparam [4:0] COMMIT_READY_MAX = `TKY_CMT_STORE_MAX - 2;

  // Cycles the MSHR priority stays with a thread, longer than a woken load takes to reach E3
  localparam [4:0] PRIO_HOLD = 5'd31;

  wire [SQ_DEPTH-1:0] sq_owner;
  wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] lq_recl_need;
  wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] sq_recl_need;
  wire [LQ_DEPTH-1:0] lq_owner_unused;

  // Load queue pool, whose release comes from the LQ's flops
  tky_alloc_pool #(
      .THREADS(THREADS),
      .DEPTH(LQ_DEPTH),
      .IDX_W(`TKY_LQ_IDX_W),
      .SLOTS(2),
      .REGISTER_RELEASE(0)
  ) u_lq_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_valid (s_disp_ld_valid),
      .take_tid   (s_disp_ld_tid),
      .offer_idx  (s_disp_ld_lq_idx),
      .alloc_vec  (lq_alloc),
      .release_vec(lq_freed),
      .owner_vec  (lq_owner_unused),
      .floor_count(part_lq_floor),
      .cap_count  (part_lq_cap),
      .credit     (s_disp_ld_credit),
      .need       (lq_recl_need)
  );

  // Store queue pool
  wire [`TKY_MAX_THREADS*2-1:0] sq_credit;

  tky_alloc_pool #(
      .THREADS(THREADS),
      .DEPTH  (SQ_DEPTH),
      .IDX_W  (`TKY_SQ_IDX_W),
      .SLOTS  (1)
  ) u_sq_pool (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_valid (s_disp_st_valid),
      .take_tid   (s_disp_st_tid),
      .offer_idx  (s_disp_st_sq_idx),
      .alloc_vec  (sq_alloc),
      .release_vec(sq_release),
      .owner_vec  (sq_owner),
      .floor_count(part_sq_floor),
      .cap_count  (part_sq_cap),
      .credit     (sq_credit),
      .need       (sq_recl_need)
  );

  // Keep only bit 0 of each store credit because one slot never grants more than one
  wire [1:0] sq_credit_unused = {sq_credit[3], sq_credit[1]};

  assign s_disp_st_credit = {sq_credit[2], sq_credit[0]};

  // Reclaim the youngest entries of a thread that holds the other's floor
  wire [           `TKY_MAX_THREADS-1:0] lq_cand_valid;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] lq_cand_rob;
  wire [           `TKY_MAX_THREADS-1:0] sq_cand_valid;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_cand_rob;

  tky_lq_reclaim #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH)
  ) u_lq_reclaim (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .s_disp_ld_tid  (s_disp_ld_tid),
      .s_disp_ld_rob  (s_disp_ld_rob),
      .disp_ld_lq_idx (s_disp_ld_lq_idx),
      .ent_tid        (lq_tid_vec),
      .ent_rob        (lq_rob_vec),
      .lq_freed       (lq_freed),
      .s_ldcmt_valid  (s_ldcmt_valid),
      .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
      .s_flush_valid  (s_flush_valid),
      .need           (lq_recl_need),
      .cand_valid     (lq_cand_valid),
      .cand_rob       (lq_cand_rob)
  );

  // Look up the thread of each committed entry
  reg [1:0] commit_owner;

  always @* begin : commit_lookup
    integer k;
    integer i;

    for (k = 0; k < 2; k = k + 1) begin
      commit_owner[k] = 1'b0;
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == i[`TKY_SQ_IDX_W-1:0])
          commit_owner[k] = sq_owner[i];
      end
    end
  end

  tky_sq_reclaim #(
      .THREADS (THREADS),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_sq_reclaim (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_st_valid(s_disp_st_valid),
      .s_disp_st_tid  (s_disp_st_tid),
      .s_disp_st_rob  (s_disp_st_rob),
      .s_disp_st_op   (s_disp_st_op),
      .disp_st_sq_idx (s_disp_st_sq_idx),
      .ent_tid        (sq_tid_vec),
      .ent_rob        (sq_rob_vec),
      .cmt_owner      (commit_owner),
      .s_stcmt_valid  (s_stcmt_valid),
      .s_stcmt_sq_idx (s_stcmt_sq_idx),
      .sq_release     (sq_release),
      .s_flush_valid  (s_flush_valid),
      .need           (sq_recl_need),
      .cand_valid     (sq_cand_valid),
      .cand_rob       (sq_cand_rob),
      .store_cmt_count(store_cmt_count)
  );

  // Offer the older of the two candidates of each thread
  always @* begin : pick_candidate
    integer t;
    reg [`TKY_ROB_W-1:0] lq_rob;
    reg [`TKY_ROB_W-1:0] sq_rob;
    reg lq_older;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      lq_rob = lq_cand_rob[t*`TKY_ROB_W+:`TKY_ROB_W];
      sq_rob = sq_cand_rob[t*`TKY_ROB_W+:`TKY_ROB_W];
      lq_older = ((lq_rob - sq_rob) & ROB_HALF) != {`TKY_ROB_W{1'b0}};
      recl_cand_valid[t] = lq_cand_valid[t] || sq_cand_valid[t];
      if (lq_cand_valid[t] && (!sq_cand_valid[t] || lq_older))
        recl_cand_rob[t*`TKY_ROB_W+:`TKY_ROB_W] = lq_rob;
      else recl_cand_rob[t*`TKY_ROB_W+:`TKY_ROB_W] = sq_rob;
    end
  end

  // Count commits against the per-thread limit
  reg [                 4:0] commit_total;
  reg [`TKY_MAX_THREADS-1:0] commit_ready_next;
  reg [`TKY_MAX_THREADS-1:0] commit_ready_reg;
  reg [                 1:0] commit_thread;

  always @* begin : commit_count
    integer t;

    // Add this cycle's commits to the waiting ones
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      commit_thread = s_stcmt_valid & (t == 0 ? ~commit_owner : commit_owner);
      commit_total = {1'b0, (t == 0) ? sq_cmt_count_t0 : sq_cmt_count_t1} +
          {4'd0, commit_thread[0]} + {4'd0, commit_thread[1]};
      commit_ready_next[t] = (t < THREADS) && (commit_total <= COMMIT_READY_MAX);
    end
  end

  // MSHR credit state
  reg  [`TKY_MAX_THREADS*COUNT_W-1:0] mshr_base;
  reg  [                 COUNT_W-1:0] mshr_free;
  reg  [                 COUNT_W-1:0] mshr_used_sum;
  reg  [                 COUNT_W-1:0] mshr_room;
  reg  [                 COUNT_W-1:0] mshr_used_t      [0:`TKY_MAX_THREADS-1];
  reg  [                 COUNT_W-1:0] mshr_floor_t     [0:`TKY_MAX_THREADS-1];
  reg  [      `TKY_MAX_THREADS*2-1:0] mshr_credit_reg;
  wire [      `TKY_MAX_THREADS*2-1:0] mshr_credit_next;
  reg  [        `TKY_MAX_THREADS-1:0] pending_next;
  reg  [        `TKY_MAX_THREADS-1:0] pending_reg;
  reg                                 mshr_prio_reg;
  reg                                 mshr_prio_next;
  reg  [                         4:0] prio_hold_reg;
  reg  [                         4:0] prio_hold_next;
  reg  [        `TKY_MAX_THREADS-1:0] mshr_want_reg;
  reg  [        `TKY_MAX_THREADS-1:0] mshr_want_next;
  reg  [        `TKY_MAX_THREADS-1:0] credit_wake_reg;
  reg  [        `TKY_MAX_THREADS-1:0] credit_wake_next;
  reg  [                         1:0] mshr_taken       [0:`TKY_MAX_THREADS-1];
  reg  [        `TKY_MAX_THREADS-1:0] mshr_refused;

  // Count MSHRs that this cycle's requests may take under the current credit
  always @* begin : mshr_base_sum
    integer t;

    mshr_used_sum = {COUNT_W{1'b0}};
    mshr_base = {(`TKY_MAX_THREADS * COUNT_W) {1'b0}};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      mshr_used_t[t] = (t < THREADS) ? {3'b000, mshr_used[t*5+:5]} : {COUNT_W{1'b0}};
      mshr_floor_t[t] = {1'b0, part_mshr_floor[t*`TKY_CNT_W+:`TKY_CNT_W]};
      mshr_taken[t] = (mshr_req_count[t*2+:2] < mshr_credit_reg[t*2+:2]) ?
          mshr_req_count[t*2+:2] : mshr_credit_reg[t*2+:2];
      mshr_refused[t] = (t < THREADS) && (mshr_req_count[t*2+:2] > mshr_credit_reg[t*2+:2]);
      mshr_base[t*COUNT_W+:COUNT_W] = mshr_used_t[t] + {{(COUNT_W - 2) {1'b0}}, mshr_taken[t]};
      mshr_used_sum = mshr_used_sum + mshr_base[t*COUNT_W+:COUNT_W];
    end
    mshr_free = (MSHR_TOTAL > mshr_used_sum) ? MSHR_TOTAL - mshr_used_sum : {COUNT_W{1'b0}};
  end

  // Pair each thread with the other one's count
  wire [`TKY_MAX_THREADS*COUNT_W-1:0] mshr_other;

  assign mshr_other = {mshr_base[0+:COUNT_W], mshr_base[COUNT_W+:COUNT_W]};

  tky_alloc_credit #(
      .THREADS(THREADS),
      .DEPTH  (MSHR_COUNT),
      .LIMIT  (2),
      .TOTAL  (4)
  ) u_mshr_credit (
      .used       (mshr_base),
      .other_used (mshr_other),
      .floor_count(part_mshr_floor),
      .cap_count  (part_mshr_cap),
      .avail      (mshr_free),
      .prio       (mshr_prio_reg),
      .credit     (mshr_credit_next)
  );

  // Hand the MSHR priority to a refused thread and keep it until the thread takes an MSHR or for
  // PRIO_HOLD cycles, so that the miss woken by the change reaches E3 while the credit is offered
  wire prio_other = !mshr_prio_reg;
  wire prio_taken = (mshr_taken[mshr_prio_reg] != 2'd0);

  always @* begin : mshr_priority
    integer t;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      mshr_want_next[t] = mshr_refused[t] || (mshr_want_reg[t] && (mshr_credit_reg[t*2+:2] == 2'd0));
      credit_wake_next[t] = (mshr_credit_next[t*2+:2] != 2'd0) &&
          ((mshr_credit_reg[t*2+:2] == 2'd0) || mshr_refused[t]);
    end
    mshr_prio_next = mshr_prio_reg;
    prio_hold_next = (prio_hold_reg != 5'd0 && !prio_taken) ? prio_hold_reg - 5'd1 : 5'd0;
    if ((THREADS > 1) && (prio_hold_reg == 5'd0) && mshr_want_reg[prio_other]) begin
      mshr_prio_next = !mshr_prio_reg;
      prio_hold_next = PRIO_HOLD;
    end
  end

  // Flag a floor that the MSHRs in flight leave no room for
  always @* begin : floor_pending
    integer t;

    mshr_room = MSHR_TOTAL - mshr_used_t[0] - mshr_used_t[1];
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      pending_next[t] = (t < THREADS) && (mshr_used_t[t] < mshr_floor_t[t]) &&
          (mshr_room < mshr_floor_t[t] - mshr_used_t[t]);
    end
  end

  // Update registers
  always @(posedge clk) begin : update_registers
    if (!rst_n) begin
      commit_ready_reg <= (THREADS > 1) ? 2'b11 : 2'b01;
      mshr_credit_reg <= {(`TKY_MAX_THREADS * 2) {1'b0}};
      pending_reg <= {`TKY_MAX_THREADS{1'b0}};
      mshr_prio_reg <= 1'b0;
      prio_hold_reg <= 5'd0;
      mshr_want_reg <= {`TKY_MAX_THREADS{1'b0}};
      credit_wake_reg <= {`TKY_MAX_THREADS{1'b0}};
    end else begin
      commit_ready_reg <= commit_ready_next;
      mshr_credit_reg <= mshr_credit_next;
      pending_reg <= pending_next;
      mshr_prio_reg <= mshr_prio_next;
      prio_hold_reg <= prio_hold_next;
      mshr_want_reg <= mshr_want_next;
      credit_wake_reg <= credit_wake_next;
    end
  end

  // Drive outputs
  assign s_stcmt_ready = rst_n ? commit_ready_reg : {`TKY_MAX_THREADS{1'b0}};
  assign mshr_credit = mshr_credit_reg;
  assign mshr_credit_wake = credit_wake_reg;
  assign mshr_floor_pending = pending_reg;

endmodule
