// Load pipe, stages E1 to E3

`include "tky_lsu_defs.vh"

module tky_ld_pipe (
    input wire clk,
    input wire rst_n,

    // E1 registers in the arbiter
    input wire                       e1_valid,
    input wire [  `TKY_LQ_IDX_W-1:0] e1_lq_idx,
    input wire [     `TKY_TID_W-1:0] e1_tid,
    input wire [     `TKY_ROB_W-1:0] e1_rob,
    input wire [      `TKY_VA_W-1:0] e1_va,
    input wire [`TKY_WORD_BYTES-1:0] e1_mask,
    input wire                       e1_split,
    input wire                       e1_high,
    input wire [    `TKY_SIZE_W-1:0] e1_size,
    input wire                       e1_signed,
    input wire [   `TKY_FAULT_W-1:0] e1_prefault,
    input wire                       e1_pred,
    input wire                       e1_issue,
    input wire                       e1_port,

    // Issue check of the loads issued in the cycle before (E1)
    input wire [1:0] issue_blocked,
    input wire [1:0] issue_verify,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob,

    // Speculative wakeup (E1)
    output wire                  m_ldwk_valid,
    output wire [`TKY_TID_W-1:0] m_ldwk_tid,
    output wire [`TKY_ROB_W-1:0] m_ldwk_rob,

    // DTLB lookup (E1)
    output wire                    dtlb_valid,
    output wire [  `TKY_TID_W-1:0] dtlb_tid,
    output wire [   `TKY_VA_W-1:0] dtlb_va,
    input  wire                    dtlb_hit,
    input  wire [  `TKY_PPN_W-1:0] dtlb_ppn,
    input  wire                    dtlb_miss,
    input  wire [`TKY_FAULT_W-1:0] dtlb_fault,

    // Tag, data and MESI rows (E1)
    input  wire [    `TKY_ROW_TAG_BITS-1:0] tag_rd_tags,
    input  wire [  `TKY_WAYS*`TKY_XLEN-1:0] data_rd_row,
    output wire [           `TKY_SET_W-1:0] mesi_rd_set,
    input  wire [`TKY_WAYS*`TKY_MESI_W-1:0] mesi_rd_state,

    // SQ candidate, registered at the end of E1
    input wire                     sq_fwd_cand,
    input wire [   `TKY_PPN_W-1:0] sq_fwd_ppn,
    input wire                     sq_fwd_covers,
    input wire                     sq_fwd_has_data,
    input wire [    `TKY_XLEN-1:0] sq_fwd_data,
    input wire [`TKY_SQ_IDX_W-1:0] sq_fwd_idx,

    // SQ store of another virtual page that may share the load's physical page (E2)
    input wire                     sq_fwd_alias,
    input wire [`TKY_SQ_IDX_W-1:0] sq_fwd_alias_idx,

    // CSB candidate of each thread's buffer (E2)
    input wire [               `TKY_MAX_THREADS-1:0] csb_fwd_cand,
    input wire [    `TKY_MAX_THREADS*`TKY_PPN_W-1:0] csb_fwd_ppn,
    input wire [               `TKY_MAX_THREADS-1:0] csb_fwd_covers,
    input wire [     `TKY_MAX_THREADS*`TKY_XLEN-1:0] csb_fwd_data,
    input wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_fwd_idx,

    // MSHR miss and hit ports
    output wire                        miss_valid,
    output wire [      `TKY_TID_W-1:0] miss_tid,
    output wire [   `TKY_LQ_IDX_W-1:0] miss_lq_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] miss_line,
    output wire [      `TKY_SET_W-1:0] miss_set,
    output wire                        miss_kill,
    input  wire [ `TKY_MISS_RSP_W-1:0] miss_rsp_kind,
    input  wire [ `TKY_MSHR_IDX_W-1:0] miss_rsp_idx,

    output wire                        hit_valid,
    output wire [      `TKY_TID_W-1:0] hit_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] hit_line,

    // TLB miss port
    output wire                                    walk_req_valid,
    output wire [                  `TKY_TID_W-1:0] walk_req_tid,
    output wire [                  `TKY_VPN_W-1:0] walk_req_vpn,
    output wire [                 `TKY_ASID_W-1:0] walk_req_asid,
    input  wire                                    walk_rsp_accepted,
    // A walk request is either accepted or refused as full, so only the checker reads this flag.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                                    walk_rsp_full,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [             `TKY_WALK_IDX_W-1:0] walk_rsp_id,
    input  wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,

    // PLRU touch (E3)
    output wire                  plru_valid,
    output wire [`TKY_SET_W-1:0] plru_set,
    output wire [`TKY_WAY_W-1:0] plru_way,

    // High part handed to pipe 0 (E3)
    output wire                       peer_out_valid,
    output wire                       peer_out_park,
    output wire [   `TKY_FAULT_W-1:0] peer_out_fault,
    output wire [    `TKY_PARK_W-1:0] peer_out_cause,
    output wire [  `TKY_SQ_IDX_W-1:0] peer_out_wait,
    output wire [      `TKY_VA_W-1:0] peer_out_va,
    output wire [      `TKY_XLEN-1:0] peer_out_word,
    output wire [ `TKY_PA_WORD_W-1:0] peer_out_pa,
    output wire [`TKY_WORD_BYTES-1:0] peer_out_mask,
    output wire                       peer_out_fwd,
    output wire [  `TKY_SQ_IDX_W-1:0] peer_out_fwd_idx,

    // Both parts of a split load are in E3 together, so only the checker reads the peer's valid.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire                       peer_in_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire                       peer_in_park,
    input wire [   `TKY_FAULT_W-1:0] peer_in_fault,
    input wire [    `TKY_PARK_W-1:0] peer_in_cause,
    input wire [  `TKY_SQ_IDX_W-1:0] peer_in_wait,
    input wire [      `TKY_VA_W-1:0] peer_in_va,
    input wire [      `TKY_XLEN-1:0] peer_in_word,
    input wire [ `TKY_PA_WORD_W-1:0] peer_in_pa,
    input wire [`TKY_WORD_BYTES-1:0] peer_in_mask,
    input wire                       peer_in_fwd,
    input wire [  `TKY_SQ_IDX_W-1:0] peer_in_fwd_idx,
    input wire                       peer_in_retry,

    // Violation retry for the load in E3
    input wire viol_retry,

    // Stage exports for the violation and ordering searches
    output wire                       stg_e2_valid,
    output wire [     `TKY_TID_W-1:0] stg_e2_tid,
    output wire [     `TKY_ROB_W-1:0] stg_e2_rob,
    output wire [  `TKY_LQ_IDX_W-1:0] stg_e2_lq_idx,
    output wire [ `TKY_PA_WORD_W-1:0] stg_e2_pa,
    output wire [`TKY_WORD_BYTES-1:0] stg_e2_mask,
    output wire                       stg_e2_high,
    output wire                       stg_e3_valid,
    output wire [     `TKY_TID_W-1:0] stg_e3_tid,
    output wire [     `TKY_ROB_W-1:0] stg_e3_rob,
    output wire [  `TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    output wire [ `TKY_PA_WORD_W-1:0] stg_e3_pa,
    output wire [`TKY_WORD_BYTES-1:0] stg_e3_mask,
    output wire                       stg_e3_high,
    output wire                       stg_e3_fwd,
    output wire [  `TKY_SQ_IDX_W-1:0] stg_e3_fwd_idx,

    // LQ writeback (E3)
    output wire                       wb_valid,
    output wire [  `TKY_LQ_IDX_W-1:0] wb_lq_idx,
    output wire                       wb_park,
    output wire [    `TKY_PARK_W-1:0] wb_cause,
    output wire [  `TKY_SQ_IDX_W-1:0] wb_wait,
    output wire                       wb_high,
    output wire                       wb_exec,
    output wire                       wb_split,
    output wire [ `TKY_PA_WORD_W-1:0] wb_pa0,
    output wire [`TKY_WORD_BYTES-1:0] wb_mask0,
    output wire                       wb_fwd0,
    output wire [  `TKY_SQ_IDX_W-1:0] wb_fwd_idx0,
    output wire [ `TKY_PA_WORD_W-1:0] wb_pa1,
    output wire [`TKY_WORD_BYTES-1:0] wb_mask1,
    output wire                       wb_fwd1,
    output wire [  `TKY_SQ_IDX_W-1:0] wb_fwd_idx1,
    output wire                       wb_pred,
    output wire                       wb_pred_sent,

    // Event pulses (E3)
    output reg [`TKY_TID_W-1:0] evt_tid,
    output reg                  evt_done,
    output reg                  evt_miss,
    output reg                  evt_fwd,

    // Cancel (E3) and result (E3 + 1)
    output wire                     m_ldcan_valid,
    output reg                      m_ldres_valid,
    output reg  [   `TKY_TID_W-1:0] m_ldres_tid,
    output reg  [   `TKY_ROB_W-1:0] m_ldres_rob,
    output reg  [`TKY_LQ_IDX_W-1:0] m_ldres_lq_idx,
    output reg  [ `TKY_FAULT_W-1:0] m_ldres_fault,
    output reg  [    `TKY_XLEN-1:0] m_ldres_data,
    output reg                      m_ldres_pred
);

  localparam WORD_OFFSET_W = 3;
  localparam SET_LSB = WORD_OFFSET_W + `TKY_BANK_W;
  localparam WAIT_W = `TKY_SQ_IDX_W;
  localparam ROB_HALF = 1 << (`TKY_ROB_W - 1);
  localparam ROW_BITS = `TKY_WAYS * `TKY_XLEN;

  // E2 registers
  reg                              e2_valid_reg;
  reg                              e2_hold_reg;
  reg                              e2_pred_reg;
  reg  [        `TKY_LQ_IDX_W-1:0] e2_lq_idx_reg;
  reg  [           `TKY_TID_W-1:0] e2_tid_reg;
  reg  [           `TKY_ROB_W-1:0] e2_rob_reg;
  reg  [            `TKY_VA_W-1:0] e2_va_reg;
  reg                              e2_split_reg;
  reg                              e2_high_reg;
  reg  [          `TKY_SIZE_W-1:0] e2_size_reg;
  reg                              e2_signed_reg;
  reg  [      `TKY_WORD_BYTES-1:0] e2_mask_reg;
  reg  [         `TKY_FAULT_W-1:0] e2_prefault_reg;
  reg                              e2_tlb_hit_reg;
  reg                              e2_tlb_miss_reg;
  reg  [         `TKY_FAULT_W-1:0] e2_tlb_fault_reg;
  reg  [           `TKY_PPN_W-1:0] e2_ppn_reg;
  reg  [    `TKY_ROW_TAG_BITS-1:0] e2_tags_reg;
  reg  [             ROW_BITS-1:0] e2_row_reg;
  reg  [`TKY_WAYS*`TKY_MESI_W-1:0] e2_mesi_reg;

  // E3 registers
  reg                              e3_valid_reg;
  reg                              e3_hold_reg;
  reg                              e3_pred_reg;
  reg  [        `TKY_LQ_IDX_W-1:0] e3_lq_idx_reg;
  reg  [           `TKY_TID_W-1:0] e3_tid_reg;
  reg  [           `TKY_ROB_W-1:0] e3_rob_reg;
  reg  [            `TKY_VA_W-1:0] e3_va_reg;
  reg                              e3_split_reg;
  reg                              e3_high_reg;
  reg  [          `TKY_SIZE_W-1:0] e3_size_reg;
  reg                              e3_signed_reg;
  reg  [      `TKY_WORD_BYTES-1:0] e3_mask_reg;
  reg  [           `TKY_PPN_W-1:0] e3_ppn_reg;
  reg                              e3_translated_reg;
  reg                              e3_fwd_sq_reg;
  reg  [        `TKY_SQ_IDX_W-1:0] e3_fwd_idx_reg;
  reg  [         `TKY_FAULT_W-1:0] e3_fault_reg;
  reg  [          `TKY_PARK_W-1:0] e3_cause_reg;
  reg  [               WAIT_W-1:0] e3_wait_reg;
  reg                              e3_walk_reg;
  reg                              e3_miss_reg;
  reg                              e3_fwd_reg;
  reg                              e3_hit_reg;
  reg  [            `TKY_WAYS-1:0] e3_way_reg;
  reg  [             ROW_BITS-1:0] e3_row_reg;
  reg  [            `TKY_XLEN-1:0] e3_fwd_data_reg;
  reg                              e3_miss_sent_reg;
  reg                              e3_dropped_reg;
  reg                              e3_parked_reg;

  // E1 to E3 flush kills
  wire                             e1_kill;
  wire                             e2_kill;
  wire                             e3_kill;
  wire                             e1_live;
  wire                             e1_hold;
  wire                             e2_live;
  wire                             e3_live;

  // E2 decision
  wire                             e2_access;
  reg  [            `TKY_WAYS-1:0] e2_way_hit;
  wire                             e2_cache_hit;
  wire                             e2_translated;
  reg  [         `TKY_FAULT_W-1:0] e2_fault;
  reg  [          `TKY_PARK_W-1:0] e2_cause;
  reg  [               WAIT_W-1:0] e2_wait;
  reg                              e2_walk;
  reg                              e2_miss;
  reg                              e2_fwd;
  reg                              e2_hit;
  wire [     `TKY_LINE_ADDR_W-1:0] e2_line;

  // E2 forward checks
  wire                             csb_cand;
  wire [           `TKY_PPN_W-1:0] csb_ppn;
  wire                             csb_covers;
  wire [            `TKY_XLEN-1:0] csb_data;
  wire [       `TKY_CSB_IDX_W-1:0] csb_idx;
  wire                             sq_upper_equal;
  wire                             csb_upper_equal;
  wire                             sq_fwd_hit;
  wire                             csb_fwd_hit;

  // E3 result
  reg  [            `TKY_XLEN-1:0] e3_way_word;
  wire [            `TKY_XLEN-1:0] e3_word;
  reg                              e3_park;
  reg  [          `TKY_PARK_W-1:0] e3_cause;
  reg  [               WAIT_W-1:0] e3_wait;
  reg                              final_park;
  reg  [         `TKY_FAULT_W-1:0] final_fault;
  reg  [          `TKY_PARK_W-1:0] final_cause;
  reg  [               WAIT_W-1:0] final_wait;
  reg  [            `TKY_VA_W-1:0] final_va;
  reg                              final_high;
  wire [          2*`TKY_XLEN-1:0] window;
  wire [            `TKY_XLEN-1:0] aligned;
  reg  [            `TKY_XLEN-1:0] extended;
  reg  [           `TKY_WAY_W-1:0] e3_way_index;
  wire                             result_out;
  wire                             result_next;
  wire                             own_fault;
  wire                             peer_fault;
  wire                             peer_stop;
  wire                             no_result;
  wire                             low_open;
  wire                             low_stop;
  wire                             peer_open;
  wire                             use_peer;
  wire                             peer_park;

  // Stage E1
  assign e1_kill = flushed(e1_tid, e1_rob);
  assign e1_live = e1_valid & ~e1_kill;

  // Park an issued load that the LQ finds blocked or waiting for its launch
  assign e1_hold = e1_issue & (issue_blocked[e1_port] | issue_verify[e1_port]);

  // Wake dependents once per load
  // Leave the flush out of the wakeup to keep the port flop-driven. A load removed in this cycle
  // may still wake, which the flush rule of the core interface allows.
  assign m_ldwk_valid = e1_valid & ~e1_high;
  assign m_ldwk_tid = e1_tid;
  assign m_ldwk_rob = e1_rob;

  // Start translation
  // The outputs of E1 to E3 leave out a flush of this cycle, because the flush input would
  // otherwise reach other units in the same cycle. The stage registers take it, and the LQ drops
  // a writeback to an entry that it releases in the same cycle.
  assign dtlb_valid = e1_valid & (e1_prefault == `TKY_FAULT_NONE);
  assign dtlb_tid = e1_tid;
  assign dtlb_va = e1_va;

  assign mesi_rd_set = e1_va[SET_LSB+:`TKY_SET_W];

  // Stage E2
  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
      e2_split_reg <= 1'b0;
      e2_high_reg <= 1'b0;
      e2_prefault_reg <= `TKY_FAULT_NONE;
      e2_pred_reg <= 1'b0;
      e2_hold_reg <= 1'b0;
      e2_tlb_hit_reg <= 1'b0;
      e2_tlb_miss_reg <= 1'b0;
      e2_tlb_fault_reg <= `TKY_FAULT_NONE;
      e2_mesi_reg <= {`TKY_WAYS * `TKY_MESI_W{1'b0}};
    end else begin
      e2_valid_reg <= e1_live;
      e2_split_reg <= e1_split;
      e2_high_reg <= e1_high;
      e2_prefault_reg <= e1_prefault;
      e2_pred_reg <= e1_pred;
      e2_hold_reg <= e1_hold;
      e2_tlb_hit_reg <= dtlb_hit;
      e2_tlb_miss_reg <= dtlb_miss;
      e2_tlb_fault_reg <= dtlb_fault;
      e2_mesi_reg <= mesi_rd_state;
    end
  end

  always @(posedge clk) begin
    e2_lq_idx_reg <= e1_lq_idx;
    e2_tid_reg <= e1_tid;
    e2_rob_reg <= e1_rob;
    e2_va_reg <= e1_va;
    e2_size_reg <= e1_size;
    e2_signed_reg <= e1_signed;
    e2_mask_reg <= e1_mask;
    e2_ppn_reg <= dtlb_ppn;
    e2_tags_reg <= tag_rd_tags;
    e2_row_reg <= data_rd_row;
  end

  assign e2_kill = flushed(e2_tid_reg, e2_rob_reg);
  assign e2_live = e2_valid_reg & ~e2_kill;

  // Compare tags against the translated page
  always @* begin : b_tag_compare
    integer w;
    for (w = 0; w < `TKY_WAYS; w = w + 1) begin
      e2_way_hit[w] = (e2_mesi_reg[w*`TKY_MESI_W+:`TKY_MESI_W] != `TKY_MESI_I) &&
          (e2_tags_reg[w*`TKY_TAG_W+:`TKY_TAG_W] == e2_ppn_reg);
    end
  end

  assign e2_cache_hit = |e2_way_hit;
  assign e2_access = e2_prefault_reg == `TKY_FAULT_NONE;
  assign e2_translated = e2_access & (e2_tlb_fault_reg == `TKY_FAULT_NONE) & ~e2_tlb_miss_reg &
      e2_tlb_hit_reg;

  // Take the CSB candidate of the load's own thread
  tky_csb_merge u_csb_merge (
      .tid          (e2_tid_reg),
      .thread_cand  (csb_fwd_cand),
      .thread_ppn   (csb_fwd_ppn),
      .thread_covers(csb_fwd_covers),
      .thread_data  (csb_fwd_data),
      .thread_idx   (csb_fwd_idx),
      .cand         (csb_cand),
      .ppn          (csb_ppn),
      .covers       (csb_covers),
      .data         (csb_data),
      .idx          (csb_idx)
  );

  // Compare the candidates' pages beside the tag compare
  assign sq_upper_equal = sq_fwd_ppn == e2_ppn_reg;
  assign csb_upper_equal = csb_ppn == e2_ppn_reg;
  assign sq_fwd_hit = sq_fwd_cand & sq_upper_equal & sq_fwd_covers & sq_fwd_has_data;
  assign csb_fwd_hit = csb_cand & csb_upper_equal & csb_covers;

  // Classify the part: fault, walk, forward, wait on a store, hit or miss
  always @* begin
    e2_fault = `TKY_FAULT_NONE;
    e2_cause = `TKY_PARK_NONE;
    e2_wait  = {WAIT_W{1'b0}};
    e2_walk  = 1'b0;
    e2_miss  = 1'b0;
    e2_fwd   = 1'b0;
    e2_hit   = 1'b0;
    if (!e2_access) begin
      e2_fault = e2_prefault_reg;
    end else if (e2_tlb_fault_reg != `TKY_FAULT_NONE) begin
      e2_fault = e2_tlb_fault_reg;
    end else if (e2_tlb_miss_reg) begin
      e2_walk = 1'b1;
    end else if (!e2_tlb_hit_reg) begin
      e2_cause = `TKY_PARK_ARB;
    end else if (sq_fwd_alias) begin
      e2_wait  = sq_fwd_alias_idx;
      e2_cause = `TKY_PARK_ALIAS;
    end else if (sq_fwd_cand) begin
      e2_wait = sq_fwd_idx;
      if (sq_fwd_hit) begin
        e2_fwd = 1'b1;
      end else if (!sq_upper_equal) begin
        e2_cause = `TKY_PARK_ALIAS;
      end else if (!sq_fwd_covers) begin
        e2_cause = `TKY_PARK_PARTIAL;
      end else begin
        e2_cause = `TKY_PARK_FWD_DATA;
      end
    end else if (csb_cand) begin
      e2_wait = {{(WAIT_W - `TKY_CSB_IDX_W) {1'b0}}, csb_idx};
      if (csb_fwd_hit) begin
        e2_fwd = 1'b1;
      end else begin
        e2_cause = `TKY_PARK_CSB;
      end
    end else if (e2_cache_hit) begin
      e2_hit = 1'b1;
    end else begin
      e2_miss = 1'b1;
    end
  end

  // Request a line or a walk
  assign e2_line = {e2_ppn_reg, e2_va_reg[SET_LSB+:`TKY_SET_W]};

  // A launch on a predicted address requests its line but sends no walk
  assign miss_valid = e2_valid_reg & e2_miss & ~e2_hold_reg;
  assign miss_tid = e2_tid_reg;
  assign miss_lq_idx = e2_lq_idx_reg;
  assign miss_line = e2_line;
  assign miss_set = e2_va_reg[SET_LSB+:`TKY_SET_W];

  assign hit_valid = e2_valid_reg & e2_hit & ~e2_pred_reg & ~e2_hold_reg;
  assign hit_tid = e2_tid_reg;
  assign hit_line = e2_line;

  assign walk_req_valid = e2_valid_reg & e2_walk & ~e2_pred_reg & ~e2_hold_reg;
  assign walk_req_tid = e2_tid_reg;
  assign walk_req_vpn = e2_va_reg[`TKY_PAGE_OFF_W+:`TKY_VPN_W];
  assign walk_req_asid = ctx_asid[e2_tid_reg*`TKY_ASID_W+:`TKY_ASID_W];

  // Stage E3
  always @(posedge clk) begin
    if (!rst_n) begin
      e3_valid_reg <= 1'b0;
      e3_split_reg <= 1'b0;
      e3_high_reg <= 1'b0;
      e3_fault_reg <= `TKY_FAULT_NONE;
      e3_pred_reg <= 1'b0;
      e3_hold_reg <= 1'b0;
      e3_cause_reg <= `TKY_PARK_NONE;
      e3_walk_reg <= 1'b0;
      e3_miss_reg <= 1'b0;
      e3_fwd_reg <= 1'b0;
      e3_hit_reg <= 1'b0;
      e3_way_reg <= {`TKY_WAYS{1'b0}};
      e3_translated_reg <= 1'b0;
      e3_fwd_sq_reg <= 1'b0;
      e3_miss_sent_reg <= 1'b0;
      e3_dropped_reg <= 1'b0;
      e3_parked_reg <= 1'b0;
    end else begin
      e3_valid_reg <= e2_live;
      e3_split_reg <= e2_split_reg;
      e3_high_reg <= e2_high_reg;
      e3_fault_reg <= e2_fault;
      e3_pred_reg <= e2_pred_reg;
      e3_hold_reg <= e2_hold_reg;
      e3_cause_reg <= e2_cause;
      e3_walk_reg <= e2_walk;
      e3_miss_reg <= e2_miss;
      e3_fwd_reg <= e2_fwd;
      e3_hit_reg <= e2_hit;
      e3_way_reg <= e2_way_hit;
      e3_translated_reg <= e2_translated;
      e3_fwd_sq_reg <= e2_fwd & sq_fwd_cand;
      e3_miss_sent_reg <= miss_valid;
      e3_dropped_reg <= e2_kill;
      e3_parked_reg <= (e2_cause != `TKY_PARK_NONE) | e2_walk | e2_miss;
    end
  end

  always @(posedge clk) begin
    e3_lq_idx_reg <= e2_lq_idx_reg;
    e3_tid_reg <= e2_tid_reg;
    e3_rob_reg <= e2_rob_reg;
    e3_va_reg <= e2_va_reg;
    e3_size_reg <= e2_size_reg;
    e3_signed_reg <= e2_signed_reg;
    e3_mask_reg <= e2_mask_reg;
    e3_ppn_reg <= e2_ppn_reg;
    e3_fwd_idx_reg <= sq_fwd_idx;
    e3_wait_reg <= e2_wait;
    e3_row_reg <= e2_row_reg;
    e3_fwd_data_reg <= sq_fwd_cand ? sq_fwd_data : csb_data;
  end

  assign e3_kill   = flushed(e3_tid_reg, e3_rob_reg);
  assign e3_live   = e3_valid_reg & ~e3_kill;

  // Drop the MSHR request of a load flushed in its E2 cycle. A flush in E3 leaves the request,
  // which then serves no load, as after a flush of a parked load.
  assign miss_kill = e3_miss_sent_reg & e3_dropped_reg;

  // Select the hit way
  always @* begin : b_way_select
    integer w;
    e3_way_word  = {`TKY_XLEN{1'b0}};
    e3_way_index = {`TKY_WAY_W{1'b0}};
    for (w = 0; w < `TKY_WAYS; w = w + 1) begin
      if (e3_way_reg[w]) begin
        e3_way_word  = e3_way_word | e3_row_reg[w*`TKY_XLEN+:`TKY_XLEN];
        e3_way_index = e3_way_index | w[`TKY_WAY_W-1:0];
      end
    end
  end

  assign e3_word = e3_fwd_reg ? e3_fwd_data_reg : e3_way_word;

  // Resolve the park cause from the MSHR and walk responses
  always @* begin
    e3_park  = e3_parked_reg;
    e3_cause = e3_cause_reg;
    e3_wait  = e3_wait_reg;
    if (e3_walk_reg) begin
      if (walk_rsp_accepted) begin
        e3_cause = `TKY_PARK_TLB;
        e3_wait  = {{(WAIT_W - `TKY_WALK_IDX_W) {1'b0}}, walk_rsp_id};
      end else begin
        e3_cause = `TKY_PARK_WALK_FULL;
        e3_wait  = {WAIT_W{1'b0}};
      end
    end else if (e3_miss_reg) begin
      e3_wait = {WAIT_W{1'b0}};
      case (miss_rsp_kind)
        `TKY_MISS_ALLOC, `TKY_MISS_JOIN: begin
          e3_cause = `TKY_PARK_MISS;
          e3_wait  = {{(WAIT_W - `TKY_MSHR_IDX_W) {1'b0}}, miss_rsp_idx};
        end
        `TKY_MISS_RETRY: e3_cause = `TKY_PARK_ARB;
        default: e3_cause = `TKY_PARK_MSHR_FULL;
      endcase
    end

    // Send a load that met a resolving store in E2 back to the LQ, because its data is unsafe
    if (!e3_park && viol_retry && e3_fault_reg == `TKY_FAULT_NONE) begin
      e3_park  = 1'b1;
      e3_cause = `TKY_PARK_RETRY;
      e3_wait  = {WAIT_W{1'b0}};
    end
  end

  // Hand a high part to pipe 0
  // The park flag leaves out the violation retry, which pipe 0 takes from the violation search
  // itself. The flags that decide the cancel then cross from flops and not through this pipe.
  assign peer_out_valid = e3_valid_reg & e3_high_reg;
  assign peer_out_park = e3_parked_reg;
  assign peer_out_fault = e3_fault_reg;
  assign peer_out_cause = e3_cause;
  assign peer_out_wait = e3_wait;
  assign peer_out_va = e3_va_reg;
  assign peer_out_word = e3_word;
  assign peer_out_pa = stg_e3_pa;
  assign peer_out_mask = e3_mask_reg;
  assign peer_out_fwd = e3_fwd_sq_reg;
  assign peer_out_fwd_idx = e3_fwd_idx_reg;

  // Merge the parts, low part first
  assign use_peer = e3_valid_reg & e3_split_reg & ~e3_high_reg;
  assign peer_park = peer_in_park | (peer_in_retry & (peer_in_fault == `TKY_FAULT_NONE));

  always @* begin
    final_park = 1'b0;
    final_fault = `TKY_FAULT_NONE;
    final_cause = `TKY_PARK_NONE;
    final_wait = {WAIT_W{1'b0}};
    final_va = e3_va_reg;
    final_high = 1'b0;
    if (e3_fault_reg != `TKY_FAULT_NONE) begin
      final_fault = e3_fault_reg;
    end else if (e3_park) begin
      final_park  = 1'b1;
      final_cause = e3_cause;
      final_wait  = e3_wait;
    end else if (use_peer && peer_in_fault != `TKY_FAULT_NONE) begin
      final_fault = peer_in_fault;
      final_va = peer_in_va;
      final_high = 1'b1;
    end else if (use_peer && peer_park) begin
      final_park  = 1'b1;
      final_cause = peer_in_cause;
      final_wait  = peer_in_wait;
      final_high  = 1'b1;
    end
  end

  // Align and extend the loaded bytes
  assign window  = {peer_in_word, e3_word};
  assign aligned = window[e3_va_reg[WORD_OFFSET_W-1:0]*8+:`TKY_XLEN];

  always @* begin
    case (e3_size_reg)
      `TKY_SIZE_B:   extended = {{56{e3_signed_reg & aligned[7]}}, aligned[7:0]};
      `TKY_SIZE_H:   extended = {{48{e3_signed_reg & aligned[15]}}, aligned[15:0]};
      `TKY_SIZE_W32: extended = {{32{e3_signed_reg & aligned[31]}}, aligned[31:0]};
      default:       extended = aligned;
    endcase
  end

  // Write back to the LQ and cancel loads that give no result
  // A launch on a predicted address that would fault is dropped with a cancel instead. The cancel
  // is written out from the flags rather than from the final outcome, so that the violation
  // retry and the peer flags meet only two or three gates before the port.
  assign own_fault = e3_fault_reg != `TKY_FAULT_NONE;
  assign peer_fault = peer_in_fault != `TKY_FAULT_NONE;
  assign peer_stop = use_peer & (peer_fault | peer_in_park | peer_in_retry);
  assign low_open = e3_valid_reg & ~e3_high_reg & ~own_fault & ~e3_hold_reg;
  assign low_stop = e3_valid_reg & ~e3_high_reg &
      (e3_hold_reg | (own_fault & e3_pred_reg) | (~own_fault & e3_parked_reg));
  assign peer_open = low_open & ~e3_parked_reg & e3_split_reg;
  assign no_result = low_stop | (low_open & viol_retry) | (peer_open & e3_pred_reg & peer_fault) |
      (peer_open & ~peer_fault & (peer_in_park | peer_in_retry));
  assign result_out = e3_valid_reg & ~e3_high_reg & ~no_result;
  assign result_next = result_out & ~e3_kill;

  // The LQ parked a held load in E1 already
  assign wb_valid = e3_valid_reg & ~e3_high_reg & ~e3_hold_reg;
  assign wb_lq_idx = e3_lq_idx_reg;
  assign wb_park = final_park;
  assign wb_cause = final_cause;
  assign wb_wait = final_wait;
  assign wb_high = final_high;
  assign wb_pred = e3_pred_reg;
  assign wb_pred_sent = result_out;

  // Record what the load read for the violation search
  assign wb_exec = low_open & ~e3_parked_reg & ~viol_retry & ~peer_stop;
  assign wb_split = use_peer;
  assign wb_pa0 = stg_e3_pa;
  assign wb_mask0 = e3_mask_reg;
  assign wb_fwd0 = e3_fwd_sq_reg;
  assign wb_fwd_idx0 = e3_fwd_idx_reg;
  assign wb_pa1 = peer_in_pa;
  assign wb_mask1 = peer_in_mask;
  assign wb_fwd1 = peer_in_fwd;
  assign wb_fwd_idx1 = peer_in_fwd_idx;

  // Export E2 and E3 once the physical address is known
  assign stg_e2_valid = e2_valid_reg & e2_translated & ~e2_hold_reg;
  assign stg_e2_tid = e2_tid_reg;
  assign stg_e2_rob = e2_rob_reg;
  assign stg_e2_lq_idx = e2_lq_idx_reg;
  assign stg_e2_pa = {e2_ppn_reg, e2_va_reg[`TKY_PAGE_OFF_W-1:WORD_OFFSET_W]};
  assign stg_e2_mask = e2_mask_reg;
  assign stg_e2_high = e2_high_reg;

  assign stg_e3_valid = e3_valid_reg & e3_translated_reg & ~e3_hold_reg;
  assign stg_e3_tid = e3_tid_reg;
  assign stg_e3_rob = e3_rob_reg;
  assign stg_e3_lq_idx = e3_lq_idx_reg;
  assign stg_e3_pa = {e3_ppn_reg, e3_va_reg[`TKY_PAGE_OFF_W-1:WORD_OFFSET_W]};
  assign stg_e3_mask = e3_mask_reg;
  assign stg_e3_high = e3_high_reg;
  assign stg_e3_fwd = e3_fwd_sq_reg;
  assign stg_e3_fwd_idx = e3_fwd_idx_reg;

  // Leave out a flush of this cycle, so the cancel does not depend on the flush input
  assign m_ldcan_valid = no_result;

  // Touch the PLRU bits on a cache hit
  assign plru_valid = e3_valid_reg & e3_hit_reg & ~e3_hold_reg;
  assign plru_set = e3_va_reg[SET_LSB+:`TKY_SET_W];
  assign plru_way = e3_way_index;

  // Register completions, misses and forwards
  // The events go out one cycle after E3 because the flush reaches them through e3_kill, and the
  // counters are a unit boundary away.
  always @(posedge clk) begin
    if (!rst_n) begin
      evt_tid  <= {`TKY_TID_W{1'b0}};
      evt_done <= 1'b0;
      evt_miss <= 1'b0;
      evt_fwd  <= 1'b0;
    end else begin
      evt_tid  <= e3_tid_reg;
      evt_done <= result_next & (final_fault == `TKY_FAULT_NONE) & ~e3_pred_reg;
      evt_miss <= e3_live & e3_miss_reg & ~e3_pred_reg & ~e3_hold_reg;
      evt_fwd  <= result_next & (final_fault == `TKY_FAULT_NONE) & e3_fwd_reg & ~e3_pred_reg;
    end
  end

  // Register the result
  always @(posedge clk) begin
    if (!rst_n) begin
      m_ldres_valid <= 1'b0;
      m_ldres_tid <= {`TKY_TID_W{1'b0}};
      m_ldres_rob <= {`TKY_ROB_W{1'b0}};
      m_ldres_lq_idx <= {`TKY_LQ_IDX_W{1'b0}};
      m_ldres_fault <= `TKY_FAULT_NONE;
      m_ldres_pred <= 1'b0;
    end else begin
      m_ldres_valid <= result_next;
      m_ldres_tid <= e3_tid_reg;
      m_ldres_rob <= e3_rob_reg;
      m_ldres_lq_idx <= e3_lq_idx_reg;
      m_ldres_fault <= final_fault;
      m_ldres_pred <= result_next & e3_pred_reg;
    end
  end

  always @(posedge clk) begin
    m_ldres_data <= (final_fault != `TKY_FAULT_NONE) ? final_va : extended;
  end

  function automatic flushed;
    input [`TKY_TID_W-1:0] tid;
    input [`TKY_ROB_W-1:0] rob;
    reg [`TKY_ROB_W-1:0] distance;
    begin
      distance = rob - flush_rob[tid*`TKY_ROB_W+:`TKY_ROB_W];
      flushed  = flush_valid[tid] & (distance < ROB_HALF);
    end
  endfunction

endmodule
