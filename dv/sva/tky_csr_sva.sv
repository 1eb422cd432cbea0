// Register block checker

`include "tky_lsu_defs.vh"

module tky_csr_sva #(
    parameter THREADS    = 2,
    parameter LQ_DEPTH   = 64,
    parameter SQ_DEPTH   = 48,
    parameter MSHR_COUNT = 16
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   s_apb_psel,
    input wire                                   s_apb_penable,
    input wire                                   s_apb_pwrite,
    input wire                                   s_apb_pready,
    input wire                                   s_apb_pslverr,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_lq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_sq_cap,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_floor,
    input wire [`TKY_MAX_THREADS*`TKY_CNT_W-1:0] part_mshr_cap
);

  localparam W = `TKY_CNT_W;
  localparam [W:0] LQ_LIMIT = LQ_DEPTH[W:0];
  localparam [W:0] SQ_LIMIT = SQ_DEPTH[W:0];
  localparam [W:0] MSHR_LIMIT = MSHR_COUNT[W:0];
  localparam [W:0] SQ_FLOOR_LIMIT = SQ_LIMIT - `TKY_CMT_STORE_MAX;

  wire [W:0] lq_sum = part_lq_floor[W-1:0] + part_lq_floor[2*W-1:W];
  wire [W:0] sq_sum = part_sq_floor[W-1:0] + part_sq_floor[2*W-1:W];
  wire [W:0] mshr_sum = part_mshr_floor[W-1:0] + part_mshr_floor[2*W-1:W];
  wire [6*2*W-1:0] parts = {
    part_lq_floor, part_lq_cap, part_sq_floor, part_sq_cap, part_mshr_floor, part_mshr_cap
  };

  // Keep PREADY low in reset and high after it
  assert property (@(posedge clk) s_apb_pready == rst_n)
  else $error("csr: PREADY differs from the reset state");

  // Follow every setup phase with an access phase
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && !s_apb_penable |=> s_apb_psel && s_apb_penable)
  else $error("csr: APB setup phase not followed by an access phase");

  // Leave the partition unchanged after a refused write
  assert property (@(posedge clk) disable iff (!rst_n)
                   s_apb_psel && s_apb_penable && s_apb_pwrite && s_apb_pslverr |=> $stable(
      parts
  ))
  else $error("csr: refused write changed a partition register");

  // Keep the floors inside the pools and below the caps
  assert property (@(posedge clk) disable iff (!rst_n)
                   (lq_sum <= LQ_LIMIT) && (sq_sum <= SQ_LIMIT) && (mshr_sum <= MSHR_LIMIT))
  else $error("csr: floors exceed a pool");

  genvar t;
  generate
    for (t = 0; t < THREADS; t = t + 1) begin : g_thread
      assert property (@(posedge clk) disable iff (!rst_n)
                       (part_lq_floor[t*W+:W] <= part_lq_cap[t*W+:W]) &&
                       (part_sq_floor[t*W+:W] <= part_sq_cap[t*W+:W]) &&
                       (part_mshr_floor[t*W+:W] <= part_mshr_cap[t*W+:W]) &&
                       ({1'b0, part_sq_floor[t*W+:W]} <= SQ_FLOOR_LIMIT))
      else $error("csr: thread %0d floor above its cap or limit", t);
    end
  endgenerate

endmodule

bind tky_csr tky_csr_sva #(
    .THREADS(THREADS),
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH),
    .MSHR_COUNT(MSHR_COUNT)
) u_tky_csr_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .part_lq_floor(part_lq_floor),
    .part_lq_cap(part_lq_cap),
    .part_sq_floor(part_sq_floor),
    .part_sq_cap(part_sq_cap),
    .part_mshr_floor(part_mshr_floor),
    .part_mshr_cap(part_mshr_cap)
);
