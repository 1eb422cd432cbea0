// Store queue

`include "tky_lsu_defs.vh"

module tky_sq #(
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
    output wire [   `TKY_TID_W-1:0] look_tid,
    output wire [   `TKY_ROB_W-1:0] look_rob,
    output wire [  `TKY_SIZE_W-1:0] look_size,
    output wire [   `TKY_SOP_W-1:0] look_op,

    // Address replay after a walk (S0)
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

    // Committed atomics to the cache, and their results
    output wire [           `TKY_MAX_THREADS-1:0] m_amo_valid,
    input  wire [           `TKY_MAX_THREADS-1:0] m_amo_ready,
    output wire [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] m_amo_op,
    output wire [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] m_amo_func,
    output wire [           `TKY_MAX_THREADS-1:0] m_amo_dword,
    output wire [ `TKY_MAX_THREADS*`TKY_PA_W-1:0] m_amo_pa,
    output wire [ `TKY_MAX_THREADS*`TKY_XLEN-1:0] m_amo_data,
    input  wire                                   s_amo_valid,
    input  wire [                 `TKY_TID_W-1:0] s_amo_tid,
    input  wire                                   s_amo_error,
    input  wire [                  `TKY_XLEN-1:0] s_amo_data,

    // Oldest incomplete fence, AMO or LR per thread
    output wire [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,

    // Status
    output wire [           SQ_DEPTH-1:0] sq_valid_vec,
    output wire [           SQ_DEPTH-1:0] sq_tid_vec,
    output wire [           SQ_DEPTH-1:0] sq_blocking_vec,
    output wire [           SQ_DEPTH-1:0] sq_freed,
    output wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    output wire [           SQ_DEPTH-1:0] sq_order_vec,
    output wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    output wire                           sq_data_valid,
    output wire [      `TKY_SQ_IDX_W-1:0] sq_data_idx,
    output wire [                    3:0] sq_cmt_count_t0,
    output wire [                    3:0] sq_cmt_count_t1,

    // Forward search, one per load pipe
    input  wire [                      1:0] fwd_e1_valid,
    input  wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input  wire [         2*`TKY_ROB_W-1:0] fwd_e1_rob,
    input  wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input  wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input  wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_vpn,
    input  wire [    2*`TKY_PAGE_TAG_W-1:0] fwd_e1_ppn,
    output wire [                      1:0] fwd_cand,
    output wire [         2*`TKY_PPN_W-1:0] fwd_ppn,
    output wire [                      1:0] fwd_covers,
    output wire [                      1:0] fwd_data_valid,
    output wire [          2*`TKY_XLEN-1:0] fwd_data,
    output wire [      2*`TKY_SQ_IDX_W-1:0] fwd_sq_idx,
    output wire [                      1:0] fwd_alias,
    output wire [      2*`TKY_SQ_IDX_W-1:0] fwd_alias_idx,

    // Committed-store copy to the CSB, one per thread
    output wire [                  `TKY_MAX_THREADS-1:0] sq2csb_valid,
    output wire [ `TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line,
    output wire [                `TKY_MAX_THREADS*3-1:0] sq2csb_word,
    output wire [`TKY_MAX_THREADS*2*`TKY_WORD_BYTES-1:0] sq2csb_mask,
    output wire [      `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] sq2csb_data,
    input  wire [                  `TKY_MAX_THREADS-1:0] csb2sq_ready,
    input  wire [                  `TKY_MAX_THREADS-1:0] csb_empty
);

  localparam N = SQ_DEPTH;
  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;

  // Entry state
  wire [                 N-1:0] ent_atomic;
  wire [                 N-1:0] ent_done;
  wire [                 N-1:0] ent_staged;
  wire [                 N-1:0] ent_issued;
  wire [                 N-1:0] ent_data_valid;
  wire [                 N-1:0] ent_addr_done;
  wire [                 N-1:0] ent_search;
  wire [                 N-1:0] ent_leaving;
  wire [                 N-1:0] ent_store;
  wire [                 N-1:0] ent_lr;
  wire [                 N-1:0] ent_order;
  wire [               N*N-1:0] ent_age;

  // Entry address and data
  wire [       N*`TKY_VA_W-1:0] ent_va;
  wire [      N*`TKY_PPN_W-1:0] ent_ppn0;
  wire [      N*`TKY_PPN_W-1:0] ent_ppn1;
  wire [      N*WORD_OFF_W-1:0] ent_word1;
  wire [ N*`TKY_WORD_BYTES-1:0] ent_mask0;
  wire [ N*`TKY_WORD_BYTES-1:0] ent_mask1;
  wire [                 N-1:0] ent_two;
  wire [       N*`TKY_XLEN-1:0] ent_data;
  wire [               N*3-1:0] ent_offset;
  wire [      N*WORD_OFF_W-1:0] ent_word0;
  wire [ N*`TKY_PAGE_TAG_W-1:0] ent_vpn;

  // Events between the parts
  wire [                 N-1:0] rpl_pick_hot;
  wire [`TKY_MAX_THREADS*N-1:0] atomic_hot;
  wire [`TKY_MAX_THREADS*N-1:0] order_hot;
  wire [                 N-1:0] stc_pick_hot;
  wire                          stc_pick_va;
  wire                          stc_pick_answer;
  wire [         `TKY_XLEN-1:0] stc_answer;
  wire [`TKY_MAX_THREADS*N-1:0] stage_load_hot;
  wire [`TKY_MAX_THREADS*N-1:0] copy_done_hot;

  // Entry state, completion, commit and release
  tky_sq_state #(
      .THREADS (THREADS),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_disp_st_valid  (s_disp_st_valid),
      .s_disp_st_tid    (s_disp_st_tid),
      .s_disp_st_rob    (s_disp_st_rob),
      .s_disp_st_size   (s_disp_st_size),
      .s_disp_st_op     (s_disp_st_op),
      .s_disp_st_amo    (s_disp_st_amo),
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
      .rpl_prefault     (rpl_prefault),
      .rpl_prefault_high(rpl_prefault_high),
      .rpl_take         (rpl_take),
      .rpl_pick_hot     (rpl_pick_hot),
      .aw_valid         (aw_valid),
      .aw_sq_idx        (aw_sq_idx),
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
      .s_stcmt_valid    (s_stcmt_valid),
      .s_stcmt_sq_idx   (s_stcmt_sq_idx),
      .s_flush_valid    (s_flush_valid),
      .s_flush_rob      (s_flush_rob),
      .m_stc_valid      (m_stc_valid),
      .m_stc_tid        (m_stc_tid),
      .m_stc_rob        (m_stc_rob),
      .m_stc_sq_idx     (m_stc_sq_idx),
      .m_stc_fault      (m_stc_fault),
      .stc_pick_hot     (stc_pick_hot),
      .stc_pick_va      (stc_pick_va),
      .stc_pick_answer  (stc_pick_answer),
      .stc_answer       (stc_answer),
      .atomic_hot       (atomic_hot),
      .order_hot        (order_hot),
      .m_amo_valid      (m_amo_valid),
      .m_amo_ready      (m_amo_ready),
      .m_amo_op         (m_amo_op),
      .m_amo_func       (m_amo_func),
      .m_amo_dword      (m_amo_dword),
      .s_amo_valid      (s_amo_valid),
      .s_amo_tid        (s_amo_tid),
      .s_amo_data       (s_amo_data),
      .s_amo_error      (s_amo_error),
      .csb_empty        (csb_empty),
      .sq_atomic_pending(sq_atomic_pending),
      .sq_atomic_rob    (sq_atomic_rob),
      .stage_load_hot   (stage_load_hot),
      .copy_done_hot    (copy_done_hot),
      .ent_age          (ent_age),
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
      .ent_atomic       (ent_atomic),
      .ent_done         (ent_done),
      .ent_staged       (ent_staged),
      .ent_issued       (ent_issued),
      .ent_data_valid   (ent_data_valid),
      .ent_addr_done    (ent_addr_done),
      .ent_search       (ent_search),
      .ent_leaving      (ent_leaving),
      .ent_store        (ent_store),
      .ent_lr           (ent_lr),
      .ent_order        (ent_order)
  );

  // Age matrix
  tky_sq_age #(
      .SQ_DEPTH(SQ_DEPTH)
  ) u_age (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_st_valid(s_disp_st_valid),
      .disp_sq_idx    (disp_sq_idx),
      .ent_valid      (sq_valid_vec),
      .ent_age        (ent_age)
  );

  // Address fields
  tky_sq_addr #(
      .SQ_DEPTH(SQ_DEPTH)
  ) u_addr (
      .clk            (clk),
      .s_disp_st_valid(s_disp_st_valid),
      .disp_sq_idx    (disp_sq_idx),
      .ent_valid      (sq_valid_vec),
      .aw_valid       (aw_valid),
      .aw_sq_idx      (aw_sq_idx),
      .aw_va          (aw_va),
      .aw_ppn0        (aw_ppn0),
      .aw_ppn1        (aw_ppn1),
      .aw_mask0       (aw_mask0),
      .aw_mask1       (aw_mask1),
      .aw_two_words   (aw_two_words),
      .rpl_pick_hot   (rpl_pick_hot),
      .rpl_va         (rpl_va),
      .atomic_hot     (atomic_hot),
      .m_amo_pa       (m_amo_pa),
      .stc_pick_hot   (stc_pick_hot),
      .stc_pick_va    (stc_pick_va),
      .stc_pick_answer(stc_pick_answer),
      .stc_answer     (stc_answer),
      .m_stc_data     (m_stc_data),
      .ent_va         (ent_va),
      .ent_ppn0       (ent_ppn0),
      .ent_ppn1       (ent_ppn1),
      .ent_word1      (ent_word1),
      .ent_mask0      (ent_mask0),
      .ent_mask1      (ent_mask1),
      .ent_two        (ent_two)
  );

  // Store data and atomic results
  tky_sq_data #(
      .SQ_DEPTH(SQ_DEPTH)
  ) u_data (
      .clk         (clk),
      .ent_valid   (sq_valid_vec),
      .s_std_valid (s_std_valid),
      .s_std_sq_idx(s_std_sq_idx),
      .s_std_data  (s_std_data),
      .atomic_hot  (atomic_hot),
      .m_amo_data  (m_amo_data),
      .ent_data    (ent_data)
  );

  // Pick committed atomics and the oldest fence, AMO or LR of each thread
  tky_amo_sq #(
      .SQ_DEPTH(SQ_DEPTH)
  ) u_amo_sq (
      .clk           (clk),
      .rst_n         (rst_n),
      .ent_valid     (sq_valid_vec),
      .ent_tid       (sq_tid_vec),
      .ent_atomic    (ent_atomic),
      .ent_lr        (ent_lr),
      .ent_order     (ent_order),
      .ent_cmt       (sq_cmt_vec),
      .ent_done      (ent_done),
      .ent_issued    (ent_issued),
      .ent_addr_done (ent_addr_done),
      .ent_data_valid(ent_data_valid),
      .ent_age       (ent_age),
      .csb_empty     (csb_empty),
      .atomic_hot    (atomic_hot),
      .order_hot     (order_hot)
  );

  // Split the page offset and the low page bits of each entry for the search
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_offset
      assign ent_offset[g*3+:3] = ent_va[g*`TKY_VA_W+:3];
      assign ent_word0[g*WORD_OFF_W+:WORD_OFF_W] = ent_va[g*`TKY_VA_W+3+:WORD_OFF_W];
      assign ent_vpn[g*`TKY_PAGE_TAG_W+:`TKY_PAGE_TAG_W] =
          ent_va[g*`TKY_VA_W+`TKY_PAGE_OFF_W+:`TKY_PAGE_TAG_W];
    end
  endgenerate

  // Forward search per load pipe
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_fwd
      tky_sq_fwd #(
          .SQ_DEPTH(SQ_DEPTH)
      ) u_fwd (
          .clk           (clk),
          .rst_n         (rst_n),
          .ent_search    (ent_search),
          .ent_leaving   (ent_leaving),
          .ent_tid       (sq_tid_vec),
          .ent_cmt       (sq_cmt_vec),
          .ent_rob       (sq_rob_vec),
          .ent_vpn       (ent_vpn),
          .ent_word0     (ent_word0),
          .ent_word1     (ent_word1),
          .ent_mask0     (ent_mask0),
          .ent_mask1     (ent_mask1),
          .ent_age       (ent_age),
          .ent_ppn0      (ent_ppn0),
          .ent_ppn1      (ent_ppn1),
          .ent_offset    (ent_offset),
          .ent_data      (ent_data),
          .ent_data_valid(ent_data_valid),
          .s_std_valid   (s_std_valid),
          .s_std_sq_idx  (s_std_sq_idx),
          .s_std_data    (s_std_data),
          .e1_valid      (fwd_e1_valid[g]),
          .e1_tid        (fwd_e1_tid[g*`TKY_TID_W+:`TKY_TID_W]),
          .e1_rob        (fwd_e1_rob[g*`TKY_ROB_W+:`TKY_ROB_W]),
          .e1_va         (fwd_e1_va[g*WORD_OFF_W+:WORD_OFF_W]),
          .e1_mask       (fwd_e1_mask[g*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]),
          .e1_vpn        (fwd_e1_vpn[g*`TKY_PAGE_TAG_W+:`TKY_PAGE_TAG_W]),
          .e1_ppn        (fwd_e1_ppn[g*`TKY_PAGE_TAG_W+:`TKY_PAGE_TAG_W]),
          .fwd_cand      (fwd_cand[g]),
          .fwd_ppn       (fwd_ppn[g*`TKY_PPN_W+:`TKY_PPN_W]),
          .fwd_covers    (fwd_covers[g]),
          .fwd_data_valid(fwd_data_valid[g]),
          .fwd_data      (fwd_data[g*`TKY_XLEN+:`TKY_XLEN]),
          .fwd_sq_idx    (fwd_sq_idx[g*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W]),
          .fwd_alias     (fwd_alias[g]),
          .fwd_alias_idx (fwd_alias_idx[g*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W])
      );
    end
  endgenerate

  // Copy committed stores to the CSB, one stage per thread
  generate
    for (g = 0; g < `TKY_MAX_THREADS; g = g + 1) begin : g_copy
      tky_sq_copy #(
          .SQ_DEPTH(SQ_DEPTH),
          .THREAD  (g),
          .ENABLE  (g < THREADS)
      ) u_copy (
          .clk           (clk),
          .rst_n         (rst_n),
          .ent_valid     (sq_valid_vec),
          .ent_tid       (sq_tid_vec),
          .ent_cmt       (sq_cmt_vec),
          .ent_staged    (ent_staged),
          .ent_store     (ent_store),
          .ent_age       (ent_age),
          .ent_va        (ent_va),
          .ent_ppn0      (ent_ppn0),
          .ent_ppn1      (ent_ppn1),
          .ent_word1     (ent_word1),
          .ent_mask0     (ent_mask0),
          .ent_mask1     (ent_mask1),
          .ent_two       (ent_two),
          .ent_data      (ent_data),
          .stage_load_hot(stage_load_hot[g*N+:N]),
          .copy_done_hot (copy_done_hot[g*N+:N]),
          .copy_valid    (sq2csb_valid[g]),
          .copy_line     (sq2csb_line[g*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .copy_word     (sq2csb_word[g*3+:3]),
          .copy_mask     (sq2csb_mask[g*2*`TKY_WORD_BYTES+:2*`TKY_WORD_BYTES]),
          .copy_data     (sq2csb_data[g*2*`TKY_XLEN+:2*`TKY_XLEN]),
          .copy_ready    (csb2sq_ready[g])
      );
    end
  endgenerate

endmodule
