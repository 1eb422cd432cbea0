// Committed store buffer

`include "tky_lsu_defs.vh"

module tky_csb #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Copy from the SQ, one per thread
    input  wire [                  `TKY_MAX_THREADS-1:0] sq2csb_valid,
    input  wire [ `TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] sq2csb_line,
    input  wire [                `TKY_MAX_THREADS*3-1:0] sq2csb_word,
    input  wire [`TKY_MAX_THREADS*2*`TKY_WORD_BYTES-1:0] sq2csb_mask,
    input  wire [      `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] sq2csb_data,
    output wire [                  `TKY_MAX_THREADS-1:0] csb2sq_ready,

    // Forward search, one per load pipe
    input  wire [                      1:0] fwd_e1_valid,
    input  wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input  wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input  wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,
    input  wire [         2*`TKY_PPN_W-1:0] fwd_e2_pa,
    input  wire [                      1:0] fwd_e2_kill,
    output wire [                      1:0] fwd_cand,
    output wire [                      1:0] fwd_hit,
    output wire [                      1:0] fwd_partial,
    output wire [                      1:0] fwd_alias,
    output wire [          2*`TKY_XLEN-1:0] fwd_data,
    output wire [     2*`TKY_CSB_IDX_W-1:0] fwd_csb_idx,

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

    // Wake and status
    output wire [               `TKY_MAX_THREADS-1:0] csb_free_valid,
    output wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_free_idx,
    output wire [               `TKY_MAX_THREADS-1:0] csb_empty
);

  wire [`TKY_MAX_THREADS*2-1:0] thread_cand;
  wire [`TKY_MAX_THREADS*2-1:0] thread_hit;
  wire [`TKY_MAX_THREADS*2-1:0] thread_partial;
  wire [`TKY_MAX_THREADS*2-1:0] thread_alias;
  wire [`TKY_MAX_THREADS*2*`TKY_XLEN-1:0] thread_data;
  wire [`TKY_MAX_THREADS*2*`TKY_CSB_IDX_W-1:0] thread_idx;

  wire [`TKY_MAX_THREADS*2-1:0] thread_e1_valid;
  wire [`TKY_MAX_THREADS-1:0] thread_done_valid;
  wire [`TKY_MAX_THREADS-1:0] thread_retry_valid;
  wire [`TKY_MAX_THREADS-1:0] thread_error_valid;

  // Thread select and result merge
  tky_csb_merge u_merge (
      .fwd_e1_valid      (fwd_e1_valid),
      .fwd_e1_tid        (fwd_e1_tid),
      .drain_done_valid  (drain_done_valid),
      .drain_done_tid    (drain_done_tid),
      .drain_retry_valid (drain_retry_valid),
      .drain_retry_tid   (drain_retry_tid),
      .drain_error_valid (drain_error_valid),
      .drain_error_tid   (drain_error_tid),
      .thread_e1_valid   (thread_e1_valid),
      .thread_done_valid (thread_done_valid),
      .thread_retry_valid(thread_retry_valid),
      .thread_error_valid(thread_error_valid),
      .thread_cand       (thread_cand),
      .thread_hit        (thread_hit),
      .thread_partial    (thread_partial),
      .thread_alias      (thread_alias),
      .thread_data       (thread_data),
      .thread_idx        (thread_idx),
      .fwd_cand          (fwd_cand),
      .fwd_hit           (fwd_hit),
      .fwd_partial       (fwd_partial),
      .fwd_alias         (fwd_alias),
      .fwd_data          (fwd_data),
      .fwd_csb_idx       (fwd_csb_idx)
  );

  genvar t;
  generate
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin : g_thread
      tky_csb_thread #(
          .ENABLE(t < THREADS)
      ) u_thread (
          .clk             (clk),
          .rst_n           (rst_n),
          .copy_valid      (sq2csb_valid[t]),
          .copy_line       (sq2csb_line[t*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .copy_word       (sq2csb_word[t*3+:3]),
          .copy_mask       (sq2csb_mask[t*2*`TKY_WORD_BYTES+:2*`TKY_WORD_BYTES]),
          .copy_data       (sq2csb_data[t*2*`TKY_XLEN+:2*`TKY_XLEN]),
          .copy_ready      (csb2sq_ready[t]),
          .fwd_e1_valid    (thread_e1_valid[t*2+:2]),
          .fwd_e1_va       (fwd_e1_va),
          .fwd_e1_mask     (fwd_e1_mask),
          .fwd_e2_pa       (fwd_e2_pa),
          .fwd_e2_kill     (fwd_e2_kill),
          .fwd_cand        (thread_cand[t*2+:2]),
          .fwd_hit         (thread_hit[t*2+:2]),
          .fwd_partial     (thread_partial[t*2+:2]),
          .fwd_alias       (thread_alias[t*2+:2]),
          .fwd_data        (thread_data[t*2*`TKY_XLEN+:2*`TKY_XLEN]),
          .fwd_csb_idx     (thread_idx[t*2*`TKY_CSB_IDX_W+:2*`TKY_CSB_IDX_W]),
          .drain_valid     (drain_valid[t]),
          .drain_csb_idx   (drain_csb_idx[t*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W]),
          .drain_line      (drain_line[t*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .drain_mask      (drain_mask[t*`TKY_LINE_BYTES+:`TKY_LINE_BYTES]),
          .drain_data      (drain_data[t*`TKY_LINE_BITS+:`TKY_LINE_BITS]),
          .drain_take      (drain_take[t]),
          .done_valid      (thread_done_valid[t]),
          .done_csb_idx    (drain_done_csb_idx),
          .retry_valid     (thread_retry_valid[t]),
          .retry_csb_idx   (drain_retry_csb_idx),
          .retry_mshr_valid(drain_retry_mshr_valid),
          .retry_mshr_idx  (drain_retry_mshr_idx),
          .error_valid     (thread_error_valid[t]),
          .error_csb_idx   (drain_error_csb_idx),
          .mshr_fill_valid (mshr_fill_valid),
          .mshr_fill_idx   (mshr_fill_idx),
          .mshr_fill_error (mshr_fill_error),
          .free_valid      (csb_free_valid[t]),
          .free_idx        (csb_free_idx[t*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W]),
          .empty           (csb_empty[t])
      );
    end
  endgenerate

endmodule
