// Store queue forwarding search

`include "tky_lsu_defs.vh"

module tky_sq_fwd #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Entry state
    input wire [                    SQ_DEPTH-1:0] ent_valid,
    input wire [                    SQ_DEPTH-1:0] ent_search,
    input wire [                    SQ_DEPTH-1:0] ent_tid,
    input wire [                    SQ_DEPTH-1:0] ent_cmt,
    input wire [         SQ_DEPTH*`TKY_ROB_W-1:0] ent_rob,
    input wire [SQ_DEPTH*(`TKY_PAGE_OFF_W-3)-1:0] ent_word0,
    input wire [SQ_DEPTH*(`TKY_PAGE_OFF_W-3)-1:0] ent_word1,
    input wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask0,
    input wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask1,
    input wire [           SQ_DEPTH*SQ_DEPTH-1:0] ent_age,
    input wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn0,
    input wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn1,
    input wire [                  SQ_DEPTH*3-1:0] ent_offset,
    input wire [          SQ_DEPTH*`TKY_XLEN-1:0] ent_data,
    input wire [                    SQ_DEPTH-1:0] ent_data_valid,

    // E1 request
    input wire                       e1_valid,
    input wire [     `TKY_TID_W-1:0] e1_tid,
    input wire [     `TKY_ROB_W-1:0] e1_rob,
    input wire [`TKY_PAGE_OFF_W-4:0] e1_va,
    input wire [`TKY_WORD_BYTES-1:0] e1_mask,

    // E2 request and result
    input  wire [   `TKY_PPN_W-1:0] e2_pa,
    input  wire                     e2_kill,
    output wire                     fwd_cand,
    output wire                     fwd_hit,
    output wire                     fwd_wait_data,
    output wire                     fwd_partial,
    output wire                     fwd_alias,
    output wire [    `TKY_XLEN-1:0] fwd_data,
    output reg  [`TKY_SQ_IDX_W-1:0] fwd_sq_idx
);

  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 8'h80;

  reg  [       SQ_DEPTH-1:0] candidate;
  reg  [       SQ_DEPTH-1:0] match_high;
  reg  [       SQ_DEPTH-1:0] youngest;
  reg                        e1_word1;

  reg                        e2_valid_reg;
  reg  [       SQ_DEPTH-1:0] e2_pick_reg;
  reg                        e2_word1_reg;
  reg  [`TKY_WORD_BYTES-1:0] e2_mask_reg;

  reg  [     `TKY_PPN_W-1:0] sel_ppn0;
  reg  [     `TKY_PPN_W-1:0] sel_ppn1;
  reg  [`TKY_WORD_BYTES-1:0] sel_mask0;
  reg  [`TKY_WORD_BYTES-1:0] sel_mask1;
  reg  [      `TKY_XLEN-1:0] sel_data;
  reg  [                2:0] sel_offset;
  wire [     `TKY_PPN_W-1:0] cand_ppn;
  wire [`TKY_WORD_BYTES-1:0] cand_mask;
  wire                       live;
  wire                       cand_data_valid;
  wire                       upper_equal;
  wire                       covers;
  wire                       active;


  // Match older same-thread stores on VA[11:3] and bytes
  always @(*) begin : e1_match
    integer i;
    candidate  = {SQ_DEPTH{1'b0}};
    match_high = {SQ_DEPTH{1'b0}};
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      match_high[i] = (ent_word1[i*WORD_OFF_W+:WORD_OFF_W] == e1_va) &&
          (|(ent_mask1[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] & e1_mask));
      candidate[i] = e1_valid && ent_search[i] && (ent_tid[i] == e1_tid) &&
          (ent_cmt[i] || (|((ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W] - e1_rob) & ROB_HALF))) &&
          (((ent_word0[i*WORD_OFF_W+:WORD_OFF_W] == e1_va) &&
            (|(ent_mask0[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] & e1_mask))) || match_high[i]);
    end
  end

  // Pick the youngest candidate with the age matrix
  always @(*) begin : e1_pick
    integer i;
    integer j;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      youngest[i] = candidate[i];
      for (j = 0; j < SQ_DEPTH; j = j + 1) begin
        if (candidate[j] && ent_age[j*SQ_DEPTH+i]) youngest[i] = 1'b0;
      end
    end
    e1_word1 = |(youngest & match_high);
  end

  // Register the pick
  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg <= 1'b0;
      e2_pick_reg  <= {SQ_DEPTH{1'b0}};
      e2_word1_reg <= 1'b0;
      e2_mask_reg  <= {`TKY_WORD_BYTES{1'b0}};
    end else begin
      e2_valid_reg <= |candidate;
      e2_pick_reg  <= youngest;
      e2_word1_reg <= e1_word1;
      e2_mask_reg  <= e1_mask;
    end
  end

  // Select the candidate's fields
  always @(*) begin : e2_select
    integer i;
    sel_ppn0   = {`TKY_PPN_W{1'b0}};
    sel_ppn1   = {`TKY_PPN_W{1'b0}};
    sel_mask0  = {`TKY_WORD_BYTES{1'b0}};
    sel_mask1  = {`TKY_WORD_BYTES{1'b0}};
    sel_data   = {`TKY_XLEN{1'b0}};
    sel_offset = 3'd0;
    fwd_sq_idx = {`TKY_SQ_IDX_W{1'b0}};
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (e2_pick_reg[i]) begin
        sel_ppn0   = sel_ppn0 | ent_ppn0[i*`TKY_PPN_W+:`TKY_PPN_W];
        sel_ppn1   = sel_ppn1 | ent_ppn1[i*`TKY_PPN_W+:`TKY_PPN_W];
        sel_mask0  = sel_mask0 | ent_mask0[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
        sel_mask1  = sel_mask1 | ent_mask1[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
        sel_data   = sel_data | ent_data[i*`TKY_XLEN+:`TKY_XLEN];
        sel_offset = sel_offset | ent_offset[i*3+:3];
        fwd_sq_idx = fwd_sq_idx | i[`TKY_SQ_IDX_W-1:0];
      end
    end
  end

  // Check the upper address, coverage and data
  assign live = |(e2_pick_reg & ent_valid);
  assign cand_data_valid = |(e2_pick_reg & ent_data_valid);
  assign cand_ppn = e2_word1_reg ? sel_ppn1 : sel_ppn0;
  assign cand_mask = e2_word1_reg ? sel_mask1 : sel_mask0;
  assign upper_equal = (cand_ppn == e2_pa);
  assign covers = ~|(e2_mask_reg & ~cand_mask);

  // A candidate released since E1 is already visible in the CSB, so it is dropped here.
  assign active = e2_valid_reg && live && !e2_kill;

  assign fwd_cand = active;
  assign fwd_alias = active && !upper_equal;
  assign fwd_partial = active && upper_equal && !covers;
  assign fwd_hit = active && upper_equal && covers && cand_data_valid;
  assign fwd_wait_data = active && upper_equal && covers && !cand_data_valid;

  // Place the store bytes where they sit in memory
  assign fwd_data = (sel_data << {sel_offset, 3'b000}) |
      (sel_data >> (7'd64 - {1'b0, sel_offset, 3'b000}));

endmodule
