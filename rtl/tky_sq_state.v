// Store queue entry state

`include "tky_lsu_defs.vh"

module tky_sq_state #(
    parameter THREADS  = 2,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [  `TKY_SIZE_W-1:0] s_disp_st_size,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [   `TKY_AMO_W-1:0] s_disp_st_amo,
    input wire [`TKY_SQ_IDX_W-1:0] disp_sq_idx,

    // Store-pipe lookup (S0)
    input  wire [`TKY_SQ_IDX_W-1:0] look_sq_idx,
    output reg  [   `TKY_TID_W-1:0] look_tid,
    output reg  [   `TKY_ROB_W-1:0] look_rob,
    output reg  [  `TKY_SIZE_W-1:0] look_size,
    output reg  [   `TKY_SOP_W-1:0] look_op,

    // Address replay after a walk (S0)
    output reg                      rpl_valid,
    output reg  [`TKY_SQ_IDX_W-1:0] rpl_sq_idx,
    output reg  [   `TKY_TID_W-1:0] rpl_tid,
    output reg  [   `TKY_ROB_W-1:0] rpl_rob,
    output reg  [  `TKY_SIZE_W-1:0] rpl_size,
    output reg  [   `TKY_SOP_W-1:0] rpl_op,
    output reg  [ `TKY_FAULT_W-1:0] rpl_prefault,
    output reg                      rpl_prefault_high,
    input  wire                     rpl_take,
    output reg  [     SQ_DEPTH-1:0] rpl_pick_hot,

    // Address write (S2)
    input wire                     aw_valid,
    input wire [`TKY_SQ_IDX_W-1:0] aw_sq_idx,
    input wire [ `TKY_FAULT_W-1:0] aw_fault,
    input wire                     aw_miss,
    input wire                     aw_miss_high,

    // Walk result (S3)
    input wire                       ww_valid,
    input wire [  `TKY_SQ_IDX_W-1:0] ww_sq_idx,
    input wire                       ww_full,
    input wire                       ww_done,
    input wire [`TKY_WALK_IDX_W-1:0] ww_walk_id,
    input wire [   `TKY_FAULT_W-1:0] ww_fault,

    // Walk wake
    input wire                       walk_done_valid,
    input wire [`TKY_WALK_IDX_W-1:0] walk_done_id,
    input wire [ `TKY_TLB_FLT_W-1:0] walk_done_fault,
    input wire                       walk_free,

    // Store data
    input  wire                     s_std_valid,
    output wire                     s_std_ready,
    input  wire [`TKY_SQ_IDX_W-1:0] s_std_sq_idx,

    // Commit and flush
    input wire [                            1:0] s_stcmt_valid,
    input wire [            2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Completion, and the pick whose address or result the address part registers
    output reg                     m_stc_valid,
    output reg [   `TKY_TID_W-1:0] m_stc_tid,
    output reg [   `TKY_ROB_W-1:0] m_stc_rob,
    output reg [`TKY_SQ_IDX_W-1:0] m_stc_sq_idx,
    output reg [ `TKY_FAULT_W-1:0] m_stc_fault,
    output reg [     SQ_DEPTH-1:0] stc_pick_hot,
    output reg                     stc_pick_va,
    output reg                     stc_pick_answer,
    output reg [    `TKY_XLEN-1:0] stc_answer,

    // Atomic hand-over and result
    input  wire [  `TKY_MAX_THREADS*SQ_DEPTH-1:0] atomic_hot,
    input  wire [  `TKY_MAX_THREADS*SQ_DEPTH-1:0] order_hot,
    output reg  [           `TKY_MAX_THREADS-1:0] m_amo_valid,
    input  wire [           `TKY_MAX_THREADS-1:0] m_amo_ready,
    output reg  [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] m_amo_op,
    output reg  [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] m_amo_func,
    output reg  [           `TKY_MAX_THREADS-1:0] m_amo_dword,
    input  wire                                   s_amo_valid,
    input  wire [                 `TKY_TID_W-1:0] s_amo_tid,
    input  wire [                  `TKY_XLEN-1:0] s_amo_data,
    input  wire                                   s_amo_error,
    input  wire [           `TKY_MAX_THREADS-1:0] csb_empty,

    // Oldest incomplete fence, AMO or LR per thread
    output reg [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,

    // Copy stage events, one group per thread
    input wire [`TKY_MAX_THREADS*SQ_DEPTH-1:0] stage_load_hot,
    input wire [`TKY_MAX_THREADS*SQ_DEPTH-1:0] copy_done_hot,

    // Age matrix
    input wire [SQ_DEPTH*SQ_DEPTH-1:0] ent_age,

    // Status
    output wire [           SQ_DEPTH-1:0] sq_valid_vec,
    output wire [           SQ_DEPTH-1:0] sq_tid_vec,
    output wire [           SQ_DEPTH-1:0] sq_blocking_vec,
    output reg  [           SQ_DEPTH-1:0] sq_freed,
    output wire [           SQ_DEPTH-1:0] ent_leaving,
    output wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    output wire [           SQ_DEPTH-1:0] sq_order_vec,
    output wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    output wire                           sq_data_valid,
    output wire [      `TKY_SQ_IDX_W-1:0] sq_data_idx,
    output reg  [                    3:0] sq_cmt_count_t0,
    output reg  [                    3:0] sq_cmt_count_t1,

    // Entry state for the searches and the other parts
    output wire [SQ_DEPTH-1:0] ent_atomic,
    output wire [SQ_DEPTH-1:0] ent_done,
    output wire [SQ_DEPTH-1:0] ent_staged,
    output wire [SQ_DEPTH-1:0] ent_issued,
    output wire [SQ_DEPTH-1:0] ent_data_valid,
    output wire [SQ_DEPTH-1:0] ent_addr_done,
    output wire [SQ_DEPTH-1:0] ent_search,
    output wire [SQ_DEPTH-1:0] ent_store,
    output wire [SQ_DEPTH-1:0] ent_lr,
    output wire [SQ_DEPTH-1:0] ent_order
);

  localparam N = SQ_DEPTH;
  localparam ADDR_ST_W = 3;
  localparam [ADDR_ST_W-1:0] ADDR_NONE = 3'd0;
  localparam [ADDR_ST_W-1:0] ADDR_MISS = 3'd1;
  localparam [ADDR_ST_W-1:0] ADDR_WALK = 3'd2;
  localparam [ADDR_ST_W-1:0] ADDR_FULL = 3'd3;
  localparam [ADDR_ST_W-1:0] ADDR_REPLAY = 3'd4;
  localparam [ADDR_ST_W-1:0] ADDR_DONE = 3'd5;
  localparam [ADDR_ST_W-1:0] ADDR_FAULT = 3'd6;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 8'h80;
  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] HOLD_CYCLES = 2'd2;

  // Control state
  reg [             N-1:0] valid_reg;
  reg [             N-1:0] valid_next;
  reg [             N-1:0] tid_reg;
  reg [             N-1:0] tid_next;
  reg [             N-1:0] fence_reg;
  reg [             N-1:0] fence_next;
  reg [             N-1:0] atomic_reg;
  reg [             N-1:0] atomic_next;
  reg [   N*ADDR_ST_W-1:0] addr_state_reg;
  reg [   N*ADDR_ST_W-1:0] addr_state_next;
  reg [             N-1:0] data_valid_reg;
  reg [             N-1:0] data_valid_next;
  reg [             N-1:0] cmt_reg;
  reg [             N-1:0] cmt_next;
  reg [             N-1:0] done_reg;
  reg [             N-1:0] done_next;
  reg [             N-1:0] staged_reg;
  reg [             N-1:0] staged_next;
  reg [             N-1:0] copied_reg;
  reg [             N-1:0] copied_next;
  reg [      N*HOLD_W-1:0] hold_reg;
  reg [      N*HOLD_W-1:0] hold_next;
  reg [             N-1:0] issued_reg;
  reg [             N-1:0] issued_next;
  reg [             N-1:0] answered_reg;
  reg [             N-1:0] answered_next;
  reg [  N*`TKY_ROB_W-1:0] rob_reg;
  reg [  N*`TKY_ROB_W-1:0] rob_next;

  // Entry payload
  reg [             N-1:0] walk_id_reg;
  reg [             N-1:0] walk_id_next;
  reg [N*`TKY_FAULT_W-1:0] prefault_reg;
  reg [N*`TKY_FAULT_W-1:0] prefault_next;
  reg [             N-1:0] miss_high_reg;
  reg [             N-1:0] miss_high_next;
  reg [N*`TKY_FAULT_W-1:0] fault_reg;
  reg [N*`TKY_FAULT_W-1:0] fault_next;
  reg [ N*`TKY_SIZE_W-1:0] size_reg;
  reg [ N*`TKY_SIZE_W-1:0] size_next;
  reg [  N*`TKY_SOP_W-1:0] op_reg;
  reg [  N*`TKY_SOP_W-1:0] op_next;
  reg [  N*`TKY_AMO_W-1:0] func_reg;
  reg [  N*`TKY_AMO_W-1:0] func_next;

  // Per-cycle events
  reg [             N-1:0] disp_hot;
  reg [             N-1:0] aw_hot;
  reg [             N-1:0] ww_hot;
  reg [             N-1:0] std_hot;
  reg [             N-1:0] cmt_hot;
  reg [             N-1:0] rpl_hot;
  reg [             N-1:0] flush_hit;
  reg [             N-1:0] post_copy_release;
  reg [             N-1:0] fence_ready;
  reg [             N-1:0] complete_ready;
  reg [             N-1:0] complete_hot;
  reg [             N-1:0] replay_ready;
  reg [             N-1:0] fence_release;
  reg [             N-1:0] fault_release;
  reg [             N-1:0] atomic_take_hot;
  reg [             N-1:0] atomic_answer_hot;
  reg [             N-1:0] same_tid;
  reg [    `TKY_ROB_W-1:0] entry_flush_rob;
  reg [ `TKY_SQ_IDX_W-1:0] complete_idx;
  reg                      complete_any;
  reg [             N-1:0] offer_hot_reg;
  reg [             N-1:0] replay_stays;
  reg [  `TKY_FAULT_W-1:0] walk_fault_cause;
  reg [               3:0] count_next        [0:`TKY_MAX_THREADS-1];

  // Decode one-hot events
  reg [             N-1:0] commit_port       [                 0:1];

  always @(*) begin : event_decode
    integer i;
    integer k;
    disp_hot = {N{1'b0}};
    aw_hot   = {N{1'b0}};
    ww_hot   = {N{1'b0}};
    std_hot  = {N{1'b0}};
    cmt_hot  = {N{1'b0}};
    rpl_hot  = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      disp_hot[i] = s_disp_st_valid && (disp_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
      aw_hot[i]   = aw_valid && (aw_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && valid_reg[i];
      ww_hot[i]   = ww_valid && (ww_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && valid_reg[i];
      std_hot[i]  = s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && valid_reg[i];
      for (k = 0; k < 2; k = k + 1) begin
        commit_port[k][i] = s_stcmt_valid[k] &&
            (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == i[`TKY_SQ_IDX_W-1:0]);
      end
      cmt_hot[i] = commit_port[0][i] || commit_port[1][i];
      rpl_hot[i] = rpl_take && (rpl_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
    end
  end

  // Decode the address state and the op of each entry
  wire [N-1:0] addr_done;
  wire [N-1:0] addr_fault;

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_decode
      assign addr_done[g] = (addr_state_reg[g*ADDR_ST_W+:ADDR_ST_W] == ADDR_DONE);
      assign addr_fault[g] = (addr_state_reg[g*ADDR_ST_W+:ADDR_ST_W] == ADDR_FAULT);
      assign ent_lr[g] = (op_reg[g*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_LR);
      assign ent_order[g] = fence_reg[g] || ent_lr[g] ||
          (op_reg[g*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_AMO);
    end
  endgenerate

  // Find flushed entries
  always @(*) begin : flush_find
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      entry_flush_rob = s_flush_rob[tid_reg[i]*`TKY_ROB_W+:`TKY_ROB_W];
      flush_hit[i] = valid_reg[i] && !cmt_reg[i] && s_flush_valid[tid_reg[i]] &&
          !(|((rob_reg[i*`TKY_ROB_W+:`TKY_ROB_W] - entry_flush_rob) & ROB_HALF));
    end
  end

  // Find fences ready to complete
  always @(*) begin : fence_ready_find
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      same_tid = ~(tid_reg ^{N{tid_reg[i]}});
      fence_ready[i] = valid_reg[i] && fence_reg[i] && cmt_reg[i] && !done_reg[i] &&
          csb_empty[tid_reg[i]] && !(|(valid_reg & same_tid & ent_age[i*N+:N]));
    end
  end

  // Register the fence check, so that the completion pick and the reads it drives in the address
  // part start at flops of this part. A ready fence stays ready until it completes.
  reg [N-1:0] fence_ready_reg;

  always @(posedge clk) begin
    if (!rst_n) fence_ready_reg <= {N{1'b0}};
    else fence_ready_reg <= fence_ready;
  end

  // Match hand-overs and results to entries
  reg [`TKY_MAX_THREADS*N-1:0] amo_offer_reg;

  always @(*) begin : atomic_events
    integer i;
    atomic_take_hot = (amo_offer_reg[0+:N] & {N{m_amo_ready[0]}}) |
        (amo_offer_reg[N+:N] & {N{m_amo_ready[`TKY_MAX_THREADS-1]}});
    for (i = 0; i < N; i = i + 1) begin
      atomic_answer_hot[i] = s_amo_valid && valid_reg[i] && issued_reg[i] && !answered_reg[i] &&
          (tid_reg[i] == s_amo_tid);
    end
  end

  // Pick one completion, an answered atomic first because its write may already be visible
  reg [N-1:0] complete_answered;
  reg [N-1:0] complete_pool;

  always @(*) begin : completion_pick
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      complete_ready[i] = valid_reg[i] && !done_reg[i] &&
          ((!fence_reg[i] && !atomic_reg[i] && addr_done[i] && data_valid_reg[i]) ||
           addr_fault[i] || fence_ready_reg[i] || answered_reg[i]);
    end
    complete_answered = complete_ready & answered_reg;
    complete_pool = (|complete_answered) ? complete_answered : complete_ready;
    complete_any = |complete_ready;

    // Take the lowest entry of the pool
    complete_hot = lowest_one(complete_pool);
    complete_idx = hot_index(complete_hot);
    fence_release = complete_hot & (fence_reg | answered_reg);
  end

  // Keep the lowest set bit of a vector
  function automatic [N-1:0] lowest_one;
    input [N-1:0] vector;
    integer n;
    integer m;
    begin
      for (n = 0; n < N; n = n + 1) begin
        lowest_one[n] = vector[n];
        for (m = 0; m < n; m = m + 1) if (vector[m]) lowest_one[n] = 1'b0;
      end
    end
  endfunction

  // Encode a one-hot vector
  function automatic [`TKY_SQ_IDX_W-1:0] hot_index;
    input [N-1:0] hot;
    integer n;
    begin
      hot_index = {`TKY_SQ_IDX_W{1'b0}};
      for (n = 0; n < N; n = n + 1) if (hot[n]) hot_index = hot_index | n[`TKY_SQ_IDX_W-1:0];
    end
  endfunction

  // Gather the fields that the replay offer, the store-pipe lookup, the completion and the
  // atomic hand-over read, so that each reads an entry with one select
  localparam REC_HEAD_W = `TKY_TID_W + `TKY_ROB_W + `TKY_SIZE_W + `TKY_SOP_W;
  localparam REC_TAIL_W = 2 * `TKY_FAULT_W + 3;
  localparam REC_W = REC_HEAD_W + `TKY_AMO_W + REC_TAIL_W;

  // Record field positions
  localparam REC_FAULT_LSB = 2;
  localparam REC_FUNC_LSB = REC_TAIL_W;
  localparam REC_SIZE_LSB = REC_FUNC_LSB + `TKY_AMO_W + `TKY_SOP_W;
  localparam REC_ROB_LSB = REC_SIZE_LSB + `TKY_SIZE_W;
  localparam REC_TID_LSB = REC_ROB_LSB + `TKY_ROB_W;
  wire [N*REC_W-1:0] entry_rec;

  generate
    for (g = 0; g < N; g = g + 1) begin : g_rec
      wire fault_none = (fault_reg[g*`TKY_FAULT_W+:`TKY_FAULT_W] == `TKY_FAULT_NONE);
      assign entry_rec[g*REC_W+:REC_W] = {
        tid_reg[g],
        rob_reg[g*`TKY_ROB_W+:`TKY_ROB_W],
        size_reg[g*`TKY_SIZE_W+:`TKY_SIZE_W],
        op_reg[g*`TKY_SOP_W+:`TKY_SOP_W],
        func_reg[g*`TKY_AMO_W+:`TKY_AMO_W],
        prefault_reg[g*`TKY_FAULT_W+:`TKY_FAULT_W],
        miss_high_reg[g],
        (addr_fault[g] || answered_reg[g]) ? fault_reg[g*`TKY_FAULT_W+:`TKY_FAULT_W] : `TKY_FAULT_NONE,
        addr_fault[g] || (answered_reg[g] && !fault_none),
        !addr_fault[g] && answered_reg[g] && fault_none
      };
    end
  endgenerate

  // Select one entry's fields by a one-hot vector
  function automatic [REC_W-1:0] pick_entry;
    input [N-1:0] hot;
    input [N*REC_W-1:0] records;
    integer n;
    begin
      pick_entry = {REC_W{1'b0}};
      for (n = 0; n < N; n = n + 1) if (hot[n]) pick_entry = pick_entry | records[n*REC_W+:REC_W];
    end
  endfunction

  // Pick the next address replay from the entry state alone
  // An offer is kept until the store pipe takes it, so that the pick never depends on a take.
  // The pick is one-hot, so that the address fields select its VA without a decode.
  always @(*) begin : replay_pick
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      replay_ready[i] = valid_reg[i] && (addr_state_reg[i*ADDR_ST_W+:ADDR_ST_W] == ADDR_REPLAY);
      replay_stays[i] = valid_next[i] && (addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] == ADDR_REPLAY);
    end
    rpl_pick_hot = rpl_valid ? offer_hot_reg : lowest_one(replay_ready);
  end

  // Register the offer and read its fields, so that the store pipe sees them from flops
  // An offer taken or flushed in this cycle is not registered again.
  always @(posedge clk) begin
    if (!rst_n) begin
      rpl_valid     <= 1'b0;
      offer_hot_reg <= {N{1'b0}};
    end else begin
      rpl_valid     <= |(rpl_pick_hot & replay_stays);
      offer_hot_reg <= rpl_pick_hot;
    end
  end

  // Unused fields of a record drop out in synthesis
  /* verilator lint_off UNUSEDSIGNAL */
  reg [REC_W-1:0] rpl_rec;
  reg [REC_W-1:0] look_rec;
  reg [REC_W-1:0] stc_rec;
  reg [REC_W-1:0] atomic_rec[0:`TKY_MAX_THREADS-1];
  reg [REC_W-1:0] order_rec [0:`TKY_MAX_THREADS-1];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    rpl_rec = pick_entry(rpl_pick_hot, entry_rec);
  end

  always @(posedge clk) begin : replay_read
    rpl_sq_idx <= hot_index(rpl_pick_hot);
    {rpl_tid, rpl_rob, rpl_size, rpl_op} <= rpl_rec[REC_W-1-:REC_HEAD_W];
    {rpl_prefault, rpl_prefault_high} <= rpl_rec[REC_TAIL_W-1-:`TKY_FAULT_W+1];
  end

  // Look up the entry named on the store-address port
  always @(*) begin : store_pipe_lookup
    integer i;
    reg [N-1:0] look_hot;
    for (i = 0; i < N; i = i + 1) look_hot[i] = (look_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
    look_rec = pick_entry(look_hot, entry_rec);
    {look_tid, look_rob, look_size, look_op} = look_rec[REC_W-1-:REC_HEAD_W];
  end

  // Map the walker fault
  always @(*) begin
    case (walk_done_fault)
      `TKY_TLB_FLT_PAGE:   walk_fault_cause = `TKY_FAULT_PAGE;
      `TKY_TLB_FLT_ACCESS: walk_fault_cause = `TKY_FAULT_ACCESS;
      default:             walk_fault_cause = `TKY_FAULT_NONE;
    endcase
  end

  // Release a copied entry after its hold. The hold keeps it searchable for two more cycles, so
  // that a load between E1 and E2 never loses a store that is only now becoming visible in the CSB.
  always @(*) begin : hold_release
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      post_copy_release[i] = valid_reg[i] && copied_reg[i] &&
          (hold_reg[i*HOLD_W+:HOLD_W] == {{(HOLD_W - 1) {1'b0}}, 1'b1});
    end
  end

  // Release a committed atomic once its address fault is reported. The core commits an atomic as
  // soon as its address is taken, which can be before a misaligned fault is reported.
  always @(*) begin
    fault_release = valid_reg & atomic_reg & cmt_reg & done_reg & addr_fault;
  end

  wire [N-1:0] entry_release = flush_hit | post_copy_release | fence_release | fault_release;

  assign ent_leaving = post_copy_release;

  // Register the release port, so that the flush ends in this unit. A reader sees the entry
  // leave a cycle late, when it is already free.
  always @(posedge clk) begin
    if (!rst_n) sq_freed <= {N{1'b0}};
    else sq_freed <= entry_release;
  end

  // Next entry state
  always @(*) begin : entry_next
    integer i;
    integer t;
    reg walk_woken;
    valid_next = valid_reg;
    tid_next = tid_reg;
    fence_next = fence_reg;
    atomic_next = atomic_reg;
    addr_state_next = addr_state_reg;
    walk_id_next = walk_id_reg;
    prefault_next = prefault_reg;
    miss_high_next = miss_high_reg;
    fault_next = fault_reg;
    data_valid_next = data_valid_reg;
    cmt_next = cmt_reg;
    done_next = done_reg;
    staged_next = staged_reg;
    copied_next = copied_reg;
    hold_next = hold_reg;
    rob_next = rob_reg;
    size_next = size_reg;
    op_next = op_reg;
    func_next = func_reg;
    issued_next = issued_reg;
    answered_next = answered_reg;

    for (i = 0; i < N; i = i + 1) begin

      // Walk wake, with the walker's fault, or a free walk slot
      walk_woken = (addr_state_reg[i*ADDR_ST_W+:ADDR_ST_W] == ADDR_WALK) && walk_done_valid &&
          (walk_done_id == walk_id_reg[i]);
      if (walk_woken || ((addr_state_reg[i*ADDR_ST_W+:ADDR_ST_W] == ADDR_FULL) && walk_free)) begin
        addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_REPLAY;
        prefault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = walk_woken ? walk_fault_cause : `TKY_FAULT_NONE;
      end

      // Replay taken by the store pipe
      if (rpl_hot[i]) addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_NONE;

      // Walk result from S3
      if (ww_hot[i] && (addr_state_reg[i*ADDR_ST_W+:ADDR_ST_W] == ADDR_MISS)) begin
        walk_id_next[i] = ww_walk_id;
        prefault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = ww_fault;
        if (ww_done) addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_REPLAY;
        else if (ww_full) addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_FULL;
        else addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_WALK;
      end

      // Address write from S2
      if (aw_hot[i]) begin
        fault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = aw_fault;
        miss_high_next[i] = aw_miss_high;
        if (aw_fault != `TKY_FAULT_NONE) addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_FAULT;
        else if (aw_miss) addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_MISS;
        else addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_DONE;
      end

      // Store data
      if (std_hot[i]) data_valid_next[i] = 1'b1;

      // Atomic hand-over, then its result in place of the operand
      if (atomic_take_hot[i]) issued_next[i] = 1'b1;
      if (atomic_answer_hot[i]) begin
        answered_next[i] = 1'b1;
        fault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = s_amo_error ? `TKY_FAULT_ACCESS : `TKY_FAULT_NONE;
      end

      // Commit, completion and copy
      if (cmt_hot[i] && valid_reg[i]) cmt_next[i] = 1'b1;
      if (complete_hot[i]) done_next[i] = 1'b1;
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
        if (stage_load_hot[t*N+i]) staged_next[i] = 1'b1;
        if (copy_done_hot[t*N+i]) begin
          copied_next[i] = 1'b1;
          hold_next[i*HOLD_W+:HOLD_W] = HOLD_CYCLES;
        end
      end
      if (copied_reg[i] && (hold_reg[i*HOLD_W+:HOLD_W] != {HOLD_W{1'b0}})) begin
        hold_next[i*HOLD_W+:HOLD_W] = hold_reg[i*HOLD_W+:HOLD_W] - 1'b1;
      end

      // Release
      if (entry_release[i]) valid_next[i] = 1'b0;

      // Dispatch
      if (disp_hot[i]) begin
        valid_next[i] = 1'b1;
        tid_next[i] = s_disp_st_tid;
        rob_next[i*`TKY_ROB_W+:`TKY_ROB_W] = s_disp_st_rob;
        size_next[i*`TKY_SIZE_W+:`TKY_SIZE_W] = s_disp_st_size;
        op_next[i*`TKY_SOP_W+:`TKY_SOP_W] = s_disp_st_op;
        func_next[i*`TKY_AMO_W+:`TKY_AMO_W] = s_disp_st_amo;
        issued_next[i] = 1'b0;
        answered_next[i] = 1'b0;
        fence_next[i] = (s_disp_st_op == `TKY_SOP_FENCE);
        atomic_next[i] = (s_disp_st_op == `TKY_SOP_AMO) || (s_disp_st_op == `TKY_SOP_LR) ||
            (s_disp_st_op == `TKY_SOP_SC);
        addr_state_next[i*ADDR_ST_W+:ADDR_ST_W] = ADDR_NONE;
        prefault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = `TKY_FAULT_NONE;
        fault_next[i*`TKY_FAULT_W+:`TKY_FAULT_W] = `TKY_FAULT_NONE;
        miss_high_next[i] = 1'b0;
        data_valid_next[i] = 1'b0;
        cmt_next[i] = 1'b0;
        done_next[i] = 1'b0;
        staged_next[i] = 1'b0;
        copied_next[i] = 1'b0;
        hold_next[i*HOLD_W+:HOLD_W] = {HOLD_W{1'b0}};
      end
    end
  end

  // Step the committed count of each thread by its commits and releases
  // Each release source frees at most one committed entry of a thread per cycle: copies finish
  // one per cycle, completions are picked one at a time and an atomic fault releases the cycle
  // after its completion. The checker holds the count against the entries.
  reg [N-1:0] commit_new     [                 0:1];
  reg [N-1:0] thread_entries;
  reg [  1:0] count_add;
  reg [  1:0] count_sub;
  reg [  3:0] count_reg      [0:`TKY_MAX_THREADS-1];

  always @(*) begin : committed_count
    integer t;
    // Count an entry named on both ports once
    commit_new[0] = commit_port[0] & valid_reg & ~cmt_reg & ~flush_hit;
    commit_new[1] = commit_port[1] & ~commit_port[0] & valid_reg & ~cmt_reg & ~flush_hit;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      thread_entries = (t == 0) ? ~tid_reg : tid_reg;
      count_add = {1'b0, |(commit_new[0] & thread_entries)} +
          {1'b0, |(commit_new[1] & thread_entries)};
      count_sub = {1'b0, |(post_copy_release & cmt_reg & thread_entries)} +
          {1'b0, |(fence_release & cmt_reg & thread_entries)};
      count_next[t] = count_reg[t] + {2'b00, count_add} - {2'b00, count_sub} -
          {3'b000, |(fault_release & thread_entries)};
    end
  end

  always @(posedge clk) begin : committed_count_reg
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (!rst_n || t >= THREADS) count_reg[t] <= 4'd0;
      else count_reg[t] <= count_next[t];
    end
  end

  always @(*) begin
    sq_cmt_count_t0 = count_reg[0];
    sq_cmt_count_t1 = count_reg[1];
  end

  // Control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {N{1'b0}};
      tid_reg <= {N{1'b0}};
      fence_reg <= {N{1'b0}};
      atomic_reg <= {N{1'b0}};
      addr_state_reg <= {(N * ADDR_ST_W) {1'b0}};
      data_valid_reg <= {N{1'b0}};
      cmt_reg <= {N{1'b0}};
      done_reg <= {N{1'b0}};
      staged_reg <= {N{1'b0}};
      copied_reg <= {N{1'b0}};
      hold_reg <= {(N * HOLD_W) {1'b0}};
      issued_reg <= {N{1'b0}};
      answered_reg <= {N{1'b0}};
      rob_reg <= {(N * `TKY_ROB_W) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      tid_reg <= tid_next;
      fence_reg <= fence_next;
      atomic_reg <= atomic_next;
      addr_state_reg <= addr_state_next;
      data_valid_reg <= data_valid_next;
      cmt_reg <= cmt_next;
      done_reg <= done_next;
      staged_reg <= staged_next;
      copied_reg <= copied_next;
      hold_reg <= hold_next;
      issued_reg <= issued_next;
      answered_reg <= answered_next;
      rob_reg <= rob_next;
    end
  end

  // Store the payload without reset, because every field is written before any state that reads
  // it, at dispatch or, for the walk slot, with the walk result
  always @(posedge clk) begin : update_payload
    walk_id_reg <= walk_id_next;
    prefault_reg <= prefault_next;
    miss_high_reg <= miss_high_next;
    fault_reg <= fault_next;
    size_reg <= size_next;
    op_reg <= op_next;
    func_reg <= func_next;
  end

  // Keep the result of each thread's atomic until its completion. A thread has at most one
  // atomic past its hand-over.
  reg [`TKY_XLEN-1:0] answer_reg[0:`TKY_MAX_THREADS-1];

  always @(posedge clk) begin : answer_hold
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (s_amo_valid && (s_amo_tid == t[`TKY_TID_W-1:0])) answer_reg[t] <= s_amo_data;
    end
  end

  // Select what the address part registers as the completion value, which is the VA of a fault,
  // the atomic result of the thread, or zero
  always @(*) begin : completion_value
    stc_rec = pick_entry(complete_hot, entry_rec);
    stc_pick_hot = complete_hot;
    stc_answer = answer_reg[stc_rec[REC_TID_LSB+:`TKY_TID_W]];
    {stc_pick_va, stc_pick_answer} = stc_rec[1:0];
  end

  // Completion output
  // The pick leaves the flush out, so that the reads it drives do not wait for the core. A
  // completion whose entry is flushed in the pick cycle is dropped.
  always @(posedge clk) begin : completion_out
    if (!rst_n) begin
      m_stc_valid <= 1'b0;
      m_stc_tid <= {`TKY_TID_W{1'b0}};
      m_stc_rob <= {`TKY_ROB_W{1'b0}};
      m_stc_sq_idx <= {`TKY_SQ_IDX_W{1'b0}};
      m_stc_fault <= {`TKY_FAULT_W{1'b0}};
    end else begin
      m_stc_valid <= complete_any && !(|(complete_hot & flush_hit));
      m_stc_sq_idx <= complete_idx;
      {m_stc_tid, m_stc_rob} <= stc_rec[REC_ROB_LSB+:`TKY_TID_W+`TKY_ROB_W];
      m_stc_fault <= stc_rec[REC_FAULT_LSB+:`TKY_FAULT_W];
    end
  end

  // Read each thread's atomic and oldest ordering op
  always @(*) begin : thread_reads
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      atomic_rec[t] = pick_entry(atomic_hot[t*N+:N], entry_rec);
      order_rec[t]  = pick_entry(order_hot[t*N+:N], entry_rec);
    end
  end

  // Offer each thread's picked atomic from flops, and drop it in the cycle it is taken
  always @(posedge clk) begin : atomic_offer
    integer t;
    reg [N-1:0] offer;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      offer = atomic_hot[t*N+:N] & ~issued_next;
      if (!rst_n) begin
        amo_offer_reg[t*N+:N] <= {N{1'b0}};
        m_amo_valid[t] <= 1'b0;
      end else begin
        amo_offer_reg[t*N+:N] <= offer;
        m_amo_valid[t] <= |offer;
      end
      m_amo_dword[t] <= (atomic_rec[t][REC_SIZE_LSB+:`TKY_SIZE_W] == `TKY_SIZE_D);
      {m_amo_op[t*`TKY_SOP_W+:`TKY_SOP_W], m_amo_func[t*`TKY_AMO_W+:`TKY_AMO_W]} <=
          atomic_rec[t][REC_FUNC_LSB+:`TKY_SOP_W+`TKY_AMO_W];
    end
  end

  // Read the ROB index of each thread's oldest incomplete fence, AMO or LR
  always @(posedge clk) begin : order_read
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (!rst_n) sq_atomic_pending[t] <= 1'b0;
      else sq_atomic_pending[t] <= |order_hot[t*N+:N];
      sq_atomic_rob[t*`TKY_ROB_W+:`TKY_ROB_W] <= order_rec[t][REC_ROB_LSB+:`TKY_ROB_W];
    end
  end

  // Status outputs
  assign sq_valid_vec = valid_reg;
  assign sq_tid_vec = tid_reg;
  assign sq_cmt_vec = cmt_reg;
  assign sq_order_vec = fence_reg | atomic_reg;
  assign sq_rob_vec = rob_reg;
  assign sq_blocking_vec = valid_reg & (((fence_reg | atomic_reg) & ~done_reg) | (~fence_reg & ~addr_done));

  // Entry state for the other parts
  assign ent_atomic = atomic_reg;
  assign ent_done = done_reg;
  assign ent_staged = staged_reg;
  assign ent_issued = issued_reg;
  assign ent_data_valid = data_valid_reg;
  assign ent_store = ~fence_reg & ~atomic_reg;
  assign ent_addr_done = addr_done;
  assign ent_search = valid_reg & ent_store & addr_done;

  assign s_std_ready = rst_n;

  assign sq_data_valid = |std_hot;
  assign sq_data_idx = s_std_sq_idx;

endmodule
