// L1 data cache and miss handling

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_l1_cache #(
    parameter THREADS    = 2,
    parameter MSHR_COUNT = 16
) (
    input wire clk,
    input wire rst_n,

    // Load-pipe tag reads
    input  wire [                    1:0] ld_tag_rd_en,
    input  wire [       2*`TKY_SET_W-1:0] ld_tag_rd_set,
    output wire [2*`TKY_ROW_TAG_BITS-1:0] ld_tag_rd_tags,

    // Load-pipe data reads
    input  wire [                 1:0] ld_data_rd_en,
    input  wire [   2*`TKY_BANK_W-1:0] ld_data_rd_bank,
    input  wire [    2*`TKY_SET_W-1:0] ld_data_rd_set,
    output wire [2*`TKY_LINE_BITS-1:0] ld_data_rd_data,

    // Load-pipe MESI sample
    input  wire [           2*`TKY_SET_W-1:0] ld_mesi_set,
    output wire [2*`TKY_WAYS*`TKY_MESI_W-1:0] ld_mesi_state,

    // Load-pipe PLRU touch
    input wire [             1:0] ld_plru_valid,
    input wire [2*`TKY_SET_W-1:0] ld_plru_set,
    input wire [2*`TKY_WAY_W-1:0] ld_plru_way,

    // Miss ports
    input  wire [                   1:0] miss_valid,
    input  wire [      2*`TKY_TID_W-1:0] miss_tid,
    input  wire [2*`TKY_LINE_ADDR_W-1:0] miss_line,
    input  wire [                   1:0] miss_kill,
    output wire [ 2*`TKY_MISS_RSP_W-1:0] miss_rsp_kind,
    output wire [ 2*`TKY_MSHR_IDX_W-1:0] miss_rsp_idx,

    // Hit ports
    input wire [                   1:0] hit_valid,
    input wire [      2*`TKY_TID_W-1:0] hit_tid,
    input wire [2*`TKY_LINE_ADDR_W-1:0] hit_line,

    // Fill broadcast
    output wire                       mshr_fill_valid,
    output wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    output wire                       mshr_fill_error,
    output wire                       mshr_free_any,

    // Drain ports
    input  wire [                 `TKY_MAX_THREADS-1:0] drain_valid,
    input  wire [  `TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] drain_csb_idx,
    input  wire [`TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] drain_line,
    input  wire [ `TKY_MAX_THREADS*`TKY_LINE_BYTES-1:0] drain_mask,
    input  wire [  `TKY_MAX_THREADS*`TKY_LINE_BITS-1:0] drain_data,
    output wire [                 `TKY_MAX_THREADS-1:0] drain_take,

    // Drain results
    output wire                        drain_done_valid,
    output wire [      `TKY_TID_W-1:0] drain_done_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_done_csb_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] drain_done_line,
    output wire                        drain_retry_valid,
    output wire [      `TKY_TID_W-1:0] drain_retry_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_retry_csb_idx,
    output wire                        drain_retry_mshr_valid,
    output wire [ `TKY_MSHR_IDX_W-1:0] drain_retry_mshr_idx,
    output wire                        drain_error_valid,
    output wire [      `TKY_TID_W-1:0] drain_error_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_error_csb_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] drain_error_line,

    // Atomics from the store queue
    input  wire [           `TKY_MAX_THREADS-1:0] s_amo_valid,
    output wire [           `TKY_MAX_THREADS-1:0] s_amo_ready,
    input  wire [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] s_amo_op,
    input  wire [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] s_amo_func,
    input  wire [           `TKY_MAX_THREADS-1:0] s_amo_dword,
    input  wire [ `TKY_MAX_THREADS*`TKY_PA_W-1:0] s_amo_pa,
    input  wire [ `TKY_MAX_THREADS*`TKY_XLEN-1:0] s_amo_data,
    output wire                                   m_amo_valid,
    output wire [                 `TKY_TID_W-1:0] m_amo_tid,
    output wire                                   m_amo_error,
    output wire [                  `TKY_XLEN-1:0] m_amo_data,

    // Atomic writes and events
    output wire                        xwr_valid,
    output wire [      `TKY_TID_W-1:0] xwr_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] xwr_line,
    output wire [`TKY_MAX_THREADS-1:0] evt_amo,
    output wire [`TKY_MAX_THREADS-1:0] evt_sc_fail,

    // Control-pipe publish
    output wire [`TKY_BANKS-1:0] ctrl_bank_busy_next,
    output wire                  ctrl_set_wr_next_valid,
    output wire [`TKY_SET_W-1:0] ctrl_set_wr_next_set,
    output wire [`TKY_BANKS-1:0] ctrl_set_wr_next_banks,

    // Load ordering events
    output wire                        ldord_valid,
    output wire [`TKY_LINE_ADDR_W-1:0] ldord_line,

    // MSHR partition
    input  wire [2*`TKY_MAX_THREADS-1:0] mshr_credit,
    output wire [5*`TKY_MAX_THREADS-1:0] mshr_used,
    output wire [2*`TKY_MAX_THREADS-1:0] mshr_req_count,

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
    output wire [`TKY_L2_ID_W-1:0] m_l2_gack_id
);

  // Control pipe to arrays
  wire                                         ctrl_tag_rd_en;
  wire [                       `TKY_SET_W-1:0] ctrl_tag_rd_set;
  wire [                `TKY_ROW_TAG_BITS-1:0] ctrl_tag_rd_tags;
  wire                                         tag_wr_en;
  wire [                       `TKY_SET_W-1:0] tag_wr_set;
  wire [                        `TKY_WAYS-1:0] tag_wr_way_mask;
  wire [                       `TKY_TAG_W-1:0] tag_wr_tag;
  wire [                       `TKY_BANKS-1:0] ctrl_rd_en_banks;
  wire [                       `TKY_SET_W-1:0] ctrl_rd_set;
  wire [        `TKY_BANKS*`TKY_LINE_BITS-1:0] ctrl_rd_data;
  wire [                       `TKY_BANKS-1:0] data_wr_en;
  wire [                       `TKY_SET_W-1:0] data_wr_set;
  wire [        `TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_mask;
  wire [        `TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_data;
  wire [                       `TKY_SET_W-1:0] ctrl_state_set;
  wire [            `TKY_WAYS*`TKY_MESI_W-1:0] ctrl_mesi;
  wire [                      `TKY_PLRU_W-1:0] ctrl_plru;
  wire                                         mesi_wr_en;
  wire [                       `TKY_SET_W-1:0] mesi_wr_set;
  wire [                       `TKY_WAY_W-1:0] mesi_wr_way;
  wire [                      `TKY_MESI_W-1:0] mesi_wr_state;
  wire                                         ctrl_touch_valid;
  wire [                       `TKY_SET_W-1:0] ctrl_touch_set;
  wire [                       `TKY_WAY_W-1:0] ctrl_touch_way;

  // Control pipe to MSHRs
  wire [                       `TKY_SET_W-1:0] resv_set;
  wire [                        `TKY_WAYS-1:0] resv_ways;
  wire                                         evict_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] evict_idx;
  wire [                 `TKY_LINE_ADDR_W-1:0] evict_line;
  wire                                         evict_dirty;
  wire                                         evict_take;
  wire                                         evict_done_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] evict_done_idx;
  wire                                         evict_done_ok;
  wire [                       `TKY_WAY_W-1:0] evict_done_way;
  wire                                         fill_done_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] fill_done_idx;
  wire                                         dmiss_valid;
  wire [                       `TKY_TID_W-1:0] dmiss_tid;
  wire [                   `TKY_CSB_IDX_W-1:0] dmiss_csb_idx;
  wire [                 `TKY_LINE_ADDR_W-1:0] dmiss_line;
  wire                                         dmiss_upgrade;
  wire [                       `TKY_WAY_W-1:0] dmiss_way;
  wire [                  `TKY_MISS_RSP_W-1:0] dmiss_rsp_kind;
  wire [                  `TKY_MSHR_IDX_W-1:0] dmiss_rsp_idx;
  wire                                         dhit_valid;
  wire [                       `TKY_TID_W-1:0] dhit_tid;
  wire [                 `TKY_LINE_ADDR_W-1:0] dhit_line;

  // Write-back buffer
  wire                                         wbb_alloc_valid;
  wire [                 `TKY_LINE_ADDR_W-1:0] wbb_alloc_line;
  wire [                   `TKY_LINE_BITS-1:0] wbb_alloc_data;
  wire [                                  2:0] wbb_free_count;
  wire [                 `TKY_WBB_ENTRIES-1:0] wbb_valid;
  wire [`TKY_WBB_ENTRIES*`TKY_LINE_ADDR_W-1:0] wbb_line;
  wire [                 `TKY_LINE_ADDR_W-1:0] wbb_snoop_line;
  wire                                         wbb_snoop_hit;
  wire                                         wbb_snoop_shared;
  wire                                         wbb_snoop_take;
  wire                                         wbb_snoop_inval;
  wire [                   `TKY_LINE_BITS-1:0] wbb_snoop_data;
  wire                                         wbreq_valid;
  wire [                   `TKY_WBB_IDX_W-1:0] wbreq_idx;
  wire [                 `TKY_LINE_ADDR_W-1:0] wbreq_line;
  wire [                   `TKY_LINE_BITS-1:0] wbreq_data;
  wire                                         wbreq_take;
  wire                                         wbb_ack_valid;
  wire [                   `TKY_WBB_IDX_W-1:0] wbb_ack_idx;

  // L2 interface
  wire                                         mreq_valid;
  wire [                    `TKY_L2_REQ_W-1:0] mreq_op;
  wire [                  `TKY_MSHR_IDX_W-1:0] mreq_idx;
  wire [                 `TKY_LINE_ADDR_W-1:0] mreq_line;
  wire                                         mreq_take;
  wire                                         gack_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] gack_idx;
  wire                                         gack_take;
  wire                                         fill_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] fill_idx;
  wire [                      `TKY_MESI_W-1:0] fill_state;
  wire                                         fill_upgrade;
  wire [                   `TKY_LINE_BITS-1:0] fill_data;
  wire [                 `TKY_LINE_ADDR_W-1:0] fill_line;
  wire [                       `TKY_WAY_W-1:0] fill_way;
  wire                                         fill_take;
  wire                                         rsp_err_valid;
  wire [                  `TKY_MSHR_IDX_W-1:0] rsp_err_idx;
  wire                                         snoop_valid;
  wire [                    `TKY_L2_SNP_W-1:0] snoop_op;
  wire [                 `TKY_LINE_ADDR_W-1:0] snoop_line;
  wire                                         snoop_take;

  // Atomic unit to control pipe
  wire                                         atom_valid;
  wire [                       `TKY_TID_W-1:0] atom_tid;
  wire [                 `TKY_LINE_ADDR_W-1:0] atom_line;
  wire [                     `TKY_APASS_W-1:0] atom_pass;
  wire                                         atom_held;
  wire                                         atom_urgent;
  wire                                         atom_take;
  wire                                         lock_valid;
  wire [                       `TKY_TID_W-1:0] lock_tid;
  wire [                 `TKY_LINE_ADDR_W-1:0] lock_line;
  wire [                        `TKY_WAYS-1:0] lock_ways;
  wire                                         atom_c2_valid;
  wire [                       `TKY_TID_W-1:0] atom_c2_tid;
  wire [                 `TKY_LINE_ADDR_W-1:0] atom_c2_line;
  wire                                         atom_c2_owned;
  wire                                         atom_c2_write;
  wire                                         atom_c2_miss;
  wire [                   `TKY_LINE_BITS-1:0] atom_c2_wdata;
  wire [                  `TKY_LINE_BYTES-1:0] atom_c2_wmask;
  wire                                         atom_c3_valid;
  wire [                       `TKY_TID_W-1:0] atom_c3_tid;
  wire [                 `TKY_LINE_ADDR_W-1:0] atom_c3_line;
  wire [                       `TKY_WAY_W-1:0] atom_c3_way;
  wire                                         atom_c3_lock;
  wire                                         atom_c3_write;
  wire                                         atom_c3_miss;
  wire [                   `TKY_LINE_BITS-1:0] atom_c3_bank_line;
  wire [                  `TKY_MISS_RSP_W-1:0] atom_c3_miss_kind;
  wire [                  `TKY_MSHR_IDX_W-1:0] atom_c3_miss_idx;
  wire                                         mshr_drain_error_valid;
  wire                                         srsp_push;
  wire [                   `TKY_L2_SRSP_W-1:0] srsp_op;
  wire [                      `TKY_MESI_W-1:0] srsp_state;
  wire [                 `TKY_LINE_ADDR_W-1:0] srsp_line;
  wire [                   `TKY_LINE_BITS-1:0] srsp_data;
  wire                                         srsp_empty;

  // Tag copies
  tky_l1_tag u_tag (
      .clk        (clk),
      .rst_n      (rst_n),
      .rd_en      ({ctrl_tag_rd_en, ld_tag_rd_en}),
      .rd_set     ({ctrl_tag_rd_set, ld_tag_rd_set}),
      .rd_tags    ({ctrl_tag_rd_tags, ld_tag_rd_tags}),
      .wr_en      (tag_wr_en),
      .wr_set     (tag_wr_set),
      .wr_way_mask(tag_wr_way_mask),
      .wr_tag     (tag_wr_tag)
  );

  // Data banks
  tky_l1_data u_data (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_en           (ld_data_rd_en),
      .rd_bank         (ld_data_rd_bank),
      .rd_set          (ld_data_rd_set),
      .pipe_rd_data    (ld_data_rd_data),
      .ctrl_rd_en_banks(ctrl_rd_en_banks),
      .ctrl_rd_set     (ctrl_rd_set),
      .ctrl_rd_data    (ctrl_rd_data),
      .wr_en           (data_wr_en),
      .wr_set          (data_wr_set),
      .wr_mask         (data_wr_mask),
      .wr_data         (data_wr_data)
  );

  // MESI and PLRU flops
  tky_l1_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .ld_set          (ld_mesi_set),
      .ld_mesi         (ld_mesi_state),
      .ctrl_set        (ctrl_state_set),
      .ctrl_mesi       (ctrl_mesi),
      .ctrl_plru       (ctrl_plru),
      .mesi_wr_en      (mesi_wr_en),
      .mesi_wr_set     (mesi_wr_set),
      .mesi_wr_way     (mesi_wr_way),
      .mesi_wr_state   (mesi_wr_state),
      .ld_touch_valid  (ld_plru_valid),
      .ld_touch_set    (ld_plru_set),
      .ld_touch_way    (ld_plru_way),
      .ctrl_touch_valid(ctrl_touch_valid),
      .ctrl_touch_set  (ctrl_touch_set),
      .ctrl_touch_way  (ctrl_touch_way)
  );

  // Cache control pipe
  tky_l1_ctrl #(
      .THREADS(THREADS)
  ) u_ctrl (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fill_valid            (fill_valid),
      .fill_idx              (fill_idx),
      .fill_state            (fill_state),
      .fill_upgrade          (fill_upgrade),
      .fill_data             (fill_data),
      .fill_line             (fill_line),
      .fill_way              (fill_way),
      .fill_take             (fill_take),
      .snoop_valid           (snoop_valid),
      .snoop_op              (snoop_op),
      .snoop_line            (snoop_line),
      .snoop_take            (snoop_take),
      .srsp_empty            (srsp_empty),
      .evict_valid           (evict_valid),
      .evict_idx             (evict_idx),
      .evict_line            (evict_line),
      .evict_dirty           (evict_dirty),
      .evict_take            (evict_take),
      .wbb_free_count        (wbb_free_count),
      .drain_valid           (drain_valid),
      .drain_csb_idx         (drain_csb_idx),
      .drain_line            (drain_line),
      .drain_mask            (drain_mask),
      .drain_data            (drain_data),
      .drain_take            (drain_take),
      .atom_valid            (atom_valid),
      .atom_tid              (atom_tid),
      .atom_line             (atom_line),
      .atom_pass             (atom_pass),
      .atom_held             (atom_held),
      .atom_urgent           (atom_urgent),
      .atom_take             (atom_take),
      .lock_valid            (lock_valid),
      .lock_tid              (lock_tid),
      .lock_line             (lock_line),
      .lock_ways             (lock_ways),
      .atom_c2_valid         (atom_c2_valid),
      .atom_c2_tid           (atom_c2_tid),
      .atom_c2_line          (atom_c2_line),
      .atom_c2_owned         (atom_c2_owned),
      .atom_c2_write         (atom_c2_write),
      .atom_c2_miss          (atom_c2_miss),
      .atom_c2_wdata         (atom_c2_wdata),
      .atom_c2_wmask         (atom_c2_wmask),
      .atom_c3_valid         (atom_c3_valid),
      .atom_c3_tid           (atom_c3_tid),
      .atom_c3_line          (atom_c3_line),
      .atom_c3_way           (atom_c3_way),
      .atom_c3_lock          (atom_c3_lock),
      .atom_c3_write         (atom_c3_write),
      .atom_c3_miss          (atom_c3_miss),
      .atom_c3_bank_line     (atom_c3_bank_line),
      .atom_c3_miss_kind     (atom_c3_miss_kind),
      .atom_c3_miss_idx      (atom_c3_miss_idx),
      .drain_done_valid      (drain_done_valid),
      .drain_done_tid        (drain_done_tid),
      .drain_done_csb_idx    (drain_done_csb_idx),
      .drain_done_line       (drain_done_line),
      .drain_retry_valid     (drain_retry_valid),
      .drain_retry_tid       (drain_retry_tid),
      .drain_retry_csb_idx   (drain_retry_csb_idx),
      .drain_retry_mshr_valid(drain_retry_mshr_valid),
      .drain_retry_mshr_idx  (drain_retry_mshr_idx),
      .tag_rd_en             (ctrl_tag_rd_en),
      .tag_rd_set            (ctrl_tag_rd_set),
      .tag_rd_tags           (ctrl_tag_rd_tags),
      .tag_wr_en             (tag_wr_en),
      .tag_wr_set            (tag_wr_set),
      .tag_wr_way_mask       (tag_wr_way_mask),
      .tag_wr_tag            (tag_wr_tag),
      .data_rd_en_banks      (ctrl_rd_en_banks),
      .data_rd_set           (ctrl_rd_set),
      .data_rd_data          (ctrl_rd_data),
      .data_wr_en            (data_wr_en),
      .data_wr_set           (data_wr_set),
      .data_wr_mask          (data_wr_mask),
      .data_wr_data          (data_wr_data),
      .state_set             (ctrl_state_set),
      .state_mesi            (ctrl_mesi),
      .state_plru            (ctrl_plru),
      .mesi_wr_en            (mesi_wr_en),
      .mesi_wr_set           (mesi_wr_set),
      .mesi_wr_way           (mesi_wr_way),
      .mesi_wr_state         (mesi_wr_state),
      .plru_touch_valid      (ctrl_touch_valid),
      .plru_touch_set        (ctrl_touch_set),
      .plru_touch_way        (ctrl_touch_way),
      .ctrl_bank_busy_next   (ctrl_bank_busy_next),
      .ctrl_set_wr_next_valid(ctrl_set_wr_next_valid),
      .ctrl_set_wr_next_set  (ctrl_set_wr_next_set),
      .ctrl_set_wr_next_banks(ctrl_set_wr_next_banks),
      .resv_set              (resv_set),
      .resv_ways             (resv_ways),
      .evict_done_valid      (evict_done_valid),
      .evict_done_idx        (evict_done_idx),
      .evict_done_ok         (evict_done_ok),
      .evict_done_way        (evict_done_way),
      .fill_done_valid       (fill_done_valid),
      .fill_done_idx         (fill_done_idx),
      .dmiss_valid           (dmiss_valid),
      .dmiss_tid             (dmiss_tid),
      .dmiss_csb_idx         (dmiss_csb_idx),
      .dmiss_line            (dmiss_line),
      .dmiss_upgrade         (dmiss_upgrade),
      .dmiss_way             (dmiss_way),
      .dmiss_rsp_kind        (dmiss_rsp_kind),
      .dmiss_rsp_idx         (dmiss_rsp_idx),
      .dhit_valid            (dhit_valid),
      .dhit_tid              (dhit_tid),
      .dhit_line             (dhit_line),
      .wbb_alloc_valid       (wbb_alloc_valid),
      .wbb_alloc_line        (wbb_alloc_line),
      .wbb_alloc_data        (wbb_alloc_data),
      .wbb_snoop_line        (wbb_snoop_line),
      .wbb_snoop_hit         (wbb_snoop_hit),
      .wbb_snoop_shared      (wbb_snoop_shared),
      .wbb_snoop_take        (wbb_snoop_take),
      .wbb_snoop_inval       (wbb_snoop_inval),
      .wbb_snoop_data        (wbb_snoop_data),
      .srsp_push             (srsp_push),
      .srsp_op               (srsp_op),
      .srsp_state            (srsp_state),
      .srsp_line             (srsp_line),
      .srsp_data             (srsp_data),
      .ldord_valid           (ldord_valid),
      .ldord_line            (ldord_line)
  );

  // Miss status holding registers
  tky_mshr #(
      .THREADS   (THREADS),
      .MSHR_COUNT(MSHR_COUNT)
  ) u_mshr (
      .clk                (clk),
      .rst_n              (rst_n),
      .miss_valid         (miss_valid),
      .miss_tid           (miss_tid),
      .miss_line          (miss_line),
      .miss_kill          (miss_kill),
      .miss_rsp_kind      (miss_rsp_kind),
      .miss_rsp_idx       (miss_rsp_idx),
      .dmiss_valid        (dmiss_valid),
      .dmiss_tid          (dmiss_tid),
      .dmiss_csb_idx      (dmiss_csb_idx),
      .dmiss_line         (dmiss_line),
      .dmiss_upgrade      (dmiss_upgrade),
      .dmiss_way          (dmiss_way),
      .dmiss_rsp_kind     (dmiss_rsp_kind),
      .dmiss_rsp_idx      (dmiss_rsp_idx),
      .hit_valid          (hit_valid),
      .hit_tid            (hit_tid),
      .hit_line           (hit_line),
      .dhit_valid         (dhit_valid),
      .dhit_tid           (dhit_tid),
      .dhit_line          (dhit_line),
      .mshr_credit        (mshr_credit),
      .mshr_used          (mshr_used),
      .mshr_req_count     (mshr_req_count),
      .evict_valid        (evict_valid),
      .evict_idx          (evict_idx),
      .evict_line         (evict_line),
      .evict_dirty        (evict_dirty),
      .evict_take         (evict_take),
      .evict_done_valid   (evict_done_valid),
      .evict_done_idx     (evict_done_idx),
      .evict_done_ok      (evict_done_ok),
      .evict_done_way     (evict_done_way),
      .resv_set           (resv_set),
      .resv_ways          (resv_ways),
      .lookup_idx         (fill_idx),
      .lookup_line        (fill_line),
      .lookup_way         (fill_way),
      .fill_done_valid    (fill_done_valid),
      .fill_done_idx      (fill_done_idx),
      .rsp_err_valid      (rsp_err_valid),
      .rsp_err_idx        (rsp_err_idx),
      .wbb_valid          (wbb_valid),
      .wbb_line           (wbb_line),
      .wbb_ack_valid      (wbb_ack_valid),
      .wbb_ack_idx        (wbb_ack_idx),
      .req_valid          (mreq_valid),
      .req_op             (mreq_op),
      .req_idx            (mreq_idx),
      .req_line           (mreq_line),
      .req_take           (mreq_take),
      .gack_valid         (gack_valid),
      .gack_idx           (gack_idx),
      .gack_take          (gack_take),
      .mshr_fill_valid    (mshr_fill_valid),
      .mshr_fill_idx      (mshr_fill_idx),
      .mshr_fill_error    (mshr_fill_error),
      .mshr_free_any      (mshr_free_any),
      .drain_error_valid  (mshr_drain_error_valid),
      .drain_error_tid    (drain_error_tid),
      .drain_error_csb_idx(drain_error_csb_idx),
      .drain_error_line   (drain_error_line)
  );

  // Write-back buffer
  tky_wbb u_wbb (
      .clk         (clk),
      .rst_n       (rst_n),
      .alloc_valid (wbb_alloc_valid),
      .alloc_line  (wbb_alloc_line),
      .alloc_data  (wbb_alloc_data),
      .free_count  (wbb_free_count),
      .entry_valid (wbb_valid),
      .entry_line  (wbb_line),
      .snoop_line  (wbb_snoop_line),
      .snoop_hit   (wbb_snoop_hit),
      .snoop_shared(wbb_snoop_shared),
      .snoop_data  (wbb_snoop_data),
      .snoop_take  (wbb_snoop_take),
      .snoop_inval (wbb_snoop_inval),
      .wbreq_valid (wbreq_valid),
      .wbreq_idx   (wbreq_idx),
      .wbreq_line  (wbreq_line),
      .wbreq_data  (wbreq_data),
      .wbreq_take  (wbreq_take),
      .ack_valid   (wbb_ack_valid),
      .ack_idx     (wbb_ack_idx)
  );

  // L2 channels
  tky_l2_if u_l2_if (
      .clk            (clk),
      .rst_n          (rst_n),
      .mreq_valid     (mreq_valid),
      .mreq_op        (mreq_op),
      .mreq_idx       (mreq_idx),
      .mreq_line      (mreq_line),
      .mreq_take      (mreq_take),
      .wbreq_valid    (wbreq_valid),
      .wbreq_idx      (wbreq_idx),
      .wbreq_line     (wbreq_line),
      .wbreq_data     (wbreq_data),
      .wbreq_take     (wbreq_take),
      .gack_valid     (gack_valid),
      .gack_idx       (gack_idx),
      .gack_take      (gack_take),
      .fill_valid     (fill_valid),
      .fill_idx       (fill_idx),
      .fill_state     (fill_state),
      .fill_upgrade   (fill_upgrade),
      .fill_data      (fill_data),
      .fill_take      (fill_take),
      .rsp_err_valid  (rsp_err_valid),
      .rsp_err_idx    (rsp_err_idx),
      .wbb_ack_valid  (wbb_ack_valid),
      .wbb_ack_idx    (wbb_ack_idx),
      .snoop_valid    (snoop_valid),
      .snoop_op       (snoop_op),
      .snoop_line     (snoop_line),
      .snoop_take     (snoop_take),
      .srsp_push      (srsp_push),
      .srsp_op        (srsp_op),
      .srsp_state     (srsp_state),
      .srsp_line      (srsp_line),
      .srsp_data      (srsp_data),
      .srsp_empty     (srsp_empty),
      .m_l2_req_valid (m_l2_req_valid),
      .m_l2_req_ready (m_l2_req_ready),
      .m_l2_req_op    (m_l2_req_op),
      .m_l2_req_id    (m_l2_req_id),
      .m_l2_req_addr  (m_l2_req_addr),
      .m_l2_req_data  (m_l2_req_data),
      .m_l2_req_last  (m_l2_req_last),
      .s_l2_rsp_valid (s_l2_rsp_valid),
      .s_l2_rsp_ready (s_l2_rsp_ready),
      .s_l2_rsp_op    (s_l2_rsp_op),
      .s_l2_rsp_id    (s_l2_rsp_id),
      .s_l2_rsp_state (s_l2_rsp_state),
      .s_l2_rsp_error (s_l2_rsp_error),
      .s_l2_rsp_data  (s_l2_rsp_data),
      .s_l2_rsp_last  (s_l2_rsp_last),
      .s_l2_snp_valid (s_l2_snp_valid),
      .s_l2_snp_ready (s_l2_snp_ready),
      .s_l2_snp_op    (s_l2_snp_op),
      .s_l2_snp_addr  (s_l2_snp_addr),
      .m_l2_srsp_valid(m_l2_srsp_valid),
      .m_l2_srsp_ready(m_l2_srsp_ready),
      .m_l2_srsp_op   (m_l2_srsp_op),
      .m_l2_srsp_state(m_l2_srsp_state),
      .m_l2_srsp_addr (m_l2_srsp_addr),
      .m_l2_srsp_data (m_l2_srsp_data),
      .m_l2_srsp_last (m_l2_srsp_last),
      .m_l2_gack_valid(m_l2_gack_valid),
      .m_l2_gack_ready(m_l2_gack_ready),
      .m_l2_gack_id   (m_l2_gack_id)
  );

  // Atomic unit
  tky_amo #(
      .THREADS(THREADS)
  ) u_amo (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_amo_valid    (s_amo_valid),
      .s_amo_ready    (s_amo_ready),
      .s_amo_op       (s_amo_op),
      .s_amo_func     (s_amo_func),
      .s_amo_dword    (s_amo_dword),
      .s_amo_pa       (s_amo_pa),
      .s_amo_data     (s_amo_data),
      .m_amo_valid    (m_amo_valid),
      .m_amo_tid      (m_amo_tid),
      .m_amo_error    (m_amo_error),
      .m_amo_data     (m_amo_data),
      .atom_valid     (atom_valid),
      .atom_tid       (atom_tid),
      .atom_line      (atom_line),
      .atom_pass      (atom_pass),
      .atom_held      (atom_held),
      .atom_urgent    (atom_urgent),
      .atom_take      (atom_take),
      .snoop_valid    (snoop_valid),
      .snoop_line     (snoop_line),
      .c2_valid       (atom_c2_valid),
      .c2_tid         (atom_c2_tid),
      .c2_line        (atom_c2_line),
      .c2_owned       (atom_c2_owned),
      .c2_write       (atom_c2_write),
      .c2_miss        (atom_c2_miss),
      .c2_wdata       (atom_c2_wdata),
      .c2_wmask       (atom_c2_wmask),
      .c3_valid       (atom_c3_valid),
      .c3_tid         (atom_c3_tid),
      .c3_line        (atom_c3_line),
      .c3_way         (atom_c3_way),
      .c3_lock        (atom_c3_lock),
      .c3_write       (atom_c3_write),
      .c3_miss        (atom_c3_miss),
      .c3_bank_line   (atom_c3_bank_line),
      .c3_miss_kind   (atom_c3_miss_kind),
      .c3_miss_idx    (atom_c3_miss_idx),
      .mshr_fill_valid(mshr_fill_valid),
      .mshr_fill_idx  (mshr_fill_idx),
      .mshr_fill_error(mshr_fill_error),
      .mshr_free_any  (mshr_free_any),
      .ldord_valid    (ldord_valid),
      .ldord_line     (ldord_line),
      .dwrite_valid   (drain_done_valid),
      .dwrite_tid     (drain_done_tid),
      .dwrite_line    (drain_done_line),
      .lock_valid     (lock_valid),
      .lock_tid       (lock_tid),
      .lock_line      (lock_line),
      .lock_way_set   (resv_set),
      .lock_ways      (lock_ways),
      .xwr_valid      (xwr_valid),
      .xwr_tid        (xwr_tid),
      .xwr_line       (xwr_line),
      .evt_amo        (evt_amo),
      .evt_sc_fail    (evt_sc_fail)
  );

  // Keep an atomic's failed ownership request out of the drain error and sticky store error
  assign drain_error_valid = mshr_drain_error_valid & (drain_error_csb_idx != `TKY_CSB_IDX_ATOMIC);

endmodule
