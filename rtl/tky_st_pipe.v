// Store address pipe

`include "tky_lsu_defs.vh"

module tky_st_pipe #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Store address port
    input  wire                     s_sta_valid,
    output wire                     s_sta_ready,
    input  wire [`TKY_SQ_IDX_W-1:0] s_sta_sq_idx,
    input  wire [    `TKY_XLEN-1:0] s_sta_base,
    input  wire [`TKY_OFFSET_W-1:0] s_sta_offset,

    // Flush and context
    input wire [            `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [ `TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,

    // SQ lookup (S0)
    output wire [`TKY_SQ_IDX_W-1:0] look_sq_idx,
    input  wire [   `TKY_TID_W-1:0] look_tid,
    input  wire [   `TKY_ROB_W-1:0] look_rob,
    input  wire [  `TKY_SIZE_W-1:0] look_size,
    input  wire [   `TKY_SOP_W-1:0] look_op,

    // SQ address replay (S0)
    input  wire                     rpl_valid,
    input  wire [`TKY_SQ_IDX_W-1:0] rpl_sq_idx,
    input  wire [   `TKY_TID_W-1:0] rpl_tid,
    input  wire [   `TKY_ROB_W-1:0] rpl_rob,
    input  wire [  `TKY_SIZE_W-1:0] rpl_size,
    input  wire [   `TKY_SOP_W-1:0] rpl_op,
    input  wire [    `TKY_VA_W-1:0] rpl_va,
    input  wire [ `TKY_FAULT_W-1:0] rpl_prefault,
    input  wire                     rpl_prefault_high,
    output wire                     rpl_take,

    // DTLB lookup port (S1)
    output wire                    tlb_valid,
    output wire [  `TKY_TID_W-1:0] tlb_tid,
    output wire [   `TKY_VA_W-1:0] tlb_va,
    output wire                    tlb_store,
    input  wire                    tlb_hit,
    input  wire [  `TKY_PPN_W-1:0] tlb_ppn,
    input  wire                    tlb_miss,
    input  wire [`TKY_FAULT_W-1:0] tlb_fault,

    // TLB miss request (S2) and response (S3)
    output wire                       miss_valid,
    output wire [     `TKY_TID_W-1:0] miss_tid,
    output wire [     `TKY_VPN_W-1:0] miss_vpn,
    output wire [    `TKY_ASID_W-1:0] miss_asid,
    output wire                       miss_write,
    input  wire                       miss_rsp_accepted,
    input  wire [`TKY_WALK_IDX_W-1:0] miss_rsp_walk_id,
    input  wire                       walk_done_valid,
    input  wire [`TKY_WALK_IDX_W-1:0] walk_done_id,
    input  wire [ `TKY_TLB_FLT_W-1:0] walk_done_fault,
    input  wire                       walk_free,

    // SQ address write (S2)
    output wire                       aw_valid,
    output wire [  `TKY_SQ_IDX_W-1:0] aw_sq_idx,
    output wire [      `TKY_VA_W-1:0] aw_va,
    output wire [     `TKY_PPN_W-1:0] aw_ppn0,
    output wire [     `TKY_PPN_W-1:0] aw_ppn1,
    output wire [`TKY_WORD_BYTES-1:0] aw_mask0,
    output wire [`TKY_WORD_BYTES-1:0] aw_mask1,
    output wire                       aw_two_words,
    output wire [   `TKY_FAULT_W-1:0] aw_fault,
    output wire                       aw_miss,
    output wire                       aw_miss_high,

    // SQ walk result (S3)
    output wire                       ww_valid,
    output wire [  `TKY_SQ_IDX_W-1:0] ww_sq_idx,
    output wire                       ww_full,
    output wire                       ww_done,
    output wire [`TKY_WALK_IDX_W-1:0] ww_walk_id,
    output wire [   `TKY_FAULT_W-1:0] ww_fault,

    // Resolving store for the LQ search (S2)
    output wire                       srch_valid,
    output wire [     `TKY_TID_W-1:0] srch_tid,
    output wire [     `TKY_ROB_W-1:0] srch_rob,
    output wire [      `TKY_PA_W-4:0] srch_pa0,
    output wire [`TKY_WORD_BYTES-1:0] srch_mask0,
    output wire [      `TKY_PA_W-4:0] srch_pa1,
    output wire [`TKY_WORD_BYTES-1:0] srch_mask1,
    output wire                       srch_two_words
);

  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;
  localparam LOW_W = 3;
  localparam PAGE_W = `TKY_VA_W - `TKY_PAGE_OFF_W;
  localparam ROB_HALF = 1 << (`TKY_ROB_W - 1);
  localparam [`TKY_MAX_THREADS-1:0] THREAD_MASK = (THREADS > 1) ? 2'b11 : 2'b01;

  // S0
  wire                         take_sta;
  wire                         take_rpl;
  wire                         pipe_free;
  wire                         s0_valid;
  wire [       `TKY_TID_W-1:0] s0_tid;
  wire [       `TKY_ROB_W-1:0] s0_rob;
  wire [    `TKY_SQ_IDX_W-1:0] s0_sq_idx;
  wire [      `TKY_SIZE_W-1:0] s0_size;
  wire [       `TKY_SOP_W-1:0] s0_op;
  wire [        `TKY_VA_W-1:0] s0_base;
  wire [    `TKY_OFFSET_W-1:0] s0_offset;
  wire [    `TKY_PAGE_OFF_W:0] s0_low_sum;
  wire [           PAGE_W-1:0] s0_page;
  wire [           PAGE_W-1:0] s0_page_up;
  wire [           PAGE_W-1:0] s0_page_down;
  wire                         s0_carry;
  wire                         s0_next_carry;
  wire                         s0_negative;
  reg  [           PAGE_W-1:0] s0_page_sel;
  reg  [           PAGE_W-1:0] s0_next_page_sel;
  wire [       WORD_OFF_W-1:0] s0_next_word;
  reg  [  `TKY_WORD_BYTES-1:0] s0_size_mask;
  wire [2*`TKY_WORD_BYTES-1:0] s0_span;
  wire [ `TKY_MAX_THREADS-1:0] flush_valid;
  wire                         tlb_missed;
  wire                         s0_split;
  wire [  `TKY_WORD_BYTES-1:0] s0_low_mask;
  wire [  `TKY_WORD_BYTES-1:0] s0_high_mask;
  wire [        `TKY_VA_W-1:0] s0_va;
  wire [        `TKY_VA_W-1:0] s0_next_va;
  wire                         s0_atomic;
  reg                          s0_misaligned;
  wire                         s0_kill;

  // S1
  reg                          s1_valid_reg;
  reg                          s1_high_reg;
  reg  [       `TKY_TID_W-1:0] s1_tid_reg;
  reg  [       `TKY_ROB_W-1:0] s1_rob_reg;
  reg  [    `TKY_SQ_IDX_W-1:0] s1_sq_idx_reg;
  reg  [        `TKY_VA_W-1:0] s1_va_reg;
  reg  [        `TKY_VA_W-1:0] s1_look_va_reg;
  reg  [        `TKY_VA_W-1:0] s1_next_va_reg;
  reg  [  `TKY_WORD_BYTES-1:0] s1_mask0_reg;
  reg  [  `TKY_WORD_BYTES-1:0] s1_mask1_reg;
  reg                          s1_two_reg;
  reg                          s1_misaligned_reg;
  reg                          s1_lr_reg;
  reg  [     `TKY_FAULT_W-1:0] s1_prefault_reg;
  reg                          s1_prefault_high_reg;
  reg  [       `TKY_PPN_W-1:0] s1_ppn0_reg;
  reg                          s1_miss0_reg;
  reg  [     `TKY_FAULT_W-1:0] s1_fault0_reg;
  wire                         s1_kill;
  wire                         s1_first_of_two;
  wire                         s1_advance;

  // S1 part results
  wire [       `TKY_PPN_W-1:0] part0_ppn;
  wire                         part0_miss;
  wire [     `TKY_FAULT_W-1:0] part0_fault;
  wire                         part1_miss;
  wire [     `TKY_FAULT_W-1:0] part1_fault;
  reg  [     `TKY_FAULT_W-1:0] s1_fault;
  reg  [        `TKY_VA_W-1:0] s1_fault_va;
  reg                          s1_miss;
  reg                          s1_miss_high;

  // S2
  reg                          s2_valid_reg;
  reg  [       `TKY_TID_W-1:0] s2_tid_reg;
  reg  [       `TKY_ROB_W-1:0] s2_rob_reg;
  reg  [    `TKY_SQ_IDX_W-1:0] s2_sq_idx_reg;
  reg  [        `TKY_VA_W-1:0] s2_va_reg;
  reg  [       `TKY_PPN_W-1:0] s2_ppn0_reg;
  reg  [       `TKY_PPN_W-1:0] s2_ppn1_reg;
  reg  [  `TKY_WORD_BYTES-1:0] s2_mask0_reg;
  reg  [  `TKY_WORD_BYTES-1:0] s2_mask1_reg;
  reg                          s2_two_reg;
  reg  [     `TKY_FAULT_W-1:0] s2_fault_reg;
  reg                          s2_miss_reg;
  reg                          s2_miss_high_reg;
  reg                          s2_write_reg;
  reg  [       `TKY_VPN_W-1:0] s2_miss_vpn_reg;
  reg  [       WORD_OFF_W-1:0] s2_word1_reg;
  wire                         s2_kill;

  // S3
  reg                          s3_valid_reg;
  reg  [       `TKY_TID_W-1:0] s3_tid_reg;
  reg  [       `TKY_ROB_W-1:0] s3_rob_reg;
  reg  [    `TKY_SQ_IDX_W-1:0] s3_sq_idx_reg;
  reg                          s3_seen_free_reg;
  wire                         s3_kill;
  wire                         s3_done_now;
  reg  [     `TKY_FAULT_W-1:0] s3_fault;

  assign flush_valid = s_flush_valid & THREAD_MASK;

  // Pick the source in S0
  assign s1_first_of_two = s1_valid_reg && s1_two_reg && !s1_high_reg;
  assign pipe_free = !s1_first_of_two;
  assign s_sta_ready = rst_n && pipe_free && !rpl_valid;
  assign take_rpl = rpl_valid && pipe_free;
  assign take_sta = s_sta_valid && s_sta_ready;
  assign rpl_take = take_rpl;
  assign look_sq_idx = s_sta_sq_idx;

  assign s0_valid = take_rpl || take_sta;
  assign s0_tid = take_rpl ? rpl_tid : look_tid;
  assign s0_rob = take_rpl ? rpl_rob : look_rob;
  assign s0_sq_idx = take_rpl ? rpl_sq_idx : s_sta_sq_idx;
  assign s0_size = take_rpl ? rpl_size : look_size;
  assign s0_op = take_rpl ? rpl_op : look_op;

  // Add nothing to a replay, which carries its VA
  assign s0_base = take_rpl ? rpl_va : s_sta_base;
  assign s0_offset = take_rpl ? {`TKY_OFFSET_W{1'b0}} : s_sta_offset;

  // Add the offset to the page offset only, and step the page by the carry and the sign. The
  // page and its two neighbours are formed beside the short add, so no 64-bit carry chain sits
  // between the base and the S1 address.
  assign s0_low_sum = {1'b0, s0_base[`TKY_PAGE_OFF_W-1:0]} + {1'b0, s0_offset};
  assign s0_carry = s0_low_sum[`TKY_PAGE_OFF_W];
  assign s0_negative = s0_offset[`TKY_OFFSET_W-1];
  assign s0_page = s0_base[`TKY_VA_W-1:`TKY_PAGE_OFF_W];
  assign s0_page_up = s0_page + 1'b1;
  assign s0_page_down = s0_page - 1'b1;

  // Select the page of the access and of its next word
  assign s0_next_carry = &s0_low_sum[`TKY_PAGE_OFF_W-1:LOW_W];
  assign s0_next_word = s0_low_sum[`TKY_PAGE_OFF_W-1:LOW_W] + 1'b1;

  always @(*) begin
    case ({
      s0_carry, s0_negative
    })
      2'b10:   s0_page_sel = s0_page_up;
      2'b01:   s0_page_sel = s0_page_down;
      default: s0_page_sel = s0_page;
    endcase
  end

  // A positive offset never carries twice, so the next word is at most one page up
  always @(*) begin
    if (!s0_negative) s0_next_page_sel = (s0_carry || s0_next_carry) ? s0_page_up : s0_page;
    else if (s0_carry && s0_next_carry) s0_next_page_sel = s0_page_up;
    else if (s0_carry || s0_next_carry) s0_next_page_sel = s0_page;
    else s0_next_page_sel = s0_page_down;
  end

  assign s0_va = {s0_page_sel, s0_low_sum[`TKY_PAGE_OFF_W-1:0]};
  assign s0_next_va = {s0_next_page_sel, s0_next_word, {LOW_W{1'b0}}};

  // Place the bytes across two words
  always @(*) begin
    case (s0_size)
      `TKY_SIZE_B:   s0_size_mask = 8'h01;
      `TKY_SIZE_H:   s0_size_mask = 8'h03;
      `TKY_SIZE_W32: s0_size_mask = 8'h0f;
      default:       s0_size_mask = 8'hff;
    endcase
  end

  assign s0_span = {{`TKY_WORD_BYTES{1'b0}}, s0_size_mask} << s0_va[LOW_W-1:0];
  assign s0_low_mask = s0_span[`TKY_WORD_BYTES-1:0];
  assign s0_high_mask = s0_span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
  assign s0_split = |s0_high_mask;

  assign s0_atomic = (s0_op == `TKY_SOP_AMO) || (s0_op == `TKY_SOP_LR) || (s0_op == `TKY_SOP_SC);

  always @(*) begin
    case (s0_size)
      `TKY_SIZE_H:   s0_misaligned = s0_va[0];
      `TKY_SIZE_W32: s0_misaligned = |s0_va[1:0];
      `TKY_SIZE_D:   s0_misaligned = |s0_va[2:0];
      default:       s0_misaligned = 1'b0;
    endcase
  end

  assign s0_kill = flushed(flush_valid, s_flush_rob, s0_tid, s0_rob);

  // Translate one part per cycle in S1
  assign s1_kill = flushed(flush_valid, s_flush_rob, s1_tid_reg, s1_rob_reg);
  assign s1_advance = s1_valid_reg && !s1_first_of_two && !s1_kill;

  assign tlb_valid = s1_valid_reg && !s1_misaligned_reg;
  assign tlb_tid = s1_tid_reg;
  assign tlb_va = s1_look_va_reg;
  assign tlb_store = !s1_lr_reg;

  assign tlb_missed = tlb_miss || (!tlb_hit && (tlb_fault == `TKY_FAULT_NONE));
  assign part0_ppn = s1_high_reg ? s1_ppn0_reg : tlb_ppn;
  assign part0_miss = s1_high_reg ? s1_miss0_reg : tlb_missed;
  assign part0_fault = s1_high_reg ? s1_fault0_reg : tlb_fault;
  assign part1_miss = s1_high_reg && tlb_missed;
  assign part1_fault = s1_high_reg ? tlb_fault : `TKY_FAULT_NONE;

  // The walk already failed for this part, so a second miss takes the walker's fault.
  always @(*) begin
    s1_fault = `TKY_FAULT_NONE;
    s1_fault_va = s1_va_reg;
    s1_miss = 1'b0;
    s1_miss_high = 1'b0;
    if (s1_misaligned_reg) begin
      s1_fault = `TKY_FAULT_MISALIGN;
    end else if (part0_fault != `TKY_FAULT_NONE) begin
      s1_fault = part0_fault;
    end else if (part0_miss && (s1_prefault_reg != `TKY_FAULT_NONE) && !s1_prefault_high_reg) begin
      s1_fault = s1_prefault_reg;
    end else if (part0_miss) begin
      s1_miss = 1'b1;
    end else if (part1_fault != `TKY_FAULT_NONE) begin
      s1_fault = part1_fault;
      s1_fault_va = s1_look_va_reg;
    end else if (part1_miss && (s1_prefault_reg != `TKY_FAULT_NONE) && s1_prefault_high_reg) begin
      s1_fault = s1_prefault_reg;
      s1_fault_va = s1_look_va_reg;
    end else if (part1_miss) begin
      s1_miss = 1'b1;
      s1_miss_high = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_high_reg <= 1'b0;
      s1_tid_reg <= {`TKY_TID_W{1'b0}};
      s1_rob_reg <= {`TKY_ROB_W{1'b0}};
      s1_sq_idx_reg <= {`TKY_SQ_IDX_W{1'b0}};
      s1_two_reg <= 1'b0;
      s1_misaligned_reg <= 1'b0;
      s1_lr_reg <= 1'b0;
      s1_prefault_reg <= {`TKY_FAULT_W{1'b0}};
      s1_prefault_high_reg <= 1'b0;
      s1_miss0_reg <= 1'b0;
      s1_fault0_reg <= {`TKY_FAULT_W{1'b0}};
    end else if (s1_first_of_two) begin
      s1_valid_reg  <= !s1_kill;
      s1_high_reg   <= 1'b1;
      s1_miss0_reg  <= tlb_missed;
      s1_fault0_reg <= tlb_fault;
    end else begin
      s1_valid_reg <= s0_valid && !s0_kill;
      s1_high_reg <= 1'b0;
      s1_tid_reg <= s0_tid;
      s1_rob_reg <= s0_rob;
      s1_sq_idx_reg <= s0_sq_idx;
      s1_two_reg <= s0_split && !(s0_atomic && s0_misaligned);
      s1_misaligned_reg <= s0_atomic && s0_misaligned;
      s1_lr_reg <= (s0_op == `TKY_SOP_LR);
      s1_prefault_reg <= take_rpl ? rpl_prefault : `TKY_FAULT_NONE;
      s1_prefault_high_reg <= take_rpl && rpl_prefault_high;
      s1_miss0_reg <= 1'b0;
      s1_fault0_reg <= {`TKY_FAULT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (s1_first_of_two) begin
      s1_ppn0_reg <= tlb_ppn;
      s1_look_va_reg <= s1_next_va_reg;
    end else begin
      s1_va_reg <= s0_va;
      s1_look_va_reg <= s0_va;
      s1_next_va_reg <= s0_next_va;
      s1_mask0_reg <= s0_low_mask;
      s1_mask1_reg <= s0_high_mask;
    end
  end

  // Write the address, search the LQ and request a walk in S2
  always @(posedge clk) begin
    if (!rst_n) begin
      s2_valid_reg <= 1'b0;
      s2_tid_reg <= {`TKY_TID_W{1'b0}};
      s2_rob_reg <= {`TKY_ROB_W{1'b0}};
      s2_sq_idx_reg <= {`TKY_SQ_IDX_W{1'b0}};
      s2_fault_reg <= {`TKY_FAULT_W{1'b0}};
      s2_miss_reg <= 1'b0;
      s2_miss_high_reg <= 1'b0;
      s2_two_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_advance;
      s2_tid_reg <= s1_tid_reg;
      s2_rob_reg <= s1_rob_reg;
      s2_sq_idx_reg <= s1_sq_idx_reg;
      s2_fault_reg <= s1_fault;
      s2_miss_reg <= s1_miss;
      s2_miss_high_reg <= s1_miss_high;
      s2_two_reg <= s1_two_reg;
    end
  end

  always @(posedge clk) begin
    s2_va_reg <= (s1_fault != `TKY_FAULT_NONE) ? s1_fault_va : s1_va_reg;
    s2_ppn0_reg <= part0_ppn;
    s2_ppn1_reg <= s1_two_reg ? tlb_ppn : part0_ppn;
    s2_mask0_reg <= s1_mask0_reg;
    s2_mask1_reg <= s1_mask1_reg;
    s2_miss_vpn_reg <= s1_miss_high ? s1_look_va_reg[`TKY_SV39_W-1:`TKY_PAGE_OFF_W] :
        s1_va_reg[`TKY_SV39_W-1:`TKY_PAGE_OFF_W];
    s2_word1_reg <= s1_next_va_reg[`TKY_PAGE_OFF_W-1:LOW_W];
    s2_write_reg <= !s1_lr_reg;
  end

  assign s2_kill = flushed(flush_valid, s_flush_rob, s2_tid_reg, s2_rob_reg);

  assign aw_valid = s2_valid_reg && !s2_kill;
  assign aw_sq_idx = s2_sq_idx_reg;
  assign aw_va = s2_va_reg;
  assign aw_ppn0 = s2_ppn0_reg;
  assign aw_ppn1 = s2_ppn1_reg;
  assign aw_mask0 = s2_mask0_reg;
  assign aw_mask1 = s2_mask1_reg;
  assign aw_two_words = s2_two_reg;
  assign aw_fault = s2_fault_reg;
  assign aw_miss = s2_miss_reg;
  assign aw_miss_high = s2_miss_high_reg;

  assign miss_valid = s2_valid_reg && s2_miss_reg && !s2_kill;
  assign miss_tid = s2_tid_reg;
  assign miss_vpn = s2_miss_vpn_reg;
  assign miss_asid = ctx_asid[s2_tid_reg*`TKY_ASID_W+:`TKY_ASID_W];
  assign miss_write = s2_write_reg;

  assign srch_valid = s2_valid_reg && !s2_kill && !s2_miss_reg && (s2_fault_reg == `TKY_FAULT_NONE);
  assign srch_tid = s2_tid_reg;
  assign srch_rob = s2_rob_reg;
  assign srch_pa0 = {s2_ppn0_reg, s2_va_reg[`TKY_PAGE_OFF_W-1:LOW_W]};
  assign srch_mask0 = s2_mask0_reg;
  assign srch_pa1 = {s2_ppn1_reg, s2_word1_reg};
  assign srch_mask1 = s2_mask1_reg;
  assign srch_two_words = s2_two_reg;

  // Pass the walk result on in S3. An accepted miss holds its walk slot from this cycle, so an
  // answer of the cycle before belongs to the walk that the slot held until then and is not taken.
  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_reg <= 1'b0;
      s3_tid_reg <= {`TKY_TID_W{1'b0}};
      s3_rob_reg <= {`TKY_ROB_W{1'b0}};
      s3_sq_idx_reg <= {`TKY_SQ_IDX_W{1'b0}};
      s3_seen_free_reg <= 1'b0;
    end else begin
      s3_valid_reg <= miss_valid;
      s3_tid_reg <= s2_tid_reg;
      s3_rob_reg <= s2_rob_reg;
      s3_sq_idx_reg <= s2_sq_idx_reg;
      s3_seen_free_reg <= walk_free;
    end
  end

  assign s3_kill = flushed(flush_valid, s_flush_rob, s3_tid_reg, s3_rob_reg);
  assign s3_done_now = walk_done_valid && (walk_done_id == miss_rsp_walk_id);

  always @(*) begin
    case (walk_done_fault)
      `TKY_TLB_FLT_PAGE:   s3_fault = `TKY_FAULT_PAGE;
      `TKY_TLB_FLT_ACCESS: s3_fault = `TKY_FAULT_ACCESS;
      default:             s3_fault = `TKY_FAULT_NONE;
    endcase
  end

  // A refused miss without a full report is treated as full and retried on the next free slot.
  assign ww_valid = s3_valid_reg && !s3_kill;
  assign ww_sq_idx = s3_sq_idx_reg;
  assign ww_walk_id = miss_rsp_walk_id;
  assign ww_done = miss_rsp_accepted ? s3_done_now : (walk_free || s3_seen_free_reg);
  assign ww_full = !miss_rsp_accepted;
  assign ww_fault = (miss_rsp_accepted && s3_done_now) ? s3_fault : `TKY_FAULT_NONE;

  function automatic flushed;
    input [`TKY_MAX_THREADS-1:0] flush_vec;
    input [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob;
    input [`TKY_TID_W-1:0] tid;
    input [`TKY_ROB_W-1:0] rob;
    reg [`TKY_ROB_W-1:0] distance;
    begin
      distance = rob - flush_rob[tid*`TKY_ROB_W+:`TKY_ROB_W];
      flushed  = flush_vec[tid] & (distance < ROB_HALF);
    end
  endfunction

endmodule
