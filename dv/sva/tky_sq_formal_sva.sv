// Store queue forwarding and release checker

`include "tky_lsu_defs.vh"

module tky_sq_formal_sva #(
    parameter THREADS = 2,
    parameter N       = 48
) (
    input wire clk,
    input wire rst_n,

    // Dispatch, address, data, commit and flush
    input wire                                  s_disp_st_valid,
    input wire [                `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [                `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [               `TKY_SIZE_W-1:0] s_disp_st_size,
    input wire [                `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [             `TKY_SQ_IDX_W-1:0] disp_sq_idx,
    input wire                                  aw_valid,
    input wire [             `TKY_SQ_IDX_W-1:0] aw_sq_idx,
    input wire [                 `TKY_VA_W-1:0] aw_va,
    input wire [                `TKY_PPN_W-1:0] aw_ppn0,
    input wire [                `TKY_PPN_W-1:0] aw_ppn1,
    input wire [           `TKY_WORD_BYTES-1:0] aw_mask0,
    input wire [           `TKY_WORD_BYTES-1:0] aw_mask1,
    input wire                                  aw_two_words,
    input wire [              `TKY_FAULT_W-1:0] aw_fault,
    input wire                                  aw_miss,
    input wire                                  rpl_valid,
    input wire [             `TKY_SQ_IDX_W-1:0] rpl_sq_idx,
    input wire                                  rpl_take,
    input wire                                  s_std_valid,
    input wire [             `TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input wire [                 `TKY_XLEN-1:0] s_std_data,
    input wire [                           1:0] s_stcmt_valid,
    input wire [           2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [          `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,
    input wire [          `TKY_MAX_THREADS-1:0] csb_empty,

    // Forward search
    input wire [                      1:0] fwd_e1_valid,
    input wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire [         2*`TKY_ROB_W-1:0] fwd_e1_rob,
    input wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_vpn,
    input wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_ppn,
    input wire [                      1:0] fwd_cand,
    input wire [         2*`TKY_PPN_W-1:0] fwd_ppn,
    input wire [                      1:0] fwd_covers,
    input wire [                      1:0] fwd_data_valid,
    input wire [          2*`TKY_XLEN-1:0] fwd_data,
    input wire [      2*`TKY_SQ_IDX_W-1:0] fwd_sq_idx,
    input wire [                      1:0] fwd_alias,
    input wire [      2*`TKY_SQ_IDX_W-1:0] fwd_alias_idx,

    // Release and copy
    input wire [         N-1:0] sq_release,
    input wire [         N-1:0] sq_freed,
    input wire [`TKY_MAX_THREADS-1:0] sq2csb_valid,
    input wire [`TKY_MAX_THREADS-1:0] csb2sq_ready,

    // Entry registers, used only by the induction invariants
    input wire [                 N-1:0] valid_reg,
    input wire [                 N-1:0] tid_reg,
    input wire [                 N-1:0] cmt_reg,
    input wire [                 N-1:0] fence_reg,
    input wire [                 N-1:0] atomic_reg,
    input wire [                 N-1:0] issued_reg,
    input wire [                 N-1:0] answered_reg,
    input wire [               N*3-1:0] addr_state_reg,
    input wire [                 N-1:0] data_valid_reg,
    input wire [                 N-1:0] staged_reg,
    input wire [                 N-1:0] copied_reg,
    input wire [               N*2-1:0] hold_reg,
    input wire [                 N-1:0] offer_hot_reg,
    input wire [                 N-1:0] fence_ready_reg,
    input wire [`TKY_MAX_THREADS*N-1:0] atomic_hot,
    input wire [`TKY_MAX_THREADS*N-1:0] amo_offer_reg,
    input wire [               N*N-1:0] age_reg,
    input wire [      N*`TKY_ROB_W-1:0] rob_reg,
    input wire [     N*`TKY_SIZE_W-1:0] size_reg,
    input wire [       N*`TKY_VA_W-1:0] va_reg,
    input wire [      N*`TKY_PPN_W-1:0] ppn0_reg,
    input wire [      N*`TKY_PPN_W-1:0] ppn1_reg,
    input wire [                 N*9-1:0] word1_reg,
    input wire [ N*`TKY_WORD_BYTES-1:0] mask0_reg,
    input wire [ N*`TKY_WORD_BYTES-1:0] mask1_reg,
    input wire [                 N-1:0] two_reg,
    input wire [       N*`TKY_XLEN-1:0] data_reg,
    input wire [`TKY_MAX_THREADS-1:0] stage_valid,
    input wire [`TKY_MAX_THREADS*`TKY_SQ_IDX_W-1:0] stage_idx,
    input wire [`TKY_MAX_THREADS-1:0] stage_high,
    input wire [`TKY_MAX_THREADS-1:0] stage_cross
);

  localparam ROB_W = `TKY_ROB_W;
  localparam PPN_W = `TKY_PPN_W;
  localparam WB = `TKY_WORD_BYTES;
  localparam OFF_W = `TKY_PAGE_OFF_W;
  localparam TAG_W = `TKY_PAGE_TAG_W;
  localparam [2:0] ADDR_NONE = 3'd0;
  localparam [2:0] ADDR_REPLAY = 3'd4;
  localparam [2:0] ADDR_DONE = 3'd5;
  localparam [2:0] ADDR_FAULT = 3'd6;
  localparam [ROB_W-1:0] ROB_HALF = 8'h80;
  localparam [1:0] HOLD_CYCLES = 2'd2;

  // Reference state of every entry, kept from the port traffic
  reg  [           N-1:0] ref_valid;
  reg  [           N-1:0] ref_recent;
  reg  [           N-1:0] fence_ok_prev;
  reg  [           N-1:0] ref_tid;
  reg  [     N*ROB_W-1:0] ref_rob;
  reg  [         N*2-1:0] ref_size;
  reg  [           N-1:0] ref_store;
  reg  [           N-1:0] ref_fence;
  reg  [           N-1:0] ref_cmt;
  reg  [           N-1:0] ref_known;
  reg  [           N-1:0] ref_fault;
  reg  [     N*OFF_W-1:0] ref_va;
  reg  [     N*TAG_W-1:0] ref_vpn;
  reg  [     N*PPN_W-1:0] ref_ppn0;
  reg  [     N*PPN_W-1:0] ref_ppn1;
  reg  [      N*2*WB-1:0] ref_mask;
  reg  [           N-1:0] ref_two;
  reg  [ N*`TKY_XLEN-1:0] ref_data;
  reg  [           N-1:0] ref_dv;
  reg  [           N-1:0] ref_half;
  reg  [           N-1:0] ref_copied;
  reg  [         N*2-1:0] ref_hold;

  // Program order: ref_older[i*N+j] is set when entry j was dispatched before entry i
  reg  [         N*N-1:0] ref_older;

  reg                     reset_seen;
  reg                     armed;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  // Per-cycle reference events
  reg [N-1:0] flush_match;
  reg [N-1:0] hold_release;
  reg [N-1:0] fence_release_ok;
  reg [N-1:0] expect_release;
  reg [N-1:0] cross_line;
  reg [N-1:0] copy_final;
  reg [N-1:0] copy_first;
  reg [`TKY_MAX_THREADS*N-1:0] copy_head;
  reg [`TKY_MAX_THREADS-1:0] copy_head_any;
  reg [`TKY_MAX_THREADS-1:0] copy_head_store;
  reg [`TKY_MAX_THREADS-1:0] transfer;

  always @(*) begin : reference_events
    integer i;
    integer j;
    integer t;
    reg [ROB_W-1:0] frob;
    reg [N-1:0] waiting;

    for (i = 0; i < N; i = i + 1) begin
      frob = s_flush_rob[ref_tid[i]*ROB_W+:ROB_W];
      flush_match[i] = ref_valid[i] && !ref_cmt[i] && s_flush_valid[ref_tid[i]] &&
          !(|((ref_rob[i*ROB_W+:ROB_W] - frob) & ROB_HALF));
      hold_release[i] = ref_valid[i] && ref_copied[i] && (ref_hold[i*2+:2] == 2'd1);
      fence_release_ok[i] = ref_valid[i] && ref_fence[i] && ref_cmt[i] &&
          csb_empty[ref_tid[i]];
      for (j = 0; j < N; j = j + 1) begin
        if ((j != i) && ref_valid[j] && (ref_tid[j] == ref_tid[i]) && ref_older[i*N+j]) begin
          fence_release_ok[i] = 1'b0;
        end
      end
      cross_line[i] = ref_two[i] && (ref_va[i*OFF_W+3+:3] == 3'd7);
    end

    // Find the oldest committed entry of each thread that is not copied yet
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      transfer[t] = sq2csb_valid[t] && csb2sq_ready[t];
      for (i = 0; i < N; i = i + 1) begin
        waiting[i] = ref_valid[i] && ref_cmt[i] && (ref_tid[i] == t[0]) &&
            (!ref_store[i] || !ref_copied[i]);
      end
      copy_head_any[t] = |waiting;
      copy_head_store[t] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        copy_head[t*N+i] = waiting[i];
        for (j = 0; j < N; j = j + 1) begin
          if ((j != i) && waiting[j] && ref_older[i*N+j]) copy_head[t*N+i] = 1'b0;
        end
        if (copy_head[t*N+i] && ref_store[i]) copy_head_store[t] = 1'b1;
      end
    end

    copy_final = {N{1'b0}};
    copy_first = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
        if (transfer[t] && copy_head[t*N+i]) begin
          if (cross_line[i] && !ref_half[i]) copy_first[i] = 1'b1;
          else copy_final[i] = 1'b1;
        end
      end
    end

    // A fence completes a cycle after its check
    expect_release = flush_match | hold_release | (sq_release & fence_ok_prev & ref_valid);
  end

  // Expected forward result at E1
  reg [1:0] e1_any;
  reg [2*`TKY_SQ_IDX_W-1:0] e1_idx;
  reg [1:0] e1_word1;
  reg [2*N-1:0] e1_cand;
  reg [2*N-1:0] e1_other;
  reg [1:0] e1_alias;
  reg [1:0] e1_alias_high;
  reg [1:0] e1_cross;

  always @(*) begin : e1_expect
    integer p;
    integer i;
    integer j;
    reg [N-1:0] cand;
    reg [N-1:0] youngest;
    reg [N-1:0] hit_high;
    reg [8:0] word0;
    reg [8:0] word1;
    reg older;
    reg hit_low;
    reg same_page;
    reg crossing;
    reg other_low;
    reg other_high;
    reg [N-1:0] cross_other;
    for (p = 0; p < 2; p = p + 1) begin
      e1_alias[p] = 1'b0;
      e1_alias_high[p] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        word0 = ref_va[i*OFF_W+3+:9];
        word1 = word0 + 9'd1;
        hit_low = (word0 == fwd_e1_va[p*9+:9]) &&
            (|(ref_mask[i*2*WB+:WB] & fwd_e1_mask[p*WB+:WB]));
        hit_high[i] = (word1 == fwd_e1_va[p*9+:9]) &&
            (|(ref_mask[i*2*WB+WB+:WB] & fwd_e1_mask[p*WB+:WB]));
        older = fwd_e1_valid[p] && ref_valid[i] && ref_store[i] && ref_known[i] &&
            (ref_tid[i] == fwd_e1_tid[p]) &&
            (ref_cmt[i] || (|((ref_rob[i*ROB_W+:ROB_W] - fwd_e1_rob[p*ROB_W+:ROB_W]) & ROB_HALF)));

        // VA[19:12] of the word the store writes there, unknown for the page after its first
        same_page = ref_vpn[i*TAG_W+:TAG_W] == fwd_e1_vpn[p*TAG_W+:TAG_W];
        crossing = hit_high[i] && (word1 == 9'd0);
        cand[i] = older && ((hit_low && same_page) || (hit_high[i] && (same_page || crossing)));
        cross_other[i] = crossing && !same_page;

        // A store of another page whose low PPN bits equal the load's may write the load's bytes
        other_low = older && !hold_release[i] && hit_low && !same_page;
        other_high = older && !hold_release[i] && hit_high[i] && !same_page && !crossing;
        e1_other[p*N+i] = other_low || other_high;
        if (other_low && (ref_ppn0[i*PPN_W+:TAG_W] == fwd_e1_ppn[p*TAG_W+:TAG_W])) begin
          e1_alias[p] = 1'b1;
        end
        if (other_high && (ref_ppn1[i*PPN_W+:TAG_W] == fwd_e1_ppn[p*TAG_W+:TAG_W])) begin
          e1_alias[p] = 1'b1;
          e1_alias_high[p] = 1'b1;
        end
      end
      e1_any[p] = |cand;
      e1_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] = {`TKY_SQ_IDX_W{1'b0}};
      e1_word1[p] = 1'b0;
      e1_cross[p] = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        youngest[i] = cand[i];
        for (j = 0; j < N; j = j + 1) begin
          if ((j != i) && cand[j] && !ref_older[i*N+j]) youngest[i] = 1'b0;
        end
        if (youngest[i]) begin
          e1_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] = i[`TKY_SQ_IDX_W-1:0];
          e1_word1[p] = hit_high[i];
          e1_cross[p] = cross_other[i];
        end
      end
      e1_cand[p*N+:N] = cand;
    end
  end

  // Carry the expectation to E2
  reg [1:0] e2_check;
  reg [1:0] e2_any;
  reg [2*`TKY_SQ_IDX_W-1:0] e2_idx;
  reg [1:0] e2_word1;
  reg [2*WB-1:0] e2_mask;
  reg [1:0] e2_uncommitted;
  reg [2*N-1:0] e2_other;
  reg [1:0] e2_alias;
  reg [1:0] e2_alias_high;
  reg [1:0] e2_cross;

  always @(posedge clk) begin : carry_expectation
    integer p;
    integer k;
    e2_check <= fwd_e1_valid & {2{armed}};
    e2_any   <= e1_any;
    e2_idx   <= e1_idx;
    e2_word1 <= e1_word1;
    e2_mask  <= fwd_e1_mask;
    e2_other <= e1_other;
    e2_alias <= e1_alias;
    e2_alias_high <= e1_alias_high;
    e2_cross <= e1_cross;
    for (p = 0; p < 2; p = p + 1) begin
      e2_uncommitted[p] <= 1'b0;
      for (k = 0; k < N; k = k + 1) begin
        if (k == e1_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]) e2_uncommitted[p] <= !ref_cmt[k];
      end
    end
  end

  // Expected forward result at E2
  reg [1:0] e2_live;
  reg [1:0] e2_upper;
  reg [1:0] e2_flushed;
  reg [1:0] e2_covers;
  reg [1:0] e2_dv;
  reg [1:0] e2_bytes_ok;
  reg [1:0] e2_alias_idx_ok;

  always @(*) begin : e2_expect
    integer p;
    integer b;
    integer k;
    integer i;
    reg [PPN_W-1:0] ppn;
    reg [WB-1:0] smask;
    reg [2:0] offset;
    reg [`TKY_XLEN-1:0] data;
    for (p = 0; p < 2; p = p + 1) begin
      i = e2_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W];
      ppn = {PPN_W{1'b0}};
      smask = {WB{1'b0}};
      offset = 3'd0;
      data = {`TKY_XLEN{1'b0}};
      e2_live[p] = 1'b0;
      e2_dv[p] = 1'b0;
      for (k = 0; k < N; k = k + 1) begin
        if (k == i) begin
          e2_live[p] = ref_valid[k];
          e2_dv[p] = ref_dv[k];
          ppn = e2_word1[p] ? ref_ppn1[k*PPN_W+:PPN_W] : ref_ppn0[k*PPN_W+:PPN_W];
          smask = e2_word1[p] ? ref_mask[k*2*WB+WB+:WB] : ref_mask[k*2*WB+:WB];
          offset = ref_va[k*OFF_W+:3];
          data = ref_data[k*`TKY_XLEN+:`TKY_XLEN];
        end
      end
      e2_upper[p] = (ppn == fwd_ppn[p*PPN_W+:PPN_W]);

      // The store named for a park is one of those passed over
      e2_alias_idx_ok[p] = 1'b0;
      for (k = 0; k < N; k = k + 1) begin
        if (e2_other[p*N+k] &&
            (fwd_alias_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == k[`TKY_SQ_IDX_W-1:0])) begin
          e2_alias_idx_ok[p] = 1'b1;
        end
      end
      e2_covers[p] = ~|(e2_mask[p*WB+:WB] & ~smask);

      // An uncommitted candidate leaves only by a flush, which takes the younger load as well
      e2_flushed[p] = !e2_live[p] && e2_uncommitted[p];

      // Byte b of the word holds store byte b - offset, or 8 - offset + b in the high word
      e2_bytes_ok[p] = 1'b1;
      for (b = 0; b < WB; b = b + 1) begin
        k = e2_word1[p] ? (8 - offset + b) : (b - offset);
        if (e2_mask[p*WB+b] && ((k < 0) || (k > 7) ||
            (fwd_data[p*`TKY_XLEN+b*8+:8] != data[k[2:0]*8+:8]))) begin
          e2_bytes_ok[p] = 1'b0;
        end
      end
    end
  end

  // Update the reference state
  always @(posedge clk) begin : reference_update
    integer i;
    integer j;
    integer k;
    if (!rst_n) begin
      ref_valid  <= {N{1'b0}};
      ref_recent <= {N{1'b0}};
      fence_ok_prev <= {N{1'b0}};
      ref_cmt    <= {N{1'b0}};
      ref_copied <= {N{1'b0}};
      ref_half   <= {N{1'b0}};
      ref_known  <= {N{1'b0}};
      ref_dv     <= {N{1'b0}};
      ref_fault  <= {N{1'b0}};
      ref_hold   <= {(N * 2) {1'b0}};
      ref_older  <= {(N * N) {1'b0}};
    end else begin
      ref_recent <= expect_release;
      fence_ok_prev <= fence_release_ok;
      for (i = 0; i < N; i = i + 1) begin

        // Address write
        if (aw_valid && (aw_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && ref_valid[i]) begin
          ref_known[i] <= (aw_fault == `TKY_FAULT_NONE) && !aw_miss;
          ref_fault[i] <= (aw_fault != `TKY_FAULT_NONE);
          ref_va[i*OFF_W+:OFF_W] <= aw_va[OFF_W-1:0];
          ref_vpn[i*TAG_W+:TAG_W] <= aw_va[OFF_W+:TAG_W];
          ref_ppn0[i*PPN_W+:PPN_W] <= aw_ppn0;
          ref_ppn1[i*PPN_W+:PPN_W] <= aw_ppn1;
          ref_mask[i*2*WB+:2*WB] <= {aw_mask1, aw_mask0};
          ref_two[i] <= aw_two_words;
        end

        // Store data
        if (s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && ref_valid[i]) begin
          ref_data[i*`TKY_XLEN+:`TKY_XLEN] <= s_std_data;
          ref_dv[i] <= 1'b1;
        end

        // Commit
        for (k = 0; k < 2; k = k + 1) begin
          if (s_stcmt_valid[k] && (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] ==
              i[`TKY_SQ_IDX_W-1:0]) && ref_valid[i]) begin
            ref_cmt[i] <= 1'b1;
          end
        end

        // Copy and hold
        if (copy_first[i]) ref_half[i] <= 1'b1;
        if (copy_final[i]) begin
          ref_copied[i] <= 1'b1;
          ref_hold[i*2+:2] <= HOLD_CYCLES;
        end else if (ref_copied[i] && (ref_hold[i*2+:2] != 2'd0)) begin
          ref_hold[i*2+:2] <= ref_hold[i*2+:2] - 2'd1;
        end

        // Release
        if (expect_release[i]) ref_valid[i] <= 1'b0;

        // Dispatch
        if (s_disp_st_valid && (disp_sq_idx == i[`TKY_SQ_IDX_W-1:0])) begin
          ref_valid[i] <= 1'b1;
          ref_tid[i] <= s_disp_st_tid;
          ref_rob[i*ROB_W+:ROB_W] <= s_disp_st_rob;
          ref_size[i*2+:2] <= s_disp_st_size;
          ref_store[i] <= (s_disp_st_op == `TKY_SOP_STORE);
          ref_fence[i] <= (s_disp_st_op == `TKY_SOP_FENCE);
          ref_cmt[i] <= 1'b0;
          ref_known[i] <= 1'b0;
          ref_fault[i] <= 1'b0;
          ref_dv[i] <= 1'b0;
          ref_half[i] <= 1'b0;
          ref_copied[i] <= 1'b0;
          ref_hold[i*2+:2] <= 2'd0;
          ref_two[i] <= 1'b0;
          ref_mask[i*2*WB+:2*WB] <= {(2 * WB) {1'b0}};
          for (j = 0; j < N; j = j + 1) begin
            ref_older[i*N+j] <= ref_valid[j] && (j != i);
            ref_older[j*N+i] <= 1'b0;
          end
        end
      end
    end
  end

  // Environment rules from the port specification
  reg env_disp_ok;
  reg env_aw_ok;
  reg env_cmt_ok;
  reg env_std_ok;

  always @(*) begin : environment_rules
    integer i;
    integer j;
    integer k;
    integer t;
    reg [`TKY_SQ_IDX_W-1:0] idx;
    reg [`TKY_SQ_IDX_W-1:0] idx0;
    reg [3:0] count;
    reg [2:0] offset;
    reg [3:0] bytes;
    reg [2*WB-1:0] full_mask;
    reg [ROB_W-1:0] distance;

    // Dispatch into a free, settled entry, in program order
    distance = {ROB_W{1'b0}};
    offset = 3'd0;
    bytes = 4'd0;
    full_mask = {(2 * WB) {1'b0}};
    env_disp_ok = 1'b1;
    if (s_disp_st_valid) begin
      if (disp_sq_idx >= N) env_disp_ok = 1'b0;
      if (s_flush_valid[s_disp_st_tid]) env_disp_ok = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (disp_sq_idx == i[`TKY_SQ_IDX_W-1:0]) begin
          if (ref_valid[i] || ref_recent[i]) env_disp_ok = 1'b0;
        end
        distance = s_disp_st_rob - ref_rob[i*ROB_W+:ROB_W];
        if (ref_valid[i] && !ref_cmt[i] && (ref_tid[i] == s_disp_st_tid) &&
            ((distance == {ROB_W{1'b0}}) || (|(distance & ROB_HALF)))) begin
          env_disp_ok = 1'b0;
        end
      end
    end

    // Write the masks that the address and size imply
    env_aw_ok = 1'b1;
    if (aw_valid) begin
      offset = aw_va[2:0];
      if (aw_sq_idx >= N) env_aw_ok = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (aw_sq_idx == i[`TKY_SQ_IDX_W-1:0]) begin
          if (!ref_valid[i]) env_aw_ok = 1'b0;
          bytes = 4'd1 << ref_size[i*2+:2];
        end
      end
      full_mask = ((16'd1 << bytes) - 16'd1) << offset;
      if (({aw_mask1, aw_mask0} != full_mask) ||
          (aw_two_words != (({1'b0, offset} + bytes) > 4'd8))) begin
        env_aw_ok = 1'b0;
      end
    end

    // Store data only for live entries
    env_std_ok = !s_std_valid || (s_std_sq_idx < N);
    for (i = 0; i < N; i = i + 1) begin
      if (s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && !ref_valid[i]) env_std_ok = 1'b0;
    end

    // Commit completed stores and fences in program order, at most eight per thread
    env_cmt_ok = 1'b1;
    idx0 = s_stcmt_sq_idx[0+:`TKY_SQ_IDX_W];
    if (s_stcmt_valid[1] && s_stcmt_valid[0] &&
        (s_stcmt_sq_idx[`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == idx0)) begin
      env_cmt_ok = 1'b0;
    end
    for (k = 0; k < 2; k = k + 1) begin
      idx = s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W];
      if (s_stcmt_valid[k]) begin
        if (idx >= N) env_cmt_ok = 1'b0;
        for (i = 0; i < N; i = i + 1) begin
          if (idx == i[`TKY_SQ_IDX_W-1:0]) begin
            if (!ref_valid[i] || ref_cmt[i] || flush_match[i]) env_cmt_ok = 1'b0;
            if (!ref_fence[i] && !(ref_known[i] && ref_dv[i] && ref_store[i])) env_cmt_ok = 1'b0;
          end
        end
        for (i = 0; i < N; i = i + 1) begin
          if (ref_valid[i] && !ref_cmt[i] && (idx != i[`TKY_SQ_IDX_W-1:0]) &&
              !((k == 1) && s_stcmt_valid[0] && (idx0 == i[`TKY_SQ_IDX_W-1:0]))) begin
            for (j = 0; j < N; j = j + 1) begin
              if ((idx == j[`TKY_SQ_IDX_W-1:0]) && (ref_tid[i] == ref_tid[j]) && ref_older[j*N+i])
                env_cmt_ok = 1'b0;
            end
          end
        end
      end
    end
    for (t = 0; t < THREADS; t = t + 1) begin
      count = 4'd0;
      for (i = 0; i < N; i = i + 1) begin
        if (ref_valid[i] && ref_cmt[i] && (ref_tid[i] == t[0])) count = count + 4'd1;
      end
      for (k = 0; k < 2; k = k + 1) begin
        idx = s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W];
        for (i = 0; i < N; i = i + 1) begin
          if (s_stcmt_valid[k] && (idx == i[`TKY_SQ_IDX_W-1:0]) && (ref_tid[i] == t[0]))
            count = count + 4'd1;
        end
      end
      if (count > `TKY_CMT_STORE_MAX) env_cmt_ok = 1'b0;
    end
  end

  // Checks
  reg [1:0] fwd_ok;
  reg [1:0] alias_ok;
  reg       release_ok;
  reg       freed_ok;
  reg       offer_ok;

  // An address replay on offer names one live entry in the replay state
  always @(*) begin : offer_check
    integer i;
    offer_ok = 1'b1;
    for (i = 0; i < N; i = i + 1) begin
      if (rpl_valid && (offer_hot_reg[i] != (rpl_sq_idx == i[`TKY_SQ_IDX_W-1:0]))) offer_ok = 1'b0;
      if (rpl_valid && offer_hot_reg[i] &&
          !(valid_reg[i] && (addr_state_reg[i*3+:3] == ADDR_REPLAY)))
        offer_ok = 1'b0;
    end
  end
  reg       copy_ok;
  reg       flush_keeps_ok;

  always @(*) begin : checks
    integer p;
    integer t;
    for (p = 0; p < 2; p = p + 1) begin
      fwd_ok[p] = 1'b1;
      alias_ok[p] = 1'b1;
      if (e2_check[p]) begin
        if (fwd_alias[p] != e2_alias[p]) alias_ok[p] = 1'b0;
        if (fwd_alias[p] && !e2_alias_idx_ok[p]) alias_ok[p] = 1'b0;
      end else if (armed && fwd_alias[p]) begin
        alias_ok[p] = 1'b0;
      end
      if (e2_check[p]) begin
        if (!e2_any[p] || (!e2_live[p] && !e2_flushed[p])) begin
          if (fwd_cand[p]) fwd_ok[p] = 1'b0;
        end else if (e2_live[p]) begin
          if (!fwd_cand[p]) fwd_ok[p] = 1'b0;
          if (fwd_sq_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] != e2_idx[p*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W])
            fwd_ok[p] = 1'b0;
          if (!e2_upper[p]) fwd_ok[p] = 1'b0;
          if (fwd_covers[p] != e2_covers[p]) fwd_ok[p] = 1'b0;
          if (fwd_data_valid[p] != e2_dv[p]) fwd_ok[p] = 1'b0;
          if (e2_covers[p] && e2_dv[p] && !e2_bytes_ok[p]) fwd_ok[p] = 1'b0;
        end
      end else if (armed && fwd_cand[p]) begin
        fwd_ok[p] = 1'b0;
      end
    end

    // Release exactly at the flush or two cycles after the copy, fences when their turn comes
    release_ok = (sq_release == expect_release);

    // Show every release on the port in the next cycle
    freed_ok = (sq_freed == ref_recent);

    // A flush never removes a committed entry
    flush_keeps_ok = ~|(sq_release & ref_cmt & ~hold_release & ~ref_fence);

    // Copy only the oldest committed store of the thread
    copy_ok = 1'b1;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (transfer[t] && !copy_head_store[t]) copy_ok = 1'b0;
    end
  end

  // Induction invariants tying the entry registers to the reference
  reg entries_ok;
  reg atomic_ok;
  reg age_ok;
  reg stage_ok;

  always @(*) begin : invariants
    integer i;
    integer j;
    integer k;
    integer t;
    reg [N-1:0] in_stage;
    entries_ok = (valid_reg == ref_valid) && !(|(fence_ready_reg & ~fence_ok_prev));

    // Pick and offer only live atomics
    atomic_ok = !(|((atomic_hot[0+:N] | atomic_hot[N+:N] | amo_offer_reg[0+:N] |
                     amo_offer_reg[N+:N]) & ~(valid_reg & atomic_reg)));
    age_ok = 1'b1;
    for (i = 0; i < N; i = i + 1) begin
      if (age_reg[i*N+i]) age_ok = 1'b0;
      if (ref_valid[i]) begin
        if ((tid_reg[i] != ref_tid[i]) || (cmt_reg[i] != ref_cmt[i]) ||
            (rob_reg[i*ROB_W+:ROB_W] != ref_rob[i*ROB_W+:ROB_W]) ||
            (size_reg[i*2+:2] != ref_size[i*2+:2]) ||
            (fence_reg[i] != ref_fence[i]) ||
            ((fence_reg[i] || atomic_reg[i]) == ref_store[i]) ||
            (data_valid_reg[i] != ref_dv[i]) ||
            ((addr_state_reg[i*3+:3] == ADDR_DONE) != ref_known[i]) ||
            ((addr_state_reg[i*3+:3] == ADDR_FAULT) != ref_fault[i]) ||
            (ref_fence[i] && (addr_state_reg[i*3+:3] != ADDR_NONE)) ||
            (copied_reg[i] != ref_copied[i]) ||
            (ref_copied[i] && (hold_reg[i*2+:2] != ref_hold[i*2+:2])) ||
            (ref_copied[i] && (ref_hold[i*2+:2] == 2'd0)) ||
            (ref_copied[i] && !ref_cmt[i]) || (staged_reg[i] && !(ref_cmt[i] && ref_store[i])) ||
            (ref_copied[i] && !staged_reg[i]) || (ref_cmt[i] && !ref_fence[i] && !(ref_known[i] && ref_dv[i])) ||
            (ref_half[i] && !ref_copied[i] && (!cross_line[i] || !staged_reg[i])) ||
            (ref_fence[i] && (staged_reg[i] || ref_known[i] || ref_dv[i])) ||
            issued_reg[i] || answered_reg[i]) begin
          entries_ok = 1'b0;
        end
        if (ref_dv[i] && (data_reg[i*`TKY_XLEN+:`TKY_XLEN] != ref_data[i*`TKY_XLEN+:`TKY_XLEN]))
          entries_ok = 1'b0;
        if (ref_known[i] && ((va_reg[i*`TKY_VA_W+:OFF_W] != ref_va[i*OFF_W+:OFF_W]) ||
            (va_reg[i*`TKY_VA_W+OFF_W+:TAG_W] != ref_vpn[i*TAG_W+:TAG_W]) ||
            (ppn0_reg[i*PPN_W+:PPN_W] != ref_ppn0[i*PPN_W+:PPN_W]) ||
            (ppn1_reg[i*PPN_W+:PPN_W] != ref_ppn1[i*PPN_W+:PPN_W]) ||
            ({mask1_reg[i*WB+:WB], mask0_reg[i*WB+:WB]} != ref_mask[i*2*WB+:2*WB]) ||
            (word1_reg[i*9+:9] != ref_va[i*OFF_W+3+:9] + 9'd1) ||
            (two_reg[i] != ref_two[i]))) begin
          entries_ok = 1'b0;
        end
        if (ref_known[i] && ({ref_two[i], ref_mask[i*2*WB+:2*WB]} !=
            {(({1'b0, ref_va[i*OFF_W+:3]} + (4'd1 << ref_size[i*2+:2])) > 4'd8),
             (((16'd1 << (4'd1 << ref_size[i*2+:2])) - 16'd1) << ref_va[i*OFF_W+:3])})) begin
          entries_ok = 1'b0;
        end
        for (j = 0; j < N; j = j + 1) begin
          if ((j != i) && ref_valid[j]) begin
            if (age_reg[i*N+j] != ref_older[i*N+j]) age_ok = 1'b0;
            if (ref_older[i*N+j] == ref_older[j*N+i]) age_ok = 1'b0;
            for (k = 0; k < N; k = k + 1) begin
              if (ref_valid[k] && ref_older[i*N+j] && ref_older[j*N+k] && !ref_older[i*N+k])
                age_ok = 1'b0;
            end
            if ((ref_tid[i] == ref_tid[j]) && ref_cmt[i] && !ref_cmt[j] && ref_older[i*N+j])
              age_ok = 1'b0;
            if ((ref_tid[i] == ref_tid[j]) && !ref_cmt[i] && !ref_cmt[j] &&
                (ref_older[i*N+j] != (|((ref_rob[j*ROB_W+:ROB_W] - ref_rob[i*ROB_W+:ROB_W]) & ROB_HALF))))
              age_ok = 1'b0;
            if ((ref_tid[i] == ref_tid[j]) && staged_reg[i] && ref_cmt[j] && !staged_reg[j] &&
                !ref_older[j*N+i])
              age_ok = 1'b0;
            if ((ref_tid[i] == ref_tid[j]) && ref_copied[i] && ref_cmt[j] && !ref_copied[j] &&
                !ref_older[j*N+i])
              age_ok = 1'b0;
          end
        end
      end
    end

    // The copy stage of a thread holds its oldest committed store that is not copied yet
    stage_ok = 1'b1;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        in_stage[i] = ref_valid[i] && staged_reg[i] && !ref_copied[i] && (ref_tid[i] == t[0]);
      end
      if (stage_valid[t] != (|in_stage)) stage_ok = 1'b0;
      for (i = 0; i < N; i = i + 1) begin
        if (in_stage[i]) begin
          if (stage_idx[t*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] != i[`TKY_SQ_IDX_W-1:0]) stage_ok = 1'b0;
          if (!copy_head[t*N+i]) stage_ok = 1'b0;
          if (stage_high[t] != ref_half[i]) stage_ok = 1'b0;
          if (stage_cross[t] != cross_line[i]) stage_ok = 1'b0;
        end
      end
      if ((t >= THREADS) && (stage_valid[t] || (|in_stage))) stage_ok = 1'b0;
    end
    for (i = 0; i < N; i = i + 1) begin
      if (ref_valid[i] && (ref_tid[i] >= THREADS)) stage_ok = 1'b0;
    end
  end

`ifdef FORMAL

  // Start in reset, then run
  reg [1:0] start_count = 2'd0;
  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;
  always @(*) assume (rst_n == (start_count != 2'd0));
  always @(*) assert ((start_count == 2'd0) || reset_seen);
  always @(*) assert ((start_count < 2'd2) || armed);

  // Environment
  always @(*) begin
    if (rst_n) begin
      assume (env_disp_ok);
      assume (env_aw_ok);
      assume (env_std_ok);
      assume (env_cmt_ok);
      assume (!rpl_take || rpl_valid);
      assume (!s_disp_st_valid || (s_disp_st_tid < THREADS));
      assume (!s_disp_st_valid || (s_disp_st_op == `TKY_SOP_STORE) ||
              (s_disp_st_op == `TKY_SOP_FENCE));
    end
  end

  // Proof restrictions: one address per pass and one data write per store
  always @(*) begin : restrictions
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (rst_n && aw_valid && (aw_sq_idx == i[`TKY_SQ_IDX_W-1:0])) begin
        assume (ref_store[i] && !ref_known[i] && !ref_fault[i]);
      end
      if (rst_n && s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0])) begin
        assume (ref_store[i] && !ref_dv[i]);
      end
    end
  end

  // Properties
  always @(*) begin
    if (armed) begin
      assert (fwd_ok[0]);
      assert (fwd_ok[1]);
      assert (alias_ok[0]);
      assert (alias_ok[1]);
      assert (release_ok);
      assert (freed_ok);
      assert (flush_keeps_ok);
      assert (copy_ok);
      assert (entries_ok);
      assert (atomic_ok);
      assert (!(|(valid_reg & atomic_reg)));
      assert (age_ok);
      assert (stage_ok);
      assert (offer_ok);
    end
  end

  // Reach each outcome, so that no check above holds vacuously
  always @(*) begin
    if (armed) begin
      cover (e2_check[0] && fwd_cand[0] && fwd_covers[0] && fwd_data_valid[0] &&
             (e2_mask[WB-1:0] != {WB{1'b0}}));
      cover (e2_check[1] && fwd_cand[1] && fwd_covers[1] && fwd_data_valid[1] && e2_word1[1]);
      cover (e2_check[0] && fwd_cand[0] && !fwd_covers[0]);
      cover (e2_check[0] && fwd_cand[0] && fwd_covers[0] && !fwd_data_valid[0]);
      cover (e2_check[0] && e2_any[0] && !e2_live[0] && !e2_flushed[0]);
      cover (e2_check[0] && fwd_alias[0] && !fwd_cand[0]);
      cover (e2_check[1] && fwd_alias[1] && fwd_cand[1]);
      cover (e2_check[0] && fwd_alias[0] && e2_alias_high[0]);
      cover (e2_check[0] && !fwd_alias[0] && e2_other[0+:N] != {N{1'b0}} && fwd_cand[0] &&
             fwd_covers[0] && fwd_data_valid[0]);
      cover (e2_check[1] && fwd_cand[1] && e2_cross[1]);
      cover (|(sq_release & hold_release));
      cover (|(flush_match & ~ref_cmt) && (|(ref_valid & ref_cmt)));
      cover (|(copy_first));
      cover (|(sq_release & ref_fence & ref_cmt));
    end
  end

  // Only stores and fences are dispatched in the proof
  always @(*) begin : restricted_ops
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      if (armed && ref_valid[i]) assert (ref_store[i] || ref_fence[i]);
    end
  end

`else

  // Environment rules, checked against the testbench
  a_env_dispatch :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) env_disp_ok);
  a_env_address :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) env_aw_ok);
  a_env_commit :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) env_cmt_ok);

  // Forward result follows the reference pick made at E1
  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_pipe
      a_fwd_none :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          (fwd_e1_valid[gp] && !e1_any[gp]) |=> !fwd_cand[gp]);
      a_fwd_pick :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          (fwd_e1_valid[gp] && e1_any[gp]) |=>
              !e2_live[gp] ? (e2_flushed[gp] || !fwd_cand[gp]) :
              (fwd_cand[gp] && (fwd_sq_idx[gp*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] ==
                                $past(e1_idx[gp*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]))));
      a_fwd_outcome :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          (fwd_e1_valid[gp] && e1_any[gp]) |=> fwd_ok[gp]);
      a_fwd_alias :
      assert property (@(posedge clk) disable iff (!armed || !rst_n) alias_ok[gp]);
      a_fwd_bytes :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          $past(fwd_e1_valid[gp]) && fwd_cand[gp] && fwd_covers[gp] && fwd_data_valid[gp] &&
              e2_live[gp] |-> e2_bytes_ok[gp]);
      a_fwd_idle :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          !$past(fwd_e1_valid[gp]) |-> !fwd_cand[gp]);
    end
  endgenerate

  // A committed store leaves exactly two cycles after its copy, and a flush keeps it
  a_replay_offer :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) offer_ok);
  a_release :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) sq_release == expect_release);
  a_freed :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) sq_freed == ref_recent);
  a_flush_keeps_committed :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (|s_flush_valid) |-> ~|(sq_release & ref_cmt & ~hold_release & ~ref_fence));
  a_copy_in_order :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) copy_ok);
  a_hold_two_cycles :
  assert property (@(posedge clk) disable iff (!armed || !rst_n)
      (|copy_final) |=> ~|(sq_release & $past(copy_final)) ##1
                        ((sq_release & $past(copy_final, 2)) == $past(copy_final, 2)));

  // Register state agrees with the reference
  a_entries :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) entries_ok && age_ok && stage_ok);
  a_atomic_picks :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) atomic_ok);

`endif

endmodule

bind tky_sq tky_sq_formal_sva #(
    .THREADS(THREADS),
    .N      (SQ_DEPTH)
) u_tky_sq_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_disp_st_valid(s_disp_st_valid),
    .s_disp_st_tid  (s_disp_st_tid),
    .s_disp_st_rob  (s_disp_st_rob),
    .s_disp_st_size (s_disp_st_size),
    .s_disp_st_op   (s_disp_st_op),
    .disp_sq_idx    (disp_sq_idx),
    .aw_valid       (aw_valid),
    .aw_sq_idx      (aw_sq_idx),
    .aw_va          (aw_va),
    .aw_ppn0        (aw_ppn0),
    .aw_ppn1        (aw_ppn1),
    .aw_mask0       (aw_mask0),
    .aw_mask1       (aw_mask1),
    .aw_two_words   (aw_two_words),
    .aw_fault       (aw_fault),
    .aw_miss        (aw_miss),
    .rpl_valid      (rpl_valid),
    .rpl_sq_idx     (rpl_sq_idx),
    .rpl_take       (rpl_take),
    .s_std_valid    (s_std_valid),
    .s_std_sq_idx   (s_std_sq_idx),
    .s_std_data     (s_std_data),
    .s_stcmt_valid  (s_stcmt_valid),
    .s_stcmt_sq_idx (s_stcmt_sq_idx),
    .s_flush_valid  (s_flush_valid),
    .s_flush_rob    (s_flush_rob),
    .csb_empty      (csb_empty),
    .fwd_e1_valid   (fwd_e1_valid),
    .fwd_e1_tid     (fwd_e1_tid),
    .fwd_e1_rob     (fwd_e1_rob),
    .fwd_e1_va      (fwd_e1_va),
    .fwd_e1_mask    (fwd_e1_mask),
    .fwd_e1_vpn     (fwd_e1_vpn),
    .fwd_e1_ppn     (fwd_e1_ppn),
    .fwd_cand       (fwd_cand),
    .fwd_ppn        (fwd_ppn),
    .fwd_covers     (fwd_covers),
    .fwd_data_valid (fwd_data_valid),
    .fwd_data       (fwd_data),
    .fwd_sq_idx     (fwd_sq_idx),
    .fwd_alias      (fwd_alias),
    .fwd_alias_idx  (fwd_alias_idx),
    .sq_release     (u_state.entry_release),
    .sq_freed       (sq_freed),
    .sq2csb_valid   (sq2csb_valid),
    .csb2sq_ready   (csb2sq_ready),
    .valid_reg      (sq_valid_vec),
    .tid_reg        (sq_tid_vec),
    .cmt_reg        (sq_cmt_vec),
    .fence_reg      (u_state.fence_reg),
    .atomic_reg     (ent_atomic),
    .issued_reg     (ent_issued),
    .answered_reg   (u_state.answered_reg),
    .addr_state_reg (u_state.addr_state_reg),
    .data_valid_reg (ent_data_valid),
    .staged_reg     (ent_staged),
    .copied_reg     (u_state.copied_reg),
    .hold_reg       (u_state.hold_reg),
    .offer_hot_reg  (u_state.offer_hot_reg),
    .fence_ready_reg(u_state.fence_ready_reg),
    .atomic_hot     (atomic_hot),
    .amo_offer_reg  (u_state.amo_offer_reg),
    .age_reg        (ent_age),
    .rob_reg        (sq_rob_vec),
    .size_reg       (u_state.size_reg),
    .va_reg         (ent_va),
    .ppn0_reg       (ent_ppn0),
    .ppn1_reg       (ent_ppn1),
    .word1_reg      (ent_word1),
    .mask0_reg      (ent_mask0),
    .mask1_reg      (ent_mask1),
    .two_reg        (ent_two),
    .data_reg       (ent_data),
    .stage_valid    ({g_copy[1].u_copy.stage_valid_reg, g_copy[0].u_copy.stage_valid_reg}),
    .stage_idx      ({g_copy[1].u_copy.stage_idx_reg, g_copy[0].u_copy.stage_idx_reg}),
    .stage_high     ({g_copy[1].u_copy.stage_high_reg, g_copy[0].u_copy.stage_high_reg}),
    .stage_cross    ({g_copy[1].u_copy.stage_cross_reg, g_copy[0].u_copy.stage_cross_reg})
);
