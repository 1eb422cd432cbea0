// Store-queue atomic hand-over

`include "tky_lsu_defs.vh"

module tky_amo_sq #(
    parameter SQ_DEPTH = 48
) (
    // Entries
    input wire [            SQ_DEPTH-1:0] ent_valid,
    input wire [            SQ_DEPTH-1:0] ent_tid,
    input wire [            SQ_DEPTH-1:0] ent_fence,
    input wire [            SQ_DEPTH-1:0] ent_atomic,
    input wire [            SQ_DEPTH-1:0] ent_cmt,
    input wire [            SQ_DEPTH-1:0] ent_done,
    input wire [            SQ_DEPTH-1:0] ent_issued,
    input wire [            SQ_DEPTH-1:0] ent_addr_done,
    input wire [            SQ_DEPTH-1:0] ent_data_valid,
    input wire [   SQ_DEPTH*SQ_DEPTH-1:0] ent_age,
    input wire [ SQ_DEPTH*`TKY_SOP_W-1:0] ent_op,
    input wire [ SQ_DEPTH*`TKY_AMO_W-1:0] ent_func,
    input wire [SQ_DEPTH*`TKY_SIZE_W-1:0] ent_size,
    input wire [ SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn,
    input wire [  SQ_DEPTH*`TKY_VA_W-1:0] ent_va,
    input wire [  SQ_DEPTH*`TKY_XLEN-1:0] ent_data,
    input wire [ SQ_DEPTH*`TKY_ROB_W-1:0] ent_rob,
    input wire [    `TKY_MAX_THREADS-1:0] csb_empty,

    // Ready atomic per entry and per thread
    output reg  [                   SQ_DEPTH-1:0] ready_vec,
    output wire [           `TKY_MAX_THREADS-1:0] m_amo_valid,
    output reg  [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] m_amo_op,
    output reg  [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] m_amo_func,
    output reg  [           `TKY_MAX_THREADS-1:0] m_amo_dword,
    output reg  [ `TKY_MAX_THREADS*`TKY_PA_W-1:0] m_amo_pa,
    output reg  [ `TKY_MAX_THREADS*`TKY_XLEN-1:0] m_amo_data,

    // Oldest incomplete fence, AMO or LR per thread
    output reg [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob
);

  localparam N = SQ_DEPTH;

  reg [N-1:0] same_tid;
  reg [N-1:0] order_cand;
  reg [N-1:0] order_oldest;

  // Find committed atomics that may go to the cache, at most one per thread
  always @(*) begin : ready_find
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      same_tid = ~(ent_tid ^{N{ent_tid[i]}});
      ready_vec[i] = ent_valid[i] && ent_atomic[i] && ent_cmt[i] && !ent_issued[i] &&
          ent_addr_done[i] &&
          (ent_data_valid[i] || (ent_op[i*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_LR)) &&
          csb_empty[ent_tid[i]] && !(|(ent_valid & same_tid & ent_age[i*N+:N]));
    end
  end

  // Present each thread's atomic
  always @(*) begin : request_mux
    integer i;
    integer t;
    m_amo_op    = {(`TKY_MAX_THREADS * `TKY_SOP_W) {1'b0}};
    m_amo_func  = {(`TKY_MAX_THREADS * `TKY_AMO_W) {1'b0}};
    m_amo_dword = {`TKY_MAX_THREADS{1'b0}};
    m_amo_pa    = {(`TKY_MAX_THREADS * `TKY_PA_W) {1'b0}};
    m_amo_data  = {(`TKY_MAX_THREADS * `TKY_XLEN) {1'b0}};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (ready_vec[i] && (ent_tid[i] == t[`TKY_TID_W-1:0])) begin
          m_amo_op[t*`TKY_SOP_W+:`TKY_SOP_W] = ent_op[i*`TKY_SOP_W+:`TKY_SOP_W];
          m_amo_func[t*`TKY_AMO_W+:`TKY_AMO_W] = ent_func[i*`TKY_AMO_W+:`TKY_AMO_W];
          m_amo_dword[t] = (ent_size[i*`TKY_SIZE_W+:`TKY_SIZE_W] == `TKY_SIZE_D);
          m_amo_pa[t*`TKY_PA_W+:`TKY_PA_W] = {
            ent_ppn[i*`TKY_PPN_W+:`TKY_PPN_W], ent_va[i*`TKY_VA_W+:`TKY_PAGE_OFF_W]
          };
          m_amo_data[t*`TKY_XLEN+:`TKY_XLEN] = ent_data[i*`TKY_XLEN+:`TKY_XLEN];
        end
      end
    end
  end

  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_valid
      assign m_amo_valid[thread] = |(ready_vec & ((thread == 1) ? ent_tid : ~ent_tid));
    end
  endgenerate

  // Find each thread's oldest incomplete fence, AMO or LR for the ordering search
  always @(*) begin : order_oldest_find
    integer i;
    integer t;
    for (i = 0; i < N; i = i + 1) begin
      order_cand[i] = ent_valid[i] && !ent_done[i] &&
          (ent_fence[i] || (ent_op[i*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_AMO) ||
           (ent_op[i*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_LR));
    end
    for (i = 0; i < N; i = i + 1) begin
      order_oldest[i] = order_cand[i] &&
          !(|(order_cand & ~(ent_tid ^ {N{ent_tid[i]}}) & ent_age[i*N+:N]));
    end
    sq_atomic_pending = {`TKY_MAX_THREADS{1'b0}};
    sq_atomic_rob = {(`TKY_MAX_THREADS * `TKY_ROB_W) {1'b0}};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      for (i = 0; i < N; i = i + 1) begin
        if (order_oldest[i] && (ent_tid[i] == t[`TKY_TID_W-1:0])) begin
          sq_atomic_pending[t] = 1'b1;
          sq_atomic_rob[t*`TKY_ROB_W+:`TKY_ROB_W] = ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W];
        end
      end
    end
  end

endmodule
