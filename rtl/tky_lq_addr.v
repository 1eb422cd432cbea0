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

    // Committed addresses for training, a cycle after the commit
    input  wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    output reg  [    2*`TKY_VA_W-1:0] trn_va,

    // Writeback from E3, for the high part of a parked split load
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_park,
    input wire [                1:0] wb_high,

    // Replay offers kept unless taken, and their candidates
    input wire [                1:0] offer_hold,
    input wire [2*`TKY_LQ_IDX_W-1:0] cand_lq_idx,
    input wire [                1:0] rpl_take,

    // Offer fields
    output reg [2*`TKY_VA_W-1:0] rpl_va,
    output reg [2*`TKY_VA_W-1:0] rpl_prefault_va
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam VA_W = `TKY_VA_W;
  localparam WORD_OFFSET_W = 3;

  // Issued address per entry
  reg [VA_W-1:0] va_reg[0:LQ_DEPTH-1];

  // Keep the issued address, without reset because no output reads it from a free entry. The
  // write does not wait for the entry state, because a load may issue in its dispatch cycle.
  always @(posedge clk) begin : store_address
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (rec_valid[k] && rec_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          va_reg[i] <= rec_va[k*VA_W+:VA_W];
      end
    end
  end

  // Read the issued addresses of committed loads
  reg [2*VA_W-1:0] commit_va;

  always @* begin : commit_lookup
    integer i;
    integer k;

    commit_va = {(2 * VA_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) commit_va[k*VA_W+:VA_W] = va_reg[i];
      end
    end
  end

  // Register them for the training of the address predictor
  always @(posedge clk) begin
    if (!rst_n) trn_va <= {(2 * VA_W) {1'b0}};
    else trn_va <= commit_va;
  end

  // Keep the high part flag of each parked load. It is read only with a fault, which only a
  // parking writeback of the same load can have set.
  reg [         1:0] wb_valid_reg;
  reg [ 2*IDX_W-1:0] wb_lq_idx_reg;
  reg [         1:0] wb_park_reg;
  reg [         1:0] wb_high_reg;
  reg [LQ_DEPTH-1:0] high_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_reg  <= 2'b00;
      wb_lq_idx_reg <= {(2 * IDX_W) {1'b0}};
      wb_park_reg   <= 2'b00;
      wb_high_reg   <= 2'b00;
    end else begin
      wb_valid_reg  <= wb_valid;
      wb_lq_idx_reg <= wb_lq_idx;
      wb_park_reg   <= wb_park;
      wb_high_reg   <= wb_high;
    end
  end

  always @(posedge clk) begin : store_high
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (wb_valid_reg[k] && wb_park_reg[k] && wb_lq_idx_reg[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          high_reg[i] <= wb_high_reg[k];
      end
    end
  end

  // Read the address of both replay candidates, and the first byte of the high part
  reg [VA_W-1:0] cand_va      [0:1];
  reg            cand_high    [0:1];
  reg [VA_W-1:0] cand_fault_va[0:1];

  always @* begin : read_candidates
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      cand_va[k]   = {VA_W{1'b0}};
      cand_high[k] = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (cand_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          cand_va[k]   = va_reg[i];
          cand_high[k] = high_reg[i];
        end
      end
      cand_fault_va[k] = cand_high[k] ?
          {cand_va[k][VA_W-1:WORD_OFFSET_W] + 1'b1, {WORD_OFFSET_W{1'b0}}} : cand_va[k];
    end
  end

  // Load the offer fields of each free slot the way the pick loads its index
  always @(posedge clk) begin : load_offers
    integer k;
    reg source;
    reg [1:0] keep;

    keep = offer_hold & ~rpl_take;
    if (!rst_n) begin
      rpl_va <= {(2 * VA_W) {1'b0}};
      rpl_prefault_va <= {(2 * VA_W) {1'b0}};
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        source = k == 1 && !keep[0];
        if (!keep[k]) begin
          rpl_va[k*VA_W+:VA_W] <= cand_va[source];
          rpl_prefault_va[k*VA_W+:VA_W] <= cand_fault_va[source];
        end
      end
    end
  end

endmodule
