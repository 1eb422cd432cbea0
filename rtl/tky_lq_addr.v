// Load queue addresses and offer fields

`include "tky_lsu_defs.vh"

module tky_lq_addr #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Issue record from the arbiter
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] rec_va,
    input wire [       LQ_DEPTH-1:0] wait_vec,

    // Commit lookup
    input  wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    output reg  [    2*`TKY_VA_W-1:0] cmt_va,

    // Entry fields for the offers
    input wire [           2*LQ_DEPTH-1:0] offer_next,
    input wire [ LQ_DEPTH*`TKY_SIZE_W-1:0] size_vec,
    input wire [             LQ_DEPTH-1:0] signed_vec,
    input wire [LQ_DEPTH*`TKY_FAULT_W-1:0] fault_vec,
    input wire [             LQ_DEPTH-1:0] high_vec,

    // Offer fields
    output reg  [   2*`TKY_VA_W-1:0] rpl_va,
    output reg  [ 2*`TKY_SIZE_W-1:0] rpl_size,
    output reg  [               1:0] rpl_signed,
    output reg  [2*`TKY_FAULT_W-1:0] rpl_prefault,
    output wire [   2*`TKY_VA_W-1:0] rpl_prefault_va
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam VA_W = `TKY_VA_W;
  localparam SIZE_W = `TKY_SIZE_W;
  localparam FAULT_W = `TKY_FAULT_W;
  localparam WORD_OFFSET_W = 3;

  // Issued address per entry
  reg [VA_W-1:0] va_reg[0:LQ_DEPTH-1];

  // Keep the issued address, without reset because no output reads it from a free entry
  always @(posedge clk) begin : store_address
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (wait_vec[i] && rec_valid[k] && rec_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          va_reg[i] <= rec_va[k*VA_W+:VA_W];
      end
    end
  end

  // Read the issued addresses of committed loads
  always @* begin : commit_lookup
    integer i;
    integer k;

    cmt_va = {(2 * VA_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) cmt_va[k*VA_W+:VA_W] = va_reg[i];
      end
    end
  end

  // Select the fields of the next offers
  reg [   2*VA_W-1:0] select_va;
  reg [ 2*SIZE_W-1:0] select_size;
  reg [          1:0] select_signed;
  reg [2*FAULT_W-1:0] select_fault;
  reg [          1:0] select_high;

  always @* begin : select_fields
    integer i;
    integer k;

    select_va = {(2 * VA_W) {1'b0}};
    select_size = {(2 * SIZE_W) {1'b0}};
    select_signed = 2'b00;
    select_fault = {(2 * FAULT_W) {1'b0}};
    select_high = 2'b00;
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (offer_next[k*LQ_DEPTH+i]) begin
          select_va[k*VA_W+:VA_W] = select_va[k*VA_W+:VA_W] | va_reg[i];
          select_size[k*SIZE_W+:SIZE_W] = select_size[k*SIZE_W+:SIZE_W] |
              size_vec[i*SIZE_W+:SIZE_W];
          select_signed[k] = select_signed[k] | signed_vec[i];
          select_fault[k*FAULT_W+:FAULT_W] = select_fault[k*FAULT_W+:FAULT_W] |
              fault_vec[i*FAULT_W+:FAULT_W];
          select_high[k] = select_high[k] | high_vec[i];
        end
      end
    end
  end

  // Register the offer fields, which stay fixed while their entry is ready
  reg [1:0] high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rpl_va <= {(2 * VA_W) {1'b0}};
      rpl_size <= {(2 * SIZE_W) {1'b0}};
      rpl_signed <= 2'b00;
      rpl_prefault <= {(2 * FAULT_W) {1'b0}};
      high_reg <= 2'b00;
    end else begin
      rpl_va <= select_va;
      rpl_size <= select_size;
      rpl_signed <= select_signed;
      rpl_prefault <= select_fault;
      high_reg <= select_high;
    end
  end

  // Point the fault at the high part when that part waited
  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_prefault
      wire [VA_W-1:0] offer_va = rpl_va[k*VA_W+:VA_W];

      assign rpl_prefault_va[k*VA_W+:VA_W] = high_reg[k] ?
          {offer_va[VA_W-1:WORD_OFFSET_W] + 1'b1, {WORD_OFFSET_W{1'b0}}} : offer_va;
    end
  endgenerate

endmodule
