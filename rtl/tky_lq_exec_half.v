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

    // Entries released in the previous cycle
    input wire [ENTRIES-1:0] lq_freed,

    // Record per entry
    output reg [                ENTRIES-1:0] exec_vec,
    output reg [ ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa0,
    output reg [ENTRIES*`TKY_WORD_BYTES-1:0] exec_mask0,
    output reg [ ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa1,
    output reg [ENTRIES*`TKY_WORD_BYTES-1:0] exec_mask1,
    output reg [                ENTRIES-1:0] exec_split,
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

  // Read the state and ROB index of each written part's source
  localparam SOURCE_W = 1 + ROB_W;

  wire [SQ_DEPTH*SOURCE_W-1:0] source_vec;
  wire [1:0] write_young0;
  wire [1:0] write_young1;
  wire [SOURCE_W-1:0] write_source0[0:1];
  wire [SOURCE_W-1:0] write_source1[0:1];

  genvar gn;
  generate
    for (gn = 0; gn < SQ_DEPTH; gn = gn + 1) begin : g_source
      assign source_vec[gn*SOURCE_W+:SOURCE_W] = {source_old_vec[gn], sq_rob_vec[gn*ROB_W+:ROB_W]};
    end
  endgenerate

  genvar gk;
  generate
    for (gk = 0; gk < 2; gk = gk + 1) begin : g_write
      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(SOURCE_W)
      ) u_source0 (
          .vector(source_vec),
          .index (wb_fwd_idx0[gk*SQ_IDX_W+:SQ_IDX_W]),
          .value (write_source0[gk])
      );

      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(SOURCE_W)
      ) u_source1 (
          .vector(source_vec),
          .index (wb_fwd_idx1[gk*SQ_IDX_W+:SQ_IDX_W]),
          .value (write_source1[gk])
      );

      assign write_young0[gk] = wb_fwd0[gk] && !write_source0[gk][ROB_W];
      assign write_young1[gk] = wb_fwd1[gk] && !write_source1[gk][ROB_W];
    end
  endgenerate

  // Find the recorded sources that commit or leave the queue
  wire [ENTRIES-1:0] aged0;
  wire [ENTRIES-1:0] aged1;

  genvar gi;
  generate
    for (gi = 0; gi < ENTRIES; gi = gi + 1) begin : g_age
      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(1)
      ) u_aged0 (
          .vector(source_old_vec),
          .index (fwd_idx0_reg[gi*SQ_IDX_W+:SQ_IDX_W]),
          .value (aged0[gi])
      );

      tky_index_select #(
          .DEPTH(SQ_DEPTH),
          .WIDTH(1)
      ) u_aged1 (
          .vector(source_old_vec),
          .index (fwd_idx1_reg[gi*SQ_IDX_W+:SQ_IDX_W]),
          .value (aged1[gi])
      );
    end
  endgenerate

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
      exec_fwd0  <= {ENTRIES{1'b0}};
      exec_fwd1  <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin

        // Age sources that commit or leave the queue
        if (aged0[i]) exec_fwd0[i] <= 1'b0;
        if (aged1[i]) exec_fwd1[i] <= 1'b0;

        // Write a load that read its data
        for (k = 0; k < 2; k = k + 1) begin
          if (write_hit[k][i]) begin
            exec_vec[i]   <= 1'b1;
            exec_split[i] <= wb_split[k];
            exec_fwd0[i]  <= write_young0[k];
            exec_fwd1[i]  <= wb_split[k] && write_young1[k];
          end
        end

        // Drop the record in the cycle after commit or flush. A writeback in the release cycle
        // itself stands for that one cycle, in which every reader masks the entry with lq_freed.
        if (lq_freed[i]) begin
          exec_vec[i]  <= 1'b0;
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
          exec_fwd_rob0[i*ROB_W+:ROB_W] <= write_source0[k][ROB_W-1:0];
          exec_fwd_rob1[i*ROB_W+:ROB_W] <= write_source1[k][ROB_W-1:0];
          fwd_idx0_reg[i*SQ_IDX_W+:SQ_IDX_W] <= wb_fwd_idx0[k*SQ_IDX_W+:SQ_IDX_W];
          fwd_idx1_reg[i*SQ_IDX_W+:SQ_IDX_W] <= wb_fwd_idx1[k*SQ_IDX_W+:SQ_IDX_W];
        end
      end
    end
  end

endmodule
