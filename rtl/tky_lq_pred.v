// Predicted launches and their address verification

`include "tky_lsu_defs.vh"

module tky_lq_pred #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [  2*`TKY_SIZE_W-1:0] s_disp_ld_size,
    input wire [                1:0] s_disp_ld_signed,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Predictions
    input wire [                1:0] lap_ld_valid,
    input wire [                1:0] lap_ld_launch,
    input wire [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] lap_ld_va,

    // Issue rule and entry release from the LQ
    input wire [LQ_DEPTH-1:0] blocked_vec,
    input wire [LQ_DEPTH-1:0] lq_freed,

    // Flush
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Launch offers to the arbiter
    output wire [                1:0] lch_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    output wire [   2*`TKY_TID_W-1:0] lch_tid,
    output wire [   2*`TKY_ROB_W-1:0] lch_rob,
    output wire [    2*`TKY_VA_W-1:0] lch_va,
    output wire [  2*`TKY_SIZE_W-1:0] lch_size,
    output wire [                1:0] lch_signed,
    input  wire [                1:0] lch_take,

    // Issue lookup and issue record. The verification registers its answer at the issue record,
    // so the E1 index is not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2*`TKY_LQ_IDX_W-1:0] look_lq_idx,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                1:0] look_verify,
    input  wire [                1:0] rec_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input  wire [    2*`TKY_VA_W-1:0] rec_va,

    // Predicted-launch writeback from E3
    input wire [                1:0] wbp_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wbp_lq_idx,
    input wire [                1:0] wbp_sent,
    input wire [  2*`TKY_PARK_W-1:0] wbp_cause,
    input wire [2*`TKY_SQ_IDX_W-1:0] wbp_wait,

    // Issued-load writeback from E3 with data read
    input wire [                1:0] wbx_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wbx_lq_idx,

    // Fills that wake launches waiting on an MSHR
    input wire                         mshr_fill_valid,
    input wire [  `TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                         mshr_fill_error,
    input wire [                  1:0] fill_hist_valid,
    input wire [2*`TKY_MSHR_IDX_W-1:0] fill_hist_idx,
    input wire [                  1:0] fill_hist_error,

    // Launches found by the load-load ordering search
    input wire [LQ_DEPTH-1:0] ord_discard_vec,

    // Verification results
    output wire [                   LQ_DEPTH-1:0] vf_done_vec,
    output wire [                   LQ_DEPTH-1:0] vf_rerun_vec,
    output wire [                            1:0] m_ldvf_valid,
    output wire [               2*`TKY_TID_W-1:0] m_ldvf_tid,
    output wire [               2*`TKY_ROB_W-1:0] m_ldvf_rob,
    output wire [            2*`TKY_LQ_IDX_W-1:0] m_ldvf_lq_idx,
    output wire [           `TKY_MAX_THREADS-1:0] addr_cand_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] addr_cand_rob,
    output wire [                            1:0] mis_valid,
    output wire [            2*`TKY_LQ_IDX_W-1:0] mis_lq_idx,
    output wire [                   LQ_DEPTH-1:0] pred_unread_vec,
    output wire [                   LQ_DEPTH-1:0] pred_open_vec,

    // Launches and mismatches for the counters
    output wire [             1:0] evt_launch_valid,
    output wire [2*`TKY_TID_W-1:0] evt_launch_tid,
    output wire [             1:0] evt_mis_valid,
    output wire [2*`TKY_TID_W-1:0] evt_mis_tid
);

  localparam IDX_W = `TKY_LQ_IDX_W;

  // Entries armed for a launch
  wire [           LQ_DEPTH-1:0] armed;

  // Compare results
  wire [                    1:0] cmp_valid;
  wire [            2*IDX_W-1:0] cmp_idx;
  wire [                    1:0] cmp_match;

  // Entry state shared by the parts
  wire [           LQ_DEPTH-1:0] issued;
  wire [           LQ_DEPTH-1:0] verify;
  wire [           LQ_DEPTH-1:0] known;
  wire [           LQ_DEPTH-1:0] match;
  wire [           LQ_DEPTH-1:0] launched;
  wire [           LQ_DEPTH-1:0] settled;
  wire [           LQ_DEPTH-1:0] sent;
  wire [           LQ_DEPTH-1:0] stale;
  wire [           LQ_DEPTH-1:0] entry_tid;
  wire [LQ_DEPTH*`TKY_ROB_W-1:0] entry_rob;

  tky_lq_pred_addr #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_addr (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .s_disp_ld_tid  (s_disp_ld_tid),
      .disp_ld_lq_idx (disp_ld_lq_idx),
      .lap_ld_valid   (lap_ld_valid),
      .lap_ld_launch  (lap_ld_launch),
      .lap_ld_lq_idx  (lap_ld_lq_idx),
      .lap_ld_va      (lap_ld_va),
      .lq_freed       (lq_freed),
      .armed          (armed),
      .blocked_vec    (blocked_vec),
      .lch_va         (lch_va),
      .lch_take       (lch_take),
      .rec_valid      (rec_valid),
      .rec_lq_idx     (rec_lq_idx),
      .rec_va         (rec_va),
      .cmp_valid      (cmp_valid),
      .cmp_idx        (cmp_idx),
      .cmp_match      (cmp_match),
      .mis_valid      (mis_valid),
      .mis_lq_idx     (mis_lq_idx),
      .evt_mis_valid  (evt_mis_valid),
      .evt_mis_tid    (evt_mis_tid),
      .issued         (issued)
  );

  tky_lq_pred_launch #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_launch (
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
      .lch_size        (lch_size),
      .lch_signed      (lch_signed),
      .lch_take        (lch_take),
      .rec_valid       (rec_valid),
      .rec_lq_idx      (rec_lq_idx),
      .wbp_valid       (wbp_valid),
      .wbp_lq_idx      (wbp_lq_idx),
      .wbp_sent        (wbp_sent),
      .wbp_cause       (wbp_cause),
      .wbp_wait        (wbp_wait),
      .wbx_valid       (wbx_valid),
      .wbx_lq_idx      (wbx_lq_idx),
      .mshr_fill_valid (mshr_fill_valid),
      .mshr_fill_idx   (mshr_fill_idx),
      .mshr_fill_error (mshr_fill_error),
      .fill_hist_valid (fill_hist_valid),
      .fill_hist_idx   (fill_hist_idx),
      .fill_hist_error (fill_hist_error),
      .ord_discard_vec (ord_discard_vec),
      .issued          (issued),
      .verify          (verify),
      .known           (known),
      .match           (match),
      .armed           (armed),
      .launched        (launched),
      .settled         (settled),
      .sent            (sent),
      .stale           (stale),
      .entry_tid       (entry_tid),
      .entry_rob       (entry_rob),
      .pred_unread_vec (pred_unread_vec),
      .pred_open_vec   (pred_open_vec),
      .evt_launch_valid(evt_launch_valid),
      .evt_launch_tid  (evt_launch_tid)
  );

  tky_lq_pred_verify #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_verify (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_disp_ld_valid(s_disp_ld_valid),
      .disp_ld_lq_idx (disp_ld_lq_idx),
      .lq_freed       (lq_freed),
      .s_flush_valid  (s_flush_valid),
      .s_flush_rob    (s_flush_rob),
      .look_verify    (look_verify),
      .rec_valid      (rec_valid),
      .rec_lq_idx     (rec_lq_idx),
      .cmp_valid      (cmp_valid),
      .cmp_idx        (cmp_idx),
      .cmp_match      (cmp_match),
      .launched       (launched),
      .settled        (settled),
      .sent           (sent),
      .stale          (stale),
      .entry_tid      (entry_tid),
      .entry_rob      (entry_rob),
      .ord_discard_vec(ord_discard_vec),
      .verify         (verify),
      .known          (known),
      .match          (match),
      .vf_done_vec    (vf_done_vec),
      .vf_rerun_vec   (vf_rerun_vec),
      .m_ldvf_valid   (m_ldvf_valid),
      .m_ldvf_tid     (m_ldvf_tid),
      .m_ldvf_rob     (m_ldvf_rob),
      .m_ldvf_lq_idx  (m_ldvf_lq_idx),
      .addr_cand_valid(addr_cand_valid),
      .addr_cand_rob  (addr_cand_rob)
  );

endmodule
