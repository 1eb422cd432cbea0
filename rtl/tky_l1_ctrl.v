// Cache control pipe

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_l1_ctrl #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Fill from the L2 interface
    input  wire                        fill_valid,
    input  wire [ `TKY_MSHR_IDX_W-1:0] fill_idx,
    input  wire [     `TKY_MESI_W-1:0] fill_state,
    input  wire                        fill_upgrade,
    input  wire [  `TKY_LINE_BITS-1:0] fill_data,
    input  wire [`TKY_LINE_ADDR_W-1:0] fill_line,
    input  wire [      `TKY_WAY_W-1:0] fill_way,
    output wire                        fill_take,

    // Snoop from the L2 interface
    input  wire                        snoop_valid,
    input  wire [   `TKY_L2_SNP_W-1:0] snoop_op,
    input  wire [`TKY_LINE_ADDR_W-1:0] snoop_line,
    output wire                        snoop_take,
    input  wire                        srsp_empty,

    // Eviction from the MSHRs
    input  wire                        evict_valid,
    input  wire [ `TKY_MSHR_IDX_W-1:0] evict_idx,
    input  wire [`TKY_LINE_ADDR_W-1:0] evict_line,
    input  wire                        evict_dirty,
    output wire                        evict_take,
    input  wire [                 2:0] wbb_free_count,

    // Drains from the committed store buffer
    input  wire [                 `TKY_MAX_THREADS-1:0] drain_valid,
    input  wire [  `TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] drain_csb_idx,
    input  wire [`TKY_MAX_THREADS*`TKY_LINE_ADDR_W-1:0] drain_line,
    input  wire [ `TKY_MAX_THREADS*`TKY_LINE_BYTES-1:0] drain_mask,
    input  wire [  `TKY_MAX_THREADS*`TKY_LINE_BITS-1:0] drain_data,
    output wire [                 `TKY_MAX_THREADS-1:0] drain_take,

    // Atomic offer and lock
    input  wire                        atom_valid,
    input  wire [      `TKY_TID_W-1:0] atom_tid,
    input  wire [`TKY_LINE_ADDR_W-1:0] atom_line,
    input  wire [    `TKY_APASS_W-1:0] atom_pass,
    input  wire                        atom_held,
    input  wire                        atom_urgent,
    output wire                        atom_take,
    input  wire                        lock_valid,
    input  wire [      `TKY_TID_W-1:0] lock_tid,
    input  wire [`TKY_LINE_ADDR_W-1:0] lock_line,
    input  wire [       `TKY_WAYS-1:0] lock_ways,

    // Atomic decision in C2 and result in C3
    output wire                        atom_c2_valid,
    output wire [      `TKY_TID_W-1:0] atom_c2_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] atom_c2_line,
    output wire                        atom_c2_owned,
    input  wire                        atom_c2_write,
    input  wire                        atom_c2_miss,
    input  wire [  `TKY_LINE_BITS-1:0] atom_c2_wdata,
    input  wire [ `TKY_LINE_BYTES-1:0] atom_c2_wmask,
    output wire                        atom_c3_valid,
    output wire [      `TKY_TID_W-1:0] atom_c3_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] atom_c3_line,
    output wire [      `TKY_WAY_W-1:0] atom_c3_way,
    output wire                        atom_c3_lock,
    output wire                        atom_c3_write,
    output wire                        atom_c3_miss,
    output wire [  `TKY_LINE_BITS-1:0] atom_c3_bank_line,
    output wire [ `TKY_MISS_RSP_W-1:0] atom_c3_miss_kind,
    output wire [ `TKY_MSHR_IDX_W-1:0] atom_c3_miss_idx,

    // Drain results
    output wire                        drain_done_valid,
    output wire [      `TKY_TID_W-1:0] drain_done_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_done_csb_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] drain_done_line,
    output wire                        drain_retry_valid,
    output wire [      `TKY_TID_W-1:0] drain_retry_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] drain_retry_csb_idx,
    output wire                        drain_retry_mshr_valid,
    output wire [ `TKY_MSHR_IDX_W-1:0] drain_retry_mshr_idx,

    // Tag array, control copy
    output wire                         tag_rd_en,
    output wire [       `TKY_SET_W-1:0] tag_rd_set,
    input  wire [`TKY_ROW_TAG_BITS-1:0] tag_rd_tags,
    output wire                         tag_wr_en,
    output wire [       `TKY_SET_W-1:0] tag_wr_set,
    output wire [        `TKY_WAYS-1:0] tag_wr_way_mask,
    output wire [       `TKY_TAG_W-1:0] tag_wr_tag,

    // Data banks
    output wire [               `TKY_BANKS-1:0] data_rd_en_banks,
    output wire [               `TKY_SET_W-1:0] data_rd_set,
    input  wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_rd_data,
    output reg  [               `TKY_BANKS-1:0] data_wr_en,
    output wire [               `TKY_SET_W-1:0] data_wr_set,
    output reg  [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_mask,
    output reg  [`TKY_BANKS*`TKY_LINE_BITS-1:0] data_wr_data,

    // MESI and PLRU
    output wire [           `TKY_SET_W-1:0] state_set,
    input  wire [`TKY_WAYS*`TKY_MESI_W-1:0] state_mesi,
    input  wire [          `TKY_PLRU_W-1:0] state_plru,
    output wire                             mesi_wr_en,
    output wire [           `TKY_SET_W-1:0] mesi_wr_set,
    output wire [           `TKY_WAY_W-1:0] mesi_wr_way,
    output wire [          `TKY_MESI_W-1:0] mesi_wr_state,
    output wire                             plru_touch_valid,
    output wire [           `TKY_SET_W-1:0] plru_touch_set,
    output wire [           `TKY_WAY_W-1:0] plru_touch_way,

    // Published a cycle ahead for the load pipe arbiter
    output wire [`TKY_BANKS-1:0] ctrl_bank_busy_next,
    output wire                  ctrl_set_wr_next_valid,
    output wire [`TKY_SET_W-1:0] ctrl_set_wr_next_set,
    output reg  [`TKY_BANKS-1:0] ctrl_set_wr_next_banks,

    // MSHR side
    output wire [      `TKY_SET_W-1:0] resv_set,
    input  wire [       `TKY_WAYS-1:0] resv_ways,
    output wire                        evict_done_valid,
    output wire [ `TKY_MSHR_IDX_W-1:0] evict_done_idx,
    output wire                        evict_done_ok,
    output wire [      `TKY_WAY_W-1:0] evict_done_way,
    output wire                        fill_done_valid,
    output wire [ `TKY_MSHR_IDX_W-1:0] fill_done_idx,
    output wire                        dmiss_valid,
    output wire [      `TKY_TID_W-1:0] dmiss_tid,
    output wire [  `TKY_CSB_IDX_W-1:0] dmiss_csb_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] dmiss_line,
    output wire                        dmiss_upgrade,
    output wire [      `TKY_WAY_W-1:0] dmiss_way,
    input  wire [ `TKY_MISS_RSP_W-1:0] dmiss_rsp_kind,
    input  wire [ `TKY_MSHR_IDX_W-1:0] dmiss_rsp_idx,
    output wire                        dhit_valid,
    output wire [      `TKY_TID_W-1:0] dhit_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] dhit_line,

    // Write-back buffer
    output wire                        wbb_alloc_valid,
    output wire [`TKY_LINE_ADDR_W-1:0] wbb_alloc_line,
    output wire [  `TKY_LINE_BITS-1:0] wbb_alloc_data,
    output wire [`TKY_LINE_ADDR_W-1:0] wbb_snoop_line,
    input  wire                        wbb_snoop_hit,
    input  wire                        wbb_snoop_shared,
    output wire                        wbb_snoop_take,
    output wire                        wbb_snoop_inval,
    input  wire [  `TKY_LINE_BITS-1:0] wbb_snoop_data,

    // Snoop response
    output wire                        srsp_push,
    output wire [  `TKY_L2_SRSP_W-1:0] srsp_op,
    output wire [     `TKY_MESI_W-1:0] srsp_state,
    output wire [`TKY_LINE_ADDR_W-1:0] srsp_line,
    output wire [  `TKY_LINE_BITS-1:0] srsp_data,

    // Lines leaving or losing write permission
    output wire                        ldord_valid,
    output wire [`TKY_LINE_ADDR_W-1:0] ldord_line
);

  localparam STAGES = 3;
  localparam WORD_BITS = 64;

  // Stage registers, index 0 is C1, 1 is C2, 2 is C3
  reg [STAGES-1:0] stage_valid_reg;
  reg [`TKY_COP_W-1:0] op_reg[0:STAGES-1];
  reg [`TKY_TID_W-1:0] tid_reg[0:STAGES-1];
  reg [`TKY_CSB_IDX_W-1:0] csb_reg[0:STAGES-1];
  reg [`TKY_LINE_ADDR_W-1:0] line_reg[0:STAGES-1];
  reg [`TKY_WAY_W-1:0] way_reg[0:STAGES-1];
  reg [`TKY_MSHR_IDX_W-1:0] idx_reg[0:STAGES-1];
  reg [`TKY_MESI_W-1:0] mesi_reg[0:STAGES-1];
  // The flag is SnoopInvalidate for a snoop and the upgrade bit for a fill
  reg flag_reg[0:STAGES-1];
  reg [`TKY_LINE_BITS-1:0] data_reg[0:STAGES-1];
  reg [`TKY_LINE_BYTES-1:0] mask_reg[0:STAGES-1];
  reg [`TKY_APASS_W-1:0] pass_reg[0:STAGES-1];
  reg killed_reg;

  // C1 results held in C2
  reg c2_hit_reg;
  reg [`TKY_MESI_W-1:0] c2_hit_state_reg;
  reg c2_victim_ok_reg;
  reg [`TKY_MESI_W-1:0] c2_victim_state_reg;
  reg [`TKY_TAG_W-1:0] c2_victim_tag_reg;
  reg c2_wbb_hit_reg;
  reg c2_wbb_shared_reg;
  reg c2_read_reg;
  wire c2_evict_room;
  wire c2_evict_go;

  // C2 decisions held in C3
  reg c3_tag_wr_reg;
  reg c3_data_wr_reg;
  reg c3_mesi_wr_reg;
  reg [`TKY_MESI_W-1:0] c3_mesi_state_reg;
  reg c3_touch_reg;
  reg c3_wbb_reg;
  reg c3_from_banks_reg;
  reg c3_srsp_reg;
  reg [`TKY_L2_SRSP_W-1:0] c3_srsp_op_reg;
  reg [`TKY_MESI_W-1:0] c3_srsp_state_reg;
  reg c3_evict_reg;
  reg c3_evict_ok_reg;
  reg c3_fill_reg;
  reg c3_done_reg;
  reg c3_retry_reg;
  reg c3_ldord_reg;
  reg [`TKY_LINE_ADDR_W-1:0] c3_line_reg;
  reg c3_atom_reg;
  reg c3_atom_lock_reg;
  reg c3_atom_write_reg;
  reg c3_atom_miss_reg;

  // C0 grant
  wire grant_valid;
  wire [`TKY_COP_W-1:0] grant_op;
  wire [`TKY_TID_W-1:0] grant_tid;
  reg [`TKY_LINE_ADDR_W-1:0] grant_line;
  wire [STAGES-1:0] stage_drain;
  wire [STAGES-1:0] stage_snoop;
  wire [STAGES-1:0] stage_evict;
  wire [STAGES*`TKY_SET_W-1:0] stage_set;
  wire [`TKY_MAX_THREADS-1:0] drain_block;
  wire [`TKY_MAX_THREADS-1:0] drain_held;
  wire [`TKY_MAX_THREADS-1:0] drain_locked;
  wire [`TKY_MAX_THREADS*`TKY_SET_W-1:0] drain_set;
  wire snoop_locked;
  wire [`TKY_TID_W-1:0] drain_tid;

  // Drains waiting on an MSHR, and drains whose line is installed and not yet written
  reg [`TKY_MAX_THREADS-1:0] wait_reg;
  reg [`TKY_MAX_THREADS-1:0] held_reg;
  reg [`TKY_MSHR_IDX_W-1:0] wait_idx_reg[0:`TKY_MAX_THREADS-1];
  reg [`TKY_CSB_IDX_W-1:0] wait_csb_reg[0:`TKY_MAX_THREADS-1];

  // C1 lookup
  reg [`TKY_WAYS-1:0] c1_hit_vec;
  reg c1_hit;
  reg [`TKY_WAY_W-1:0] c1_hit_way;
  reg [`TKY_MESI_W-1:0] c1_hit_state;
  reg [`TKY_WAYS-1:0] c1_free_vec;
  reg c1_free_found;
  reg [`TKY_WAY_W-1:0] c1_free_way;
  reg [`TKY_WAYS-1:0] c1_avail;
  reg [`TKY_WAY_W-1:0] c1_plru_way;
  reg c1_victim_ok;
  reg [`TKY_WAY_W-1:0] c1_victim_way;
  reg [`TKY_MESI_W-1:0] c1_victim_state;
  wire c1_is_fill = stage_valid_reg[0] & (op_reg[0] == `TKY_COP_FILL);
  wire c1_is_evict = stage_valid_reg[0] & (op_reg[0] == `TKY_COP_EVICT);
  wire c1_is_snoop = stage_valid_reg[0] & (op_reg[0] == `TKY_COP_SNOOP);
  wire c1_is_drain = stage_valid_reg[0] & (op_reg[0] == `TKY_COP_DRAIN);
  wire c1_is_atom = stage_valid_reg[0] & (op_reg[0] == `TKY_COP_ATOMIC);
  wire c1_read;

  // C2 decision
  wire c2_is_fill = stage_valid_reg[1] & (op_reg[1] == `TKY_COP_FILL);
  wire c2_is_evict = stage_valid_reg[1] & (op_reg[1] == `TKY_COP_EVICT);
  wire c2_is_snoop = stage_valid_reg[1] & (op_reg[1] == `TKY_COP_SNOOP);
  wire c2_is_drain = stage_valid_reg[1] & (op_reg[1] == `TKY_COP_DRAIN) & ~killed_reg;
  wire c2_is_atom = stage_valid_reg[1] & (op_reg[1] == `TKY_COP_ATOMIC);
  wire c2_atom_lock;
  wire c2_owned;
  wire c2_drain_write;
  wire c2_drain_retry;
  wire c2_snoop_dirty;
  reg [`TKY_MESI_W-1:0] c2_snoop_state;
  reg c2_tag_wr;
  reg c2_data_wr;
  reg c2_mesi_wr;
  reg [`TKY_MESI_W-1:0] c2_mesi_state;
  reg c2_wbb;
  reg c2_srsp;
  reg [`TKY_L2_SRSP_W-1:0] c2_srsp_op;
  reg [`TKY_MESI_W-1:0] c2_srsp_state;
  reg c2_ldord;
  reg [`TKY_LINE_ADDR_W-1:0] c2_line;
  reg [`TKY_WAY_W-1:0] c2_way;
  wire c2_writes;

  // C3 line read from the banks
  reg [`TKY_LINE_BITS-1:0] c3_bank_line;

  // Drain or atomic write data
  wire [`TKY_LINE_BYTES-1:0] c2_mask = atom_c2_write ? atom_c2_wmask : mask_reg[1];

  // Show the arbiter what each stage holds
  genvar stage;
  genvar thread;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : g_stage
      assign stage_drain[stage] = (op_reg[stage] == `TKY_COP_DRAIN);
      assign stage_snoop[stage] = (op_reg[stage] == `TKY_COP_SNOOP);
      assign stage_evict[stage] = (op_reg[stage] == `TKY_COP_EVICT);
      assign stage_set[stage*`TKY_SET_W+:`TKY_SET_W] = line_reg[stage][`TKY_SET_W-1:0];
    end
  endgenerate

  // Keep a thread's drains out while its older drain retries
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_block
      assign drain_block[thread] = (c2_drain_retry & (tid_reg[1] == thread)) |
                                   (c3_retry_reg & stage_valid_reg[2] & (tid_reg[2] == thread));
    end
  endgenerate

  // Track each thread's drain from its ownership request to its next take. The fill of its MSHR
  // marks it held until the CSB offers it again.
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_held
      wire retry_here = drain_retry_valid & (drain_retry_tid == thread);

      always @(posedge clk) begin
        if (!rst_n) begin
          wait_reg[thread] <= 1'b0;
          held_reg[thread] <= 1'b0;
        end else if (retry_here) begin
          wait_reg[thread] <= drain_retry_mshr_valid;
          held_reg[thread] <= 1'b0;
        end else if (drain_take[thread]) begin
          held_reg[thread] <= 1'b0;
        end else if (wait_reg[thread] & c3_fill_reg & (idx_reg[2] == wait_idx_reg[thread])) begin
          wait_reg[thread] <= 1'b0;
          held_reg[thread] <= 1'b1;
        end
      end

      always @(posedge clk) begin
        if (retry_here) begin
          wait_idx_reg[thread] <= drain_retry_mshr_idx;
          wait_csb_reg[thread] <= drain_retry_csb_idx;
        end
      end

      assign drain_held[thread] = held_reg[thread] &
          (drain_csb_idx[thread*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] == wait_csb_reg[thread]);
    end
  endgenerate

  // Hold snoops to the locked line and the other thread's drains to it
  assign snoop_locked = lock_valid & (snoop_line == lock_line);

  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_locked
      assign drain_set[thread*`TKY_SET_W+:`TKY_SET_W] =
          drain_line[thread*`TKY_LINE_ADDR_W+:`TKY_SET_W];
      assign drain_locked[thread] = lock_valid & (lock_tid != thread) &
          (drain_line[thread*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W] == lock_line);
    end
  endgenerate

  // C0 arbitration
  tky_l1_ctrl_arb #(
      .THREADS(THREADS)
  ) u_arb (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_valid    (fill_valid),
      .fill_set      (fill_line[`TKY_SET_W-1:0]),
      .snoop_valid   (snoop_valid),
      .snoop_set     (snoop_line[`TKY_SET_W-1:0]),
      .snoop_locked  (snoop_locked),
      .atom_valid    (atom_valid),
      .atom_set      (atom_line[`TKY_SET_W-1:0]),
      .atom_held     (atom_held),
      .atom_urgent   (atom_urgent),
      .srsp_empty    (srsp_empty),
      .evict_valid   (evict_valid),
      .evict_set     (evict_line[`TKY_SET_W-1:0]),
      .evict_dirty   (evict_dirty),
      .wbb_free_count(wbb_free_count),
      .drain_valid   (drain_valid),
      .drain_set     (drain_set),
      .drain_block   (drain_block),
      .drain_held    (drain_held),
      .drain_locked  (drain_locked),
      .stage_valid   (stage_valid_reg),
      .stage_drain   (stage_drain),
      .stage_snoop   (stage_snoop),
      .stage_evict   (stage_evict),
      .stage_set     (stage_set),
      .fill_take     (fill_take),
      .snoop_take    (snoop_take),
      .evict_take    (evict_take),
      .drain_take    (drain_take),
      .atom_take     (atom_take),
      .grant_valid   (grant_valid),
      .grant_op      (grant_op),
      .grant_tid     (drain_tid)
  );

  assign grant_tid = (grant_op == `TKY_COP_ATOMIC) ? atom_tid : drain_tid;

  // Select the granted line
  always @(*) begin
    case (grant_op)
      `TKY_COP_FILL:   grant_line = fill_line;
      `TKY_COP_SNOOP:  grant_line = snoop_line;
      `TKY_COP_EVICT:  grant_line = evict_line;
      `TKY_COP_ATOMIC: grant_line = atom_line;
      default:         grant_line = drain_line[grant_tid*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W];
    endcase
  end

  assign tag_rd_en  = grant_valid;
  assign tag_rd_set = grant_line[`TKY_SET_W-1:0];

  // Advance the valid bits; an older drain's retry kills the thread's drain in C1
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid_reg <= {STAGES{1'b0}};
      killed_reg      <= 1'b0;
    end else begin
      stage_valid_reg <= {stage_valid_reg[1:0], grant_valid};
      killed_reg      <= c1_is_drain & c2_drain_retry & (tid_reg[0] == tid_reg[1]);
    end
  end

  // Load C1
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg[0] <= `TKY_COP_NONE;
    end else begin
      op_reg[0] <= grant_op;
    end
    tid_reg[0] <= grant_tid;
    csb_reg[0] <= drain_csb_idx[grant_tid*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W];
    line_reg[0] <= grant_line;
    way_reg[0] <= fill_way;
    idx_reg[0] <= (grant_op == `TKY_COP_EVICT) ? evict_idx : fill_idx;
    mesi_reg[0] <= fill_state;
    flag_reg[0] <= (grant_op == `TKY_COP_SNOOP) ? (snoop_op == `TKY_L2_SNP_INVAL) : fill_upgrade;
    data_reg[0] <= (grant_op == `TKY_COP_FILL) ? fill_data :
                   drain_data[grant_tid*`TKY_LINE_BITS+:`TKY_LINE_BITS];
    mask_reg[0] <= drain_mask[grant_tid*`TKY_LINE_BYTES+:`TKY_LINE_BYTES];
    pass_reg[0] <= atom_pass;
  end

  // C1: compare tags
  always @(*) begin : c1_compare_tags
    integer w;
    c1_hit_vec   = {`TKY_WAYS{1'b0}};
    c1_hit       = 1'b0;
    c1_hit_way   = {`TKY_WAY_W{1'b0}};
    c1_hit_state = `TKY_MESI_I;
    for (w = 0; w < `TKY_WAYS; w = w + 1) begin
      c1_hit_vec[w] = (state_mesi[w*`TKY_MESI_W+:`TKY_MESI_W] != `TKY_MESI_I) &
                      (tag_rd_tags[w*`TKY_TAG_W+:`TKY_TAG_W] ==
                       line_reg[0][`TKY_LINE_ADDR_W-1:`TKY_SET_W]);
      if (c1_hit_vec[w]) begin
        c1_hit       = 1'b1;
        c1_hit_way   = w[`TKY_WAY_W-1:0];
        c1_hit_state = state_mesi[w*`TKY_MESI_W+:`TKY_MESI_W];
      end
    end
  end

  // C1: choose a victim among the unreserved ways, invalid ones first
  always @(*) begin : c1_victim
    integer w;
    c1_avail      = ~resv_ways & ~lock_ways;
    c1_free_found = 1'b0;
    c1_free_way   = {`TKY_WAY_W{1'b0}};
    for (w = `TKY_WAYS - 1; w >= 0; w = w - 1) begin
      c1_free_vec[w] = c1_avail[w] & (state_mesi[w*`TKY_MESI_W+:`TKY_MESI_W] == `TKY_MESI_I);
      if (c1_free_vec[w]) begin
        c1_free_found = 1'b1;
        c1_free_way   = w[`TKY_WAY_W-1:0];
      end
    end

    // Walk the tree, turning away from a half with no usable way
    c1_plru_way[2] = state_plru[0] ? (|c1_avail[7:4]) : ~(|c1_avail[3:0]);
    if (c1_plru_way[2]) begin
      c1_plru_way[1] = state_plru[2] ? (|c1_avail[7:6]) : ~(|c1_avail[5:4]);
    end else begin
      c1_plru_way[1] = state_plru[1] ? (|c1_avail[3:2]) : ~(|c1_avail[1:0]);
    end
    c1_plru_way[0] = state_plru[3+c1_plru_way[2:1]] ?
                     c1_avail[{c1_plru_way[2:1], 1'b1}] : ~c1_avail[{c1_plru_way[2:1], 1'b0}];

    c1_victim_ok = |c1_avail;
    c1_victim_way = c1_free_found ? c1_free_way : c1_plru_way;
    c1_victim_state = state_mesi[c1_victim_way*`TKY_MESI_W+:`TKY_MESI_W];
  end

  assign state_set = line_reg[0][`TKY_SET_W-1:0];
  assign resv_set = line_reg[0][`TKY_SET_W-1:0];
  assign wbb_snoop_line = line_reg[0];

  // Publish the C2 bank read
  assign c1_read = (c1_is_evict & c1_victim_ok & (c1_victim_state == `TKY_MESI_M)) |
                   (c1_is_snoop & c1_hit & (c1_hit_state == `TKY_MESI_M)) |
                   (c1_is_atom & (pass_reg[0] == `TKY_APASS_ACQUIRE) & c1_hit &
                    ((c1_hit_state == `TKY_MESI_E) | (c1_hit_state == `TKY_MESI_M)));
  assign ctrl_bank_busy_next = {`TKY_BANKS{c1_read}};

  // Load C2
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg[1] <= `TKY_COP_NONE;
    end else begin
      op_reg[1] <= op_reg[0];
    end
    tid_reg[1]          <= tid_reg[0];
    csb_reg[1]          <= csb_reg[0];
    line_reg[1]         <= line_reg[0];
    idx_reg[1]          <= idx_reg[0];
    mesi_reg[1]         <= mesi_reg[0];
    flag_reg[1]         <= flag_reg[0];
    mask_reg[1]         <= mask_reg[0];
    pass_reg[1]         <= pass_reg[0];
    data_reg[1]         <= c1_is_snoop ? wbb_snoop_data : data_reg[0];
    way_reg[1]          <= c1_is_fill ? way_reg[0] : c1_is_evict ? c1_victim_way : c1_hit_way;
    c2_hit_reg          <= c1_hit;
    c2_hit_state_reg    <= c1_hit_state;
    c2_victim_ok_reg    <= c1_victim_ok;
    c2_victim_state_reg <= c1_victim_state;
    c2_victim_tag_reg   <= tag_rd_tags[c1_victim_way*`TKY_TAG_W+:`TKY_TAG_W];
    c2_wbb_hit_reg      <= wbb_snoop_hit;
    c2_wbb_shared_reg   <= wbb_snoop_shared;
    c2_read_reg         <= c1_read;
  end

  // C2: read the banks for a dirty victim or snoop
  assign data_rd_en_banks = {`TKY_BANKS{stage_valid_reg[1] & c2_read_reg}};
  assign data_rd_set = line_reg[1][`TKY_SET_W-1:0];

  // C2: decide the drain
  assign c2_owned       = c2_hit_reg & ((c2_hit_state_reg == `TKY_MESI_E) |
                                        (c2_hit_state_reg == `TKY_MESI_M));
  assign c2_drain_write = c2_is_drain & c2_owned;
  assign c2_drain_retry = c2_is_drain & ~c2_owned;

  // C2: find a dirty copy of the snooped line in the cache or the write-back buffer
  assign c2_snoop_dirty = c2_hit_reg ? (c2_hit_state_reg == `TKY_MESI_M) : c2_wbb_hit_reg;
  assign wbb_snoop_take = c2_is_snoop & ~c2_hit_reg;
  assign wbb_snoop_inval = flag_reg[1];

  assign dmiss_valid = c2_drain_retry | atom_c2_miss;
  assign dmiss_tid = tid_reg[1];
  assign dmiss_csb_idx = c2_is_atom ? `TKY_CSB_IDX_ATOMIC : csb_reg[1];
  assign dmiss_line = line_reg[1];
  assign dmiss_upgrade = c2_hit_reg;
  assign dmiss_way = way_reg[1];
  assign dhit_valid = c2_drain_write | (c2_is_atom & c2_owned);
  assign dhit_tid = tid_reg[1];
  assign dhit_line = line_reg[1];

  // C2: let the atomic unit decide on the owned line
  assign atom_c2_valid = c2_is_atom;
  assign atom_c2_tid = tid_reg[1];
  assign atom_c2_line = line_reg[1];
  assign atom_c2_owned = c2_owned;
  assign c2_atom_lock = c2_is_atom & c2_owned & (pass_reg[1] == `TKY_APASS_ACQUIRE);

  // C2: give the victim up when it is dirty and the buffer has no entry left for it. The
  // eviction in C3 takes an entry this cycle that the free count does not show yet.
  assign c2_evict_room = (wbb_free_count > {2'd0, c3_wbb_reg});
  assign c2_evict_go = c2_is_evict & c2_victim_ok_reg &
                       ((c2_victim_state_reg != `TKY_MESI_M) | c2_evict_room);

  // C2: decide the writes and responses of every op
  always @(*) begin
    c2_snoop_state = flag_reg[1] ? `TKY_MESI_I : `TKY_MESI_S;
    c2_tag_wr      = 1'b0;
    c2_data_wr     = 1'b0;
    c2_mesi_wr     = 1'b0;
    c2_mesi_state  = `TKY_MESI_I;
    c2_wbb         = 1'b0;
    c2_srsp        = 1'b0;
    c2_srsp_op     = `TKY_L2_SRSP_ACK;
    c2_srsp_state  = `TKY_MESI_I;
    c2_ldord       = 1'b0;
    c2_line        = line_reg[1];
    c2_way         = way_reg[1];
    if (c2_is_fill) begin
      c2_tag_wr     = ~flag_reg[1];
      c2_data_wr    = ~flag_reg[1];
      c2_mesi_wr    = 1'b1;
      c2_mesi_state = mesi_reg[1];
    end
    if (c2_evict_go) begin
      c2_mesi_wr = (c2_victim_state_reg != `TKY_MESI_I);
      c2_wbb     = (c2_victim_state_reg == `TKY_MESI_M);
      c2_ldord   = (c2_victim_state_reg != `TKY_MESI_I);
      c2_line    = {c2_victim_tag_reg, line_reg[1][`TKY_SET_W-1:0]};
    end
    if (c2_is_snoop) begin
      c2_srsp = 1'b1;
      c2_srsp_state = c2_hit_reg ? c2_hit_state_reg :
          c2_wbb_hit_reg ? `TKY_MESI_M : c2_wbb_shared_reg ? `TKY_MESI_S : `TKY_MESI_I;
      c2_srsp_op = c2_snoop_dirty ? `TKY_L2_SRSP_DATA : `TKY_L2_SRSP_ACK;
      c2_mesi_wr = c2_hit_reg & (c2_hit_state_reg != c2_snoop_state);
      c2_mesi_state = c2_snoop_state;
      c2_ldord      = c2_hit_reg & (flag_reg[1] | (c2_hit_state_reg == `TKY_MESI_E) |
                                    (c2_hit_state_reg == `TKY_MESI_M));
    end
    if (c2_drain_write | atom_c2_write) begin
      c2_data_wr    = 1'b1;
      c2_mesi_wr    = (c2_hit_state_reg != `TKY_MESI_M);
      c2_mesi_state = `TKY_MESI_M;
    end

    // Mark a locked line M at once. The L2 takes an Upgrade as the start of a write, so a line
    // that an LR upgraded must not answer a later snoop as E.
    if (c2_atom_lock) begin
      c2_mesi_wr    = (c2_hit_state_reg != `TKY_MESI_M);
      c2_mesi_state = `TKY_MESI_M;
    end
  end

  // Publish the C3 write
  assign c2_writes = c2_tag_wr | c2_data_wr | c2_mesi_wr;
  assign ctrl_set_wr_next_valid = c2_writes;
  assign ctrl_set_wr_next_set = line_reg[1][`TKY_SET_W-1:0];

  // Name only the drained banks for a drain, because it changes no tag and its MESI write only
  // turns E into M. Every other write holds all banks of the set.
  always @(*) begin : publish_banks
    integer b;
    for (b = 0; b < `TKY_BANKS; b = b + 1) begin
      ctrl_set_wr_next_banks[b] = c2_writes &
          (~(c2_drain_write | atom_c2_write) |
           (|c2_mask[b*`TKY_WORD_BYTES+:`TKY_WORD_BYTES]));
    end
  end

  // Load C3
  always @(posedge clk) begin
    if (!rst_n) begin
      op_reg[2]      <= `TKY_COP_NONE;
      c3_tag_wr_reg  <= 1'b0;
      c3_data_wr_reg <= 1'b0;
      c3_mesi_wr_reg <= 1'b0;
      c3_touch_reg   <= 1'b0;
      c3_wbb_reg     <= 1'b0;
      c3_srsp_reg    <= 1'b0;
      c3_evict_reg   <= 1'b0;
      c3_fill_reg    <= 1'b0;
      c3_done_reg    <= 1'b0;
      c3_retry_reg   <= 1'b0;
      c3_ldord_reg   <= 1'b0;
    end else begin
      op_reg[2]      <= op_reg[1];
      c3_tag_wr_reg  <= c2_tag_wr;
      c3_data_wr_reg <= c2_data_wr;
      c3_mesi_wr_reg <= c2_mesi_wr;
      c3_touch_reg   <= c2_is_fill;
      c3_wbb_reg     <= c2_wbb;
      c3_srsp_reg    <= c2_srsp;
      c3_evict_reg   <= c2_is_evict;
      c3_fill_reg    <= c2_is_fill;
      c3_done_reg    <= c2_drain_write;
      c3_retry_reg   <= c2_drain_retry;
      c3_ldord_reg   <= c2_ldord;
    end
    tid_reg[2]        <= tid_reg[1];
    csb_reg[2]        <= csb_reg[1];
    line_reg[2]       <= line_reg[1];
    idx_reg[2]        <= idx_reg[1];
    mesi_reg[2]       <= mesi_reg[1];
    flag_reg[2]       <= flag_reg[1];
    data_reg[2]       <= atom_c2_write ? atom_c2_wdata : data_reg[1];
    mask_reg[2]       <= c2_mask;
    pass_reg[2]       <= pass_reg[1];
    way_reg[2]        <= c2_way;
    c3_mesi_state_reg <= c2_mesi_state;
    c3_from_banks_reg <= c2_read_reg;
    c3_srsp_op_reg    <= c2_srsp_op;
    c3_srsp_state_reg <= c2_srsp_state;
    c3_evict_ok_reg   <= c2_evict_go;
    c3_line_reg       <= c2_line;
  end

  // Load the atomic's C3 result
  always @(posedge clk) begin
    if (!rst_n) begin
      c3_atom_reg <= 1'b0;
      c3_atom_lock_reg <= 1'b0;
      c3_atom_write_reg <= 1'b0;
      c3_atom_miss_reg <= 1'b0;
    end else begin
      c3_atom_reg <= c2_is_atom;
      c3_atom_lock_reg <= c2_atom_lock;
      c3_atom_write_reg <= atom_c2_write;
      c3_atom_miss_reg <= atom_c2_miss;
    end
  end

  // C3: pick the op's way out of the bank rows
  always @(*) begin : c3_way_data
    integer b;
    for (b = 0; b < `TKY_BANKS; b = b + 1) begin
      c3_bank_line[b*WORD_BITS+:WORD_BITS] =
          data_rd_data[b*`TKY_LINE_BITS+way_reg[2]*WORD_BITS+:WORD_BITS];
    end
  end

  // C3: write tags, data, MESI and PLRU
  assign tag_wr_en       = c3_tag_wr_reg;
  assign tag_wr_set      = line_reg[2][`TKY_SET_W-1:0];
  assign tag_wr_way_mask = {{(`TKY_WAYS - 1) {1'b0}}, 1'b1} << way_reg[2];
  assign tag_wr_tag      = line_reg[2][`TKY_LINE_ADDR_W-1:`TKY_SET_W];

  // Spread the C3 write over the banks
  always @(*) begin : c3_data_write
    integer b;
    integer t;
    integer w;
    for (b = 0; b < `TKY_BANKS; b = b + 1) begin
      data_wr_en[b] = c3_data_wr_reg & (|mask_reg[2][b*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] | c3_fill_reg);
      for (w = 0; w < `TKY_WAYS; w = w + 1) begin
        data_wr_data[b*`TKY_LINE_BITS+w*WORD_BITS+:WORD_BITS] = data_reg[2][b*WORD_BITS+:WORD_BITS];
        for (t = 0; t < `TKY_WORD_BYTES; t = t + 1) begin
          data_wr_mask[b*`TKY_LINE_BITS+w*WORD_BITS+t*8+:8] =
              {8{(w[`TKY_WAY_W-1:0] == way_reg[2]) & (c3_fill_reg | mask_reg[2][b*`TKY_WORD_BYTES+t])}};
        end
      end
    end
  end

  assign data_wr_set = line_reg[2][`TKY_SET_W-1:0];

  assign mesi_wr_en = c3_mesi_wr_reg;
  assign mesi_wr_set = line_reg[2][`TKY_SET_W-1:0];
  assign mesi_wr_way = way_reg[2];
  assign mesi_wr_state = c3_mesi_state_reg;

  assign plru_touch_valid = c3_touch_reg;
  assign plru_touch_set = line_reg[2][`TKY_SET_W-1:0];
  assign plru_touch_way = way_reg[2];

  // C3: hand the victim to the write-back buffer
  assign wbb_alloc_valid = c3_wbb_reg;
  assign wbb_alloc_line = c3_line_reg;
  assign wbb_alloc_data = c3_bank_line;

  // C3: answer the MSHRs
  assign evict_done_valid = c3_evict_reg;
  assign evict_done_idx = idx_reg[2];
  assign evict_done_ok = c3_evict_ok_reg;
  assign evict_done_way = way_reg[2];
  assign fill_done_valid = c3_fill_reg;
  assign fill_done_idx = idx_reg[2];

  // C3: answer the snoop
  assign srsp_push = c3_srsp_reg;
  assign srsp_op = c3_srsp_op_reg;
  assign srsp_state = c3_srsp_state_reg;
  assign srsp_line = line_reg[2];
  assign srsp_data = c3_from_banks_reg ? c3_bank_line : data_reg[2];

  // C3: report the drain
  assign drain_done_valid = c3_done_reg;
  assign drain_done_tid = tid_reg[2];
  assign drain_done_csb_idx = csb_reg[2];
  assign drain_done_line = line_reg[2];
  assign drain_retry_valid = c3_retry_reg;
  assign drain_retry_tid = tid_reg[2];
  assign drain_retry_csb_idx = csb_reg[2];
  assign drain_retry_mshr_valid = c3_retry_reg & ((dmiss_rsp_kind == `TKY_MISS_ALLOC) |
                                                  (dmiss_rsp_kind == `TKY_MISS_JOIN));
  assign drain_retry_mshr_idx = dmiss_rsp_idx;

  // C3: report the atomic
  assign atom_c3_valid = c3_atom_reg;
  assign atom_c3_tid = tid_reg[2];
  assign atom_c3_line = line_reg[2];
  assign atom_c3_way = way_reg[2];
  assign atom_c3_lock = c3_atom_lock_reg;
  assign atom_c3_write = c3_atom_write_reg;
  assign atom_c3_miss = c3_atom_miss_reg;
  assign atom_c3_bank_line = c3_bank_line;
  assign atom_c3_miss_kind = dmiss_rsp_kind;
  assign atom_c3_miss_idx = dmiss_rsp_idx;

  assign ldord_valid = c3_ldord_reg;
  assign ldord_line = c3_line_reg;

endmodule
