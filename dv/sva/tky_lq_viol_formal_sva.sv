// Violation search and pick checker

`include "tky_lsu_defs.vh"

module tky_lq_viol_formal_sva #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Resolving store address
    input wire                       srch_valid,
    input wire [     `TKY_TID_W-1:0] srch_tid,
    input wire [     `TKY_ROB_W-1:0] srch_rob,
    input wire [ `TKY_PA_WORD_W-1:0] srch_pa0,
    input wire [`TKY_WORD_BYTES-1:0] srch_mask0,
    input wire [ `TKY_PA_WORD_W-1:0] srch_pa1,
    input wire [`TKY_WORD_BYTES-1:0] srch_mask1,
    input wire                       srch_two_words,

    // Load queue entries and the executed-load record
    input wire [                LQ_DEPTH-1:0] tid_vec,
    input wire [     LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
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

    // Loads in E2 and E3
    input wire [                    1:0] stg_e2_valid,
    input wire [       2*`TKY_TID_W-1:0] stg_e2_tid,
    input wire [       2*`TKY_ROB_W-1:0] stg_e2_rob,
    input wire [   2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input wire [  2*`TKY_WORD_BYTES-1:0] stg_e2_mask,
    input wire [                    1:0] stg_e3_valid,
    input wire [       2*`TKY_TID_W-1:0] stg_e3_tid,
    input wire [       2*`TKY_ROB_W-1:0] stg_e3_rob,
    input wire [    2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input wire [   2*`TKY_PA_WORD_W-1:0] stg_e3_pa,
    input wire [  2*`TKY_WORD_BYTES-1:0] stg_e3_mask,
    input wire [                    1:0] stg_e3_fwd,
    input wire [    2*`TKY_SQ_IDX_W-1:0] stg_e3_fwd_idx,
    input wire [           SQ_DEPTH-1:0] sq_cmt_vec,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] sq_rob_vec,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Results
    input wire [                            1:0] e2_retry,
    input wire [           `TKY_MAX_THREADS-1:0] viol_cand_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob,
    input wire                                   train_valid,
    input wire [                 `TKY_TID_W-1:0] train_tid,
    input wire [              `TKY_LQ_IDX_W-1:0] train_lq_idx
);

  localparam ROB_W = `TKY_ROB_W;
  localparam PA_W = `TKY_PA_WORD_W;
  localparam MASK_W = `TKY_WORD_BYTES;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam SQ_IDX_W = `TKY_SQ_IDX_W;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);

  // Arm the checks one cycle after reset
  reg reset_seen;
  reg armed;

  initial reset_seen = 1'b0;
  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    armed <= reset_seen && rst_n;
  end

  // Test a ROB index for being younger than a base
  function automatic is_younger;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] base;
    reg [ROB_W-1:0] distance;
    begin
      distance   = rob - base;
      is_younger = (distance != {ROB_W{1'b0}}) && (distance < ROB_HALF);
    end
  endfunction

  // Test one load word against the bytes of a store
  function automatic meets;
    input [PA_W-1:0] pa;
    input [MASK_W-1:0] mask;
    input [PA_W-1:0] pa0;
    input [MASK_W-1:0] mask0;
    input [PA_W-1:0] pa1;
    input [MASK_W-1:0] mask1;
    input two;
    begin
      meets = ((pa == pa0) && ((mask & mask0) != {MASK_W{1'b0}})) ||
          (two && (pa == pa1) && ((mask & mask1) != {MASK_W{1'b0}}));
    end
  endfunction

  // Find the loads this store must name
  reg [LQ_DEPTH-1:0] must_name;
  reg [         1:0] e2_meets_now;
  reg [         1:0] e3_must;
  reg                part0_bad;
  reg                part1_bad;
  reg                source_young;

  always @* begin : find_loads
    integer i;
    integer p;
    integer n;
    reg [SQ_IDX_W-1:0] source;

    must_name = {LQ_DEPTH{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      part0_bad = meets(
        exec_pa0[i*PA_W+:PA_W],
        exec_mask0[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd0[i] && is_younger(
        exec_fwd_rob0[i*ROB_W+:ROB_W], srch_rob
      ));
      part1_bad = exec_split[i] && meets(
        exec_pa1[i*PA_W+:PA_W],
        exec_mask1[i*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      ) && !(exec_fwd1[i] && is_younger(
        exec_fwd_rob1[i*ROB_W+:ROB_W], srch_rob
      ));
      if (exec_vec[i] && (tid_vec[i] == srch_tid) && is_younger(
              rob_vec[i*ROB_W+:ROB_W], srch_rob
          ) && (part0_bad || part1_bad))
        must_name[i] = 1'b1;
    end

    for (p = 0; p < 2; p = p + 1) begin
      source = stg_e3_fwd_idx[p*SQ_IDX_W+:SQ_IDX_W];
      source_young = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        if (stg_e3_fwd[p] && (source == n) && !sq_cmt_vec[n] && is_younger(
                sq_rob_vec[n*ROB_W+:ROB_W], srch_rob
            ))
          source_young = 1'b1;
      end
      e3_must[p] = stg_e3_valid[p] && (stg_e3_tid[p*`TKY_TID_W+:`TKY_TID_W] == srch_tid) &&
          is_younger(
        stg_e3_rob[p*ROB_W+:ROB_W], srch_rob
      ) && !source_young && meets(
        stg_e3_pa[p*PA_W+:PA_W],
        stg_e3_mask[p*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      );
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (e3_must[p] && (stg_e3_lq_idx[p*IDX_W+:IDX_W] == i)) must_name[i] = 1'b1;
      end

      e2_meets_now[p] = stg_e2_valid[p] && (stg_e2_tid[p*`TKY_TID_W+:`TKY_TID_W] == srch_tid) &&
          is_younger(
        stg_e2_rob[p*ROB_W+:ROB_W], srch_rob
      ) && meets(
        stg_e2_pa[p*PA_W+:PA_W],
        stg_e2_mask[p*MASK_W+:MASK_W],
        srch_pa0,
        srch_mask0,
        srch_pa1,
        srch_mask1,
        srch_two_words
      );
    end
    if (!srch_valid) begin
      must_name = {LQ_DEPTH{1'b0}};
      e2_meets_now = 2'b00;
    end
  end

  // Keep the store and its loads for the pick
  reg                  last_valid;
  reg [`TKY_TID_W-1:0] last_tid;
  reg [     ROB_W-1:0] last_rob;
  reg [      PA_W-1:0] last_pa0;
  reg [    MASK_W-1:0] last_mask0;
  reg [      PA_W-1:0] last_pa1;
  reg [    MASK_W-1:0] last_mask1;
  reg                  last_two;
  reg [  LQ_DEPTH-1:0] named_reg;
  reg [  LQ_DEPTH-1:0] flushed_reg;

  always @(posedge clk) begin
    last_valid <= rst_n && srch_valid;
    last_tid   <= srch_tid;
    last_rob   <= srch_rob;
    last_pa0   <= srch_pa0;
    last_mask0 <= srch_mask0;
    last_pa1   <= srch_pa1;
    last_mask1 <= srch_mask1;
    last_two   <= srch_two_words;
    named_reg  <= must_name;
  end

  // Remember the loads of the store's thread that the flush of the search cycle removes, which
  // are still in the record in the next cycle
  always @(posedge clk) begin : remember_flushed
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      flushed_reg[i] <= s_flush_valid[srch_tid] &&
          (rob_vec[i*ROB_W+:ROB_W] - s_flush_rob[srch_tid*ROB_W+:ROB_W] < ROB_HALF);
    end
  end

  // Retry every E2 load that meets the previous store
  reg [1:0] e2_meets_last;

  always @* begin : meet_last
    integer p;

    for (p = 0; p < 2; p = p + 1) begin
      e2_meets_last[p] = last_valid && stg_e2_valid[p] &&
          (stg_e2_tid[p*`TKY_TID_W+:`TKY_TID_W] == last_tid) &&
          is_younger(
        stg_e2_rob[p*ROB_W+:ROB_W], last_rob
      ) && meets(
        stg_e2_pa[p*PA_W+:PA_W],
        stg_e2_mask[p*MASK_W+:MASK_W],
        last_pa0,
        last_mask0,
        last_pa1,
        last_mask1,
        last_two
      );
    end
  end

  // Work out the oldest named load that is still in the record and was not flushed
  wire [LQ_DEPTH-1:0] named = named_reg & exec_vec & ~flushed_reg;
  reg  [LQ_DEPTH-1:0] oldest;
  reg  [   ROB_W-1:0] oldest_rob;

  always @* begin : pick_reference
    integer i;
    integer j;

    oldest_rob = {ROB_W{1'b0}};
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      oldest[i] = named[i];
      for (j = 0; j < LQ_DEPTH; j = j + 1) begin
        if (named[j] && (j != i) && ((rob_vec[j*ROB_W+:ROB_W] - last_rob) <
                                     (rob_vec[i*ROB_W+:ROB_W] - last_rob)))
          oldest[i] = 1'b0;
      end
      if (oldest[i]) oldest_rob = rob_vec[i*ROB_W+:ROB_W];
    end
  end

  // Compare the pick with the reference
  reg pick_ok;
  reg thread_ok;
  reg train_ok;

  always @* begin : compare_pick
    integer t;
    integer i;

    thread_ok = 1'b1;
    pick_ok   = 1'b1;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (last_valid && (last_tid == t)) begin
        if (viol_cand_valid[t] != (|named)) pick_ok = 1'b0;
        if (viol_cand_valid[t] && (viol_cand_rob[t*ROB_W+:ROB_W] != oldest_rob)) pick_ok = 1'b0;
      end else if (viol_cand_valid[t]) begin
        thread_ok = 1'b0;
      end
    end
    train_ok = (train_valid == (last_valid && (|named))) &&
        (!train_valid || (train_tid == last_tid));
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (train_valid && (train_lq_idx == i) && !oldest[i]) train_ok = 1'b0;
    end
    if (train_valid && (train_lq_idx >= LQ_DEPTH)) train_ok = 1'b0;
  end

  wire [1:0] retry_needed = e2_meets_now | e2_meets_last;

`ifdef FORMAL

  // Keep the checks armed once reset has passed, also in the induction step
  reg rst_n_1;

  always @(posedge clk) rst_n_1 <= rst_n;

  always @(*) begin
    if (rst_n) assert (reset_seen);
    if (rst_n && rst_n_1) assert (armed);
  end

`ifndef TKY_VIOL_RECORD
  always @(*) begin
    if (armed && rst_n) begin
      assert (pick_ok);
      assert (thread_ok);
      assert (train_ok);
      assert (!retry_needed[0] || e2_retry[0]);
      assert (!retry_needed[1] || e2_retry[1]);
    end
  end
`endif

  // Reach a pick of an E3 load among several, and both retries
  always @(*) begin
    if (armed && rst_n) begin
      cover (last_valid && (named != (named & (~named + 1'b1))) && (|(named & ~oldest)));
      cover (srch_valid && (|e3_must));
      cover (e2_meets_last[0] && !e2_meets_now[0]);
      cover (e2_meets_now[1]);
      cover (last_valid && !(|named) && (|named_reg));
    end
  end

`else

  // Name exactly the oldest overlapping executed load, of the store's thread only
  a_viol_pick :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) pick_ok)
  else $error("lq_viol: violation candidate differs from the oldest overlapping load");
  a_viol_thread :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) thread_ok)
  else $error("lq_viol: violation candidate for a thread that resolved no store");
  a_viol_train :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) train_ok)
  else $error("lq_viol: training update names another load than the pick");

  // Retry an E2 load that meets a store resolving now or in the cycle before
  genvar gp;
  generate
    for (gp = 0; gp < 2; gp = gp + 1) begin : g_pipe
      a_viol_e2_now :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          e2_meets_now[gp] |-> e2_retry[gp])
      else $error("lq_viol: E2 load on pipe %0d passed a store resolving now", gp);
      a_viol_e2_last :
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
          e2_meets_last[gp] |-> e2_retry[gp])
      else $error("lq_viol: E2 load on pipe %0d passed the previous store", gp);
    end
  endgenerate

`endif

endmodule

bind tky_lq_viol tky_lq_viol_formal_sva #(
    .THREADS (THREADS),
    .LQ_DEPTH(LQ_DEPTH),
    .SQ_DEPTH(SQ_DEPTH)
) u_tky_lq_viol_formal_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .srch_valid     (srch_valid),
    .srch_tid       (srch_tid),
    .srch_rob       (srch_rob),
    .srch_pa0       (srch_pa0),
    .srch_mask0     (srch_mask0),
    .srch_pa1       (srch_pa1),
    .srch_mask1     (srch_mask1),
    .srch_two_words (srch_two_words),
    .tid_vec        (tid_vec),
    .rob_vec        (rob_vec),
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
    .stg_e2_valid   (stg_e2_valid),
    .stg_e2_tid     (stg_e2_tid),
    .stg_e2_rob     (stg_e2_rob),
    .stg_e2_pa      (stg_e2_pa),
    .stg_e2_mask    (stg_e2_mask),
    .stg_e3_valid   (stg_e3_valid),
    .stg_e3_tid     (stg_e3_tid),
    .stg_e3_rob     (stg_e3_rob),
    .stg_e3_lq_idx  (stg_e3_lq_idx),
    .stg_e3_pa      (stg_e3_pa),
    .stg_e3_mask    (stg_e3_mask),
    .stg_e3_fwd     (stg_e3_fwd),
    .stg_e3_fwd_idx (stg_e3_fwd_idx),
    .sq_cmt_vec     (sq_cmt_vec),
    .sq_rob_vec     (sq_rob_vec),
    .s_flush_valid  (s_flush_valid),
    .s_flush_rob    (s_flush_rob),
    .e2_retry       (e2_retry),
    .viol_cand_valid(viol_cand_valid),
    .viol_cand_rob  (viol_cand_rob),
    .train_valid    (train_valid),
    .train_tid      (train_tid),
    .train_lq_idx   (train_lq_idx)
);
