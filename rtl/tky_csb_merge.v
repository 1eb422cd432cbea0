// Committed store buffer thread select and merge

`include "tky_lsu_defs.vh"

module tky_csb_merge (
    // Forward search and drain results, tagged by thread
    input wire [             1:0] fwd_e1_valid,
    input wire [2*`TKY_TID_W-1:0] fwd_e1_tid,
    input wire                    drain_done_valid,
    input wire [  `TKY_TID_W-1:0] drain_done_tid,
    input wire                    drain_retry_valid,
    input wire [  `TKY_TID_W-1:0] drain_retry_tid,
    input wire                    drain_error_valid,
    input wire [  `TKY_TID_W-1:0] drain_error_tid,

    // Per-thread strobes
    output reg [`TKY_MAX_THREADS*2-1:0] thread_e1_valid,
    output reg [  `TKY_MAX_THREADS-1:0] thread_done_valid,
    output reg [  `TKY_MAX_THREADS-1:0] thread_retry_valid,
    output reg [  `TKY_MAX_THREADS-1:0] thread_error_valid,

    // Per-thread forward results
    input wire [               `TKY_MAX_THREADS*2-1:0] thread_cand,
    input wire [               `TKY_MAX_THREADS*2-1:0] thread_hit,
    input wire [               `TKY_MAX_THREADS*2-1:0] thread_partial,
    input wire [               `TKY_MAX_THREADS*2-1:0] thread_alias,
    input wire [     `TKY_MAX_THREADS*2*`TKY_XLEN-1:0] thread_data,
    input wire [`TKY_MAX_THREADS*2*`TKY_CSB_IDX_W-1:0] thread_idx,

    // Merged forward results
    output wire [                 1:0] fwd_cand,
    output wire [                 1:0] fwd_hit,
    output wire [                 1:0] fwd_partial,
    output wire [                 1:0] fwd_alias,
    output wire [     2*`TKY_XLEN-1:0] fwd_data,
    output wire [2*`TKY_CSB_IDX_W-1:0] fwd_csb_idx
);

  // Steer each strobe to its own thread
  always @(*) begin : steer
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      thread_e1_valid[t*2] = fwd_e1_valid[0] && (fwd_e1_tid[0+:`TKY_TID_W] == t[`TKY_TID_W-1:0]);
      thread_e1_valid[t*2+1] = fwd_e1_valid[1] && (fwd_e1_tid[`TKY_TID_W+:`TKY_TID_W] == t[`TKY_TID_W-1:0]);
      thread_done_valid[t] = drain_done_valid && (drain_done_tid == t[`TKY_TID_W-1:0]);
      thread_retry_valid[t] = drain_retry_valid && (drain_retry_tid == t[`TKY_TID_W-1:0]);
      thread_error_valid[t] = drain_error_valid && (drain_error_tid == t[`TKY_TID_W-1:0]);
    end
  end

  // Merge the threads' results, of which only the load's own thread can report
  assign fwd_cand = thread_cand[1:0] | thread_cand[3:2];
  assign fwd_hit = thread_hit[1:0] | thread_hit[3:2];
  assign fwd_partial = thread_partial[1:0] | thread_partial[3:2];
  assign fwd_alias = thread_alias[1:0] | thread_alias[3:2];
  assign fwd_data = thread_data[0+:2*`TKY_XLEN] | thread_data[2*`TKY_XLEN+:2*`TKY_XLEN];
  assign fwd_csb_idx = thread_idx[0+:2*`TKY_CSB_IDX_W] |
      thread_idx[2*`TKY_CSB_IDX_W+:2*`TKY_CSB_IDX_W];

endmodule
