// Violation search proof harness

`include "tky_lsu_defs.vh"

module tky_lq_viol_formal #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 4,
    parameter SQ_DEPTH = 4,
    parameter PA_BITS  = 4
) (
    input wire clk,

    // Dispatch of one load or store
    input wire                     disp_valid,
    input wire                     disp_store,
    input wire [   `TKY_TID_W-1:0] disp_tid,
    input wire [`TKY_LQ_IDX_W-1:0] disp_idx,
    input wire [   `TKY_ROB_W-1:0] disp_rob,

    // Loads entering E2, a split load takes both pipes
    input wire [                  1:0] issue_valid,
    input wire [  2*`TKY_LQ_IDX_W-1:0] issue_idx,
    input wire [ 2*`TKY_PA_WORD_W-1:0] issue_pa,
    input wire [2*`TKY_WORD_BYTES-1:0] issue_mask,
    input wire                         issue_split,

    // E2 forward choice and E3 outcome
    input wire [                1:0] fwd_take,
    input wire [2*`TKY_SQ_IDX_W-1:0] fwd_idx,
    input wire [                1:0] e3_done,

    // Resolving store address
    input wire                       store_valid,
    input wire [  `TKY_SQ_IDX_W-1:0] store_idx,
    input wire [ `TKY_PA_WORD_W-1:0] store_pa0,
    input wire [`TKY_WORD_BYTES-1:0] store_mask0,
    input wire [ `TKY_PA_WORD_W-1:0] store_pa1,
    input wire [`TKY_WORD_BYTES-1:0] store_mask1,
    input wire                       store_two,

    // Commit, drain and flush
    input wire                                   ldcmt_valid,
    input wire [              `TKY_LQ_IDX_W-1:0] ldcmt_idx,
    input wire                                   stcmt_valid,
    input wire [              `TKY_SQ_IDX_W-1:0] stcmt_idx,
    input wire                                   drain_valid,
    input wire [              `TKY_SQ_IDX_W-1:0] drain_idx,
    input wire [           `TKY_MAX_THREADS-1:0] flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob
);

  localparam ROB_W = `TKY_ROB_W;
  localparam TID_W = `TKY_TID_W;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam SQ_IDX_W = `TKY_SQ_IDX_W;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);

  // Start in reset for one cycle
  reg [1:0] start_count = 2'd0;
  wire rst_n = (start_count != 2'd0);

  always @(posedge clk) if (start_count != 2'd3) start_count <= start_count + 2'd1;

  function automatic is_younger;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] base;
    reg [ROB_W-1:0] distance;
    begin
      distance   = rob - base;
      is_younger = (distance != {ROB_W{1'b0}}) && (distance < ROB_HALF);
    end
  endfunction

  function automatic at_or_after;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] point;
    begin
      at_or_after = (rob - point) < ROB_HALF;
    end
  endfunction

  // Load and store queue entries of the core model
  reg  [      LQ_DEPTH-1:0] lq_valid;
  reg  [      LQ_DEPTH-1:0] lq_tid;
  reg  [LQ_DEPTH*ROB_W-1:0] lq_rob;
  reg  [      LQ_DEPTH-1:0] lq_done;
  reg  [      SQ_DEPTH-1:0] sq_valid;
  reg  [      SQ_DEPTH-1:0] sq_tid;
  reg  [SQ_DEPTH*ROB_W-1:0] sq_rob;
  reg  [      SQ_DEPTH-1:0] sq_cmt;
  reg  [      SQ_DEPTH-1:0] sq_known;

  // Pipe registers, E2 and E3 of two pipes
  reg  [               1:0] e2_valid;
  reg  [       2*IDX_W-1:0] e2_idx;
  reg  [        2*PA_W-1:0] e2_pa;
  reg  [      2*MASK_W-1:0] e2_mask;
  reg  [               1:0] e2_high;
  reg                       e2_split;
  reg  [               1:0] e3_valid;
  reg  [       2*IDX_W-1:0] e3_idx;
  reg  [        2*PA_W-1:0] e3_pa;
  reg  [      2*MASK_W-1:0] e3_mask;
  reg  [               1:0] e3_high;
  reg                       e3_split;
  reg  [               1:0] e3_fwd;
  reg  [    2*SQ_IDX_W-1:0] e3_fwd_idx;

  // Retry registered by the search
  wire [               1:0] e3_retry;

  // Look up entries by index
  function automatic [TID_W-1:0] lq_tid_of;
    input [IDX_W-1:0] index;
    integer i;
    begin
      lq_tid_of = {TID_W{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) if (index == i) lq_tid_of = lq_tid[i];
    end
  endfunction

  function automatic [ROB_W-1:0] lq_rob_of;
    input [IDX_W-1:0] index;
    integer i;
    begin
      lq_rob_of = {ROB_W{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) if (index == i) lq_rob_of = lq_rob[i*ROB_W+:ROB_W];
    end
  endfunction

  // Flush, commit and drain
  reg [LQ_DEPTH-1:0] lq_release;
  reg [SQ_DEPTH-1:0] sq_release;
  reg [         1:0] e2_live;
  reg [         1:0] e3_live;

  function automatic killed;
    input [TID_W-1:0] tid;
    input [ROB_W-1:0] rob;
    begin
      killed = flush_valid[tid] && at_or_after(rob, flush_rob[tid*ROB_W+:ROB_W]);
    end
  endfunction

  always @* begin : release_entries
    integer i;
    integer n;
    integer p;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      lq_release[i] = lq_valid[i] &&
          (killed(lq_tid[i], lq_rob[i*ROB_W+:ROB_W]) || (ldcmt_valid && (ldcmt_idx == i)));
    end
    for (n = 0; n < SQ_DEPTH; n = n + 1) begin
      sq_release[n] = sq_valid[n] && ((!sq_cmt[n] && killed(sq_tid[n], sq_rob[n*ROB_W+:ROB_W])) ||
                                      (drain_valid && (drain_idx == n)));
    end
    for (p = 0; p < 2; p = p + 1) begin
      e2_live[p] = e2_valid[p] &&
          !killed(lq_tid_of(e2_idx[p*IDX_W+:IDX_W]), lq_rob_of(e2_idx[p*IDX_W+:IDX_W]));
      e3_live[p] = e3_valid[p] &&
          !killed(lq_tid_of(e3_idx[p*IDX_W+:IDX_W]), lq_rob_of(e3_idx[p*IDX_W+:IDX_W]));
    end
  end

  // Show each release one cycle later, as the LQ does
  reg [LQ_DEPTH-1:0] lq_freed;

  always @(posedge clk) begin
    if (!rst_n) lq_freed <= {LQ_DEPTH{1'b0}};
    else lq_freed <= lq_release;
  end

  // Order the entries of one thread by ROB index, as the LQ age matrix does
  reg [LQ_DEPTH*LQ_DEPTH-1:0] lq_older;

  always @* begin : order_entries
    integer i;
    integer j;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      for (j = 0; j < LQ_DEPTH; j = j + 1) begin
        lq_older[i*LQ_DEPTH+j] = lq_valid[j] && (j != i) && (lq_tid[j] == lq_tid[i]) &&
            is_younger(lq_rob[i*ROB_W+:ROB_W], lq_rob[j*ROB_W+:ROB_W]);
      end
    end
  end

  // Drive the stage views
  reg [       2*TID_W-1:0] stg_e2_tid;
  reg [       2*ROB_W-1:0] stg_e2_rob;
  reg [       2*TID_W-1:0] stg_e3_tid;
  reg [       2*ROB_W-1:0] stg_e3_rob;
  reg [SQ_DEPTH*ROB_W-1:0] sq_rob_vec;

  always @* begin : stage_views
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      stg_e2_tid[p*TID_W+:TID_W] = lq_tid_of(e2_idx[p*IDX_W+:IDX_W]);
      stg_e2_rob[p*ROB_W+:ROB_W] = lq_rob_of(e2_idx[p*IDX_W+:IDX_W]);
      stg_e3_tid[p*TID_W+:TID_W] = lq_tid_of(e3_idx[p*IDX_W+:IDX_W]);
      stg_e3_rob[p*ROB_W+:ROB_W] = lq_rob_of(e3_idx[p*IDX_W+:IDX_W]);
    end
    sq_rob_vec = sq_rob;
  end

  // Write back from E3, the high part through pipe 0
  wire [      1:0] wb_valid = e3_live & ~e3_high;
  wire             split_ok = !e3_split || (e3_done[1] && !e3_retry[1]);
  wire [      1:0] wb_exec = wb_valid & e3_done & ~e3_retry & {1'b1, split_ok};
  wire [      1:0] wb_split = {1'b0, e3_split};

  // Resolving store
  reg  [TID_W-1:0] store_tid;
  reg  [ROB_W-1:0] store_rob;

  always @* begin : store_lookup
    integer n;

    store_tid = {TID_W{1'b0}};
    store_rob = {ROB_W{1'b0}};
    for (n = 0; n < SQ_DEPTH; n = n + 1) begin
      if (store_idx == n) begin
        store_tid = sq_tid[n];
        store_rob = sq_rob[n*ROB_W+:ROB_W];
      end
    end
  end

  // Units under proof
  wire [              LQ_DEPTH-1:0] exec_vec;
  wire [         LQ_DEPTH*PA_W-1:0] exec_pa0;
  wire [       LQ_DEPTH*MASK_W-1:0] exec_mask0;
  wire [         LQ_DEPTH*PA_W-1:0] exec_pa1;
  wire [       LQ_DEPTH*MASK_W-1:0] exec_mask1;
  wire [              LQ_DEPTH-1:0] exec_split;
  wire [              LQ_DEPTH-1:0] exec_fwd0;
  wire [        LQ_DEPTH*ROB_W-1:0] exec_fwd_rob0;
  wire [              LQ_DEPTH-1:0] exec_fwd1;
  wire [        LQ_DEPTH*ROB_W-1:0] exec_fwd_rob1;
  wire [      `TKY_MAX_THREADS-1:0] viol_cand_valid;
  wire [`TKY_MAX_THREADS*ROB_W-1:0] viol_cand_rob;
  wire                              train_valid;
  wire [                 TID_W-1:0] train_tid;
  wire [                 IDX_W-1:0] train_lq_idx;
  wire [              SQ_IDX_W-1:0] train_sq_idx;

  tky_lq_exec #(
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_exec (
      .clk           (clk),
      .rst_n         (rst_n),
      .wb_valid      (wb_valid),
      .wb_lq_idx     (e3_idx),
      .wb_exec       (wb_exec),
      .wb_split      (wb_split),
      .wb_pa0        (e3_pa),
      .wb_mask0      (e3_mask),
      .wb_fwd0       (e3_fwd),
      .wb_fwd_idx0   (e3_fwd_idx),
      .wb_pa1        ({e3_pa[0+:PA_W], e3_pa[PA_W+:PA_W]}),
      .wb_mask1      ({e3_mask[0+:MASK_W], e3_mask[MASK_W+:MASK_W]}),
      .wb_fwd1       ({e3_fwd[0], e3_fwd[1]}),
      .wb_fwd_idx1   ({e3_fwd_idx[0+:SQ_IDX_W], e3_fwd_idx[SQ_IDX_W+:SQ_IDX_W]}),
      .sq_cmt_vec    (sq_cmt),
      .sq_rob_vec    (sq_rob_vec),
      .sq_release    (sq_release),
      .s_stcmt_valid ({1'b0, stcmt_valid}),
      .s_stcmt_sq_idx({{SQ_IDX_W{1'b0}}, stcmt_idx}),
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
      .exec_fwd_rob1 (exec_fwd_rob1)
  );

  tky_lq_viol #(
      .THREADS (THREADS),
      .LQ_DEPTH(LQ_DEPTH),
      .SQ_DEPTH(SQ_DEPTH)
  ) u_viol (
      .clk            (clk),
      .rst_n          (rst_n),
      .srch_valid     (store_valid),
      .srch_tid       (store_tid),
      .srch_rob       (store_rob),
      .srch_sq_idx    (store_idx),
      .srch_pa0       (store_pa0),
      .srch_mask0     (store_mask0),
      .srch_pa1       (store_pa1),
      .srch_mask1     (store_mask1),
      .srch_two_words (store_two),
      .tid_vec        (lq_tid),
      .rob_vec        (lq_rob),
      .older_vec      (lq_older),
      .exec_vec       (exec_vec),
      .exec_pa0       (exec_pa0),
      .exec_mask0     (exec_mask0),
      .exec_pa1       (exec_pa1),
      .exec_mask1     (exec_mask1),
      .exec_split     (exec_split),
      .exec_fwd0      (exec_fwd0),
      .exec_fwd_rob0  (exec_fwd_rob0),
      .exec_fwd1      (exec_fwd1),
      .exec_fwd_rob1  (exec_fwd_rob1),
      .wb_valid       (wb_valid),
      .wb_lq_idx      (e3_idx),
      .wb_exec        (wb_exec),
      .lq_freed       (lq_freed),
      .s_flush_valid  (flush_valid),
      .s_flush_rob    (flush_rob),
      .stg_e2_valid   (e2_live),
      .stg_e2_tid     (stg_e2_tid),
      .stg_e2_rob     (stg_e2_rob),
      .stg_e2_pa      (e2_pa),
      .stg_e2_mask    (e2_mask),
      .stg_e3_valid   (e3_live),
      .stg_e3_tid     (stg_e3_tid),
      .stg_e3_rob     (stg_e3_rob),
      .stg_e3_lq_idx  (e3_idx),
      .stg_e3_pa      (e3_pa),
      .stg_e3_mask    (e3_mask),
      .stg_e3_fwd     (e3_fwd),
      .stg_e3_fwd_idx (e3_fwd_idx),
      .sq_cmt_vec     (sq_cmt),
      .sq_rob_vec     (sq_rob_vec),
      .e3_retry       (e3_retry),
      .viol_cand_valid(viol_cand_valid),
      .viol_cand_rob  (viol_cand_rob),
      .train_valid    (train_valid),
      .train_tid      (train_tid),
      .train_lq_idx   (train_lq_idx),
      .train_sq_idx   (train_sq_idx)
  );

  // Advance the core model
  always @(posedge clk) begin : advance
    integer i;
    integer j;
    integer n;
    integer t;
    integer p;

    if (!rst_n) begin
      lq_valid <= {LQ_DEPTH{1'b0}};
      lq_done  <= {LQ_DEPTH{1'b0}};
      sq_valid <= {SQ_DEPTH{1'b0}};
      sq_cmt   <= {SQ_DEPTH{1'b0}};
      sq_known <= {SQ_DEPTH{1'b0}};
      e2_valid <= 2'b00;
      e3_valid <= 2'b00;
      e2_split <= 1'b0;
      e3_split <= 1'b0;
      e2_high  <= 2'b00;
      e3_high  <= 2'b00;
    end else begin

      // Release, write back and resolve. The record keeps a released load for one more
      // cycle, until lq_freed shows it.
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        for (p = 0; p < 2; p = p + 1) begin
          if (wb_exec[p] && (e3_idx[p*IDX_W+:IDX_W] == i)) lq_done[i] <= 1'b1;
        end
        if (lq_release[i]) lq_valid[i] <= 1'b0;
        if (lq_freed[i]) lq_done[i] <= 1'b0;
      end
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (store_valid && (store_idx == n)) sq_known[n] <= 1'b1;
        if (stcmt_valid && (stcmt_idx == n)) sq_cmt[n] <= 1'b1;
        if (sq_release[n]) begin
          sq_valid[n] <= 1'b0;
          sq_cmt[n]   <= 1'b0;
          sq_known[n] <= 1'b0;
        end
      end

      // Dispatch in program order
      if (disp_valid) begin
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
          if (!disp_store && (disp_idx == i)) begin
            lq_valid[i] <= 1'b1;
            lq_done[i] <= 1'b0;
            lq_tid[i] <= disp_tid;
            lq_rob[i*ROB_W+:ROB_W] <= disp_rob;
          end
        end
        for (n = 0; n < SQ_DEPTH; n = n + 1) begin
          if (disp_store && (disp_idx == n)) begin
            sq_valid[n] <= 1'b1;
            sq_cmt[n] <= 1'b0;
            sq_known[n] <= 1'b0;
            sq_tid[n] <= disp_tid;
            sq_rob[n*ROB_W+:ROB_W] <= disp_rob;
          end
        end
      end

      // Move the loads down the pipes
      e2_valid <= issue_valid;
      e2_split <= issue_split;
      e2_high  <= {issue_split, 1'b0};
      e3_valid <= e2_live;
      e3_split <= e2_split && (e2_live == 2'b11);
      e3_high  <= e2_high & e2_live;
      e3_fwd   <= fwd_take & e2_live;
    end
  end

  always @(posedge clk) begin
    e2_idx     <= issue_idx;
    e2_pa      <= issue_pa;
    e2_mask    <= issue_mask;
    e3_idx     <= e2_idx;
    e3_pa      <= e2_pa;
    e3_mask    <= e2_mask;
    e3_fwd_idx <= fwd_idx;
  end

`ifdef FORMAL

  // Environment of the core and the pipes
  reg env_ok;

  always @* begin : environment
    integer i;
    integer j;
    integer n;
    integer p;
    integer t;
    reg [ROB_W-1:0] rob;

    env_ok = 1'b1;

    // Dispatch into a free entry with a ROB index no live op of the thread has
    if (disp_valid) begin
      if (disp_tid >= THREADS) env_ok = 1'b0;
      if (flush_valid[disp_tid]) env_ok = 1'b0;
      if (!disp_store && ((disp_idx >= LQ_DEPTH) || lq_valid[disp_idx])) env_ok = 1'b0;
      if (disp_store && ((disp_idx >= SQ_DEPTH) || sq_valid[disp_idx])) env_ok = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (lq_valid[i] && (lq_tid[i] == disp_tid) && (lq_rob[i*ROB_W+:ROB_W] == disp_rob))
          env_ok = 1'b0;
      end
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (sq_valid[n] && !sq_cmt[n] && (sq_tid[n] == disp_tid) &&
            (sq_rob[n*ROB_W+:ROB_W] == disp_rob))
          env_ok = 1'b0;
      end
    end

    // Issue a waiting load that is in no pipe, a split load into both pipes
    for (p = 0; p < 2; p = p + 1) begin
      if (issue_valid[p]) begin
        if (issue_idx[p*IDX_W+:IDX_W] >= LQ_DEPTH) env_ok = 1'b0;
        for (i = 0; i < LQ_DEPTH; i = i + 1) begin
          if (issue_idx[p*IDX_W+:IDX_W] == i) begin
            if (!lq_valid[i] || lq_done[i] || lq_release[i]) env_ok = 1'b0;
            if (e2_valid[0] && (e2_idx[0+:IDX_W] == i)) env_ok = 1'b0;
            if (e2_valid[1] && (e2_idx[IDX_W+:IDX_W] == i)) env_ok = 1'b0;
            if (e3_valid[0] && (e3_idx[0+:IDX_W] == i)) env_ok = 1'b0;
            if (e3_valid[1] && (e3_idx[IDX_W+:IDX_W] == i)) env_ok = 1'b0;
          end
        end
      end
    end
    if (issue_split && !(issue_valid == 2'b11 && issue_idx[0+:IDX_W] == issue_idx[IDX_W+:IDX_W]))
      env_ok = 1'b0;
    if (!issue_split && (issue_valid == 2'b11) && (issue_idx[0+:IDX_W] == issue_idx[IDX_W+:IDX_W]))
      env_ok = 1'b0;

    // Forward only from a store of the load's thread with a known address that is older
    for (p = 0; p < 2; p = p + 1) begin
      if (fwd_take[p] && e2_live[p]) begin
        if (fwd_idx[p*SQ_IDX_W+:SQ_IDX_W] >= SQ_DEPTH) env_ok = 1'b0;
        for (n = 0; n < SQ_DEPTH; n = n + 1) begin
          if (fwd_idx[p*SQ_IDX_W+:SQ_IDX_W] == n) begin
            if (!sq_valid[n] || !sq_known[n] || sq_release[n]) env_ok = 1'b0;
            if (sq_tid[n] != stg_e2_tid[p*TID_W+:TID_W]) env_ok = 1'b0;
            if (!sq_cmt[n] && !is_younger(stg_e2_rob[p*ROB_W+:ROB_W], sq_rob[n*ROB_W+:ROB_W]))
              env_ok = 1'b0;
          end
        end
      end
    end

    // Resolve an uncommitted store address once
    if (store_valid) begin
      if (store_idx >= SQ_DEPTH) env_ok = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if ((store_idx == n) && (!sq_valid[n] || sq_cmt[n] || sq_known[n])) env_ok = 1'b0;
      end
    end

    // Commit in program order, loads once executed and stores once resolved
    if (ldcmt_valid) begin
      if (ldcmt_idx >= LQ_DEPTH) env_ok = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (ldcmt_idx == i) begin
          if (!lq_valid[i] || !lq_done[i]) env_ok = 1'b0;
          for (j = 0; j < LQ_DEPTH; j = j + 1) begin
            if (lq_valid[j] && (j != i) && (lq_tid[j] == lq_tid[i]) && lq_older[i*LQ_DEPTH+j])
              env_ok = 1'b0;
          end
          for (n = 0; n < SQ_DEPTH; n = n + 1) begin
            if (sq_valid[n] && !sq_cmt[n] && (sq_tid[n] == lq_tid[i]) && is_younger(
                    lq_rob[i*ROB_W+:ROB_W], sq_rob[n*ROB_W+:ROB_W]
                ))
              env_ok = 1'b0;
          end
        end
      end
    end
    if (stcmt_valid) begin
      if (stcmt_idx >= SQ_DEPTH) env_ok = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (stcmt_idx == n) begin
          if (!sq_valid[n] || sq_cmt[n] || !sq_known[n] || sq_release[n]) env_ok = 1'b0;
          for (i = 0; i < LQ_DEPTH; i = i + 1) begin
            if (lq_valid[i] && (lq_tid[i] == sq_tid[n]) && is_younger(
                    sq_rob[n*ROB_W+:ROB_W], lq_rob[i*ROB_W+:ROB_W]
                ))
              env_ok = 1'b0;
          end
          for (j = 0; j < SQ_DEPTH; j = j + 1) begin
            if (sq_valid[j] && !sq_cmt[j] && (j != n) && (sq_tid[j] == sq_tid[n]) && is_younger(
                    sq_rob[n*ROB_W+:ROB_W], sq_rob[j*ROB_W+:ROB_W]
                ))
              env_ok = 1'b0;
          end
        end
      end
    end
    if (drain_valid) begin
      if (drain_idx >= SQ_DEPTH) env_ok = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if ((drain_idx == n) && (!sq_valid[n] || !sq_cmt[n])) env_ok = 1'b0;
      end
    end

    // Draw word addresses from a small set, which is enough because they are only compared
    for (p = 0; p < 2; p = p + 1) begin
      if (issue_pa[p*PA_W+PA_BITS+:PA_W-PA_BITS] != {(PA_W - PA_BITS) {1'b0}}) env_ok = 1'b0;
    end
    if (store_pa0[PA_W-1:PA_BITS] != {(PA_W - PA_BITS) {1'b0}}) env_ok = 1'b0;
    if (store_pa1[PA_W-1:PA_BITS] != {(PA_W - PA_BITS) {1'b0}}) env_ok = 1'b0;

    // Flush only threads that run
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (flush_valid[t] && (t >= THREADS)) env_ok = 1'b0;
    end
  end

  always @(*) if (rst_n) assume (env_ok);

  // Invariants of the core model
  reg model_ok;

  always @* begin : model_invariants
    integer i;
    integer j;
    integer n;
    integer p;
    model_ok = 1'b1;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (lq_valid[i]) begin
        if (lq_tid[i] >= THREADS) model_ok = 1'b0;
        for (j = 0; j < LQ_DEPTH; j = j + 1) begin
          if (lq_valid[j] && (j != i) && (lq_tid[j] == lq_tid[i]) &&
              (lq_rob[i*ROB_W+:ROB_W] == lq_rob[j*ROB_W+:ROB_W]))
            model_ok = 1'b0;
        end
        for (n = 0; n < SQ_DEPTH; n = n + 1) begin
          if (sq_valid[n] && !sq_cmt[n] && (sq_tid[n] == lq_tid[i]) &&
              (sq_rob[n*ROB_W+:ROB_W] == lq_rob[i*ROB_W+:ROB_W]))
            model_ok = 1'b0;
        end
      end
      if (lq_done[i] && !lq_valid[i] && !lq_freed[i]) model_ok = 1'b0;
    end
    for (n = 0; n < SQ_DEPTH; n = n + 1) begin
      if (sq_valid[n] && !sq_cmt[n]) begin
        for (j = 0; j < SQ_DEPTH; j = j + 1) begin
          if (sq_valid[j] && !sq_cmt[j] && (j != n) && (sq_tid[j] == sq_tid[n]) &&
              (sq_rob[j*ROB_W+:ROB_W] == sq_rob[n*ROB_W+:ROB_W]))
            model_ok = 1'b0;
        end
      end
      if (sq_valid[n] && (sq_tid[n] >= THREADS)) model_ok = 1'b0;
      if (sq_cmt[n] && !sq_known[n]) model_ok = 1'b0;
      if ((sq_cmt[n] || sq_known[n]) && !sq_valid[n]) model_ok = 1'b0;
    end

    // Pipe loads are live entries that have not executed, each in one place
    for (p = 0; p < 2; p = p + 1) begin
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (e2_valid[p] && (e2_idx[p*IDX_W+:IDX_W] == i) && (!lq_valid[i] || lq_done[i]))
          model_ok = 1'b0;
        if (e3_valid[p] && (e3_idx[p*IDX_W+:IDX_W] == i) && (!lq_valid[i] || lq_done[i]))
          model_ok = 1'b0;
      end
      if (e2_valid[p] && (e2_idx[p*IDX_W+:IDX_W] >= LQ_DEPTH)) model_ok = 1'b0;
      if (e3_valid[p] && (e3_idx[p*IDX_W+:IDX_W] >= LQ_DEPTH)) model_ok = 1'b0;
      if (e2_valid[p] && e3_valid[0] && (e2_idx[p*IDX_W+:IDX_W] == e3_idx[0+:IDX_W]))
        model_ok = 1'b0;
      if (e2_valid[p] && e3_valid[1] && (e2_idx[p*IDX_W+:IDX_W] == e3_idx[IDX_W+:IDX_W]))
        model_ok = 1'b0;
    end
    if (e2_split != (e2_valid == 2'b11 && e2_idx[0+:IDX_W] == e2_idx[IDX_W+:IDX_W]))
      model_ok = 1'b0;
    if (e3_split != (e3_valid == 2'b11 && e3_idx[0+:IDX_W] == e3_idx[IDX_W+:IDX_W]))
      model_ok = 1'b0;
    if (e2_high != {e2_split, 1'b0}) model_ok = 1'b0;
    if (e3_high != {e3_split, 1'b0}) model_ok = 1'b0;
    if (exec_vec != lq_done) model_ok = 1'b0;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (lq_done[i] && (exec_pa0[i*PA_W+PA_BITS+:PA_W-PA_BITS] != {(PA_W - PA_BITS) {1'b0}}))
        model_ok = 1'b0;
      if (lq_done[i] && exec_split[i] && (exec_pa1[i*PA_W+PA_BITS+:PA_W-PA_BITS] != {(PA_W - PA_BITS) {1'b0}}))
        model_ok = 1'b0;
    end
    for (p = 0; p < 2; p = p + 1) begin
      if (e2_valid[p] && (e2_pa[p*PA_W+PA_BITS+:PA_W-PA_BITS] != {(PA_W - PA_BITS) {1'b0}}))
        model_ok = 1'b0;
      if (e3_valid[p] && (e3_pa[p*PA_W+PA_BITS+:PA_W-PA_BITS] != {(PA_W - PA_BITS) {1'b0}}))
        model_ok = 1'b0;
    end
  end

`ifdef TKY_VIOL_PICK
  always @(*) if (rst_n && (start_count > 2'd1)) assume (model_ok);
`else
  always @(*) if (rst_n && (start_count > 2'd1)) assert (model_ok);
`endif

  // Reach a violation of an E3 load and one of a split record
  always @(*) begin
    if (rst_n) begin
      cover (viol_cand_valid[1] && (|(e3_valid)));
      cover (store_valid && e3_live[0] && e3_split && (|exec_vec));
    end
  end

`endif

endmodule
