// Store queue and CSB harness

`include "tky_lsu_defs.vh"

module tky_sqcsb_harness #(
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
    input wire [`TKY_SQ_IDX_W-1:0] disp_sq_idx,

    // Store-pipe lookup
    input  wire [`TKY_SQ_IDX_W-1:0] look_sq_idx,
    output wire [   `TKY_TID_W-1:0] look_tid,
    output wire [   `TKY_ROB_W-1:0] look_rob,
    output wire [  `TKY_SIZE_W-1:0] look_size,
    output wire [   `TKY_SOP_W-1:0] look_op,

    // Address replay after a walk
    output wire                     rpl_valid,
    output wire [`TKY_SQ_IDX_W-1:0] rpl_sq_idx,
    output wire [   `TKY_TID_W-1:0] rpl_tid,
    output wire [   `TKY_ROB_W-1:0] rpl_rob,
    output wire [  `TKY_SIZE_W-1:0] rpl_size,
    output wire [   `TKY_SOP_W-1:0] rpl_op,
    output wire [    `TKY_VA_W-1:0] rpl_va,
    output wire [ `TKY_FAULT_W-1:0] rpl_prefault,
    output wire                     rpl_prefault_high,
    input  wire                     rpl_take,

    // Address write (S2)
    input wire                       aw_valid,
    input wire [  `TKY_SQ_IDX_W-1:0] aw_sq_idx,
    input wire [      `TKY_VA_W-1:0] aw_va,
    input wire [     `TKY_PPN_W-1:0] aw_ppn0,
    input wire [     `TKY_PPN_W-1:0] aw_ppn1,
    input wire [`TKY_WORD_BYTES-1:0] aw_mask0,
    input wire [`TKY_WORD_BYTES-1:0] aw_mask1,
    input wire                       aw_two_words,
    input wire [   `TKY_FAULT_W-1:0] aw_fault,
    input wire                       aw_miss,
    input wire                       aw_miss_high,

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
    input  wire [    `TKY_XLEN-1:0] s_std_data,

    // Commit and flush
    input wire [                            1:0] s_stcmt_valid,
    input wire [            2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Completion
    output wire                     m_stc_valid,
    output wire [   `TKY_TID_W-1:0] m_stc_tid,
    output wire [   `TKY_ROB_W-1:0] m_stc_rob,
    output wire [`TKY_SQ_IDX_W-1:0] m_stc_sq_idx,
    output wire [ `TKY_FAULT_W-1:0] m_stc_fault,
    output wire [    `TKY_XLEN-1:0] m_stc_data,

    // SQ status and wake
    output wire [     SQ_DEPTH-1:0] sq_valid_vec,
    output wire [     SQ_DEPTH-1:0] sq_tid_vec,
    output wire [     SQ_DEPTH-1:0] sq_blocking_vec,
    output wire [     SQ_DEPTH-1:0] sq_freed,
    output wire [     SQ_DEPTH-1:0] sq_release,
    output wire                     sq_data_valid,
    output wire [`TKY_SQ_IDX_W-1:0] sq_data_idx,
    output wire [              3:0] sq_cmt_count_t0,
    output wire [              3:0] sq_cmt_count_t1,

    // Forward search requests, shared by the SQ and the CSB
    input wire [                      1:0] fwd_e1_valid,
    input wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire [         2*`TKY_ROB_W-1:0] fwd_e1_rob,
    input wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_vpn,
    input wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_ppn,
    input wire [         2*`TKY_PPN_W-1:0] fwd_e2_pa,
    input wire [                      1:0] fwd_e2_kill,

    // SQ forward results
    output wire [                1:0] sq_fwd_cand,
    output wire [                1:0] sq_fwd_hit,
    output wire [                1:0] sq_fwd_wait_data,
    output wire [                1:0] sq_fwd_partial,
    output wire [                1:0] sq_fwd_alias,
    output wire [    2*`TKY_XLEN-1:0] sq_fwd_data,
    output wire [2*`TKY_SQ_IDX_W-1:0] sq_fwd_idx,
    output wire [                1:0] sq_fwd_other,
    output wire [2*`TKY_SQ_IDX_W-1:0] sq_fwd_other_idx,

    // CSB forward results
    output wire [                 1:0] csb_fwd_cand,
    output wire [                 1:0] csb_fwd_hit,
    output wire [                 1:0] csb_fwd_partial,
    output wire [                 1:0] csb_fwd_alias,
    output wire [     2*`TKY_XLEN-1:0] csb_fwd_data,
    output wire [2*`TKY_CSB_IDX_W-1:0] csb_fwd_idx,

    // Drain port, one per thread
    output wire [                 `TKY_MAX_THREADS-1:0] drain_valid,
    output wire [  `TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] drain_csb_idx,
    output wire [`TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] drain_line,
    output wire [ `TKY_MAX_THREADS*`TKY_LINE_BYTES-1:0] drain_mask,
    output wire [  `TKY_MAX_THREADS*`TKY_LINE_BITS-1:0] drain_data,
    input  wire [                 `TKY_MAX_THREADS-1:0] drain_take,

    // Drain results
    input wire                       drain_done_valid,
    input wire [     `TKY_TID_W-1:0] drain_done_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] drain_done_csb_idx,
    input wire                       drain_retry_valid,
    input wire [     `TKY_TID_W-1:0] drain_retry_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] drain_retry_csb_idx,
    input wire                       drain_retry_mshr_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] drain_retry_mshr_idx,
    input wire                       drain_error_valid,
    input wire [     `TKY_TID_W-1:0] drain_error_tid,
    input wire [ `TKY_CSB_IDX_W-1:0] drain_error_csb_idx,
    input wire                       mshr_fill_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                       mshr_fill_error,

    // CSB wake and status
    output wire [               `TKY_MAX_THREADS-1:0] csb_free_valid,
    output wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_free_idx,
    output wire [               `TKY_MAX_THREADS-1:0] csb_empty
);

  wire [                  `TKY_MAX_THREADS-1:0] sq2csb_valid;
  wire [ `TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line;
  wire [                `TKY_MAX_THREADS*3-1:0] sq2csb_word;
  wire [`TKY_MAX_THREADS*2*`TKY_WORD_BYTES-1:0] sq2csb_mask;
  wire [      `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] sq2csb_data;
  wire [                  `TKY_MAX_THREADS-1:0] csb2sq_ready;

  // Leave the atomic hand-over unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TKY_MAX_THREADS-1:0] amo_valid;
  wire [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] amo_op;
  wire [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] amo_func;
  wire [`TKY_MAX_THREADS-1:0] amo_dword;
  wire [`TKY_MAX_THREADS*`TKY_PA_W-1:0] amo_pa;
  wire [`TKY_MAX_THREADS*`TKY_XLEN-1:0] amo_data;
  wire [`TKY_MAX_THREADS-1:0] atomic_pending;
  wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] atomic_rob;
  /* verilator lint_on UNUSEDSIGNAL */

  // Show the model each release in its own cycle, a cycle ahead of sq_freed
  assign sq_release = u_sq.u_state.entry_release;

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
      .s_disp_st_amo    ({`TKY_AMO_W{1'b0}}),
      .disp_sq_idx      (disp_sq_idx),
      .look_sq_idx      (look_sq_idx),
      .look_tid         (look_tid),
      .look_rob         (look_rob),
      .look_size        (look_size),
      .look_op          (look_op),
      .rpl_valid        (rpl_valid),
      .rpl_sq_idx       (rpl_sq_idx),
      .rpl_tid          (rpl_tid),
      .rpl_rob          (rpl_rob),
      .rpl_size         (rpl_size),
      .rpl_op           (rpl_op),
      .rpl_va           (rpl_va),
      .rpl_prefault     (rpl_prefault),
      .rpl_prefault_high(rpl_prefault_high),
      .rpl_take         (rpl_take),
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
      .m_amo_valid      (amo_valid),
      .m_amo_ready      ({`TKY_MAX_THREADS{1'b0}}),
      .m_amo_op         (amo_op),
      .m_amo_func       (amo_func),
      .m_amo_dword      (amo_dword),
      .m_amo_pa         (amo_pa),
      .m_amo_data       (amo_data),
      .s_amo_valid      (1'b0),
      .s_amo_tid        ({`TKY_TID_W{1'b0}}),
      .s_amo_error      (1'b0),
      .s_amo_data       ({`TKY_XLEN{1'b0}}),
      .sq_atomic_pending(atomic_pending),
      .sq_atomic_rob    (atomic_rob),
      .sq_valid_vec     (sq_valid_vec),
      .sq_tid_vec       (sq_tid_vec),
      .sq_blocking_vec  (sq_blocking_vec),
      .sq_freed         (sq_freed),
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
      .fwd_cand         (sq_cand),
      .fwd_ppn          (sq_ppn),
      .fwd_covers       (sq_covers),
      .fwd_data_valid   (sq_dv_e2),
      .fwd_data         (sq_fwd_data),
      .fwd_sq_idx       (sq_fwd_idx),
      .fwd_alias        (sq_other),
      .fwd_alias_idx    (sq_fwd_other_idx),
      .sq2csb_valid     (sq2csb_valid),
      .sq2csb_line      (sq2csb_line),
      .sq2csb_word      (sq2csb_word),
      .sq2csb_mask      (sq2csb_mask),
      .sq2csb_data      (sq2csb_data),
      .csb2sq_ready     (csb2sq_ready),
      .csb_empty        (csb_empty)
  );

  // Candidates before the load pipe's E2 check
  wire [                           1:0] sq_cand;
  wire [              2*`TKY_PPN_W-1:0] sq_ppn;
  wire [                           1:0] sq_covers;
  wire [                           1:0] sq_dv_e2;
  wire [                           1:0] sq_other;
  wire [        2*`TKY_MAX_THREADS-1:0] csb_cand;
  wire [2*`TKY_MAX_THREADS*`TKY_PPN_W-1:0] csb_ppn;
  wire [        2*`TKY_MAX_THREADS-1:0] csb_covers;
  wire [2*`TKY_MAX_THREADS*`TKY_XLEN-1:0] csb_data;
  wire [2*`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_idx;
  reg  [              2*`TKY_TID_W-1:0] e2_tid_reg;

  always @(posedge clk) e2_tid_reg <= fwd_e1_tid;

  // Finish the search as the load pipe does in E2
  genvar p;
  generate
    for (p = 0; p < 2; p = p + 1) begin : g_e2
      wire [`TKY_PPN_W-1:0] pa = fwd_e2_pa[p*`TKY_PPN_W+:`TKY_PPN_W];
      wire sq_live = sq_cand[p] && !fwd_e2_kill[p];
      wire sq_equal = sq_ppn[p*`TKY_PPN_W+:`TKY_PPN_W] == pa;
      wire                      csb_pick;
      wire [    `TKY_PPN_W-1:0] csb_pick_ppn;
      wire                      csb_pick_covers;
      wire                      csb_live;
      wire                      csb_equal;

      assign sq_fwd_cand[p] = sq_live;
      assign sq_fwd_other[p] = sq_other[p] && !fwd_e2_kill[p];
      assign sq_fwd_alias[p] = sq_live && !sq_equal;
      assign sq_fwd_partial[p] = sq_live && sq_equal && !sq_covers[p];
      assign sq_fwd_hit[p] = sq_live && sq_equal && sq_covers[p] && sq_dv_e2[p];
      assign sq_fwd_wait_data[p] = sq_live && sq_equal && sq_covers[p] && !sq_dv_e2[p];

      tky_csb_merge u_merge (
          .tid          (e2_tid_reg[p*`TKY_TID_W+:`TKY_TID_W]),
          .thread_cand  (csb_cand[p*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .thread_ppn   (csb_ppn[p*`TKY_MAX_THREADS*`TKY_PPN_W+:`TKY_MAX_THREADS*`TKY_PPN_W]),
          .thread_covers(csb_covers[p*`TKY_MAX_THREADS+:`TKY_MAX_THREADS]),
          .thread_data  (csb_data[p*`TKY_MAX_THREADS*`TKY_XLEN+:`TKY_MAX_THREADS*`TKY_XLEN]),
          .thread_idx   (csb_idx[p*`TKY_MAX_THREADS*`TKY_CSB_IDX_W+:`TKY_MAX_THREADS*`TKY_CSB_IDX_W]),
          .cand         (csb_pick),
          .ppn          (csb_pick_ppn),
          .covers       (csb_pick_covers),
          .data         (csb_fwd_data[p*`TKY_XLEN+:`TKY_XLEN]),
          .idx          (csb_fwd_idx[p*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W])
      );

      assign csb_live = csb_pick && !fwd_e2_kill[p];
      assign csb_equal = csb_pick_ppn == pa;
      assign csb_fwd_cand[p] = csb_live;
      assign csb_fwd_alias[p] = csb_live && !csb_equal;
      assign csb_fwd_partial[p] = csb_live && csb_equal && !csb_pick_covers;
      assign csb_fwd_hit[p] = csb_live && csb_equal && csb_pick_covers;
    end
  endgenerate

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
      .fwd_cand              (csb_cand),
      .fwd_ppn               (csb_ppn),
      .fwd_covers            (csb_covers),
      .fwd_data              (csb_data),
      .fwd_csb_idx           (csb_idx),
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

endmodule
