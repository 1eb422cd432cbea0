// Committed store buffer candidate select

`include "tky_lsu_defs.vh"

module tky_csb_merge (
    // Thread of the load in E2
    input wire [`TKY_TID_W-1:0] tid,

    // Candidate of each thread's buffer
    input wire [               `TKY_MAX_THREADS-1:0] thread_cand,
    input wire [    `TKY_MAX_THREADS*`TKY_PPN_W-1:0] thread_ppn,
    input wire [               `TKY_MAX_THREADS-1:0] thread_covers,
    input wire [     `TKY_MAX_THREADS*`TKY_XLEN-1:0] thread_data,
    input wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] thread_idx,

    // Candidate of the load's thread
    output wire                      cand,
    output wire [    `TKY_PPN_W-1:0] ppn,
    output wire                      covers,
    output wire [     `TKY_XLEN-1:0] data,
    output wire [`TKY_CSB_IDX_W-1:0] idx
);

  // Select by the load's thread, so that no candidate crosses threads
  assign cand = thread_cand[tid];
  assign ppn = thread_ppn[tid*`TKY_PPN_W+:`TKY_PPN_W];
  assign covers = thread_covers[tid];
  assign data = thread_data[tid*`TKY_XLEN+:`TKY_XLEN];
  assign idx = thread_idx[tid*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W];

endmodule
