// Store queue copy stage to the CSB

`include "tky_lsu_defs.vh"

module tky_sq_copy #(
    parameter SQ_DEPTH = 48,
    parameter THREAD   = 0,
    parameter ENABLE   = 1
) (
    input wire clk,
    input wire rst_n,

    // Entry state
    input wire [                    SQ_DEPTH-1:0] ent_valid,
    input wire [                    SQ_DEPTH-1:0] ent_tid,
    input wire [                    SQ_DEPTH-1:0] ent_cmt,
    input wire [                    SQ_DEPTH-1:0] ent_staged,
    input wire [                    SQ_DEPTH-1:0] ent_store,
    input wire [           SQ_DEPTH*SQ_DEPTH-1:0] ent_age,
    input wire [          SQ_DEPTH*`TKY_VA_W-1:0] ent_va,
    input wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn0,
    input wire [         SQ_DEPTH*`TKY_PPN_W-1:0] ent_ppn1,
    input wire [SQ_DEPTH*(`TKY_PAGE_OFF_W-3)-1:0] ent_word1,
    input wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask0,
    input wire [    SQ_DEPTH*`TKY_WORD_BYTES-1:0] ent_mask1,
    input wire [                    SQ_DEPTH-1:0] ent_two,
    input wire [          SQ_DEPTH*`TKY_XLEN-1:0] ent_data,

    // Entry updates
    output reg [SQ_DEPTH-1:0] stage_load_hot,
    output reg [SQ_DEPTH-1:0] copy_done_hot,

    // Copy port
    output wire                         copy_valid,
    output wire [ `TKY_LINE_ADDR_W-1:0] copy_line,
    output wire [                  2:0] copy_word,
    output wire [2*`TKY_WORD_BYTES-1:0] copy_mask,
    output wire [      2*`TKY_XLEN-1:0] copy_data,
    input  wire                         copy_ready
);

  localparam N = SQ_DEPTH;
  localparam WORD_OFF_W = `TKY_PAGE_OFF_W - 3;
  localparam LINE_OFF_W = 6;

  reg  [                N-1:0] waiting;
  reg  [                N-1:0] oldest;
  reg  [        `TKY_VA_W-1:0] pick_va;
  reg  [       `TKY_PPN_W-1:0] pick_ppn0;
  reg  [       `TKY_PPN_W-1:0] pick_ppn1;
  reg  [       WORD_OFF_W-1:0] pick_word1;
  reg  [  `TKY_WORD_BYTES-1:0] pick_mask0;
  reg  [  `TKY_WORD_BYTES-1:0] pick_mask1;
  reg                          pick_two;
  reg  [        `TKY_XLEN-1:0] pick_data;
  reg  [    `TKY_SQ_IDX_W-1:0] pick_idx;
  wire                         pick_store;

  reg                          stage_valid_reg;
  reg  [    `TKY_SQ_IDX_W-1:0] stage_idx_reg;
  reg                          stage_high_reg;
  reg                          stage_cross_reg;
  reg  [ `TKY_LINE_ADDR_W-1:0] stage_line0_reg;
  reg  [ `TKY_LINE_ADDR_W-1:0] stage_line1_reg;
  reg  [                  2:0] stage_word_reg;
  reg  [2*`TKY_WORD_BYTES-1:0] stage_mask_reg;
  reg  [        `TKY_XLEN-1:0] stage_data_reg;
  wire                         fire;
  wire                         last;
  wire                         can_load;

  // Find the oldest committed entry of the thread not yet staged
  always @(*) begin : oldest_committed
    integer i;
    integer j;
    for (i = 0; i < N; i = i + 1) begin
      waiting[i] = (ENABLE != 0) && ent_valid[i] && ent_cmt[i] && !ent_staged[i] &&
          (ent_tid[i] == THREAD[`TKY_TID_W-1:0]);
    end
    for (i = 0; i < N; i = i + 1) begin
      oldest[i] = waiting[i];
      for (j = 0; j < N; j = j + 1) begin
        if (waiting[j] && ent_age[i*N+j]) oldest[i] = 1'b0;
      end
    end
  end

  // Select its fields
  always @(*) begin : pick_fields
    integer i;
    pick_va = {`TKY_VA_W{1'b0}};
    pick_ppn0 = {`TKY_PPN_W{1'b0}};
    pick_ppn1 = {`TKY_PPN_W{1'b0}};
    pick_word1 = {WORD_OFF_W{1'b0}};
    pick_mask0 = {`TKY_WORD_BYTES{1'b0}};
    pick_mask1 = {`TKY_WORD_BYTES{1'b0}};
    pick_two = 1'b0;
    pick_data = {`TKY_XLEN{1'b0}};
    pick_idx = {`TKY_SQ_IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (oldest[i]) begin
        pick_va = pick_va | ent_va[i*`TKY_VA_W+:`TKY_VA_W];
        pick_ppn0 = pick_ppn0 | ent_ppn0[i*`TKY_PPN_W+:`TKY_PPN_W];
        pick_ppn1 = pick_ppn1 | ent_ppn1[i*`TKY_PPN_W+:`TKY_PPN_W];
        pick_word1 = pick_word1 | ent_word1[i*WORD_OFF_W+:WORD_OFF_W];
        pick_mask0 = pick_mask0 | ent_mask0[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
        pick_mask1 = pick_mask1 | ent_mask1[i*`TKY_WORD_BYTES+:`TKY_WORD_BYTES];
        pick_two = pick_two | ent_two[i];
        pick_data = pick_data | ent_data[i*`TKY_XLEN+:`TKY_XLEN];
        pick_idx = pick_idx | i[`TKY_SQ_IDX_W-1:0];
      end
    end
  end

  // A fence at the head holds back every younger store of the thread.
  assign pick_store = |(oldest & ent_store);

  // Handshake
  assign fire = stage_valid_reg && copy_ready;
  assign last = fire && (!stage_cross_reg || stage_high_reg);
  assign can_load = !stage_valid_reg || last;

  always @(*) begin : entry_updates
    integer i;
    stage_load_hot = (can_load && pick_store) ? oldest : {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      copy_done_hot[i] = last && (stage_idx_reg == i[`TKY_SQ_IDX_W-1:0]);
    end
  end

  // Load the stage with the pick, or step to the high word of a line-crossing store
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= 1'b0;
      stage_idx_reg   <= {`TKY_SQ_IDX_W{1'b0}};
      stage_high_reg  <= 1'b0;
      stage_cross_reg <= 1'b0;
    end else if (can_load) begin
      stage_valid_reg <= pick_store;
      stage_idx_reg   <= pick_idx;
      stage_high_reg  <= 1'b0;
      stage_cross_reg <= pick_two && (pick_va[LINE_OFF_W-1:3] == 3'd7);
    end else if (fire) begin
      stage_high_reg <= 1'b1;
    end
  end

  // Store the stage payload without reset, because the stage valid bit guards it
  always @(posedge clk) begin
    if (can_load) begin
      stage_line0_reg <= {pick_ppn0, pick_va[`TKY_PAGE_OFF_W-1:LINE_OFF_W]};
      stage_line1_reg <= {pick_ppn1, pick_word1[WORD_OFF_W-1:3]};
      stage_word_reg <= pick_va[LINE_OFF_W-1:3];
      stage_mask_reg <= {(pick_two ? pick_mask1 : {`TKY_WORD_BYTES{1'b0}}), pick_mask0};
      stage_data_reg  <= (pick_data << {pick_va[2:0], 3'b000}) |
          (pick_data >> (7'd64 - {1'b0, pick_va[2:0], 3'b000}));
    end
  end

  // Present one line at a time, the high word of a line-crossing store second
  assign copy_valid = stage_valid_reg;
  assign copy_line = stage_high_reg ? stage_line1_reg : stage_line0_reg;
  assign copy_word = stage_high_reg ? 3'd0 : stage_word_reg;
  assign copy_mask = stage_high_reg ? {{`TKY_WORD_BYTES{1'b0}}, stage_mask_reg[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES]} :
      (stage_cross_reg ? {{`TKY_WORD_BYTES{1'b0}}, stage_mask_reg[`TKY_WORD_BYTES-1:0]} : stage_mask_reg);
  assign copy_data = {stage_data_reg, stage_data_reg};

endmodule
