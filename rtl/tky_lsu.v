// Tokay-LSU top level

`include "tky_lsu_defs.vh"

module tky_lsu #(
    parameter THREADS    = 2,
    parameter LQ_DEPTH   = 64,
    parameter SQ_DEPTH   = 48,
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst_n,

    // Dispatch, two load slots
    input  wire [                1:0] s_disp_ld_valid,
    input  wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input  wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input  wire [    2*`TKY_PC_W-1:0] s_disp_ld_pc,
    input  wire [  2*`TKY_SIZE_W-1:0] s_disp_ld_size,
    input  wire [                1:0] s_disp_ld_signed,
    output wire [2*`TKY_LQ_IDX_W-1:0] s_disp_ld_lq_idx,

    // Dispatch, store slot (stores, atomics, fences)
    input  wire                     s_disp_st_valid,
    input  wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input  wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input  wire [    `TKY_PC_W-1:0] s_disp_st_pc,
    input  wire [  `TKY_SIZE_W-1:0] s_disp_st_size,
    input  wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input  wire [   `TKY_AMO_W-1:0] s_disp_st_amo,
    input  wire [              1:0] s_disp_st_aqrl,
    output wire [`TKY_SQ_IDX_W-1:0] s_disp_st_sq_idx,

    // Dispatch credits per thread
    output wire [2*`TKY_MAX_THREADS-1:0] s_disp_ld_credit,
    output wire [  `TKY_MAX_THREADS-1:0] s_disp_st_credit,

    // Load issue, two ports
    input  wire [                1:0] s_ldis_valid,
    output wire [                1:0] s_ldis_ready,
    input  wire [2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,
    input  wire [    2*`TKY_XLEN-1:0] s_ldis_base,
    input  wire [2*`TKY_OFFSET_W-1:0] s_ldis_offset,
    input  wire [   2*`TKY_TID_W-1:0] s_ldis_tid,
    input  wire [   2*`TKY_ROB_W-1:0] s_ldis_rob,
    input  wire [  2*`TKY_SIZE_W-1:0] s_ldis_size,
    input  wire [                1:0] s_ldis_signed,

    // Store address
    input  wire                     s_sta_valid,
    output wire                     s_sta_ready,
    input  wire [`TKY_SQ_IDX_W-1:0] s_sta_sq_idx,
    input  wire [    `TKY_XLEN-1:0] s_sta_base,
    input  wire [`TKY_OFFSET_W-1:0] s_sta_offset,

    // Store data
    input  wire                     s_std_valid,
    output wire                     s_std_ready,
    input  wire [`TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input  wire [    `TKY_XLEN-1:0] s_std_data,

    // Load commit
    input wire [                1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,

    // Store commit
    input  wire [                 1:0] s_stcmt_valid,
    input  wire [ 2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    output wire [`TKY_MAX_THREADS-1:0] s_stcmt_ready,

    // Flush per thread, inclusive
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Thread context
    input wire [`TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sv39,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sum,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_mxr,

    // SFENCE.VMA
    input  wire                   s_sfence_valid,
    output wire                   s_sfence_ready,
    input  wire [ `TKY_TID_W-1:0] s_sfence_tid,
    input  wire                   s_sfence_va_valid,
    input  wire [  `TKY_XLEN-1:0] s_sfence_va,
    input  wire                   s_sfence_asid_valid,
    input  wire [`TKY_ASID_W-1:0] s_sfence_asid,

    // Load wakeup, cancel and result, one set per load pipe
    output wire [                1:0] m_ldwk_valid,
    output wire [   2*`TKY_TID_W-1:0] m_ldwk_tid,
    output wire [   2*`TKY_ROB_W-1:0] m_ldwk_rob,
    output wire [                1:0] m_ldcan_valid,
    output wire [                1:0] m_ldres_valid,
    output wire [   2*`TKY_TID_W-1:0] m_ldres_tid,
    output wire [   2*`TKY_ROB_W-1:0] m_ldres_rob,
    output wire [2*`TKY_LQ_IDX_W-1:0] m_ldres_lq_idx,
    output wire [ 2*`TKY_FAULT_W-1:0] m_ldres_fault,
    output wire [    2*`TKY_XLEN-1:0] m_ldres_data,
    output wire [                1:0] m_ldres_pred,

    // Completion of loads launched on a predicted address
    output wire [                1:0] m_ldvf_valid,
    output wire [   2*`TKY_TID_W-1:0] m_ldvf_tid,
    output wire [   2*`TKY_ROB_W-1:0] m_ldvf_rob,
    output wire [2*`TKY_LQ_IDX_W-1:0] m_ldvf_lq_idx,

    // Replay request per thread
    output wire [           `TKY_MAX_THREADS-1:0] m_rpl_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] m_rpl_rob,
    output wire [`TKY_MAX_THREADS*`TKY_RPL_W-1:0] m_rpl_cause,

    // Store completion
    output wire                     m_stc_valid,
    output wire [   `TKY_TID_W-1:0] m_stc_tid,
    output wire [   `TKY_ROB_W-1:0] m_stc_rob,
    output wire [`TKY_SQ_IDX_W-1:0] m_stc_sq_idx,
    output wire [ `TKY_FAULT_W-1:0] m_stc_fault,
    output wire [    `TKY_XLEN-1:0] m_stc_data,

    // L2 request
    output wire                        m_l2_req_valid,
    input  wire                        m_l2_req_ready,
    output wire [   `TKY_L2_REQ_W-1:0] m_l2_req_op,
    output wire [    `TKY_L2_ID_W-1:0] m_l2_req_id,
    output wire [`TKY_LINE_ADDR_W-1:0] m_l2_req_addr,
    output wire [  `TKY_BEAT_BITS-1:0] m_l2_req_data,
    output wire                        m_l2_req_last,

    // L2 response
    input  wire                      s_l2_rsp_valid,
    output wire                      s_l2_rsp_ready,
    input  wire [ `TKY_L2_RSP_W-1:0] s_l2_rsp_op,
    input  wire [  `TKY_L2_ID_W-1:0] s_l2_rsp_id,
    input  wire [   `TKY_MESI_W-1:0] s_l2_rsp_state,
    input  wire                      s_l2_rsp_error,
    input  wire [`TKY_BEAT_BITS-1:0] s_l2_rsp_data,
    input  wire                      s_l2_rsp_last,

    // L2 snoop
    input  wire                        s_l2_snp_valid,
    output wire                        s_l2_snp_ready,
    input  wire [   `TKY_L2_SNP_W-1:0] s_l2_snp_op,
    input  wire [`TKY_LINE_ADDR_W-1:0] s_l2_snp_addr,

    // L2 snoop response
    output wire                        m_l2_srsp_valid,
    input  wire                        m_l2_srsp_ready,
    output wire [  `TKY_L2_SRSP_W-1:0] m_l2_srsp_op,
    output wire [     `TKY_MESI_W-1:0] m_l2_srsp_state,
    output wire [`TKY_LINE_ADDR_W-1:0] m_l2_srsp_addr,
    output wire [  `TKY_BEAT_BITS-1:0] m_l2_srsp_data,
    output wire                        m_l2_srsp_last,

    // L2 grant ack
    output wire                    m_l2_gack_valid,
    input  wire                    m_l2_gack_ready,
    output wire [`TKY_L2_ID_W-1:0] m_l2_gack_id,

    // TLB miss request
    output wire                       m_tlb_req_valid,
    input  wire                       m_tlb_req_ready,
    output wire [`TKY_WALK_IDX_W-1:0] m_tlb_req_id,
    output wire [     `TKY_TID_W-1:0] m_tlb_req_tid,
    output wire [     `TKY_VPN_W-1:0] m_tlb_req_vpn,
    output wire [    `TKY_ASID_W-1:0] m_tlb_req_asid,
    output wire                       m_tlb_req_write,

    // TLB miss response
    input  wire                       s_tlb_rsp_valid,
    output wire                       s_tlb_rsp_ready,
    input  wire [`TKY_WALK_IDX_W-1:0] s_tlb_rsp_id,
    input  wire [ `TKY_TLB_FLT_W-1:0] s_tlb_rsp_fault,
    input  wire [     `TKY_PPN_W-1:0] s_tlb_rsp_ppn,
    input  wire [    `TKY_PGSZ_W-1:0] s_tlb_rsp_size,
    input  wire [`TKY_PTE_PERM_W-1:0] s_tlb_rsp_perm,

    // Register port
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`TKY_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`TKY_APB_DATA_W-1:0] s_apb_pwdata,
    output wire                       s_apb_pready,
    output wire [`TKY_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    // Error interrupt
    output wire err_irq
);


  // Allocator to queues
  wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx;
  wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx;
  wire [LQ_DEPTH-1:0] lq_alloc;
  wire [SQ_DEPTH-1:0] sq_alloc;
  wire [LQ_DEPTH-1:0] lq_freed;
  wire [1:0] fill_hist_valid;
  wire [2*`TKY_MSHR_IDX_W-1:0] fill_hist_idx;
  wire [1:0] fill_hist_error;
  wire [SQ_DEPTH-1:0] sq_freed;
  wire [3:0] sq_cmt_count_t0;
  wire [3:0] sq_cmt_count_t1;
  wire [`TKY_MAX_THREADS-1:0] mshr_floor_pending;
  wire [`TKY_MAX_THREADS*2-1:0] store_cmt_count;

  // Partition controls
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor;
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap;
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor;
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_cap;
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_floor;
  wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_cap;
  wire [`TKY_MAX_THREADS*4-1:0] ssbd;
  wire [31:0] clear_interval;
  wire [`TKY_MAX_THREADS*4-1:0] ctx_flush;
  wire [`TKY_CNT_EVENTS*`TKY_EVT_COUNT_W-1:0] evt_t0;
  wire [`TKY_CNT_EVENTS*`TKY_EVT_COUNT_W-1:0] evt_t1;

  // SQ status
  wire [SQ_DEPTH-1:0] sq_valid_vec;
  wire [SQ_DEPTH-1:0] sq_tid_vec;
  wire [SQ_DEPTH-1:0] sq_blocking_vec;
  wire sq_data_valid;
  wire [`TKY_SQ_IDX_W-1:0] sq_data_idx;

  // Issue check in E1 and arbiter records
  wire [2*`TKY_LQ_IDX_W-1:0] look_lq_idx;
  wire [1:0] look_blocked;
  wire [1:0] look_verify;
  wire [1:0] rec_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx;
  wire [2*`TKY_VA_W-1:0] rec_va;
  wire [1:0] rec_park;
  wire [2*`TKY_PARK_W-1:0] rec_cause;

  // LQ replay offers
  wire [1:0] rpl_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx;
  wire [2*`TKY_TID_W-1:0] rpl_tid;
  wire [2*`TKY_ROB_W-1:0] rpl_rob;
  wire [2*`TKY_VA_W-1:0] rpl_va;
  wire [2*`TKY_SIZE_W-1:0] rpl_size;
  wire [1:0] rpl_signed;
  wire [2*`TKY_FAULT_W-1:0] rpl_prefault;
  wire [2*`TKY_VA_W-1:0] rpl_prefault_va;
  wire [1:0] rpl_take;

  // E1 registers of the load pipes, held in the arbiter
  wire [1:0] e1_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] e1_lq_idx;
  wire [2*`TKY_TID_W-1:0] e1_tid;
  wire [2*`TKY_ROB_W-1:0] e1_rob;
  wire [2*`TKY_VA_W-1:0] e1_va;
  wire [2*`TKY_WORD_BYTES-1:0] e1_mask;
  wire [1:0] e1_split;
  wire [1:0] e1_high;
  wire [2*`TKY_SIZE_W-1:0] e1_size;
  wire [1:0] e1_signed;
  wire [2*`TKY_FAULT_W-1:0] e1_prefault;
  wire [1:0] e1_pred;
  wire [1:0] e1_issue;
  wire [1:0] e1_port;

  // Load-pipe array ports
  wire [1:0] ld_rd_en;
  wire [2*`TKY_SET_W-1:0] ld_rd_set;
  wire [2*`TKY_BANK_W-1:0] ld_rd_bank;
  wire [2*`TKY_ROW_TAG_BITS-1:0] ld_tag_rd_tags;
  wire [2*`TKY_LINE_BITS-1:0] ld_data_rd_data;
  wire [2*`TKY_SET_W-1:0] ld_mesi_set;
  wire [2*`TKY_WAYS*`TKY_MESI_W-1:0] ld_mesi_state;
  wire [1:0] ld_plru_valid;
  wire [2*`TKY_SET_W-1:0] ld_plru_set;
  wire [2*`TKY_WAY_W-1:0] ld_plru_way;

  // DTLB lookup ports (pipe 0, pipe 1, store pipe)
  wire [2:0] dtlb_valid;
  wire [3*`TKY_TID_W-1:0] dtlb_tid;
  wire [3*`TKY_VA_W-1:0] dtlb_va;
  wire [2:0] dtlb_store;
  wire [2:0] dtlb_hit;
  wire [3*`TKY_PPN_W-1:0] dtlb_ppn;
  wire [2:0] dtlb_miss;
  wire [3*`TKY_FAULT_W-1:0] dtlb_fault;

  // TLB miss ports (pipe 0, pipe 1, store pipe)
  wire [2:0] walk_req_valid;
  wire [3*`TKY_TID_W-1:0] walk_req_tid;
  wire [3*`TKY_VPN_W-1:0] walk_req_vpn;
  wire [3*`TKY_ASID_W-1:0] walk_req_asid;
  wire [2:0] walk_req_write;
  wire [2:0] walk_rsp_accepted;
  wire [2:0] walk_rsp_full;
  wire [3*`TKY_WALK_IDX_W-1:0] walk_rsp_id;
  wire walk_done_valid;
  wire [`TKY_WALK_IDX_W-1:0] walk_done_id;
  wire [`TKY_TLB_FLT_W-1:0] walk_done_fault;
  wire walk_free;
  wire [`TKY_MAX_THREADS-1:0] evt_walk;

  // DTLB install
  wire tlb_fill_valid;
  wire [`TKY_TID_W-1:0] tlb_fill_tid;
  wire [`TKY_VPN_W-1:0] tlb_fill_vpn;
  wire [`TKY_ASID_W-1:0] tlb_fill_asid;
  wire [`TKY_PPN_W-1:0] tlb_fill_ppn;
  wire [`TKY_PGSZ_W-1:0] tlb_fill_size;
  wire [`TKY_PTE_PERM_W-1:0] tlb_fill_perm;

  // Forward ports (same E1/E2 request to the SQ and the CSB)
  wire [1:0] fwd_e1_valid;
  wire [2*`TKY_TID_W-1:0] fwd_e1_tid;
  wire [2*`TKY_ROB_W-1:0] fwd_e1_rob;
  wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va;
  wire [2*`TKY_WORD_BYTES-1:0] fwd_e1_mask;
  wire [2*`TKY_PAGE_TAG_W-1:0] fwd_e1_vpn;
  wire [2*`TKY_PAGE_TAG_W-1:0] fwd_e1_ppn;
  wire [1:0] sq_fwd_alias;
  wire [2*`TKY_SQ_IDX_W-1:0] sq_fwd_alias_idx;
  wire [1:0] sq_fwd_cand;
  wire [2*`TKY_PPN_W-1:0] sq_fwd_ppn;
  wire [1:0] sq_fwd_covers;
  wire [1:0] sq_fwd_has_data;
  wire [2*`TKY_XLEN-1:0] sq_fwd_data;
  wire [2*`TKY_SQ_IDX_W-1:0] sq_fwd_idx;
  localparam CSB_PPN_BITS = `TKY_MAX_THREADS * `TKY_PPN_W;
  localparam CSB_DATA_BITS = `TKY_MAX_THREADS * `TKY_XLEN;
  localparam CSB_IDX_BITS = `TKY_MAX_THREADS * `TKY_CSB_IDX_W;
  wire [2*`TKY_MAX_THREADS-1:0] csb_fwd_cand;
  wire [2*`TKY_MAX_THREADS*`TKY_PPN_W-1:0] csb_fwd_ppn;
  wire [2*`TKY_MAX_THREADS-1:0] csb_fwd_covers;
  wire [2*`TKY_MAX_THREADS*`TKY_XLEN-1:0] csb_fwd_data;
  wire [2*`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_fwd_idx;

  // Miss and hit ports
  wire [1:0] miss_valid;
  wire [2*`TKY_TID_W-1:0] miss_tid;
  wire [2*`TKY_LQ_IDX_W-1:0] miss_lq_idx;
  wire [2*`TKY_LINE_ADDR_W-1:0] miss_line;
  wire [2*`TKY_SET_W-1:0] miss_set;
  wire [1:0] miss_kill;
  wire [2*`TKY_MISS_RSP_W-1:0] miss_rsp_kind;
  wire [2*`TKY_MSHR_IDX_W-1:0] miss_rsp_idx;
  wire [1:0] hit_valid;
  wire [2*`TKY_TID_W-1:0] hit_tid;
  wire [2*`TKY_LINE_ADDR_W-1:0] hit_line;

  // LQ writeback
  wire [1:0] wb_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx;
  wire [1:0] wb_park;
  wire [2*`TKY_PARK_W-1:0] wb_cause;
  wire [2*`TKY_SQ_IDX_W-1:0] wb_wait;
  wire [1:0] wb_high;
  wire [1:0] wb_pred;
  wire [1:0] wb_pred_sent;

  // Split-load hand-over, pipe 1 to pipe 0
  wire peer_valid;
  wire peer_park;
  wire [`TKY_FAULT_W-1:0] peer_fault;
  wire [`TKY_PARK_W-1:0] peer_cause;
  wire [`TKY_SQ_IDX_W-1:0] peer_wait;
  wire [`TKY_VA_W-1:0] peer_va;
  wire [`TKY_XLEN-1:0] peer_word;
  wire [`TKY_PA_WORD_W-1:0] peer_pa;
  wire [`TKY_WORD_BYTES-1:0] peer_mask;
  wire peer_fwd;
  wire [`TKY_SQ_IDX_W-1:0] peer_fwd_idx;

  // Load events
  wire [2*`TKY_TID_W-1:0] ld_evt_tid;
  wire [1:0] ld_evt_done;
  wire [1:0] ld_evt_miss;
  wire [1:0] ld_evt_fwd;

  // Fill broadcast and memory-side status
  wire mshr_fill_valid;
  wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx;
  wire mshr_fill_error;
  wire mshr_free_any;
  wire [`TKY_BANKS-1:0] ctrl_bank_busy_next;
  wire ctrl_set_wr_next_valid;
  wire [`TKY_SET_W-1:0] ctrl_set_wr_next_set;
  wire [`TKY_BANKS-1:0] ctrl_set_wr_next_banks;
  wire ldord_valid;

  // Atomics between the store queue and the cache, and their exports
  wire [`TKY_MAX_THREADS-1:0] amo_req_valid;
  wire [`TKY_MAX_THREADS-1:0] amo_req_ready;
  wire [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] amo_req_op;
  wire [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] amo_req_func;
  wire [`TKY_MAX_THREADS-1:0] amo_req_dword;
  wire [`TKY_MAX_THREADS*`TKY_PA_W-1:0] amo_req_pa;
  wire [`TKY_MAX_THREADS*`TKY_XLEN-1:0] amo_req_data;
  wire amo_rsp_valid;
  wire [`TKY_TID_W-1:0] amo_rsp_tid;
  wire amo_rsp_error;
  wire [`TKY_XLEN-1:0] amo_rsp_data;
  wire xwr_valid;
  wire [`TKY_TID_W-1:0] xwr_tid;
  wire [`TKY_LINE_ADDR_W-1:0] xwr_line;
  wire [`TKY_MAX_THREADS-1:0] sq_atomic_pending;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob;
  wire [`TKY_MAX_THREADS-1:0] evt_amo;
  wire [`TKY_MAX_THREADS-1:0] evt_sc_fail;
  wire [`TKY_LINE_ADDR_W-1:0] ldord_line;
  wire [2*`TKY_MAX_THREADS-1:0] mshr_credit;
  wire [5*`TKY_MAX_THREADS-1:0] mshr_used;
  wire [2*`TKY_MAX_THREADS-1:0] mshr_req_count;
  wire [`TKY_MAX_THREADS-1:0] mshr_credit_wake;

  // Store pipe to SQ
  wire [`TKY_SQ_IDX_W-1:0] st_look_sq_idx;
  wire [`TKY_TID_W-1:0] st_look_tid;
  wire [`TKY_ROB_W-1:0] st_look_rob;
  wire [`TKY_SIZE_W-1:0] st_look_size;
  wire [`TKY_SOP_W-1:0] st_look_op;
  wire st_rpl_valid;
  wire [`TKY_SQ_IDX_W-1:0] st_rpl_sq_idx;
  wire [`TKY_TID_W-1:0] st_rpl_tid;
  wire [`TKY_ROB_W-1:0] st_rpl_rob;
  wire [`TKY_SIZE_W-1:0] st_rpl_size;
  wire [`TKY_SOP_W-1:0] st_rpl_op;
  wire [`TKY_VA_W-1:0] st_rpl_va;
  wire [`TKY_FAULT_W-1:0] st_rpl_prefault;
  wire st_rpl_prefault_high;
  wire st_rpl_take;
  wire aw_valid;
  wire [`TKY_SQ_IDX_W-1:0] aw_sq_idx;
  wire [`TKY_VA_W-1:0] aw_va;
  wire [`TKY_PPN_W-1:0] aw_ppn0;
  wire [`TKY_PPN_W-1:0] aw_ppn1;
  wire [`TKY_WORD_BYTES-1:0] aw_mask0;
  wire [`TKY_WORD_BYTES-1:0] aw_mask1;
  wire aw_two_words;
  wire [`TKY_FAULT_W-1:0] aw_fault;
  wire aw_miss;
  wire aw_miss_high;
  wire ww_valid;
  wire [`TKY_SQ_IDX_W-1:0] ww_sq_idx;
  wire ww_full;
  wire ww_done;
  wire [`TKY_WALK_IDX_W-1:0] ww_walk_id;
  wire [`TKY_FAULT_W-1:0] ww_fault;
  wire srch_valid;
  wire [`TKY_TID_W-1:0] srch_tid;
  wire [`TKY_ROB_W-1:0] srch_rob;
  wire [`TKY_PA_W-4:0] srch_pa0;
  wire [`TKY_WORD_BYTES-1:0] srch_mask0;
  wire [`TKY_PA_W-4:0] srch_pa1;
  wire [`TKY_WORD_BYTES-1:0] srch_mask1;
  wire srch_two_words;

  // SQ to CSB
  wire [`TKY_MAX_THREADS-1:0] sq2csb_valid;
  wire [`TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line;
  wire [`TKY_MAX_THREADS*3-1:0] sq2csb_word;
  wire [`TKY_MAX_THREADS*16-1:0] sq2csb_mask;
  wire [`TKY_MAX_THREADS*128-1:0] sq2csb_data;
  wire [`TKY_MAX_THREADS-1:0] csb2sq_ready;
  wire [`TKY_MAX_THREADS-1:0] csb_empty;
  wire [`TKY_MAX_THREADS-1:0] csb_free_valid;
  wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_free_idx;

  // SQ views for the violation search and the issue rule
  wire [SQ_DEPTH-1:0] sq_cmt_vec;
  wire [SQ_DEPTH-1:0] sq_order_vec;
  wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec;

  // LQ views
  wire [LQ_DEPTH-1:0] lq_tid_vec;
  wire [LQ_DEPTH*`TKY_ROB_W-1:0] lq_rob_vec;
  wire [LQ_DEPTH-1:0] blocked_vec;
  wire [LQ_DEPTH*LQ_DEPTH-1:0] lq_older_vec;

  // Dependence prediction per dispatched load
  wire [1:0] mdp_ld_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx;
  wire [2*SQ_DEPTH-1:0] mdp_ld_wait_mask;

  // Load-pipe stage exports
  wire [1:0] stg_e2_valid;
  wire [2*`TKY_TID_W-1:0] stg_e2_tid;
  wire [2*`TKY_ROB_W-1:0] stg_e2_rob;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*`TKY_LQ_IDX_W-1:0] stg_e2_lq_idx;
  wire [1:0] stg_e2_high;
  wire [1:0] stg_e3_high;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [2*`TKY_PA_WORD_W-1:0] stg_e2_pa;
  wire [2*`TKY_WORD_BYTES-1:0] stg_e2_mask;
  wire [1:0] stg_e3_valid;
  wire [2*`TKY_TID_W-1:0] stg_e3_tid;
  wire [2*`TKY_ROB_W-1:0] stg_e3_rob;
  wire [2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx;
  wire [2*`TKY_PA_WORD_W-1:0] stg_e3_pa;
  wire [2*`TKY_WORD_BYTES-1:0] stg_e3_mask;
  wire [1:0] stg_e3_fwd;
  wire [2*`TKY_SQ_IDX_W-1:0] stg_e3_fwd_idx;
  wire [1:0] viol_retry;

  // Executed-load writeback
  wire [1:0] wb_exec;
  wire [1:0] wb_split;
  wire [2*`TKY_PA_WORD_W-1:0] wb_pa0;
  wire [2*`TKY_WORD_BYTES-1:0] wb_mask0;
  wire [1:0] wb_fwd0;
  wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx0;
  wire [2*`TKY_PA_WORD_W-1:0] wb_pa1;
  wire [2*`TKY_WORD_BYTES-1:0] wb_mask1;
  wire [1:0] wb_fwd1;
  wire [2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx1;

  // Executed-load record
  wire [LQ_DEPTH-1:0] exec_vec;
  wire [LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0;
  wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask0;
  wire [LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1;
  wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask1;
  wire [LQ_DEPTH-1:0] exec_split;
  wire [LQ_DEPTH-1:0] exec_fwd0;
  wire [LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob0;
  wire [LQ_DEPTH-1:0] exec_fwd1;
  wire [LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob1;

  // Replay candidates and request views
  wire [`TKY_MAX_THREADS-1:0] viol_cand_valid;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob;
  localparam LDLD_PICKS = 5;
  wire [`TKY_MAX_THREADS*LDLD_PICKS-1:0] ldld_pick_valid;
  wire [`TKY_MAX_THREADS*LDLD_PICKS*`TKY_LQ_IDX_W-1:0] ldld_pick_lq_idx;
  wire [`TKY_MAX_THREADS*LDLD_PICKS*`TKY_ROB_W-1:0] ldld_pick_rob;
  wire [`TKY_MAX_THREADS-1:0] addr_cand_valid;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] addr_cand_rob;
  wire [`TKY_MAX_THREADS-1:0] recl_cand_valid;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] recl_cand_rob;

  wire [`TKY_MAX_THREADS*4-1:0] rpl_evt;

  // Predictor training from the violation pick
  wire train_valid;
  wire [`TKY_TID_W-1:0] train_tid;
  wire [`TKY_LQ_IDX_W-1:0] train_lq_idx;
  wire [`TKY_SQ_IDX_W-1:0] train_sq_idx;

  // CSB drain ports
  wire [`TKY_MAX_THREADS-1:0] drain_valid;
  wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] drain_csb_idx;
  wire [`TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] drain_line;
  wire [`TKY_MAX_THREADS*`TKY_LINE_BYTES-1:0] drain_mask;
  wire [`TKY_MAX_THREADS*`TKY_LINE_BITS-1:0] drain_data;
  wire [`TKY_MAX_THREADS-1:0] drain_take;
  wire drain_done_valid;
  wire [`TKY_TID_W-1:0] drain_done_tid;
  wire [`TKY_CSB_IDX_W-1:0] drain_done_csb_idx;
  wire [`TKY_LINE_ADDR_W-1:0] drain_done_line;
  wire drain_retry_valid;
  wire [`TKY_TID_W-1:0] drain_retry_tid;
  wire [`TKY_CSB_IDX_W-1:0] drain_retry_csb_idx;
  wire drain_retry_mshr_valid;
  wire [`TKY_MSHR_IDX_W-1:0] drain_retry_mshr_idx;
  wire drain_error_valid;
  wire [`TKY_TID_W-1:0] drain_error_tid;
  wire [`TKY_CSB_IDX_W-1:0] drain_error_csb_idx;
  wire [`TKY_LINE_ADDR_W-1:0] drain_error_line;

  // Allocator and partitioner
  tky_alloc #(
      .THREADS   (THREADS),
      .LQ_DEPTH  (LQ_DEPTH),
      .SQ_DEPTH  (SQ_DEPTH),
      .MSHR_COUNT(MSHR_COUNT)
  ) u_alloc (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_disp_ld_valid   (s_disp_ld_valid),
      .s_disp_ld_tid     (s_disp_ld_tid),
      .s_disp_ld_rob     (s_disp_ld_rob),
      .s_disp_st_valid   (s_disp_st_valid),
      .s_disp_st_tid     (s_disp_st_tid),
      .s_disp_st_rob     (s_disp_st_rob),
      .s_disp_st_op      (s_disp_st_op),
      .s_disp_ld_lq_idx  (disp_ld_lq_idx),
      .s_disp_st_sq_idx  (disp_st_sq_idx),
      .s_disp_ld_credit  (s_disp_ld_credit),
      .s_disp_st_credit  (s_disp_st_credit),
      .lq_alloc          (lq_alloc),
      .sq_alloc          (sq_alloc),
      .lq_freed          (lq_freed),
      .sq_release        (sq_freed),
      .s_ldcmt_valid     (s_ldcmt_valid),
      .s_ldcmt_lq_idx    (s_ldcmt_lq_idx),
      .lq_tid_vec        (lq_tid_vec),
      .lq_rob_vec        (lq_rob_vec),
      .sq_tid_vec        (sq_tid_vec),
      .sq_rob_vec        (sq_rob_vec),
      .s_stcmt_valid     (s_stcmt_valid),
      .s_stcmt_sq_idx    (s_stcmt_sq_idx),
      .sq_cmt_count_t0   (sq_cmt_count_t0),
      .sq_cmt_count_t1   (sq_cmt_count_t1),
      .s_stcmt_ready     (s_stcmt_ready),
      .s_flush_valid     (s_flush_valid),
      .recl_cand_valid   (recl_cand_valid),
      .recl_cand_rob     (recl_cand_rob),
      .store_cmt_count   (store_cmt_count),
      .mshr_used         (mshr_used),
      .mshr_req_count    (mshr_req_count),
      .mshr_credit       (mshr_credit),
      .mshr_credit_wake  (mshr_credit_wake),
      .mshr_floor_pending(mshr_floor_pending),
      .part_lq_floor     (part_lq_floor),
      .part_lq_cap       (part_lq_cap),
      .part_sq_floor     (part_sq_floor),
      .part_sq_cap       (part_sq_cap),
      .part_mshr_floor   (part_mshr_floor),
      .part_mshr_cap     (part_mshr_cap)
  );

  assign s_disp_ld_lq_idx = disp_ld_lq_idx;

  // Predictor context slots
  wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot;
  wire [`TKY_MAX_THREADS-1:0] ctx_ready;
  wire pflush_valid;
  wire [`TKY_TID_W-1:0] pflush_tid;
  wire [`TKY_CTX_W-1:0] pflush_slot;

  tky_ctx #(
      .THREADS(THREADS)
  ) u_ctx (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctx_priv    (ctx_priv),
      .ctx_sv39    (ctx_sv39),
      .ctx_asid    (ctx_asid),
      .ctx_flush   (ctx_flush),
      .ctx_slot    (ctx_slot),
      .ctx_ready   (ctx_ready),
      .pflush_valid(pflush_valid),
      .pflush_tid  (pflush_tid),
      .pflush_slot (pflush_slot)
  );

  // Load-address predictor
  wire [                1:0] lap_ld_valid;
  wire [                1:0] lap_ld_launch;
  wire [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx;
  wire [    2*`TKY_VA_W-1:0] lap_ld_va;
  wire [                1:0] lap_mis_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] lap_mis_lq_idx;
  wire [    2*`TKY_VA_W-1:0] trn_va;
  wire [                1:0] lch_valid;
  wire [2*`TKY_LQ_IDX_W-1:0] lch_lq_idx;
  wire [   2*`TKY_TID_W-1:0] lch_tid;
  wire [   2*`TKY_ROB_W-1:0] lch_rob;
  wire [    2*`TKY_VA_W-1:0] lch_va;
  wire [  2*`TKY_SIZE_W-1:0] lch_size;
  wire [                1:0] lch_signed;
  wire [                1:0] lch_take;
  wire [       LQ_DEPTH-1:0] vf_done_vec;
  wire [       LQ_DEPTH-1:0] vf_rerun_vec;
  wire [       LQ_DEPTH-1:0] pred_open_vec;
  wire [       LQ_DEPTH-1:0] ord_discard_vec;
  wire [       LQ_DEPTH-1:0] pred_unread_vec;
  wire [                1:0] lap_evt_launch_valid;
  wire [   2*`TKY_TID_W-1:0] lap_evt_launch_tid;
  wire [                1:0] lap_evt_mis_valid;
  wire [   2*`TKY_TID_W-1:0] lap_evt_mis_tid;

  tky_lap #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_lap (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .s_disp_ld_tid  (s_disp_ld_tid),
      .s_disp_ld_rob  (s_disp_ld_rob),
      .s_disp_ld_pc   (s_disp_ld_pc),
      .disp_ld_lq_idx (disp_ld_lq_idx),
      .s_ldis_valid   (s_ldis_valid),
      .s_ldis_lq_idx  (s_ldis_lq_idx),
      .ctx_slot       (ctx_slot),
      .ctx_ready      (ctx_ready),
      .pflush_valid   (pflush_valid),
      .pflush_tid     (pflush_tid),
      .pflush_slot    (pflush_slot),
      .s_ldcmt_valid  (s_ldcmt_valid),
      .s_ldcmt_lq_idx (s_ldcmt_lq_idx),
      .trn_va         (trn_va),
      .s_flush_valid  (s_flush_valid),
      .s_flush_rob    (s_flush_rob),
      .mis_valid      (lap_mis_valid),
      .mis_lq_idx     (lap_mis_lq_idx),
      .lap_ld_valid   (lap_ld_valid),
      .lap_ld_launch  (lap_ld_launch),
      .lap_ld_lq_idx  (lap_ld_lq_idx),
      .lap_ld_va      (lap_ld_va)
  );

  // Predicted launches and their verification
  tky_lq_pred #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_lq_pred (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_disp_ld_valid (s_disp_ld_valid),
      .s_disp_ld_tid   (s_disp_ld_tid),
      .s_disp_ld_rob   (s_disp_ld_rob),
      .s_disp_ld_size  (s_disp_ld_size),
      .s_disp_ld_signed(s_disp_ld_signed),
      .disp_ld_lq_idx  (disp_ld_lq_idx),
      .lap_ld_valid    (lap_ld_valid),
      .lap_ld_launch   (lap_ld_launch),
      .lap_ld_lq_idx   (lap_ld_lq_idx),
      .lap_ld_va       (lap_ld_va),
      .blocked_vec     (blocked_vec),
      .lq_freed        (lq_freed),
      .s_flush_valid   (s_flush_valid),
      .s_flush_rob     (s_flush_rob),
      .lch_valid       (lch_valid),
      .lch_lq_idx      (lch_lq_idx),
      .lch_tid         (lch_tid),
      .lch_rob         (lch_rob),
      .lch_va          (lch_va),
      .lch_size        (lch_size),
      .lch_signed      (lch_signed),
      .lch_take        (lch_take),
      .look_lq_idx     (look_lq_idx),
      .look_verify     (look_verify),
      .rec_valid       (rec_valid),
      .rec_lq_idx      (rec_lq_idx),
      .rec_va          (rec_va),
      .wbp_valid       (wb_valid & wb_pred),
      .wbp_lq_idx      (wb_lq_idx),
      .wbp_sent        (wb_pred_sent),
      .wbp_cause       (wb_cause),
      .wbp_wait        (wb_wait),
      .wbx_valid       (wb_valid & ~wb_pred & wb_exec),
      .wbx_lq_idx      (wb_lq_idx),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_idx   (mshr_fill_idx),
      .mshr_fill_error (mshr_fill_error),
      .fill_hist_valid (fill_hist_valid),
      .fill_hist_idx   (fill_hist_idx),
      .fill_hist_error (fill_hist_error),
      .ord_discard_vec (ord_discard_vec),
      .vf_done_vec     (vf_done_vec),
      .vf_rerun_vec    (vf_rerun_vec),
      .m_ldvf_valid    (m_ldvf_valid),
      .m_ldvf_tid      (m_ldvf_tid),
      .m_ldvf_rob      (m_ldvf_rob),
      .m_ldvf_lq_idx   (m_ldvf_lq_idx),
      .addr_cand_valid (addr_cand_valid),
      .addr_cand_rob   (addr_cand_rob),
      .mis_valid       (lap_mis_valid),
      .mis_lq_idx      (lap_mis_lq_idx),
      .pred_unread_vec (pred_unread_vec),
      .pred_open_vec   (pred_open_vec),
      .evt_launch_valid(lap_evt_launch_valid),
      .evt_launch_tid  (lap_evt_launch_tid),
      .evt_mis_valid   (lap_evt_mis_valid),
      .evt_mis_tid     (lap_evt_mis_tid)
  );

  assign s_disp_st_sq_idx = disp_st_sq_idx;

  // Memory dependence predictor
  wire [1:0] mdp_evt_hold;
  wire [2*`TKY_TID_W-1:0] mdp_evt_hold_tid;

  tky_mdp #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_mdp (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_disp_ld_valid (s_disp_ld_valid),
      .s_disp_ld_tid   (s_disp_ld_tid),
      .s_disp_ld_pc    (s_disp_ld_pc),
      .s_disp_ld_rob   (s_disp_ld_rob),
      .disp_ld_lq_idx  (disp_ld_lq_idx),
      .s_disp_st_valid (s_disp_st_valid),
      .s_disp_st_tid   (s_disp_st_tid),
      .s_disp_st_pc    (s_disp_st_pc),
      .s_disp_st_rob   (s_disp_st_rob),
      .s_disp_st_op    (s_disp_st_op),
      .disp_st_sq_idx  (disp_st_sq_idx),
      .ctx_priv        (ctx_priv),
      .ctx_slot        (ctx_slot),
      .ctx_ready       (ctx_ready),
      .pflush_valid    (pflush_valid),
      .pflush_tid      (pflush_tid),
      .pflush_slot     (pflush_slot),
      .ssbd            (ssbd),
      .clear_interval  (clear_interval),
      .srch_valid      (srch_valid),
      .srch_sq_idx     (aw_sq_idx),
      .sq_release      (sq_freed),
      .lq_freed        (lq_freed),
      .train_valid     (train_valid),
      .train_tid       (train_tid),
      .train_lq_idx    (train_lq_idx),
      .train_sq_idx    (train_sq_idx),
      .wb_valid        (wb_valid & ~wb_pred),
      .wb_lq_idx       (wb_lq_idx),
      .wb_exec         (wb_exec),
      .wb_park         (wb_park),
      .wb_cause        (wb_cause),
      .wb_wait         (wb_wait),
      .wb_fwd0         (wb_fwd0),
      .wb_fwd_idx0     (wb_fwd_idx0),
      .wb_fwd1         (wb_fwd1),
      .wb_fwd_idx1     (wb_fwd_idx1),
      .mdp_ld_valid    (mdp_ld_valid),
      .mdp_ld_lq_idx   (mdp_ld_lq_idx),
      .mdp_ld_wait_mask(mdp_ld_wait_mask),
      .evt_hold        (mdp_evt_hold),
      .evt_hold_tid    (mdp_evt_hold_tid)
  );

  // Load queue
  tky_lq #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_lq (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_disp_ld_valid (s_disp_ld_valid),
      .s_disp_ld_tid   (s_disp_ld_tid),
      .s_disp_ld_rob   (s_disp_ld_rob),
      .s_disp_ld_size  (s_disp_ld_size),
      .s_disp_ld_signed(s_disp_ld_signed),
      .disp_ld_lq_idx  (disp_ld_lq_idx),
      .s_disp_st_valid (s_disp_st_valid),
      .s_disp_st_tid   (s_disp_st_tid),
      .s_disp_st_rob   (s_disp_st_rob),
      .s_disp_st_op    (s_disp_st_op),
      .disp_st_sq_idx  (disp_st_sq_idx),
      .sq_valid_vec    (sq_valid_vec),
      .sq_tid_vec      (sq_tid_vec),
      .sq_blocking_vec (sq_blocking_vec),
      .sq_release      (sq_freed),
      .sq_data_valid   (sq_data_valid),
      .sq_data_idx     (sq_data_idx),
      .look_lq_idx     (look_lq_idx),
      .look_blocked    (look_blocked),
      .look_verify     (look_verify),
      .rec_valid       (rec_valid),
      .rec_lq_idx      (rec_lq_idx),
      .rec_va          (rec_va),
      .rec_park        (rec_park),
      .rec_cause       (rec_cause),
      .rpl_valid       (rpl_valid),
      .rpl_lq_idx      (rpl_lq_idx),
      .rpl_tid         (rpl_tid),
      .rpl_rob         (rpl_rob),
      .rpl_va          (rpl_va),
      .rpl_size        (rpl_size),
      .rpl_signed      (rpl_signed),
      .rpl_prefault    (rpl_prefault),
      .rpl_prefault_va (rpl_prefault_va),
      .rpl_take        (rpl_take),
      .wb_valid        (wb_valid & ~wb_pred),
      .wb_lq_idx       (wb_lq_idx),
      .wb_park         (wb_park),
      .wb_cause        (wb_cause),
      .wb_wait         (wb_wait),
      .wb_high         (wb_high),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_idx   (mshr_fill_idx),
      .mshr_fill_error (mshr_fill_error),
      .mshr_free_any   (mshr_free_any),
      .mshr_credit_wake(mshr_credit_wake),
      .walk_done_valid (walk_done_valid),
      .walk_done_id    (walk_done_id),
      .walk_done_fault (walk_done_fault),
      .walk_free       (walk_free),
      .csb_free_valid  (csb_free_valid),
      .csb_free_idx    (csb_free_idx),
      .s_ldcmt_valid   (s_ldcmt_valid),
      .s_ldcmt_lq_idx  (s_ldcmt_lq_idx),
      .s_flush_valid   (s_flush_valid),
      .mdp_ld_valid    (mdp_ld_valid),
      .mdp_ld_lq_idx   (mdp_ld_lq_idx),
      .mdp_ld_wait_mask(mdp_ld_wait_mask),
      .sq_order_vec    (sq_order_vec),
      .srch_valid      (srch_valid),
      .srch_sq_idx     (aw_sq_idx),
      .s_flush_rob     (s_flush_rob),
      .vf_done_vec     (vf_done_vec),
      .vf_rerun_vec    (vf_rerun_vec),
      .trn_va          (trn_va),
      .lq_freed        (lq_freed),
      .fill_hist_valid (fill_hist_valid),
      .fill_hist_idx   (fill_hist_idx),
      .fill_hist_error (fill_hist_error),
      .tid_vec         (lq_tid_vec),
      .rob_vec         (lq_rob_vec),
      .blocked_vec     (blocked_vec),
      .older_vec       (lq_older_vec)
  );

  // Load-pipe arbiter with the load AGUs
  tky_pipe_arb #(
      .THREADS(THREADS)
  ) u_pipe_arb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_ldis_valid          (s_ldis_valid),
      .s_ldis_ready          (s_ldis_ready),
      .s_ldis_lq_idx         (s_ldis_lq_idx),
      .s_ldis_base           (s_ldis_base),
      .s_ldis_offset         (s_ldis_offset),
      .s_ldis_tid            (s_ldis_tid),
      .s_ldis_rob            (s_ldis_rob),
      .s_ldis_size           (s_ldis_size),
      .s_ldis_signed         (s_ldis_signed),
      .rec_valid             (rec_valid),
      .rec_lq_idx            (rec_lq_idx),
      .rec_va                (rec_va),
      .rec_park              (rec_park),
      .rec_cause             (rec_cause),
      .rpl_valid             (rpl_valid),
      .rpl_lq_idx            (rpl_lq_idx),
      .rpl_tid               (rpl_tid),
      .rpl_rob               (rpl_rob),
      .rpl_va                (rpl_va),
      .rpl_size              (rpl_size),
      .rpl_signed            (rpl_signed),
      .rpl_prefault          (rpl_prefault),
      .rpl_prefault_va       (rpl_prefault_va),
      .rpl_take              (rpl_take),
      .lch_valid             (lch_valid),
      .lch_lq_idx            (lch_lq_idx),
      .lch_tid               (lch_tid),
      .lch_rob               (lch_rob),
      .lch_va                (lch_va),
      .lch_size              (lch_size),
      .lch_signed            (lch_signed),
      .lch_take              (lch_take),
      .ctrl_bank_busy_next   (ctrl_bank_busy_next),
      .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
      .ctrl_set_wr_next_set  (ctrl_set_wr_next_set),
      .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
      .flush_valid           (s_flush_valid),
      .flush_rob             (s_flush_rob),
      .e1_valid              (e1_valid),
      .e1_lq_idx             (e1_lq_idx),
      .e1_tid                (e1_tid),
      .e1_rob                (e1_rob),
      .e1_va                 (e1_va),
      .e1_mask               (e1_mask),
      .e1_split              (e1_split),
      .e1_high               (e1_high),
      .e1_size               (e1_size),
      .e1_signed             (e1_signed),
      .e1_prefault           (e1_prefault),
      .e1_pred               (e1_pred),
      .e1_issue              (e1_issue),
      .e1_port               (e1_port),
      .rd_en                 (ld_rd_en),
      .rd_set                (ld_rd_set),
      .rd_bank               (ld_rd_bank)
  );

  // Search the SQ and the CSB straight from the E1 registers
  // A load with a fault from its replay searches too, because its E2 takes the fault first.
  assign fwd_e1_valid = e1_valid;
  assign fwd_e1_tid = e1_tid;
  assign fwd_e1_rob = e1_rob;
  assign fwd_e1_va = {e1_va[`TKY_VA_W+3+:`TKY_PAGE_OFF_W-3], e1_va[3+:`TKY_PAGE_OFF_W-3]};
  assign fwd_e1_mask = e1_mask;

  // Give the SQ search the low page bits of the load's VA and of its PPN from the DTLB
  assign fwd_e1_vpn = {
    e1_va[`TKY_VA_W+`TKY_PAGE_OFF_W+:`TKY_PAGE_TAG_W], e1_va[`TKY_PAGE_OFF_W+:`TKY_PAGE_TAG_W]
  };
  assign fwd_e1_ppn = {dtlb_ppn[`TKY_PPN_W+:`TKY_PAGE_TAG_W], dtlb_ppn[0+:`TKY_PAGE_TAG_W]};

  // Load pipes
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_ld_pipe
      wire peer_out_valid;
      wire peer_out_park;
      wire [`TKY_FAULT_W-1:0] peer_out_fault;
      wire [`TKY_PARK_W-1:0] peer_out_cause;
      wire [`TKY_SQ_IDX_W-1:0] peer_out_wait;
      wire [`TKY_VA_W-1:0] peer_out_va;
      wire [`TKY_XLEN-1:0] peer_out_word;
      wire [`TKY_PA_WORD_W-1:0] peer_out_pa;
      wire [`TKY_WORD_BYTES-1:0] peer_out_mask;
      wire peer_out_fwd;
      wire [`TKY_SQ_IDX_W-1:0] peer_out_fwd_idx;

      tky_ld_pipe u_ld_pipe (
          .clk              (clk),
          .rst_n            (rst_n),
          .e1_valid         (e1_valid[pipe]),
          .e1_lq_idx        (e1_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .e1_tid           (e1_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .e1_rob           (e1_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W]),
          .e1_va            (e1_va[pipe*`TKY_VA_W+:`TKY_VA_W]),
          .e1_mask          (e1_mask[pipe*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .e1_split         (e1_split[pipe]),
          .e1_high          (e1_high[pipe]),
          .e1_size          (e1_size[pipe*`TKY_SIZE_W+:`TKY_SIZE_W]),
          .e1_signed        (e1_signed[pipe]),
          .e1_prefault      (e1_prefault[pipe*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .e1_pred          (e1_pred[pipe]),
          .e1_issue         (e1_issue[pipe]),
          .e1_port          (e1_port[pipe]),
          .issue_blocked    (look_blocked),
          .issue_verify     (look_verify),
          .flush_valid      (s_flush_valid),
          .flush_rob        (s_flush_rob),
          .m_ldwk_valid     (m_ldwk_valid[pipe]),
          .m_ldwk_tid       (m_ldwk_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .m_ldwk_rob       (m_ldwk_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W]),
          .dtlb_valid       (dtlb_valid[pipe]),
          .dtlb_tid         (dtlb_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .dtlb_va          (dtlb_va[pipe*`TKY_VA_W+:`TKY_VA_W]),
          .dtlb_hit         (dtlb_hit[pipe]),
          .dtlb_ppn         (dtlb_ppn[pipe*`TKY_PPN_W+:`TKY_PPN_W]),
          .dtlb_miss        (dtlb_miss[pipe]),
          .dtlb_fault       (dtlb_fault[pipe*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .tag_rd_tags      (ld_tag_rd_tags[pipe*`TKY_ROW_TAG_BITS+:`TKY_ROW_TAG_BITS]),
          .data_rd_row      (ld_data_rd_data[pipe*`TKY_LINE_BITS+:`TKY_LINE_BITS]),
          .mesi_rd_set      (ld_mesi_set[pipe*`TKY_SET_W+:`TKY_SET_W]),
          .mesi_rd_state    (ld_mesi_state[pipe*`TKY_WAYS*`TKY_MESI_W+:`TKY_WAYS*`TKY_MESI_W]),
          .sq_fwd_cand      (sq_fwd_cand[pipe]),
          .sq_fwd_ppn       (sq_fwd_ppn[pipe*`TKY_PPN_W+:`TKY_PPN_W]),
          .sq_fwd_covers    (sq_fwd_covers[pipe]),
          .sq_fwd_has_data  (sq_fwd_has_data[pipe]),
          .sq_fwd_data      (sq_fwd_data[pipe*`TKY_XLEN+:`TKY_XLEN]),
          .sq_fwd_idx       (sq_fwd_idx[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .sq_fwd_alias     (sq_fwd_alias[pipe]),
          .sq_fwd_alias_idx (sq_fwd_alias_idx[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .csb_fwd_cand     (csb_fwd_cand[pipe*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .csb_fwd_ppn      (csb_fwd_ppn[pipe*CSB_PPN_BITS+:CSB_PPN_BITS]),
          .csb_fwd_covers   (csb_fwd_covers[pipe*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .csb_fwd_data     (csb_fwd_data[pipe*CSB_DATA_BITS+:CSB_DATA_BITS]),
          .csb_fwd_idx      (csb_fwd_idx[pipe*CSB_IDX_BITS+:CSB_IDX_BITS]),
          .miss_valid       (miss_valid[pipe]),
          .miss_tid         (miss_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .miss_lq_idx      (miss_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .miss_line        (miss_line[pipe*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .miss_set         (miss_set[pipe*`TKY_SET_W+:`TKY_SET_W]),
          .miss_kill        (miss_kill[pipe]),
          .miss_rsp_kind    (miss_rsp_kind[pipe*`TKY_MISS_RSP_W+:`TKY_MISS_RSP_W]),
          .miss_rsp_idx     (miss_rsp_idx[pipe*`TKY_MSHR_IDX_W+:`TKY_MSHR_IDX_W]),
          .hit_valid        (hit_valid[pipe]),
          .hit_tid          (hit_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .hit_line         (hit_line[pipe*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .walk_req_valid   (walk_req_valid[pipe]),
          .walk_req_tid     (walk_req_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .walk_req_vpn     (walk_req_vpn[pipe*`TKY_VPN_W+:`TKY_VPN_W]),
          .walk_req_asid    (walk_req_asid[pipe*`TKY_ASID_W+:`TKY_ASID_W]),
          .walk_rsp_accepted(walk_rsp_accepted[pipe]),
          .walk_rsp_full    (walk_rsp_full[pipe]),
          .walk_rsp_id      (walk_rsp_id[pipe*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]),
          .ctx_asid         (ctx_asid),
          .plru_valid       (ld_plru_valid[pipe]),
          .plru_set         (ld_plru_set[pipe*`TKY_SET_W+:`TKY_SET_W]),
          .plru_way         (ld_plru_way[pipe*`TKY_WAY_W+:`TKY_WAY_W]),
          .peer_out_valid   (peer_out_valid),
          .peer_out_park    (peer_out_park),
          .peer_out_fault   (peer_out_fault),
          .peer_out_cause   (peer_out_cause),
          .peer_out_wait    (peer_out_wait),
          .peer_out_va      (peer_out_va),
          .peer_out_word    (peer_out_word),
          .peer_out_pa      (peer_out_pa),
          .peer_out_mask    (peer_out_mask),
          .peer_out_fwd     (peer_out_fwd),
          .peer_out_fwd_idx (peer_out_fwd_idx),
          .peer_in_valid    (pipe == 0 ? peer_valid : 1'b0),
          .peer_in_park     (pipe == 0 ? peer_park : 1'b0),
          .peer_in_fault    (pipe == 0 ? peer_fault : {`TKY_FAULT_W{1'b0}}),
          .peer_in_cause    (pipe == 0 ? peer_cause : {`TKY_PARK_W{1'b0}}),
          .peer_in_wait     (pipe == 0 ? peer_wait : {`TKY_SQ_IDX_W{1'b0}}),
          .peer_in_va       (pipe == 0 ? peer_va : {`TKY_VA_W{1'b0}}),
          .peer_in_word     (pipe == 0 ? peer_word : {`TKY_XLEN{1'b0}}),
          .peer_in_pa       (pipe == 0 ? peer_pa : {`TKY_PA_WORD_W{1'b0}}),
          .peer_in_mask     (pipe == 0 ? peer_mask : {`TKY_WORD_BYTES{1'b0}}),
          .peer_in_fwd      (pipe == 0 ? peer_fwd : 1'b0),
          .peer_in_fwd_idx  (pipe == 0 ? peer_fwd_idx : {`TKY_SQ_IDX_W{1'b0}}),
          .peer_in_retry    (pipe == 0 ? viol_retry[1] : 1'b0),
          .viol_retry       (viol_retry[pipe]),
          .stg_e2_valid     (stg_e2_valid[pipe]),
          .stg_e2_tid       (stg_e2_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .stg_e2_rob       (stg_e2_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W]),
          .stg_e2_lq_idx    (stg_e2_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .stg_e2_pa        (stg_e2_pa[pipe*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]),
          .stg_e2_mask      (stg_e2_mask[pipe*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .stg_e2_high      (stg_e2_high[pipe]),
          .stg_e3_valid     (stg_e3_valid[pipe]),
          .stg_e3_tid       (stg_e3_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .stg_e3_rob       (stg_e3_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W]),
          .stg_e3_lq_idx    (stg_e3_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .stg_e3_pa        (stg_e3_pa[pipe*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]),
          .stg_e3_mask      (stg_e3_mask[pipe*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .stg_e3_high      (stg_e3_high[pipe]),
          .stg_e3_fwd       (stg_e3_fwd[pipe]),
          .stg_e3_fwd_idx   (stg_e3_fwd_idx[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .wb_valid         (wb_valid[pipe]),
          .wb_lq_idx        (wb_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .wb_park          (wb_park[pipe]),
          .wb_cause         (wb_cause[pipe*`TKY_PARK_W+:`TKY_PARK_W]),
          .wb_wait          (wb_wait[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .wb_high          (wb_high[pipe]),
          .wb_exec          (wb_exec[pipe]),
          .wb_split         (wb_split[pipe]),
          .wb_pa0           (wb_pa0[pipe*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]),
          .wb_mask0         (wb_mask0[pipe*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .wb_fwd0          (wb_fwd0[pipe]),
          .wb_fwd_idx0      (wb_fwd_idx0[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .wb_pa1           (wb_pa1[pipe*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]),
          .wb_mask1         (wb_mask1[pipe*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .wb_fwd1          (wb_fwd1[pipe]),
          .wb_fwd_idx1      (wb_fwd_idx1[pipe*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .wb_pred          (wb_pred[pipe]),
          .wb_pred_sent     (wb_pred_sent[pipe]),
          .evt_tid          (ld_evt_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .evt_done         (ld_evt_done[pipe]),
          .evt_miss         (ld_evt_miss[pipe]),
          .evt_fwd          (ld_evt_fwd[pipe]),
          .m_ldcan_valid    (m_ldcan_valid[pipe]),
          .m_ldres_valid    (m_ldres_valid[pipe]),
          .m_ldres_tid      (m_ldres_tid[pipe*`TKY_TID_W+:`TKY_TID_W]),
          .m_ldres_rob      (m_ldres_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W]),
          .m_ldres_lq_idx   (m_ldres_lq_idx[pipe*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]),
          .m_ldres_fault    (m_ldres_fault[pipe*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .m_ldres_data     (m_ldres_data[pipe*`TKY_XLEN+:`TKY_XLEN]),
          .m_ldres_pred     (m_ldres_pred[pipe])
      );
    end
  endgenerate

  // Split-load hand-over from pipe 1
  assign peer_valid = g_ld_pipe[1].peer_out_valid;
  assign peer_park  = g_ld_pipe[1].peer_out_park;
  assign peer_fault = g_ld_pipe[1].peer_out_fault;
  assign peer_cause = g_ld_pipe[1].peer_out_cause;
  assign peer_wait  = g_ld_pipe[1].peer_out_wait;
  assign peer_va    = g_ld_pipe[1].peer_out_va;
  assign peer_word  = g_ld_pipe[1].peer_out_word;
  assign peer_pa    = g_ld_pipe[1].peer_out_pa;
  assign peer_mask  = g_ld_pipe[1].peer_out_mask;
  assign peer_fwd   = g_ld_pipe[1].peer_out_fwd;
  assign peer_fwd_idx = g_ld_pipe[1].peer_out_fwd_idx;

  // Executed-load record
  tky_lq_exec #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_lq_exec (
      .clk           (clk),
      .rst_n         (rst_n),
      .wb_valid      (wb_valid),
      .wb_lq_idx     (wb_lq_idx),
      .wb_exec       (wb_exec),
      .wb_split      (wb_split),
      .wb_pa0        (wb_pa0),
      .wb_mask0      (wb_mask0),
      .wb_fwd0       (wb_fwd0),
      .wb_fwd_idx0   (wb_fwd_idx0),
      .wb_pa1        (wb_pa1),
      .wb_mask1      (wb_mask1),
      .wb_fwd1       (wb_fwd1),
      .wb_fwd_idx1   (wb_fwd_idx1),
      .sq_cmt_vec    (sq_cmt_vec),
      .sq_rob_vec    (sq_rob_vec),
      .sq_release    (sq_freed),
      .s_stcmt_valid (s_stcmt_valid),
      .s_stcmt_sq_idx(s_stcmt_sq_idx),
      .lq_freed      (lq_freed),
      .exec_vec      (exec_vec),
      .exec_pa0      (exec_pa0),
      .exec_mask0    (exec_mask0),
      .exec_pa1      (exec_pa1),
      .exec_mask1    (exec_mask1),
      .exec_split    (exec_split),
      .exec_fwd0     (exec_fwd0),
      .exec_fwd_rob0 (exec_fwd_rob0),
      .exec_fwd1     (exec_fwd1),
      .exec_fwd_rob1 (exec_fwd_rob1)
  );

  // Violation search
  tky_lq_viol #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_lq_viol (
      .clk            (clk),
      .rst_n          (rst_n),
      .srch_valid     (srch_valid),
      .srch_tid       (srch_tid),
      .srch_rob       (srch_rob),
      .srch_sq_idx    (aw_sq_idx),
      .srch_pa0       (srch_pa0),
      .srch_mask0     (srch_mask0),
      .srch_pa1       (srch_pa1),
      .srch_mask1     (srch_mask1),
      .srch_two_words (srch_two_words),
      .tid_vec        (lq_tid_vec),
      .rob_vec        (lq_rob_vec),
      .older_vec      (lq_older_vec),
      .exec_vec       (exec_vec),
      .exec_pa0       (exec_pa0),
      .exec_mask0     (exec_mask0),
      .exec_pa1       (exec_pa1),
      .exec_mask1     (exec_mask1),
      .exec_split     (exec_split),
      .exec_fwd0      (exec_fwd0),
      .exec_fwd_rob0  (exec_fwd_rob0),
      .exec_fwd1      (exec_fwd1),
      .exec_fwd_rob1  (exec_fwd_rob1),
      .wb_valid       (wb_valid),
      .wb_lq_idx      (wb_lq_idx),
      .wb_exec        (wb_exec),
      .lq_freed       (lq_freed),
      .s_flush_valid  (s_flush_valid),
      .s_flush_rob    (s_flush_rob),
      .stg_e2_valid   (stg_e2_valid),
      .stg_e2_tid     (stg_e2_tid),
      .stg_e2_rob     (stg_e2_rob),
      .stg_e2_pa      (stg_e2_pa),
      .stg_e2_mask    (stg_e2_mask),
      .stg_e3_valid   (stg_e3_valid),
      .stg_e3_tid     (stg_e3_tid),
      .stg_e3_rob     (stg_e3_rob),
      .stg_e3_lq_idx  (stg_e3_lq_idx),
      .stg_e3_pa      (stg_e3_pa),
      .stg_e3_mask    (stg_e3_mask),
      .stg_e3_fwd     (stg_e3_fwd),
      .stg_e3_fwd_idx (stg_e3_fwd_idx),
      .sq_cmt_vec     (sq_cmt_vec),
      .sq_rob_vec     (sq_rob_vec),
      .e3_retry       (viol_retry),
      .viol_cand_valid(viol_cand_valid),
      .viol_cand_rob  (viol_cand_rob),
      .train_valid    (train_valid),
      .train_tid      (train_tid),
      .train_lq_idx   (train_lq_idx),
      .train_sq_idx   (train_sq_idx)
  );

  // Load-load ordering search
  tky_lq_order #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (LDLD_PICKS)
  ) u_lq_order (
      .clk              (clk),
      .rst_n            (rst_n),
      .ldord_valid      (ldord_valid),
      .ldord_line       (ldord_line),
      .dwr_valid        (drain_done_valid),
      .dwr_tid          (drain_done_tid),
      .dwr_line         (drain_done_line),
      .xwr_valid        (xwr_valid),
      .xwr_tid          (xwr_tid),
      .xwr_line         (xwr_line),
      .lq_alloc         (lq_alloc),
      .lq_freed         (lq_freed),
      .tid_vec          (lq_tid_vec),
      .rob_vec          (lq_rob_vec),
      .older_mat        (lq_older_vec),
      .exec_vec         (exec_vec),
      .exec_pa0         (exec_pa0),
      .exec_pa1         (exec_pa1),
      .exec_split       (exec_split),
      .stg_e2_valid     (stg_e2_valid),
      .stg_e2_lq_idx    (stg_e2_lq_idx),
      .stg_e2_pa        (stg_e2_pa),
      .stg_e3_valid     (stg_e3_valid),
      .stg_e3_lq_idx    (stg_e3_lq_idx),
      .stg_e3_pa        (stg_e3_pa),
      .pred_unread_vec  (pred_unread_vec),
      .pred_open_vec    (pred_open_vec),
      .sq_atomic_pending(sq_atomic_pending),
      .sq_atomic_rob    (sq_atomic_rob),
      .ldld_pick_valid  (ldld_pick_valid),
      .ldld_pick_lq_idx (ldld_pick_lq_idx),
      .ldld_pick_rob    (ldld_pick_rob),
      .discard_vec      (ord_discard_vec)
  );


  // Replay request port
  tky_rpl #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (LDLD_PICKS)
  ) u_rpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .viol_cand_valid (viol_cand_valid),
      .viol_cand_rob   (viol_cand_rob),
      .addr_cand_valid (addr_cand_valid),
      .addr_cand_rob   (addr_cand_rob),
      .recl_cand_valid (recl_cand_valid),
      .recl_cand_rob   (recl_cand_rob),
      .ldld_pick_valid (ldld_pick_valid),
      .ldld_pick_lq_idx(ldld_pick_lq_idx),
      .ldld_pick_rob   (ldld_pick_rob),
      .s_ldcmt_valid   (s_ldcmt_valid),
      .s_ldcmt_lq_idx  (s_ldcmt_lq_idx),
      .lq_freed        (lq_freed),
      .s_flush_valid   (s_flush_valid),
      .s_flush_rob     (s_flush_rob),
      .m_rpl_valid     (m_rpl_valid),
      .m_rpl_rob       (m_rpl_rob),
      .m_rpl_cause     (m_rpl_cause),
      .rpl_evt         (rpl_evt)
  );

  // DTLB
  assign dtlb_store[1:0] = 2'b00;

  tky_dtlb #(
      .THREADS(THREADS)
  ) u_dtlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .lookup_valid     (dtlb_valid),
      .lookup_tid       (dtlb_tid),
      .lookup_va        (dtlb_va),
      .lookup_store     (dtlb_store),
      .lookup_hit       (dtlb_hit),
      .lookup_ppn       (dtlb_ppn),
      .lookup_miss      (dtlb_miss),
      .lookup_fault     (dtlb_fault),
      .ctx_priv         (ctx_priv),
      .ctx_sv39         (ctx_sv39),
      .ctx_asid         (ctx_asid),
      .ctx_sum          (ctx_sum),
      .ctx_mxr          (ctx_mxr),
      .fill_valid       (tlb_fill_valid),
      .fill_tid         (tlb_fill_tid),
      .fill_vpn         (tlb_fill_vpn),
      .fill_asid        (tlb_fill_asid),
      .fill_ppn         (tlb_fill_ppn),
      .fill_size        (tlb_fill_size),
      .fill_perm        (tlb_fill_perm),
      .sfence_valid     (s_sfence_valid & s_sfence_ready),
      .sfence_tid       (s_sfence_tid),
      .sfence_va_valid  (s_sfence_va_valid),
      .sfence_vpn       (s_sfence_va[`TKY_SV39_W-1:`TKY_PAGE_OFF_W]),
      .sfence_asid_valid(s_sfence_asid_valid),
      .sfence_asid      (s_sfence_asid)
  );

  // TLB miss unit and walker port
  assign walk_req_write[1:0] = 2'b00;

  tky_tlb_miss #(
      .THREADS(THREADS)
  ) u_tlb_miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .miss_valid       (walk_req_valid),
      .miss_tid         (walk_req_tid),
      .miss_vpn         (walk_req_vpn),
      .miss_asid        (walk_req_asid),
      .miss_write       (walk_req_write),
      .miss_rsp_accepted(walk_rsp_accepted),
      .miss_rsp_full    (walk_rsp_full),
      .miss_rsp_walk_id (walk_rsp_id),
      .m_tlb_req_valid  (m_tlb_req_valid),
      .m_tlb_req_ready  (m_tlb_req_ready),
      .m_tlb_req_id     (m_tlb_req_id),
      .m_tlb_req_tid    (m_tlb_req_tid),
      .m_tlb_req_vpn    (m_tlb_req_vpn),
      .m_tlb_req_asid   (m_tlb_req_asid),
      .m_tlb_req_write  (m_tlb_req_write),
      .s_tlb_rsp_valid  (s_tlb_rsp_valid),
      .s_tlb_rsp_ready  (s_tlb_rsp_ready),
      .s_tlb_rsp_id     (s_tlb_rsp_id),
      .s_tlb_rsp_fault  (s_tlb_rsp_fault),
      .s_tlb_rsp_ppn    (s_tlb_rsp_ppn),
      .s_tlb_rsp_size   (s_tlb_rsp_size),
      .s_tlb_rsp_perm   (s_tlb_rsp_perm),
      .s_sfence_valid   (s_sfence_valid),
      .s_sfence_ready   (s_sfence_ready),
      .s_sfence_tid     (s_sfence_tid),
      .fill_valid       (tlb_fill_valid),
      .fill_tid         (tlb_fill_tid),
      .fill_vpn         (tlb_fill_vpn),
      .fill_asid        (tlb_fill_asid),
      .fill_ppn         (tlb_fill_ppn),
      .fill_size        (tlb_fill_size),
      .fill_perm        (tlb_fill_perm),
      .walk_done_valid  (walk_done_valid),
      .walk_done_id     (walk_done_id),
      .walk_done_fault  (walk_done_fault),
      .walk_free        (walk_free),
      .evt_walk         (evt_walk)
  );

  // Store pipe
  tky_st_pipe #(
      .THREADS(THREADS)
  ) u_st_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_sta_valid      (s_sta_valid),
      .s_sta_ready      (s_sta_ready),
      .s_sta_sq_idx     (s_sta_sq_idx),
      .s_sta_base       (s_sta_base),
      .s_sta_offset     (s_sta_offset),
      .s_flush_valid    (s_flush_valid),
      .s_flush_rob      (s_flush_rob),
      .ctx_asid         (ctx_asid),
      .look_sq_idx      (st_look_sq_idx),
      .look_tid         (st_look_tid),
      .look_rob         (st_look_rob),
      .look_size        (st_look_size),
      .look_op          (st_look_op),
      .rpl_valid        (st_rpl_valid),
      .rpl_sq_idx       (st_rpl_sq_idx),
      .rpl_tid          (st_rpl_tid),
      .rpl_rob          (st_rpl_rob),
      .rpl_size         (st_rpl_size),
      .rpl_op           (st_rpl_op),
      .rpl_va           (st_rpl_va),
      .rpl_prefault     (st_rpl_prefault),
      .rpl_prefault_high(st_rpl_prefault_high),
      .rpl_take         (st_rpl_take),
      .tlb_valid        (dtlb_valid[2]),
      .tlb_tid          (dtlb_tid[2*`TKY_TID_W+:`TKY_TID_W]),
      .tlb_va           (dtlb_va[2*`TKY_VA_W+:`TKY_VA_W]),
      .tlb_store        (dtlb_store[2]),
      .tlb_hit          (dtlb_hit[2]),
      .tlb_ppn          (dtlb_ppn[2*`TKY_PPN_W+:`TKY_PPN_W]),
      .tlb_miss         (dtlb_miss[2]),
      .tlb_fault        (dtlb_fault[2*`TKY_FAULT_W+:`TKY_FAULT_W]),
      .miss_valid       (walk_req_valid[2]),
      .miss_tid         (walk_req_tid[2*`TKY_TID_W+:`TKY_TID_W]),
      .miss_vpn         (walk_req_vpn[2*`TKY_VPN_W+:`TKY_VPN_W]),
      .miss_asid        (walk_req_asid[2*`TKY_ASID_W+:`TKY_ASID_W]),
      .miss_write       (walk_req_write[2]),
      .miss_rsp_accepted(walk_rsp_accepted[2]),
      .miss_rsp_walk_id (walk_rsp_id[2*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]),
      .walk_done_valid  (walk_done_valid),
      .walk_done_id     (walk_done_id),
      .walk_done_fault  (walk_done_fault),
      .walk_free        (walk_free),
      .aw_valid         (aw_valid),
      .aw_sq_idx        (aw_sq_idx),
      .aw_va            (aw_va),
      .aw_ppn0          (aw_ppn0),
      .aw_ppn1          (aw_ppn1),
      .aw_mask0         (aw_mask0),
      .aw_mask1         (aw_mask1),
      .aw_two_words     (aw_two_words),
      .aw_fault         (aw_fault),
      .aw_miss          (aw_miss),
      .aw_miss_high     (aw_miss_high),
      .ww_valid         (ww_valid),
      .ww_sq_idx        (ww_sq_idx),
      .ww_full          (ww_full),
      .ww_done          (ww_done),
      .ww_walk_id       (ww_walk_id),
      .ww_fault         (ww_fault),
      .srch_valid       (srch_valid),
      .srch_tid         (srch_tid),
      .srch_rob         (srch_rob),
      .srch_pa0         (srch_pa0),
      .srch_mask0       (srch_mask0),
      .srch_pa1         (srch_pa1),
      .srch_mask1       (srch_mask1),
      .srch_two_words   (srch_two_words)
  );

  // Store queue
  tky_sq #(
      .THREADS (THREADS),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_sq (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_disp_st_valid  (s_disp_st_valid),
      .s_disp_st_tid    (s_disp_st_tid),
      .s_disp_st_rob    (s_disp_st_rob),
      .s_disp_st_size   (s_disp_st_size),
      .s_disp_st_op     (s_disp_st_op),
      .s_disp_st_amo    (s_disp_st_amo),
      .disp_sq_idx      (disp_st_sq_idx),
      .look_sq_idx      (st_look_sq_idx),
      .look_tid         (st_look_tid),
      .look_rob         (st_look_rob),
      .look_size        (st_look_size),
      .look_op          (st_look_op),
      .rpl_valid        (st_rpl_valid),
      .rpl_sq_idx       (st_rpl_sq_idx),
      .rpl_tid          (st_rpl_tid),
      .rpl_rob          (st_rpl_rob),
      .rpl_size         (st_rpl_size),
      .rpl_op           (st_rpl_op),
      .rpl_va           (st_rpl_va),
      .rpl_prefault     (st_rpl_prefault),
      .rpl_prefault_high(st_rpl_prefault_high),
      .rpl_take         (st_rpl_take),
      .aw_valid         (aw_valid),
      .aw_sq_idx        (aw_sq_idx),
      .aw_va            (aw_va),
      .aw_ppn0          (aw_ppn0),
      .aw_ppn1          (aw_ppn1),
      .aw_mask0         (aw_mask0),
      .aw_mask1         (aw_mask1),
      .aw_two_words     (aw_two_words),
      .aw_fault         (aw_fault),
      .aw_miss          (aw_miss),
      .aw_miss_high     (aw_miss_high),
      .ww_valid         (ww_valid),
      .ww_sq_idx        (ww_sq_idx),
      .ww_full          (ww_full),
      .ww_done          (ww_done),
      .ww_walk_id       (ww_walk_id),
      .ww_fault         (ww_fault),
      .walk_done_valid  (walk_done_valid),
      .walk_done_id     (walk_done_id),
      .walk_done_fault  (walk_done_fault),
      .walk_free        (walk_free),
      .s_std_valid      (s_std_valid),
      .s_std_ready      (s_std_ready),
      .s_std_sq_idx     (s_std_sq_idx),
      .s_std_data       (s_std_data),
      .s_stcmt_valid    (s_stcmt_valid),
      .s_stcmt_sq_idx   (s_stcmt_sq_idx),
      .s_flush_valid    (s_flush_valid),
      .s_flush_rob      (s_flush_rob),
      .m_stc_valid      (m_stc_valid),
      .m_stc_tid        (m_stc_tid),
      .m_stc_rob        (m_stc_rob),
      .m_stc_sq_idx     (m_stc_sq_idx),
      .m_stc_fault      (m_stc_fault),
      .m_stc_data       (m_stc_data),
      .m_amo_valid      (amo_req_valid),
      .m_amo_ready      (amo_req_ready),
      .m_amo_op         (amo_req_op),
      .m_amo_func       (amo_req_func),
      .m_amo_dword      (amo_req_dword),
      .m_amo_pa         (amo_req_pa),
      .m_amo_data       (amo_req_data),
      .s_amo_valid      (amo_rsp_valid),
      .s_amo_tid        (amo_rsp_tid),
      .s_amo_error      (amo_rsp_error),
      .s_amo_data       (amo_rsp_data),
      .sq_atomic_pending(sq_atomic_pending),
      .sq_atomic_rob    (sq_atomic_rob),
      .sq_valid_vec     (sq_valid_vec),
      .sq_tid_vec       (sq_tid_vec),
      .sq_blocking_vec  (sq_blocking_vec),
      .sq_freed         (sq_freed),
      .sq_cmt_vec       (sq_cmt_vec),
      .sq_order_vec     (sq_order_vec),
      .sq_rob_vec       (sq_rob_vec),
      .sq_data_valid    (sq_data_valid),
      .sq_data_idx      (sq_data_idx),
      .sq_cmt_count_t0  (sq_cmt_count_t0),
      .sq_cmt_count_t1  (sq_cmt_count_t1),
      .fwd_e1_valid     (fwd_e1_valid),
      .fwd_e1_tid       (fwd_e1_tid),
      .fwd_e1_rob       (fwd_e1_rob),
      .fwd_e1_va        (fwd_e1_va),
      .fwd_e1_mask      (fwd_e1_mask),
      .fwd_e1_vpn       (fwd_e1_vpn),
      .fwd_e1_ppn       (fwd_e1_ppn),
      .fwd_cand         (sq_fwd_cand),
      .fwd_ppn          (sq_fwd_ppn),
      .fwd_covers       (sq_fwd_covers),
      .fwd_data_valid   (sq_fwd_has_data),
      .fwd_data         (sq_fwd_data),
      .fwd_sq_idx       (sq_fwd_idx),
      .fwd_alias        (sq_fwd_alias),
      .fwd_alias_idx    (sq_fwd_alias_idx),
      .sq2csb_valid     (sq2csb_valid),
      .sq2csb_line      (sq2csb_line),
      .sq2csb_word      (sq2csb_word),
      .sq2csb_mask      (sq2csb_mask),
      .sq2csb_data      (sq2csb_data),
      .csb2sq_ready     (csb2sq_ready),
      .csb_empty        (csb_empty)
  );

  // Committed store buffer
  tky_csb #(
      .THREADS(THREADS)
  ) u_csb (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .sq2csb_valid          (sq2csb_valid),
      .sq2csb_line           (sq2csb_line),
      .sq2csb_word           (sq2csb_word),
      .sq2csb_mask           (sq2csb_mask),
      .sq2csb_data           (sq2csb_data),
      .csb2sq_ready          (csb2sq_ready),
      .fwd_e1_valid          (fwd_e1_valid),
      .fwd_e1_tid            (fwd_e1_tid),
      .fwd_e1_va             (fwd_e1_va),
      .fwd_e1_mask           (fwd_e1_mask),
      .fwd_cand              (csb_fwd_cand),
      .fwd_ppn               (csb_fwd_ppn),
      .fwd_covers            (csb_fwd_covers),
      .fwd_data              (csb_fwd_data),
      .fwd_csb_idx           (csb_fwd_idx),
      .drain_valid           (drain_valid),
      .drain_csb_idx         (drain_csb_idx),
      .drain_line            (drain_line),
      .drain_mask            (drain_mask),
      .drain_data            (drain_data),
      .drain_take            (drain_take),
      .drain_done_valid      (drain_done_valid),
      .drain_done_tid        (drain_done_tid),
      .drain_done_csb_idx    (drain_done_csb_idx),
      .drain_retry_valid     (drain_retry_valid),
      .drain_retry_tid       (drain_retry_tid),
      .drain_retry_csb_idx   (drain_retry_csb_idx),
      .drain_retry_mshr_valid(drain_retry_mshr_valid),
      .drain_retry_mshr_idx  (drain_retry_mshr_idx),
      .drain_error_valid     (drain_error_valid),
      .drain_error_tid       (drain_error_tid),
      .drain_error_csb_idx   (drain_error_csb_idx),
      .mshr_fill_valid       (mshr_fill_valid),
      .mshr_fill_idx         (mshr_fill_idx),
      .mshr_fill_error       (mshr_fill_error),
      .csb_free_valid        (csb_free_valid),
      .csb_free_idx          (csb_free_idx),
      .csb_empty             (csb_empty)
  );

  // Leave out issues that the LQ holds in E1, because they read nothing and enter again later
  reg [1:0] early_held;

  always @* begin : find_held_issues
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      early_held[p] = e1_issue[p] & (look_blocked[e1_port[p]] | look_verify[e1_port[p]]);
    end
  end

  // Count loads that entered a pipe while an older store address of their thread was unknown
  reg [1:0] early_load;

  always @* begin : find_early_loads
    integer p;
    integer s;
    reg [`TKY_ROB_W-1:0] distance;

    for (p = 0; p < 2; p = p + 1) begin
      early_load[p] = 1'b0;
      for (s = 0; s < SQ_DEPTH; s = s + 1) begin
        distance = sq_rob_vec[s*`TKY_ROB_W+:`TKY_ROB_W] - e1_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
        if (sq_valid_vec[s] && sq_blocking_vec[s] && !sq_order_vec[s] && !sq_cmt_vec[s] &&
            (sq_tid_vec[s] == e1_tid[p]) &&
            (distance >= {1'b1, {(`TKY_ROB_W - 1) {1'b0}}}))
          early_load[p] = 1'b1;
      end
      early_load[p] = early_load[p] && e1_valid[p] && !e1_high[p] && !early_held[p];
    end
  end

  // Count a load's first miss only, so that a split load or a load run again counts once. The
  // result's LQ index register is loaded in every cycle, in step with the miss pulse.
  reg [LQ_DEPTH-1:0] miss_seen_reg;
  reg [LQ_DEPTH-1:0] miss_seen_next;
  reg [         1:0] first_miss;

  always @* begin : find_first_misses
    integer p;
    integer i;
    reg [`TKY_LQ_IDX_W-1:0] index;

    miss_seen_next = miss_seen_reg & ~lq_alloc;
    for (p = 0; p < 2; p = p + 1) begin
      index = m_ldres_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      first_miss[p] = ld_evt_miss[p];
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (index == i[`TKY_LQ_IDX_W-1:0]) begin
          if (miss_seen_reg[i]) first_miss[p] = 1'b0;
          if (ld_evt_miss[p]) miss_seen_next[i] = 1'b1;
        end
      end
    end
    if (ld_evt_miss[0] && (m_ldres_lq_idx[0+:`TKY_LQ_IDX_W] ==
                           m_ldres_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]))
      first_miss[1] = 1'b0;
  end

  always @(posedge clk) begin : update_miss_seen
    if (!rst_n) miss_seen_reg <= {LQ_DEPTH{1'b0}};
    else miss_seen_reg <= miss_seen_next;
  end

  // Count load results with data and predicted loads completed after their address matched
  function automatic [`TKY_EVT_COUNT_W-1:0] load_done_count;
    input thread;
    begin
      load_done_count = {1'b0, pair_count(ld_evt_done, ld_evt_tid, thread)} +
          {1'b0, pair_count(m_ldvf_valid, m_ldvf_tid, thread)};
    end
  endfunction

  wire snoop_taken = s_l2_snp_valid && s_l2_snp_ready;

  // Count AMOs and failed SCs, at most one of each per thread and cycle
  wire [`TKY_MAX_THREADS*2-1:0] amo_count = {1'b0, evt_amo[1], 1'b0, evt_amo[0]};
  wire [`TKY_MAX_THREADS*2-1:0] sc_fail_count = {1'b0, evt_sc_fail[1], 1'b0, evt_sc_fail[0]};

  // Widen a count of up to three to the event field
  function automatic [`TKY_EVT_COUNT_W-1:0] widen;
    input [1:0] count;
    begin
      widen = {{(`TKY_EVT_COUNT_W - 2) {1'b0}}, count};
    end
  endfunction

  function automatic [`TKY_CNT_EVENTS*`TKY_EVT_COUNT_W-1:0] thread_events;
    input thread;
    reg [1:0] thread_id;
    begin
      thread_id = {1'b0, thread};
      thread_events = {
        widen({1'b0, !s_disp_st_credit[thread]}),
        widen({1'b0, s_disp_ld_credit[thread_id*2+:2] == 2'd0}),
        widen({1'b0, recl_cand_valid[thread]}),
        widen(sc_fail_count[thread_id*2+:2]),
        widen(amo_count[thread_id*2+:2]),
        widen({1'b0, snoop_taken}),
        widen(pair_count(lap_evt_mis_valid, lap_evt_mis_tid, thread)),
        widen(pair_count(lap_evt_launch_valid, lap_evt_launch_tid, thread)),
        widen(pair_count(mdp_evt_hold, mdp_evt_hold_tid, thread)),
        widen(pair_count(early_load, e1_tid, thread)),
        widen({1'b0, rpl_evt[thread_id*4+3]}),
        widen({1'b0, rpl_evt[thread_id*4+2]}),
        widen({1'b0, evt_walk[thread]}),
        widen(pair_count(ld_evt_fwd, ld_evt_tid, thread)),
        widen({1'b0, rpl_evt[thread_id*4+1]}),
        widen({1'b0, rpl_evt[thread_id*4+0]}),
        widen({1'b0, drain_retry_mshr_valid & (drain_retry_tid == thread)}),
        widen(pair_count(first_miss, ld_evt_tid, thread)),
        widen(store_cmt_count[thread_id*2+:2]),
        load_done_count(thread)
      };
    end
  endfunction

  // Count the pulses of two slots that belong to the thread
  function automatic [1:0] pair_count;
    input [1:0] pulses;
    input [2*`TKY_TID_W-1:0] tids;
    input thread;
    begin
      pair_count = {1'b0, pulses[0] & (tids[0] == thread)} + {1'b0, pulses[1] & (tids[1] == thread)};
    end
  endfunction


  assign evt_t0 = thread_events(1'b0);
  assign evt_t1 = thread_events(1'b1);

  // Control, status and counters
  tky_csr #(
      .THREADS   (THREADS),
      .LQ_DEPTH  (LQ_DEPTH),
      .SQ_DEPTH  (SQ_DEPTH),
      .MSHR_COUNT(MSHR_COUNT)
  ) u_csr (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pslverr     (s_apb_pslverr),
      .part_lq_floor     (part_lq_floor),
      .part_lq_cap       (part_lq_cap),
      .part_sq_floor     (part_sq_floor),
      .part_sq_cap       (part_sq_cap),
      .part_mshr_floor   (part_mshr_floor),
      .part_mshr_cap     (part_mshr_cap),
      .mshr_floor_pending(mshr_floor_pending),
      .ssbd              (ssbd),
      .clear_interval    (clear_interval),
      .ctx_flush         (ctx_flush),
      .store_err_valid   (drain_error_valid),
      .store_err_tid     (drain_error_tid),
      .store_err_line    (drain_error_line),
      .evt_count_t0      (evt_t0),
      .evt_count_t1      (evt_t1),
      .err_irq           (err_irq)
  );

  // L1 data cache and miss handling
  tky_l1_cache #(
      .THREADS   (THREADS),
      .MSHR_COUNT(MSHR_COUNT)
  ) u_l1_cache (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ld_tag_rd_en          (ld_rd_en),
      .ld_tag_rd_set         (ld_rd_set),
      .ld_tag_rd_tags        (ld_tag_rd_tags),
      .ld_data_rd_en         (ld_rd_en),
      .ld_data_rd_bank       (ld_rd_bank),
      .ld_data_rd_set        (ld_rd_set),
      .ld_data_rd_data       (ld_data_rd_data),
      .ld_mesi_set           (ld_mesi_set),
      .ld_mesi_state         (ld_mesi_state),
      .ld_plru_valid         (ld_plru_valid),
      .ld_plru_set           (ld_plru_set),
      .ld_plru_way           (ld_plru_way),
      .miss_valid            (miss_valid),
      .miss_tid              (miss_tid),
      .miss_line             (miss_line),
      .miss_kill             (miss_kill),
      .miss_rsp_kind         (miss_rsp_kind),
      .miss_rsp_idx          (miss_rsp_idx),
      .hit_valid             (hit_valid),
      .hit_tid               (hit_tid),
      .hit_line              (hit_line),
      .mshr_fill_valid       (mshr_fill_valid),
      .mshr_fill_idx         (mshr_fill_idx),
      .mshr_fill_error       (mshr_fill_error),
      .mshr_free_any         (mshr_free_any),
      .drain_valid           (drain_valid),
      .drain_csb_idx         (drain_csb_idx),
      .drain_line            (drain_line),
      .drain_mask            (drain_mask),
      .drain_data            (drain_data),
      .drain_take            (drain_take),
      .drain_done_valid      (drain_done_valid),
      .drain_done_tid        (drain_done_tid),
      .drain_done_csb_idx    (drain_done_csb_idx),
      .drain_done_line       (drain_done_line),
      .drain_retry_valid     (drain_retry_valid),
      .drain_retry_tid       (drain_retry_tid),
      .drain_retry_csb_idx   (drain_retry_csb_idx),
      .drain_retry_mshr_valid(drain_retry_mshr_valid),
      .drain_retry_mshr_idx  (drain_retry_mshr_idx),
      .drain_error_valid     (drain_error_valid),
      .drain_error_tid       (drain_error_tid),
      .drain_error_csb_idx   (drain_error_csb_idx),
      .drain_error_line      (drain_error_line),
      .s_amo_valid           (amo_req_valid),
      .s_amo_ready           (amo_req_ready),
      .s_amo_op              (amo_req_op),
      .s_amo_func            (amo_req_func),
      .s_amo_dword           (amo_req_dword),
      .s_amo_pa              (amo_req_pa),
      .s_amo_data            (amo_req_data),
      .m_amo_valid           (amo_rsp_valid),
      .m_amo_tid             (amo_rsp_tid),
      .m_amo_error           (amo_rsp_error),
      .m_amo_data            (amo_rsp_data),
      .xwr_valid             (xwr_valid),
      .xwr_tid               (xwr_tid),
      .xwr_line              (xwr_line),
      .evt_amo               (evt_amo),
      .evt_sc_fail           (evt_sc_fail),
      .ctrl_bank_busy_next   (ctrl_bank_busy_next),
      .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
      .ctrl_set_wr_next_set  (ctrl_set_wr_next_set),
      .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
      .ldord_valid           (ldord_valid),
      .ldord_line            (ldord_line),
      .mshr_credit           (mshr_credit),
      .mshr_used             (mshr_used),
      .mshr_req_count        (mshr_req_count),
      .m_l2_req_valid        (m_l2_req_valid),
      .m_l2_req_ready        (m_l2_req_ready),
      .m_l2_req_op           (m_l2_req_op),
      .m_l2_req_id           (m_l2_req_id),
      .m_l2_req_addr         (m_l2_req_addr),
      .m_l2_req_data         (m_l2_req_data),
      .m_l2_req_last         (m_l2_req_last),
      .s_l2_rsp_valid        (s_l2_rsp_valid),
      .s_l2_rsp_ready        (s_l2_rsp_ready),
      .s_l2_rsp_op           (s_l2_rsp_op),
      .s_l2_rsp_id           (s_l2_rsp_id),
      .s_l2_rsp_state        (s_l2_rsp_state),
      .s_l2_rsp_error        (s_l2_rsp_error),
      .s_l2_rsp_data         (s_l2_rsp_data),
      .s_l2_rsp_last         (s_l2_rsp_last),
      .s_l2_snp_valid        (s_l2_snp_valid),
      .s_l2_snp_ready        (s_l2_snp_ready),
      .s_l2_snp_op           (s_l2_snp_op),
      .s_l2_snp_addr         (s_l2_snp_addr),
      .m_l2_srsp_valid       (m_l2_srsp_valid),
      .m_l2_srsp_ready       (m_l2_srsp_ready),
      .m_l2_srsp_op          (m_l2_srsp_op),
      .m_l2_srsp_state       (m_l2_srsp_state),
      .m_l2_srsp_addr        (m_l2_srsp_addr),
      .m_l2_srsp_data        (m_l2_srsp_data),
      .m_l2_srsp_last        (m_l2_srsp_last),
      .m_l2_gack_valid       (m_l2_gack_valid),
      .m_l2_gack_ready       (m_l2_gack_ready),
      .m_l2_gack_id          (m_l2_gack_id)
  );

endmodule
