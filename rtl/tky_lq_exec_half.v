// Executed-load record, one half of the entries

`include "tky_lsu_defs.vh"

module tky_lq_exec_half #(
    parameter SQ_DEPTH = 48,
    parameter ENTRIES  = 32,
    parameter FIRST    = 0
) (
    input wire clk,
    input wire rst_n,

    // Writeback from E3, one per load pipe
    input wire [                  1:0] wb_valid,
    input wire [  2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                  1:0] wb_exec,
    input wire [                  1:0] wb_split,
    input wire [ 2*`TKY_PA_WORD_W-1:0] wb_pa0,
    input wire [2*`TKY_WORD_BYTES-1:0] wb_mask0,
    input wire [                  1:0] wb_fwd0,
    input wire [  2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx0,
    input wire [ 2*`TKY_PA_WORD_W-1:0] wb_pa1,
    input wire [2*`TKY_WORD_BYTES-1:0] wb_mask1,
    input wire [                  1:0] wb_fwd1,
    input wire [  2*`TKY_SQ_IDX_W-1:0] wb_fwd_idx1,

    // Store queue state
    input wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    input wire [           SQ_DEPTH-1:0] sq_release,
    input wire [                    1:0] s_stcmt_valid,
    input wire [    2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,

    // Entry release on commit or flush
    input wire [ENTRIES-1:0] lq_release,

    // Record per entry
    output reg [                ENTRIES-1:0] exec_vec,
    output reg [ ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa0,
    output reg [ENTRIES*`TKY_WORD_BYTES-1:0] exec_mask0,
    output reg [ ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa1,
    output reg [ENTRIES*`TKY_WORD_BYTES-1:0] exec_mask1,
    output reg [                ENTRIES-1:0] exec_split,
    output reg [                ENTRIES-1:0] exec_sent,
    output reg [                ENTRIES-1:0] exec_fwd0,
    output reg [     ENTRIES*`TKY_ROB_W-1:0] exec_fwd_rob0,
    output reg [                ENTRIES-1:0] exec_fwd1,
    output reg [     ENTRIES*`TKY_ROB_W-1:0] exec_fwd_rob1
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam SQ_IDX_W = `TKY_SQ_IDX_W;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam ROB_W = `TKY_ROB_W;

  // Source store index per part, kept to age the source when it commits
  reg [ENTRIES*SQ_IDX_W-1:0] fwd_idx0_reg;
  reg [ENTRIES*SQ_IDX_W-1:0] fwd_idx1_reg;

  // Mark the stores that leave the uncommitted set in this cycle or before
  reg [SQ_DEPTH-1:0] source_old_vec;

  always @* begin : mark_old
    integer n;

    for (n = 0; n < SQ_DEPTH; n = n + 1) begin
      source_old_vec[n] = sq_cmt_vec[n] || sq_release[n] ||
          (s_stcmt_valid[0] && s_stcmt_sq_idx[0+:SQ_IDX_W] == n[SQ_IDX_W-1:0]) ||
          (s_stcmt_valid[1] && s_stcmt_sq_idx[SQ_IDX_W+:SQ_IDX_W] == n[SQ_IDX_W-1:0]);
    end
  end

  // Select one store-queue bit by index
  function automatic select_sq;
    input [SQ_DEPTH-1:0] vector;
    input [SQ_IDX_W-1:0] index;
    integer n;
    begin
      select_sq = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        select_sq = select_sq | (vector[n] & (index == n[SQ_IDX_W-1:0]));
      end
    end
  endfunction

  // Select one store's ROB index
  function automatic [ROB_W-1:0] select_rob;
    input [SQ_IDX_W-1:0] index;
    integer n;
    begin
      select_rob = {ROB_W{1'b0}};
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (index == n[SQ_IDX_W-1:0]) select_rob = select_rob | sq_rob_vec[n*ROB_W+:ROB_W];
      end
    end
  endfunction

  // Classify the written parts
  reg [      1:0] write_young0;
  reg [      1:0] write_young1;
  reg [ROB_W-1:0] write_rob0   [0:1];
  reg [ROB_W-1:0] write_rob1   [0:1];

  always @* begin : classify_sources
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      write_young0[k] = wb_fwd0[k] && !select_sq(source_old_vec, wb_fwd_idx0[k*SQ_IDX_W+:SQ_IDX_W]);
      write_young1[k] = wb_fwd1[k] && !select_sq(source_old_vec, wb_fwd_idx1[k*SQ_IDX_W+:SQ_IDX_W]);
      write_rob0[k] = select_rob(wb_fwd_idx0[k*SQ_IDX_W+:SQ_IDX_W]);
      write_rob1[k] = select_rob(wb_fwd_idx1[k*SQ_IDX_W+:SQ_IDX_W]);
    end
  end

  // Decode the writebacks onto the entries of this half
  reg [ENTRIES-1:0] write_hit[0:1];

  always @* begin : decode_writes
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        write_hit[k][i] = wb_valid[k] && wb_exec[k] &&
            {{(32 - IDX_W) {1'b0}}, wb_lq_idx[k*IDX_W+:IDX_W]} == FIRST + i;
      end
    end
  end

  // Update the record
  always @(posedge clk) begin : update_record
    integer i;
    integer k;

    if (!rst_n) begin
      exec_vec   <= {ENTRIES{1'b0}};
      exec_split <= {ENTRIES{1'b0}};
      exec_sent  <= {ENTRIES{1'b0}};
      exec_fwd0  <= {ENTRIES{1'b0}};
      exec_fwd1  <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin

        // Age sources that commit or leave the queue
        if (select_sq(source_old_vec, fwd_idx0_reg[i*SQ_IDX_W+:SQ_IDX_W])) exec_fwd0[i] <= 1'b0;
        if (select_sq(source_old_vec, fwd_idx1_reg[i*SQ_IDX_W+:SQ_IDX_W])) exec_fwd1[i] <= 1'b0;

        // Write a load that read its data
        for (k = 0; k < 2; k = k + 1) begin
          if (write_hit[k][i]) begin
            exec_vec[i]   <= 1'b1;
            exec_split[i] <= wb_split[k];
            exec_sent[i]  <= 1'b1;
            exec_fwd0[i]  <= write_young0[k];
            exec_fwd1[i]  <= wb_split[k] && write_young1[k];
          end
        end

        // Drop the record on commit or flush
        if (lq_release[i]) begin
          exec_vec[i]  <= 1'b0;
          exec_sent[i] <= 1'b0;
          exec_fwd0[i] <= 1'b0;
          exec_fwd1[i] <= 1'b0;
        end
      end
    end
  end

  // Store addresses and sources without reset because exec_vec qualifies them
  always @(posedge clk) begin : store_payload
    integer i;
    integer k;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (write_hit[k][i]) begin
          exec_pa0[i*PA_W+:PA_W] <= wb_pa0[k*PA_W+:PA_W];
          exec_mask0[i*MASK_W+:MASK_W] <= wb_mask0[k*MASK_W+:MASK_W];
          exec_pa1[i*PA_W+:PA_W] <= wb_pa1[k*PA_W+:PA_W];
          exec_mask1[i*MASK_W+:MASK_W] <= wb_mask1[k*MASK_W+:MASK_W];
          exec_fwd_rob0[i*ROB_W+:ROB_W] <= write_rob0[k];
          exec_fwd_rob1[i*ROB_W+:ROB_W] <= write_rob1[k];
          fwd_idx0_reg[i*SQ_IDX_W+:SQ_IDX_W] <= wb_fwd_idx0[k*SQ_IDX_W+:SQ_IDX_W];
          fwd_idx1_reg[i*SQ_IDX_W+:SQ_IDX_W] <= wb_fwd_idx1[k*SQ_IDX_W+:SQ_IDX_W];
        end
      end
    end
  end

endmodule
