// Executed-load record checker

`include "tky_lsu_defs.vh"

module tky_lq_exec_formal_sva #(
    parameter LQ_DEPTH = 32,
    parameter SQ_DEPTH = 48,
    parameter FIRST    = 0
) (
    input wire clk,
    input wire rst_n,

    // Writeback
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

    // Store queue and release
    input wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,
    input wire [           SQ_DEPTH-1:0] sq_release,
    input wire [                    1:0] s_stcmt_valid,
    input wire [    2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [           LQ_DEPTH-1:0] lq_freed,

    // Record
    input wire [                LQ_DEPTH-1:0] exec_vec,
    input wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    input wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask0,
    input wire [ LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    input wire [LQ_DEPTH*`TKY_WORD_BYTES-1:0] exec_mask1,
    input wire [                LQ_DEPTH-1:0] exec_split,
    input wire [                LQ_DEPTH-1:0] exec_fwd0,
    input wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob0,
    input wire [                LQ_DEPTH-1:0] exec_fwd1,
    input wire [     LQ_DEPTH*`TKY_ROB_W-1:0] exec_fwd_rob1,

    // Source indices, used only by the induction invariants
    input wire [LQ_DEPTH*`TKY_SQ_IDX_W-1:0] fwd_idx0_reg,
    input wire [LQ_DEPTH*`TKY_SQ_IDX_W-1:0] fwd_idx1_reg
);

  localparam ROB_W = `TKY_ROB_W;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam SQ_IDX_W = `TKY_SQ_IDX_W;

  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Reference record, kept from the writeback and store queue traffic
  reg [         LQ_DEPTH-1:0] ref_exec;
  reg [    LQ_DEPTH*PA_W-1:0] ref_pa0;
  reg [  LQ_DEPTH*MASK_W-1:0] ref_mask0;
  reg [    LQ_DEPTH*PA_W-1:0] ref_pa1;
  reg [  LQ_DEPTH*MASK_W-1:0] ref_mask1;
  reg [         LQ_DEPTH-1:0] ref_split;
  reg [         LQ_DEPTH-1:0] ref_young0;
  reg [         LQ_DEPTH-1:0] ref_young1;
  reg [   LQ_DEPTH*ROB_W-1:0] ref_rob0;
  reg [   LQ_DEPTH*ROB_W-1:0] ref_rob1;
  reg [LQ_DEPTH*SQ_IDX_W-1:0] ref_src0;
  reg [LQ_DEPTH*SQ_IDX_W-1:0] ref_src1;

  // Mark the stores that are committed, commit now or leave the queue
  reg [         SQ_DEPTH-1:0] sq_old;

  always @* begin : mark_old
    integer n;
    integer k;

    for (n = 0; n < SQ_DEPTH; n = n + 1) begin
      sq_old[n] = sq_cmt_vec[n] || sq_release[n];
      for (k = 0; k < 2; k = k + 1) begin
        if (s_stcmt_valid[k] && (s_stcmt_sq_idx[k*SQ_IDX_W+:SQ_IDX_W] == n)) sq_old[n] = 1'b1;
      end
    end
  end

  function automatic select_old;
    input [SQ_IDX_W-1:0] index;
    integer n;
    begin
      select_old = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (index == n) select_old = sq_old[n];
      end
    end
  endfunction

  function automatic [ROB_W-1:0] select_rob;
    input [SQ_IDX_W-1:0] index;
    integer n;
    begin
      select_rob = {ROB_W{1'b0}};
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (index == n) select_rob = sq_rob_vec[n*ROB_W+:ROB_W];
      end
    end
  endfunction

  // Follow the writebacks, source commits and releases
  always @(posedge clk) begin : follow_record
    integer i;
    integer k;
    integer n;
    reg [SQ_IDX_W-1:0] source;

    if (!rst_n) begin
      ref_exec   <= {LQ_DEPTH{1'b0}};
      ref_young0 <= {LQ_DEPTH{1'b0}};
      ref_young1 <= {LQ_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        for (n = 0; n < SQ_DEPTH; n = n + 1) begin
          if (sq_old[n] && (ref_src0[i*SQ_IDX_W+:SQ_IDX_W] == n)) ref_young0[i] <= 1'b0;
          if (sq_old[n] && (ref_src1[i*SQ_IDX_W+:SQ_IDX_W] == n)) ref_young1[i] <= 1'b0;
        end
        for (k = 0; k < 2; k = k + 1) begin
          if (wb_valid[k] && wb_exec[k] && (wb_lq_idx[k*IDX_W+:IDX_W] == FIRST + i)) begin
            ref_exec[i] <= 1'b1;
            ref_split[i] <= wb_split[k];
            ref_pa0[i*PA_W+:PA_W] <= wb_pa0[k*PA_W+:PA_W];
            ref_mask0[i*MASK_W+:MASK_W] <= wb_mask0[k*MASK_W+:MASK_W];
            ref_pa1[i*PA_W+:PA_W] <= wb_pa1[k*PA_W+:PA_W];
            ref_mask1[i*MASK_W+:MASK_W] <= wb_mask1[k*MASK_W+:MASK_W];
            source = wb_fwd_idx0[k*SQ_IDX_W+:SQ_IDX_W];
            ref_src0[i*SQ_IDX_W+:SQ_IDX_W] <= source;
            ref_young0[i] <= wb_fwd0[k] && !select_old(source);
            ref_rob0[i*ROB_W+:ROB_W] <= select_rob(source);
            source = wb_fwd_idx1[k*SQ_IDX_W+:SQ_IDX_W];
            ref_src1[i*SQ_IDX_W+:SQ_IDX_W] <= source;
            ref_young1[i] <= wb_split[k] && wb_fwd1[k] && !select_old(source);
            ref_rob1[i*ROB_W+:ROB_W] <= select_rob(source);
          end
        end
        if (lq_freed[i]) begin
          ref_exec[i]   <= 1'b0;
          ref_young0[i] <= 1'b0;
          ref_young1[i] <= 1'b0;
        end
      end
    end
  end

  // Compare the record with the reference
  reg record_ok;
  reg source_ok;

  always @* begin : compare_record
    integer i;

    record_ok = (exec_vec == ref_exec);
    source_ok = 1'b1;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (ref_exec[i]) begin
        if (exec_pa0[i*PA_W+:PA_W] != ref_pa0[i*PA_W+:PA_W]) record_ok = 1'b0;
        if (exec_mask0[i*MASK_W+:MASK_W] != ref_mask0[i*MASK_W+:MASK_W]) record_ok = 1'b0;
        if (exec_split[i] != ref_split[i]) record_ok = 1'b0;
        if (ref_split[i] && (exec_pa1[i*PA_W+:PA_W] != ref_pa1[i*PA_W+:PA_W])) record_ok = 1'b0;
        if (ref_split[i] && (exec_mask1[i*MASK_W+:MASK_W] != ref_mask1[i*MASK_W+:MASK_W]))
          record_ok = 1'b0;
        if (exec_fwd0[i] != ref_young0[i]) source_ok = 1'b0;
        if (exec_fwd1[i] != ref_young1[i]) source_ok = 1'b0;
        if (ref_young0[i] && (exec_fwd_rob0[i*ROB_W+:ROB_W] != ref_rob0[i*ROB_W+:ROB_W]))
          source_ok = 1'b0;
        if (ref_young1[i] && (exec_fwd_rob1[i*ROB_W+:ROB_W] != ref_rob1[i*ROB_W+:ROB_W]))
          source_ok = 1'b0;
      end
    end
  end

  // Tie the kept source indices to the reference for the induction
  reg index_ok;

  always @* begin : compare_index
    integer i;

    index_ok = 1'b1;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (ref_young0[i] && (fwd_idx0_reg[i*SQ_IDX_W+:SQ_IDX_W] != ref_src0[i*SQ_IDX_W+:SQ_IDX_W]))
        index_ok = 1'b0;
      if (ref_young1[i] && (fwd_idx1_reg[i*SQ_IDX_W+:SQ_IDX_W] != ref_src1[i*SQ_IDX_W+:SQ_IDX_W]))
        index_ok = 1'b0;
      if (!ref_exec[i] && (ref_young0[i] || ref_young1[i])) index_ok = 1'b0;
    end
  end

`ifdef FORMAL

  // Keep the checks armed once reset has passed, also in the induction step
  reg rst_n_1;

  always @(posedge clk) rst_n_1 <= rst_n;

  always @(*) begin
    if (rst_n) assert (reset_seen);
    if (rst_n && rst_n_1) assert (armed);
  end

  // The pick proof takes the record as proved by the record proof
  always @(*) begin
    if (armed && rst_n) begin
`ifdef TKY_VIOL_PICK
      assume (record_ok);
      assume (source_ok);
      assume (index_ok);
`else
      assert (record_ok);
      assert (source_ok);
      assert (index_ok);
`endif
    end
  end

`else

  // Keep every executed load's words, masks and young sources
  a_exec_record :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) record_ok)
  else $error("lq_exec: executed-load record differs from the writebacks");
  a_exec_source :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) source_ok)
  else $error("lq_exec: forward source kept young after its commit, or lost");

`endif

endmodule

bind tky_lq_exec_half tky_lq_exec_formal_sva #(
    .LQ_DEPTH(ENTRIES),
    .SQ_DEPTH(SQ_DEPTH),
    .FIRST   (FIRST)
) u_tky_lq_exec_formal_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .wb_valid      (wb_valid),
    .wb_lq_idx     (wb_lq_idx),
    .wb_exec       (wb_exec),
    .wb_split      (wb_split),
    .wb_pa0        (wb_pa0),
    .wb_mask0      (wb_mask0),
    .wb_fwd0       (wb_fwd0),
    .wb_fwd_idx0   (wb_fwd_idx0),
    .wb_pa1        (wb_pa1),
    .wb_mask1      (wb_mask1),
    .wb_fwd1       (wb_fwd1),
    .wb_fwd_idx1   (wb_fwd_idx1),
    .sq_cmt_vec    (sq_cmt_vec),
    .sq_rob_vec    (sq_rob_vec),
    .sq_release    (sq_release),
    .s_stcmt_valid (s_stcmt_valid),
    .s_stcmt_sq_idx(s_stcmt_sq_idx),
    .lq_freed      (lq_freed),
    .exec_vec      (exec_vec),
    .exec_pa0      (exec_pa0),
    .exec_mask0    (exec_mask0),
    .exec_pa1      (exec_pa1),
    .exec_mask1    (exec_mask1),
    .exec_split    (exec_split),
    .exec_fwd0     (exec_fwd0),
    .exec_fwd_rob0 (exec_fwd_rob0),
    .exec_fwd1     (exec_fwd1),
    .exec_fwd_rob1 (exec_fwd_rob1),
    .fwd_idx0_reg  (fwd_idx0_reg),
    .fwd_idx1_reg  (fwd_idx1_reg)
);
