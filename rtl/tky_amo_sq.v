// Store-queue atomic picks

`include "tky_lsu_defs.vh"

module tky_amo_sq #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Entries
    input wire [         SQ_DEPTH-1:0] ent_valid,
    input wire [         SQ_DEPTH-1:0] ent_tid,
    input wire [         SQ_DEPTH-1:0] ent_atomic,
    input wire [         SQ_DEPTH-1:0] ent_lr,
    input wire [         SQ_DEPTH-1:0] ent_order,
    input wire [         SQ_DEPTH-1:0] ent_cmt,
    input wire [         SQ_DEPTH-1:0] ent_done,
    input wire [         SQ_DEPTH-1:0] ent_issued,
    input wire [         SQ_DEPTH-1:0] ent_addr_done,
    input wire [         SQ_DEPTH-1:0] ent_data_valid,
    input wire [SQ_DEPTH*SQ_DEPTH-1:0] ent_age,
    input wire [ `TKY_MAX_THREADS-1:0] csb_empty,

    // Picks of each thread, one-hot, read by index in the parts that hold the fields
    output reg [`TKY_MAX_THREADS*SQ_DEPTH-1:0] atomic_hot,
    output reg [`TKY_MAX_THREADS*SQ_DEPTH-1:0] order_hot
);

  localparam N = SQ_DEPTH;

  reg [N-1:0] same_tid;
  reg [N-1:0] ready;
  reg [N-1:0] order_oldest;

  // Find committed atomics that may go to the cache, at most one per thread
  always @(*) begin : ready_find
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      same_tid = ~(ent_tid ^{N{ent_tid[i]}});
      ready[i] = ent_valid[i] && ent_atomic[i] && ent_cmt[i] && !ent_issued[i] &&
          ent_addr_done[i] && (ent_data_valid[i] || ent_lr[i]) && csb_empty[ent_tid[i]] &&
          !(|(ent_valid & same_tid & ent_age[i*N+:N]));
    end
  end

  // Find each thread's oldest incomplete fence, AMO or LR for the ordering search
  always @(*) begin : order_oldest_find
    integer i;
    reg [N-1:0] order_cand;
    order_cand = ent_valid & ~ent_done & ent_order;
    for (i = 0; i < N; i = i + 1) begin
      order_oldest[i] = order_cand[i] &&
          !(|(order_cand & ~(ent_tid ^ {N{ent_tid[i]}}) & ent_age[i*N+:N]));
    end
  end

  // Register both picks per thread
  always @(posedge clk) begin
    if (!rst_n) begin
      atomic_hot <= {(`TKY_MAX_THREADS * N) {1'b0}};
      order_hot  <= {(`TKY_MAX_THREADS * N) {1'b0}};
    end else begin
      atomic_hot <= {ready & ent_tid, ready & ~ent_tid};
      order_hot  <= {order_oldest & ent_tid, order_oldest & ~ent_tid};
    end
  end

endmodule
