// Load-load ordering search, half of the entries

`include "tky_lsu_defs.vh"

module tky_lq_order_half #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter BASE     = 0,
    parameter ENTRIES  = 32
) (
    input wire clk,
    input wire rst_n,

    // Lines losing write permission or leaving the cache, from C3
    input wire                        ldord_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] ldord_line,

    // Drain writes of one thread, from C3
    input wire                        dwr_valid,
    input wire [      `TKY_TID_W-1:0] dwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] dwr_line,

    // AMO and successful SC writes of one thread, from C3
    input wire                        xwr_valid,
    input wire [      `TKY_TID_W-1:0] xwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] xwr_line,

    // Every load queue entry
    input wire [LQ_DEPTH-1:0] lq_alloc,
    input wire [LQ_DEPTH-1:0] lq_freed,
    input wire [LQ_DEPTH-1:0] tid_vec,
    input wire [LQ_DEPTH-1:0] exec_vec,
    input wire [LQ_DEPTH-1:0] pred_unread_vec,

    // Entries of this half
    input wire [    ENTRIES*`TKY_ROB_W-1:0] rob_vec,
    input wire [      ENTRIES*LQ_DEPTH-1:0] older_mat,
    input wire [ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa0,
    input wire [ENTRIES*`TKY_PA_WORD_W-1:0] exec_pa1,
    input wire [               ENTRIES-1:0] exec_split,
    input wire [               ENTRIES-1:0] pred_open_vec,

    // Load pipe E2 and E3 stages
    input wire [                 1:0] stg_e2_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] stg_e2_lq_idx,
    input wire [2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input wire [                 1:0] stg_e3_valid,
    input wire [ 2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input wire [2*`TKY_PA_WORD_W-1:0] stg_e3_pa,

    // Older fences and atomics that are not complete
    input wire [           `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,

    // Found loads of this half and their threads, registered
    output reg [ENTRIES-1:0] hit_vec,
    output reg [ENTRIES-1:0] hit_tid,
    output reg [ENTRIES-1:0] discard_vec
);

  localparam SEARCHES = 2;
  localparam PROBES = 6;
  localparam LINE_W = `TKY_LINE_ADDR_W;
  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam LINE_LSB = `TKY_PA_WORD_W - LINE_W;
  localparam KEY_PAGE_W = 10;
  localparam KEY_W = `TKY_SET_W + KEY_PAGE_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Search registers, port 0 coherence events, port 1 writes of one thread
  reg [SEARCHES-1:0] srch_valid_reg;
  reg [LINE_W-1:0] srch_line_reg[0:SEARCHES-1];
  reg [`TKY_MAX_THREADS-1:0] srch_threads_reg[0:SEARCHES-1];

  // E3 of the previous cycle, for a record written late
  reg [1:0] late_valid_reg;
  reg [IDX_W-1:0] late_lq_idx_reg[0:1];
  reg [LINE_W-1:0] late_line_reg[0:1];

  // Line key of each load's last translated run, set index and low page-number bits
  reg [LQ_DEPTH-1:0] key_known_reg;
  reg [KEY_W-1:0] key_reg[0:LQ_DEPTH-1];

  // Live entries
  reg [LQ_DEPTH-1:0] live_reg;

  // Search inputs
  wire write_valid = dwr_valid | xwr_valid;
  wire [`TKY_TID_W-1:0] write_tid = xwr_valid ? xwr_tid : dwr_tid;
  wire [LINE_W-1:0] write_line = xwr_valid ? xwr_line : dwr_line;
  reg [`TKY_MAX_THREADS-1:0] write_threads;

  // Stage probes, E2 and E3 of both pipes and the late copies
  reg [PROBES-1:0] probe_valid;
  reg [IDX_W-1:0] probe_lq_idx[0:PROBES-1];
  reg [LINE_W-1:0] probe_line[0:PROBES-1];

  // Search results
  reg [LQ_DEPTH-1:0] unread_vec;
  reg [LQ_DEPTH-1:0] near_vec;
  reg [ENTRIES-1:0] waits_vec;
  reg [ENTRIES-1:0] found_vec;
  wire [ENTRIES-1:0] live_half = live_reg[BASE+:ENTRIES];
  wire [ENTRIES-1:0] freed_half = lq_freed[BASE+:ENTRIES];

  // Search every thread but the writer
  always @(*) begin : thread_mask
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      write_threads[t] = (t < THREADS) && (write_tid != t[`TKY_TID_W-1:0]);
    end
  end

  // Register the searches and the E3 stages
  always @(posedge clk) begin : load_searches
    integer k;
    if (!rst_n) begin
      srch_valid_reg <= {SEARCHES{1'b0}};
      late_valid_reg <= 2'b00;
    end else begin
      srch_valid_reg <= {write_valid & (|write_threads), ldord_valid};
      late_valid_reg <= stg_e3_valid;
    end
    srch_line_reg[0] <= ldord_line;
    srch_threads_reg[0] <= {`TKY_MAX_THREADS{1'b1}};
    srch_line_reg[1] <= write_line;
    srch_threads_reg[1] <= write_threads;
    for (k = 0; k < 2; k = k + 1) begin
      late_lq_idx_reg[k] <= stg_e3_lq_idx[k*IDX_W+:IDX_W];
      late_line_reg[k]   <= stg_e3_pa[k*`TKY_PA_WORD_W+LINE_LSB+:LINE_W];
    end
  end

  // Track live entries, an allocation winning over the release shown in its cycle. An entry
  // is still live here in the cycle of its lq_freed, so every use below masks it.
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= {LQ_DEPTH{1'b0}};
    end else begin
      live_reg <= (live_reg & ~lq_freed) | lq_alloc;
    end
  end

  // Gather the stage probes
  always @(*) begin : gather_probes
    integer k;
    for (k = 0; k < 2; k = k + 1) begin
      probe_valid[k] = stg_e2_valid[k];
      probe_lq_idx[k] = stg_e2_lq_idx[k*IDX_W+:IDX_W];
      probe_line[k] = stg_e2_pa[k*`TKY_PA_WORD_W+LINE_LSB+:LINE_W];
      probe_valid[2+k] = stg_e3_valid[k];
      probe_lq_idx[2+k] = stg_e3_lq_idx[k*IDX_W+:IDX_W];
      probe_line[2+k] = stg_e3_pa[k*`TKY_PA_WORD_W+LINE_LSB+:LINE_W];
      probe_valid[4+k] = late_valid_reg[k];
      probe_lq_idx[4+k] = late_lq_idx_reg[k];
      probe_line[4+k] = late_line_reg[k];
    end
  end

  // Record the line key of every translated load at E3
  wire split_e3 = stg_e3_lq_idx[0+:IDX_W] == stg_e3_lq_idx[IDX_W+:IDX_W];
  wire [KEY_W-1:0] key_e3[0:1];

  assign key_e3[0] = stg_e3_pa[LINE_LSB+:KEY_W];
  assign key_e3[1] = stg_e3_pa[`TKY_PA_WORD_W+LINE_LSB+:KEY_W];

  // A load over two lines stays unknown, and so does a split whose high part was not translated.
  always @(posedge clk) begin : record_keys
    integer i;
    if (!rst_n) begin
      key_known_reg <= {LQ_DEPTH{1'b0}};
    end else begin
      key_known_reg <= key_known_reg & ~lq_alloc;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (stg_e3_valid[0] && stg_e3_lq_idx[0+:IDX_W] == i[IDX_W-1:0])
          key_known_reg[i] <= !split_e3 || (stg_e3_valid[1] && key_e3[1] == key_e3[0]);
        if (stg_e3_valid[1] && !split_e3 && stg_e3_lq_idx[IDX_W+:IDX_W] == i[IDX_W-1:0])
          key_known_reg[i] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin : record_key_values
    integer i;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      if (stg_e3_valid[0] && stg_e3_lq_idx[0+:IDX_W] == i[IDX_W-1:0]) key_reg[i] <= key_e3[0];
      if (stg_e3_valid[1] && !split_e3 && stg_e3_lq_idx[IDX_W+:IDX_W] == i[IDX_W-1:0])
        key_reg[i] <= key_e3[1];
    end
  end

  // Find loads that may be on a searched line. Both searches share one vector, so a load on
  // either line counts for both, which can only add replays.
  always @(*) begin : find_near
    integer i;
    integer s;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      near_vec[i] = !key_known_reg[i];
      for (s = 0; s < SEARCHES; s = s + 1) begin
        if (srch_valid_reg[s] && key_reg[i] == srch_line_reg[s][KEY_W-1:0]) near_vec[i] = 1'b1;
      end
    end
  end

  // Mark loads that have not read data and may be on a searched line, and every launched load
  // whose own data is not yet trusted
  always @(*) begin
    unread_vec = live_reg & ~lq_freed & ((~exec_vec & near_vec) | pred_unread_vec);
  end

  // Find entries with an older unread load, fence or atomic of their thread
  always @(*) begin : find_waits
    integer i;
    reg [LQ_DEPTH-1:0] same_thread;
    reg [`TKY_ROB_W-1:0] atomic_rob;
    reg atomic_older;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      same_thread = tid_vec[BASE+i] ? tid_vec : ~tid_vec;
      atomic_rob = sq_atomic_rob[tid_vec[BASE+i]*`TKY_ROB_W+:`TKY_ROB_W];
      atomic_older = sq_atomic_pending[tid_vec[BASE+i]] &&
          (atomic_rob - rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W] >= ROB_HALF);
      waits_vec[i] = (|(unread_vec & same_thread & older_mat[i*LQ_DEPTH+:LQ_DEPTH])) | atomic_older;
    end
  end

  // Compare the searched lines with the record and the stages
  always @(*) begin : find_loads
    integer i;
    integer p;
    integer s;
    integer entry;
    reg match;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      entry = BASE + i;
      found_vec[i] = 1'b0;
      for (s = 0; s < SEARCHES; s = s + 1) begin
        match = exec_vec[BASE+i] &&
            ((exec_pa0[i*`TKY_PA_WORD_W+LINE_LSB+:LINE_W] == srch_line_reg[s]) ||
             (exec_split[i] &&
              (exec_pa1[i*`TKY_PA_WORD_W+LINE_LSB+:LINE_W] == srch_line_reg[s])));
        for (p = 0; p < PROBES; p = p + 1) begin
          if (probe_valid[p] && ({{(32 - IDX_W) {1'b0}}, probe_lq_idx[p]} == entry) &&
              (probe_line[p] == srch_line_reg[s]))
            match = 1'b1;
        end
        if (srch_valid_reg[s] && srch_threads_reg[s][tid_vec[BASE+i]] && match) found_vec[i] = 1'b1;
      end
    end
  end

  // Keep found loads that wait on an older unread one, and discard found launches. An entry
  // released in this cycle is still named, and the pick and tky_lq_pred drop it with lq_freed.
  always @(posedge clk) begin
    if (!rst_n) begin
      hit_vec <= {ENTRIES{1'b0}};
      discard_vec <= {ENTRIES{1'b0}};
    end else begin
      hit_vec <= found_vec & waits_vec & live_half & ~freed_half;
      discard_vec <= found_vec & pred_open_vec & live_half & ~freed_half;
    end
  end

  // Copy the threads of this half for the pick, which reads them only for hits
  always @(posedge clk) begin
    hit_tid <= tid_vec[BASE+:ENTRIES];
  end

endmodule
