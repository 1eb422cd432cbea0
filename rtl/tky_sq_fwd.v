// Store queue forwarding search

`include "tky_lsu_defs.vh"

module tky_sq_fwd #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Entry state
    input wire [                    SQ_DEPTH-1:0] ent_search,
    input wire [                    SQ_DEPTH-1:0] ent_leaving,
    input wire [                    SQ_DEPTH-1:0] ent_tid,
    input wire [                    SQ_DEPTH-1:0] ent_cmt,
    input wire [         SQ_DEPTH*`TKY_ROB_W-1:0] ent_rob,
    input wire [    SQ_DEPTH*`TKY_PAGE_TAG_W-1:0] ent_vpn,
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

    // Store data written in this cycle
    input wire                     s_std_valid,
    input wire [`TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input wire [    `TKY_XLEN-1:0] s_std_data,

    // E1 request
    input wire                       e1_valid,
    input wire [     `TKY_TID_W-1:0] e1_tid,
    input wire [     `TKY_ROB_W-1:0] e1_rob,
    input wire [`TKY_PAGE_OFF_W-4:0] e1_va,
    input wire [`TKY_WORD_BYTES-1:0] e1_mask,
    input wire [`TKY_PAGE_TAG_W-1:0] e1_vpn,
    input wire [`TKY_PAGE_TAG_W-1:0] e1_ppn,

    // E2 candidate
    output wire                     fwd_cand,
    output reg  [   `TKY_PPN_W-1:0] fwd_ppn,
    output reg                      fwd_covers,
    output reg                      fwd_data_valid,
    output wire [    `TKY_XLEN-1:0] fwd_data,
    output reg  [`TKY_SQ_IDX_W-1:0] fwd_sq_idx,

    // E2 store of another virtual page that may share the load's physical page
    output reg                     fwd_alias,
    output reg [`TKY_SQ_IDX_W-1:0] fwd_alias_idx
);

  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;
  localparam TAG_W = `TKY_PAGE_TAG_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 8'h80;

  reg  [       SQ_DEPTH-1:0] candidate;
  reg  [       SQ_DEPTH-1:0] match_high;
  reg  [       SQ_DEPTH-1:0] other_low;
  reg  [       SQ_DEPTH-1:0] other_high;
  reg  [       SQ_DEPTH-1:0] other_hit;
  reg  [  `TKY_SQ_IDX_W-1:0] other_idx;
  wire                       e1_first_word;
  reg  [       SQ_DEPTH-1:0] youngest;
  reg  [       SQ_DEPTH-1:0] std_hot;

  reg  [     `TKY_PPN_W-1:0] sel_ppn;
  reg  [`TKY_WORD_BYTES-1:0] sel_mask;
  reg  [      `TKY_XLEN-1:0] sel_data;
  reg  [                2:0] sel_offset;
  reg  [  `TKY_SQ_IDX_W-1:0] sel_idx;
  wire                       sel_written;

  reg                        e2_valid_reg;
  reg                        e2_live_reg;
  reg  [      `TKY_XLEN-1:0] e2_data_reg;
  reg  [                2:0] e2_offset_reg;

  // A part-1 match in the page's first double word comes from a store that crosses in from the
  // page before, whose page bits are not kept, so it stays a candidate
  assign e1_first_word = ~|e1_va;

  // Match older same-thread stores on VA[11:3] and bytes, and split them by VA[19:12]
  always @(*) begin : e1_match
    integer i;
    reg older;
    reg same_page;
    reg match_low;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      older = e1_valid && ent_search[i] && (ent_tid[i] == e1_tid) &&
          (ent_cmt[i] || (|((ent_rob[i*`TKY_ROB_W+:`TKY_ROB_W] - e1_rob) & ROB_HALF)));
      same_page = ent_vpn[i*TAG_W+:TAG_W] == e1_vpn;
      match_low = (ent_word0[i*WORD_OFF_W+:WORD_OFF_W] == e1_va) &&
          (|(ent_mask0[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] & e1_mask));
      match_high[i] = (ent_word1[i*WORD_OFF_W+:WORD_OFF_W] == e1_va) &&
          (|(ent_mask1[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] & e1_mask));
      candidate[i] = older && ((match_low && same_page) ||
                               (match_high[i] && (same_page || e1_first_word)));
      other_low[i] = older && !ent_leaving[i] && match_low && !same_page;
      other_high[i] = older && !ent_leaving[i] && match_high[i] && !same_page && !e1_first_word;
    end
  end

  // Compare the low PPN bits of the other pages' stores with the load's from the DTLB, so that a
  // synonym of the load's page parks the load instead of being passed over. The compare is done
  // in E1 and registered, because the entry PPNs come from tky_sq_addr and the flag goes on to the
  // load pipe, so a compare in E2 would cross two unit boundaries.
  always @(*) begin : e1_other_check
    integer i;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      other_hit[i] = (other_low[i] && (ent_ppn0[i*`TKY_PPN_W+:TAG_W] == e1_ppn)) ||
          (other_high[i] && (ent_ppn1[i*`TKY_PPN_W+:TAG_W] == e1_ppn));
    end
  end

  // Name the lowest-numbered store of another page for the load to wait on
  always @(*) begin : e1_other_pick
    integer i;
    other_idx = {`TKY_SQ_IDX_W{1'b0}};
    for (i = SQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (other_low[i] || other_high[i]) other_idx = i[`TKY_SQ_IDX_W-1:0];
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
  end

  // Decode the store data written in this cycle
  always @(*) begin : std_decode
    integer i;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      std_hot[i] = s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
    end
  end

  // Select the candidate's fields in E1, from its high word where that word matched
  always @(*) begin : e1_select
    integer i;
    sel_ppn    = {`TKY_PPN_W{1'b0}};
    sel_mask   = {`TKY_WORD_BYTES{1'b0}};
    sel_data   = {`TKY_XLEN{1'b0}};
    sel_offset = 3'd0;
    sel_idx    = {`TKY_SQ_IDX_W{1'b0}};
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (youngest[i]) begin
        sel_ppn = sel_ppn | (match_high[i] ? ent_ppn1[i*`TKY_PPN_W+:`TKY_PPN_W] :
                                              ent_ppn0[i*`TKY_PPN_W+:`TKY_PPN_W]);
        sel_mask = sel_mask | (match_high[i] ?
                               ent_mask1[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] :
                               ent_mask0[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]);
        sel_data = sel_data | ent_data[i*`TKY_XLEN+:`TKY_XLEN];
        sel_offset = sel_offset | ent_offset[i*3+:3];
        sel_idx = sel_idx | i[`TKY_SQ_IDX_W-1:0];
      end
    end
  end

  // Take store data that lands in this cycle, as a read in E2 would see it
  assign sel_written = |(youngest & std_hot);

  // Register the candidate
  // A candidate leaving after its hold is already visible in the CSB, so it is dropped at E2.
  always @(posedge clk) begin
    if (!rst_n) begin
      e2_valid_reg   <= 1'b0;
      e2_live_reg    <= 1'b0;
      fwd_data_valid <= 1'b0;
      fwd_covers     <= 1'b0;
      fwd_alias      <= 1'b0;
    end else begin
      e2_valid_reg   <= |candidate;
      e2_live_reg    <= ~|(youngest & ent_leaving);
      fwd_data_valid <= (|(youngest & ent_data_valid)) | sel_written;
      fwd_covers     <= ~|(e1_mask & ~sel_mask);
      fwd_alias      <= |other_hit;
    end
  end

  always @(posedge clk) begin
    fwd_ppn <= sel_ppn;
    fwd_sq_idx <= sel_idx;
    fwd_alias_idx <= other_idx;
    e2_offset_reg <= sel_offset;
    e2_data_reg <= sel_written ? s_std_data : sel_data;
  end

  assign fwd_cand = e2_valid_reg & e2_live_reg;

  // Place the store bytes where they sit in memory
  assign fwd_data = (e2_data_reg << {e2_offset_reg, 3'b000}) |
      (e2_data_reg >> (7'd64 - {1'b0, e2_offset_reg, 3'b000}));

endmodule
