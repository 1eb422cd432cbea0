// Load queue reclaim

`include "tky_lsu_defs.vh"

module tky_lq_reclaim #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Thread and ROB index of every entry, registered in the queue at dispatch
    input wire [           LQ_DEPTH-1:0] ent_tid,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] ent_rob,

    // Entry release, commit and flush
    input wire [LQ_DEPTH-1:0] lq_freed,
    input wire [1:0] s_ldcmt_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,

    // Entries to give back per thread
    input wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need,

    // Reclaim candidate
    output wire [           `TKY_MAX_THREADS-1:0] cand_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob
);

  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  reg [                   LQ_DEPTH-1:0] valid_reg;
  reg [                   LQ_DEPTH-1:0] valid_next;
  reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_reg;
  reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_next;

  reg [                 `TKY_ROB_W-1:0] slot_rob      [0:1];
  reg                                   slot1_younger;

  // Track which entries are live
  always @* begin : track_entries
    integer i;
    integer k;

    valid_next = valid_reg & ~lq_freed;
    for (k = 0; k < 2; k = k + 1) begin
      slot_rob[k] = s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (s_disp_ld_valid[k] && (disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] ==
                                   i[`TKY_LQ_IDX_W-1:0]))
          valid_next[i] = 1'b1;
      end
    end
  end

  // Keep the youngest load dispatched per thread
  always @* begin : track_youngest
    integer t;

    young_next = young_reg;
    slot1_younger = ((slot_rob[1] - slot_rob[0]) & ROB_HALF) == {`TKY_ROB_W{1'b0}};
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (s_disp_ld_valid[0] && (s_disp_ld_tid[0] == t[0]) &&
          !(s_disp_ld_valid[1] && (s_disp_ld_tid[1] == t[0]) && slot1_younger))
        young_next[t*`TKY_ROB_W+:`TKY_ROB_W] = slot_rob[0];
      else if (s_disp_ld_valid[1] && (s_disp_ld_tid[1] == t[0]))
        young_next[t*`TKY_ROB_W+:`TKY_ROB_W] = slot_rob[1];
    end
  end

  // Update registers
  always @(posedge clk) begin : update_registers
    if (!rst_n) begin
      valid_reg <= {LQ_DEPTH{1'b0}};
      young_reg <= {(`TKY_MAX_THREADS * `TKY_ROB_W) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      young_reg <= young_next;
    end
  end

  // Leave out loads that commit in this cycle, because lq_freed shows them only in the next one
  reg [LQ_DEPTH-1:0] commit_vec;

  always @* begin : find_commits
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      commit_vec[i] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_ldcmt_valid[k] && (s_ldcmt_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] ==
                                 i[`TKY_LQ_IDX_W-1:0]))
          commit_vec[i] = 1'b1;
      end
    end
  end

  // Search the entries for the youngest ones that cover the need
  tky_alloc_reclaim #(
      .THREADS(THREADS),
      .DEPTH  (LQ_DEPTH)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .ent_valid    (valid_reg & ~lq_freed & ~commit_vec),
      .ent_tid      (ent_tid),
      .ent_rob      (ent_rob),
      .young_rob    (young_reg),
      .need         (need),
      .s_flush_valid(s_flush_valid),
      .cand_valid   (cand_valid),
      .cand_rob     (cand_rob)
  );

endmodule
