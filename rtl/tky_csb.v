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
    input wire [                      1:0] fwd_e1_valid,
    input wire [         2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire [2*(`TKY_PAGE_OFF_W-3)-1:0] fwd_e1_va,
    input wire [    2*`TKY_WORD_BYTES-1:0] fwd_e1_mask,

    // Candidates of both threads per load pipe, pipe 0 first (E2)
    output wire [               2*`TKY_MAX_THREADS-1:0] fwd_cand,
    output wire [    2*`TKY_MAX_THREADS*`TKY_PPN_W-1:0] fwd_ppn,
    output wire [               2*`TKY_MAX_THREADS-1:0] fwd_covers,
    output wire [     2*`TKY_MAX_THREADS*`TKY_XLEN-1:0] fwd_data,
    output wire [2*`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] fwd_csb_idx,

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

  wire [               `TKY_MAX_THREADS*2-1:0] thread_cand;
  wire [    `TKY_MAX_THREADS*2*`TKY_PPN_W-1:0] thread_ppn;
  wire [               `TKY_MAX_THREADS*2-1:0] thread_covers;
  wire [     `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] thread_data;
  wire [`TKY_MAX_THREADS*2*`TKY_CSB_IDX_W-1:0] thread_idx;

  // One buffer per thread
  genvar t;
  genvar p;
  generate
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin : g_thread
      tky_csb_thread #(
          .ENABLE(t < THREADS),
          .THREAD(t)
      ) u_thread (
          .clk              (clk),
          .rst_n            (rst_n),
          .copy_valid       (sq2csb_valid[t]),
          .copy_line        (sq2csb_line[t*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .copy_word        (sq2csb_word[t*3+:3]),
          .copy_mask        (sq2csb_mask[t*2*`TKY_WORD_BYTES+:2*`TKY_WORD_BYTES]),
          .copy_data        (sq2csb_data[t*2*`TKY_XLEN+:2*`TKY_XLEN]),
          .copy_ready       (csb2sq_ready[t]),
          .fwd_e1_valid     (fwd_e1_valid),
          .fwd_e1_tid       (fwd_e1_tid),
          .fwd_e1_va        (fwd_e1_va),
          .fwd_e1_mask      (fwd_e1_mask),
          .fwd_cand         (thread_cand[t*2+:2]),
          .fwd_ppn          (thread_ppn[t*2*`TKY_PPN_W+:2*`TKY_PPN_W]),
          .fwd_covers       (thread_covers[t*2+:2]),
          .fwd_data         (thread_data[t*2*`TKY_XLEN+:2*`TKY_XLEN]),
          .fwd_csb_idx      (thread_idx[t*2*`TKY_CSB_IDX_W+:2*`TKY_CSB_IDX_W]),
          .drain_valid      (drain_valid[t]),
          .drain_csb_idx    (drain_csb_idx[t*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W]),
          .drain_line       (drain_line[t*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W]),
          .drain_mask       (drain_mask[t*`TKY_LINE_BYTES+:`TKY_LINE_BYTES]),
          .drain_data       (drain_data[t*`TKY_LINE_BITS+:`TKY_LINE_BITS]),
          .drain_take       (drain_take[t]),
          .drain_done_valid (drain_done_valid),
          .drain_done_tid   (drain_done_tid),
          .done_csb_idx     (drain_done_csb_idx),
          .drain_retry_valid(drain_retry_valid),
          .drain_retry_tid  (drain_retry_tid),
          .retry_csb_idx    (drain_retry_csb_idx),
          .retry_mshr_valid (drain_retry_mshr_valid),
          .retry_mshr_idx   (drain_retry_mshr_idx),
          .drain_error_valid(drain_error_valid),
          .drain_error_tid  (drain_error_tid),
          .error_csb_idx    (drain_error_csb_idx),
          .mshr_fill_valid  (mshr_fill_valid),
          .mshr_fill_idx    (mshr_fill_idx),
          .mshr_fill_error  (mshr_fill_error),
          .free_valid       (csb_free_valid[t]),
          .free_idx         (csb_free_idx[t*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W]),
          .empty            (csb_empty[t])
      );

      // Regroup the candidates by load pipe
      for (p = 0; p < 2; p = p + 1) begin : g_pipe
        localparam SLOT = p * `TKY_MAX_THREADS + t;
        assign fwd_cand[SLOT] = thread_cand[t*2+p];
        assign fwd_ppn[SLOT*`TKY_PPN_W+:`TKY_PPN_W] = thread_ppn[(t*2+p)*`TKY_PPN_W+:`TKY_PPN_W];
        assign fwd_covers[SLOT] = thread_covers[t*2+p];
        assign fwd_data[SLOT*`TKY_XLEN+:`TKY_XLEN] = thread_data[(t*2+p)*`TKY_XLEN+:`TKY_XLEN];
        assign fwd_csb_idx[SLOT*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] =
            thread_idx[(t*2+p)*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W];
      end
    end
  endgenerate

endmodule
