// Memory dependence predictor checker

`include "tky_lsu_defs.vh"

module tky_mdp_sva #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [                            1:0] s_disp_ld_valid,
    input wire [               2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [            2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,
    input wire                                   s_disp_st_valid,
    input wire [                 `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [              `TKY_SQ_IDX_W-1:0] disp_st_sq_idx,
    input wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [                   LQ_DEPTH-1:0] lq_freed,
    input wire                                   train_valid,
    input wire [              `TKY_LQ_IDX_W-1:0] train_lq_idx,
    input wire                                   train1_valid_reg,
    input wire [             `TKY_MDP_IDX_W-1:0] train1_load_reg,
    input wire [             `TKY_MDP_IDX_W-1:0] train1_store_reg,
    input wire [                            1:0] mdp_ld_valid,
    input wire [            2*`TKY_LQ_IDX_W-1:0] mdp_ld_lq_idx,
    input wire [                 2*SQ_DEPTH-1:0] mdp_ld_wait_mask
);

  localparam PART_W = `TKY_TID_W + `TKY_CTX_W;
  localparam HASH_W = `TKY_MDP_IDX_W - PART_W;
  localparam LQ_W = `TKY_LQ_IDX_W;
  localparam SQ_W = `TKY_SQ_IDX_W;

  // Check nothing before the first reset, because the state starts random
  reg armed_reg;
  initial armed_reg = 1'b0;
  always @(posedge clk) if (!rst_n) armed_reg <= 1'b1;
  wire off = !rst_n || !armed_reg;

  wire [(1<<LQ_W)-1:0] lq_freed_wide = {{((1 << LQ_W) - LQ_DEPTH) {1'b0}}, lq_freed};

  // Shadow each dispatch for two cycles and the partition it was looked up in
  reg [1:0] ld_d1_reg;
  reg [1:0] ld_d2_reg;
  reg [2*LQ_W-1:0] ld_idx_d1_reg;
  reg [2*LQ_W-1:0] ld_idx_d2_reg;
  reg [2*`TKY_TID_W-1:0] ld_tid_d1_reg;
  reg [2*PART_W-1:0] ld_part_d2_reg;
  reg st_d1_reg;
  reg [SQ_W-1:0] st_idx_d1_reg;
  reg [`TKY_TID_W-1:0] st_tid_d1_reg;
  reg [PART_W-1:0] lq_part_reg[0:LQ_DEPTH-1];
  reg [PART_W-1:0] sq_part_reg[0:SQ_DEPTH-1];
  reg train_d1_reg;
  reg [LQ_W-1:0] train_idx_d1_reg;
  reg live_d1_reg;
  reg live_d2_reg;

  function automatic [PART_W-1:0] part_of;
    input [`TKY_TID_W-1:0] tid;
    begin
      part_of = {tid, ctx_slot[tid*`TKY_CTX_W+:`TKY_CTX_W]};
    end
  endfunction

  always @(posedge clk) begin : shadow
    integer k;
    integer i;

    ld_d1_reg <= s_disp_ld_valid;
    ld_idx_d1_reg <= disp_ld_lq_idx;
    ld_tid_d1_reg <= s_disp_ld_tid;
    ld_idx_d2_reg <= ld_idx_d1_reg;
    for (k = 0; k < 2; k = k + 1) begin
      ld_d2_reg[k] <= ld_d1_reg[k] && !lq_freed_wide[ld_idx_d1_reg[k*LQ_W+:LQ_W]];
      ld_part_d2_reg[k*PART_W+:PART_W] <= part_of(ld_tid_d1_reg[k*`TKY_TID_W+:`TKY_TID_W]);
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (ld_d1_reg[k] && ld_idx_d1_reg[k*LQ_W+:LQ_W] == i[LQ_W-1:0])
          lq_part_reg[i] <= part_of(ld_tid_d1_reg[k*`TKY_TID_W+:`TKY_TID_W]);
      end
    end
    st_d1_reg <= s_disp_st_valid;
    st_idx_d1_reg <= disp_st_sq_idx;
    st_tid_d1_reg <= s_disp_st_tid;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      if (st_d1_reg && st_idx_d1_reg == i[SQ_W-1:0]) sq_part_reg[i] <= part_of(st_tid_d1_reg);
    end
    train_d1_reg <= train_valid;
    train_idx_d1_reg <= train_lq_idx;
    live_d1_reg <= rst_n;
    live_d2_reg <= rst_n && live_d1_reg;
  end

  genvar g;
  genvar e;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_slot
      wire [LQ_W-1:0] idx = ld_idx_d2_reg[g*LQ_W+:LQ_W];
      wire [SQ_DEPTH-1:0] mask = mdp_ld_wait_mask[g*SQ_DEPTH+:SQ_DEPTH];

      // Deliver every prediction two cycles after its dispatch unless the entry left before
      assert property (@(posedge clk) disable iff (off)
                       live_d2_reg |-> mdp_ld_valid[g] == ld_d2_reg[g])
      else $error("mdp: load slot %0d prediction not two cycles after its dispatch", g);

      assert property (@(posedge clk) disable iff (off)
                       mdp_ld_valid[g] |-> mdp_ld_lq_idx[g*LQ_W+:LQ_W] == idx)
      else $error("mdp: load slot %0d prediction names the wrong LQ entry", g);

      // Wait only for stores looked up in the load's own partition
      for (e = 0; e < SQ_DEPTH; e = e + 1) begin : g_entry
        assert property (@(posedge clk) disable iff (off)
                         mdp_ld_valid[g] && !(&mask) && mask[e] |->
                         sq_part_reg[e] == ld_part_d2_reg[g*PART_W+:PART_W])
        else $error("mdp: load slot %0d waits for SQ entry %0d of another partition", g, e);
      end
    end
  endgenerate

  // Train only the partition the load was looked up in
  reg [PART_W-1:0] train_part;
  always @* begin : read_train_part
    integer i;

    train_part = {PART_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (train_idx_d1_reg == i[LQ_W-1:0]) train_part = lq_part_reg[i];
    end
  end

  assert property (@(posedge clk) disable iff (off)
                   train1_valid_reg |-> train_d1_reg &&
                   train1_load_reg[`TKY_MDP_IDX_W-1:HASH_W] == train_part &&
                   train1_store_reg[`TKY_MDP_IDX_W-1:HASH_W] == train_part)
  else $error("mdp: training update outside the load's partition");

endmodule

bind tky_mdp tky_mdp_sva #(
    .THREADS (THREADS),
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
) u_tky_mdp_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_disp_ld_valid (s_disp_ld_valid),
    .s_disp_ld_tid   (s_disp_ld_tid),
    .disp_ld_lq_idx  (disp_ld_lq_idx),
    .s_disp_st_valid (s_disp_st_valid),
    .s_disp_st_tid   (s_disp_st_tid),
    .disp_st_sq_idx  (disp_st_sq_idx),
    .ctx_slot        (ctx_slot),
    .lq_freed        (lq_freed),
    .train_valid     (train_valid),
    .train_lq_idx    (train_lq_idx),
    .train1_valid_reg(train1_valid),
    .train1_load_reg (train1_load_index),
    .train1_store_reg(train1_store_index),
    .mdp_ld_valid    (mdp_ld_valid),
    .mdp_ld_lq_idx   (mdp_ld_lq_idx),
    .mdp_ld_wait_mask(mdp_ld_wait_mask)
);
