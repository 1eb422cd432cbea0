// Store queue reclaim

`include "tky_lsu_defs.vh"

module tky_sq_reclaim #(
    parameter THREADS  = 2,
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Store-slot dispatch
    input wire                     s_disp_st_valid,
    input wire [   `TKY_TID_W-1:0] s_disp_st_tid,
    input wire [   `TKY_ROB_W-1:0] s_disp_st_rob,
    input wire [   `TKY_SOP_W-1:0] s_disp_st_op,
    input wire [`TKY_SQ_IDX_W-1:0] disp_st_sq_idx,

    // Thread and ROB index of every entry, registered in the queue at dispatch
    input wire [           SQ_DEPTH-1:0] ent_tid,
    input wire [SQ_DEPTH*`TKY_ROB_W-1:0] ent_rob,

    // Store commit, with the owner of each entry in the allocator's pool
    input wire [                1:0] s_stcmt_valid,
    input wire [2*`TKY_SQ_IDX_W-1:0] s_stcmt_sq_idx,
    input wire [                1:0] cmt_owner,

    // Entry release and flush
    input wire [        SQ_DEPTH-1:0] sq_release,
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,

    // Entries to give back per thread
    input wire [`TKY_MAX_THREADS*(`TKY_CNT_W+1)-1:0] need,

    // Reclaim candidate
    output wire [           `TKY_MAX_THREADS-1:0] cand_valid,
    output wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob,

    // Plain stores committed this cycle per thread
    output reg [`TKY_MAX_THREADS*2-1:0] store_cmt_count
);

  reg [                   SQ_DEPTH-1:0] valid_reg;
  reg [                   SQ_DEPTH-1:0] valid_next;
  reg [                   SQ_DEPTH-1:0] cmt_reg;
  reg [                   SQ_DEPTH-1:0] cmt_next;
  reg [                   SQ_DEPTH-1:0] store_reg;
  reg [                   SQ_DEPTH-1:0] store_next;
  reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_reg;
  reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] young_next;

  // Track the commit and op kind of every live entry
  always @* begin : track_entries
    integer i;
    integer k;

    valid_next = valid_reg & ~sq_release;
    cmt_next   = cmt_reg & ~sq_release;
    store_next = store_reg;
    for (i = 0; i < SQ_DEPTH; i = i + 1) begin
      for (k = 0; k < 2; k = k + 1) begin
        if (s_stcmt_valid[k] && (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] ==
                                 i[`TKY_SQ_IDX_W-1:0]))
          cmt_next[i] = 1'b1;
      end
      if (s_disp_st_valid && (disp_st_sq_idx == i[`TKY_SQ_IDX_W-1:0])) begin
        valid_next[i] = 1'b1;
        cmt_next[i]   = 1'b0;
        store_next[i] = (s_disp_st_op == `TKY_SOP_STORE);
      end
    end
  end

  // Count the plain stores among this cycle's commits, leaving out fences and atomics. Take the
  // thread from the pool's owner, because the queue's vector would put a second unit boundary on
  // the path to the event counters.
  always @* begin : count_store_commits
    integer k;
    integer i;
    reg [1:0] slot_store;

    for (k = 0; k < 2; k = k + 1) begin
      slot_store[k] = 1'b0;
      for (i = 0; i < SQ_DEPTH; i = i + 1) begin
        if (s_stcmt_sq_idx[k*`TKY_SQ_IDX_W+:`TKY_SQ_IDX_W] == i[`TKY_SQ_IDX_W-1:0])
          slot_store[k] = s_stcmt_valid[k] && store_reg[i];
      end
    end
    store_cmt_count = {
      {1'b0, slot_store[0] && cmt_owner[0]} + {1'b0, slot_store[1] && cmt_owner[1]},
      {1'b0, slot_store[0] && !cmt_owner[0]} + {1'b0, slot_store[1] && !cmt_owner[1]}
    };
  end

  // Keep the youngest store-slot op dispatched per thread
  always @* begin : track_youngest
    integer t;

    young_next = young_reg;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (s_disp_st_valid && (s_disp_st_tid == t[0]))
        young_next[t*`TKY_ROB_W+:`TKY_ROB_W] = s_disp_st_rob;
    end
  end

  // Update registers
  always @(posedge clk) begin : update_registers
    if (!rst_n) begin
      valid_reg <= {SQ_DEPTH{1'b0}};
      cmt_reg   <= {SQ_DEPTH{1'b0}};
      young_reg <= {(`TKY_MAX_THREADS * `TKY_ROB_W) {1'b0}};
    end else begin
      valid_reg <= valid_next;
      cmt_reg   <= cmt_next;
      young_reg <= young_next;
    end
  end

  // Store the op kind without reset because the valid bit guards it
  always @(posedge clk) begin : update_entries
    store_reg <= store_next;
  end

  // Search the uncommitted entries for the youngest ones that cover the need
  tky_alloc_reclaim #(
      .THREADS(THREADS),
      .DEPTH  (SQ_DEPTH)
  ) u_search (
      .clk          (clk),
      .rst_n        (rst_n),
      .ent_valid    (valid_next & ~cmt_next & valid_reg),
      .ent_tid      (ent_tid),
      .ent_rob      (ent_rob),
      .young_rob    (young_reg),
      .need         (need),
      .s_flush_valid(s_flush_valid),
      .cand_valid   (cand_valid),
      .cand_rob     (cand_rob)
  );

endmodule
