// Load pipe arbiter

`include "tky_lsu_defs.vh"

module tky_pipe_arb #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Issue ports
    input  wire [                1:0] s_ldis_valid,
    output wire [                1:0] s_ldis_ready,
    input  wire [2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,
    input  wire [    2*`TKY_XLEN-1:0] s_ldis_base,
    input  wire [2*`TKY_OFFSET_W-1:0] s_ldis_offset,
    input  wire [   2*`TKY_TID_W-1:0] s_ldis_tid,
    input  wire [   2*`TKY_ROB_W-1:0] s_ldis_rob,
    input  wire [  2*`TKY_SIZE_W-1:0] s_ldis_size,
    input  wire [                1:0] s_ldis_signed,

    // Issue record to the LQ
    output reg [                1:0] rec_valid,
    output reg [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    output reg [    2*`TKY_VA_W-1:0] rec_va,
    output reg [                1:0] rec_park,
    output reg [  2*`TKY_PARK_W-1:0] rec_cause,

    // LQ replay offers
    input  wire [                1:0] rpl_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] rpl_lq_idx,
    input  wire [   2*`TKY_TID_W-1:0] rpl_tid,
    input  wire [   2*`TKY_ROB_W-1:0] rpl_rob,
    input  wire [    2*`TKY_VA_W-1:0] rpl_va,
    input  wire [  2*`TKY_SIZE_W-1:0] rpl_size,
    input  wire [                1:0] rpl_signed,
    input  wire [ 2*`TKY_FAULT_W-1:0] rpl_prefault,
    input  wire [    2*`TKY_VA_W-1:0] rpl_prefault_va,
    output reg  [                1:0] rpl_take,

    // LQ launches on predicted addresses
    input  wire [                1:0] lch_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    input  wire [   2*`TKY_TID_W-1:0] lch_tid,
    input  wire [   2*`TKY_ROB_W-1:0] lch_rob,
    input  wire [    2*`TKY_VA_W-1:0] lch_va,
    input  wire [  2*`TKY_SIZE_W-1:0] lch_size,
    input  wire [                1:0] lch_signed,
    output reg  [                1:0] lch_take,

    // Control pipe, published one cycle ahead
    input wire [`TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                  ctrl_set_wr_next_valid,
    input wire [`TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [`TKY_BANKS-1:0] ctrl_set_wr_next_banks,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob,

    // Pipe selects
    output reg [                  1:0] sel_valid,
    output reg [  2*`TKY_LQ_IDX_W-1:0] sel_lq_idx,
    output reg [     2*`TKY_TID_W-1:0] sel_tid,
    output reg [     2*`TKY_ROB_W-1:0] sel_rob,
    output reg [      2*`TKY_VA_W-1:0] sel_va,
    output reg [2*`TKY_WORD_BYTES-1:0] sel_mask,
    output reg [                  1:0] sel_split,
    output reg [                  1:0] sel_high,
    output reg [    2*`TKY_SIZE_W-1:0] sel_size,
    output reg [                  1:0] sel_signed,
    output reg [   2*`TKY_FAULT_W-1:0] sel_prefault,
    output reg [                  1:0] sel_pred,
    output reg [                  1:0] sel_issue,
    output reg [                  1:0] sel_port,

    // Tag and data read requests
    output reg [              1:0] rd_en,
    output reg [ 2*`TKY_SET_W-1:0] rd_set,
    output reg [2*`TKY_BANK_W-1:0] rd_bank
);

  localparam CANDIDATES = 6;
  localparam REGULAR = 4;
  localparam ISSUE_PORTS = 2;
  localparam WORD_OFFSET_W = 3;
  localparam WORD_ADDR_W = `TKY_VA_W - WORD_OFFSET_W;
  localparam BANK_LSB = WORD_OFFSET_W;
  localparam SET_LSB = BANK_LSB + `TKY_BANK_W;
  localparam RAM_ADDR_W = SET_LSB + `TKY_SET_W;
  localparam [RAM_ADDR_W-1:0] WORD_STEP = `TKY_WORD_BYTES;
  localparam ROB_HALF = 1 << (`TKY_ROB_W - 1);
  localparam REFUSAL_LIMIT = 16;
  localparam REFUSAL_W = 5;

  // Control pipe publish registers
  reg  [      `TKY_BANKS-1:0] bank_busy_reg;
  reg                         set_wr_valid_reg;
  reg  [      `TKY_SET_W-1:0] set_wr_set_reg;
  reg  [      `TKY_BANKS-1:0] set_wr_banks_reg;

  // Fairness state
  reg  [       REFUSAL_W-1:0] refusal_count_reg    [0:`TKY_MAX_THREADS-1];
  reg  [       REFUSAL_W-1:0] refusal_count_next   [0:`TKY_MAX_THREADS-1];
  reg                         turn_reg;
  reg                         turn_next;

  // Candidate fields, issue ports first, then replay offers
  wire                        candidate_valid      [      0:CANDIDATES-1];
  wire [   `TKY_LQ_IDX_W-1:0] candidate_lq_idx     [      0:CANDIDATES-1];
  wire [      `TKY_TID_W-1:0] candidate_tid        [      0:CANDIDATES-1];
  wire [      `TKY_ROB_W-1:0] candidate_rob        [      0:CANDIDATES-1];
  wire [       `TKY_VA_W-1:0] candidate_va         [      0:CANDIDATES-1];
  wire [     WORD_ADDR_W-1:0] candidate_next_word  [      0:CANDIDATES-1];
  wire                        candidate_split      [      0:CANDIDATES-1];
  wire [ `TKY_WORD_BYTES-1:0] candidate_low_mask   [      0:CANDIDATES-1];
  wire [ `TKY_WORD_BYTES-1:0] candidate_high_mask  [      0:CANDIDATES-1];
  wire [     `TKY_SIZE_W-1:0] candidate_size       [      0:CANDIDATES-1];
  wire                        candidate_signed     [      0:CANDIDATES-1];
  wire [    `TKY_FAULT_W-1:0] candidate_prefault   [      0:CANDIDATES-1];
  wire [       `TKY_VA_W-1:0] candidate_prefault_va[      0:CANDIDATES-1];
  wire                        candidate_issue_ok   [      0:CANDIDATES-1];

  wire [     `TKY_BANK_W-1:0] candidate_low_bank   [      0:CANDIDATES-1];
  wire [      `TKY_SET_W-1:0] candidate_low_set    [      0:CANDIDATES-1];
  wire [     `TKY_BANK_W-1:0] candidate_high_bank  [      0:CANDIDATES-1];
  wire [      `TKY_SET_W-1:0] candidate_high_set   [      0:CANDIDATES-1];
  wire [      CANDIDATES-1:0] candidate_need_ram;
  wire [      CANDIDATES-1:0] candidate_kill;
  wire [      CANDIDATES-1:0] candidate_live;
  wire [      CANDIDATES-1:0] candidate_ready;
  wire [      CANDIDATES-1:0] candidate_blocked;
  wire [      CANDIDATES-1:0] candidate_eligible;

  wire [`TKY_MAX_THREADS-1:0] starving;
  wire                        lead_thread;
  reg  [      CANDIDATES-1:0] ahead                [      0:CANDIDATES-1];
  reg  [      CANDIDATES-1:0] conflict             [      0:CANDIDATES-1];
  reg  [      CANDIDATES-1:0] first;
  reg  [      CANDIDATES-1:0] fits;
  reg  [      CANDIDATES-1:0] second;
  reg  [      CANDIDATES-1:0] grant;
  reg  [      CANDIDATES-1:0] lost_bank;
  reg                         first_split;
  reg  [`TKY_MAX_THREADS-1:0] thread_ready;
  reg  [`TKY_MAX_THREADS-1:0] thread_grant;

  // Keep the issue ports ready whenever out of reset
  assign s_ldis_ready = {ISSUE_PORTS{rst_n}};

  // Unpack the issue ports through their AGUs
  genvar p;
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_issue
      wire [`TKY_VA_W-1:0] agu_va;
      wire [WORD_ADDR_W-1:0] agu_next_word;
      wire [RAM_ADDR_W-1:0] base_low;
      wire [RAM_ADDR_W-1:0] offset_low;
      wire [RAM_ADDR_W-1:0] save_sum;
      wire [RAM_ADDR_W-1:0] save_carry;
      wire [RAM_ADDR_W-1:0] ram_va;
      // The low three bits of va + 8 equal those of va and are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RAM_ADDR_W-1:0] ram_va_plus_word;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [`TKY_WORD_BYTES-1:0] size_mask;
      wire [2*`TKY_WORD_BYTES-1:0] span;

      // Take only the full address from the AGU, which goes to the LQ and the pipe registers.
      // The DTLB checks canonical form itself, because only it knows whether translation is on.
      /* verilator lint_off PINCONNECTEMPTY */
      tky_agu u_agu (
          .base        (s_ldis_base[p*`TKY_XLEN+:`TKY_XLEN]),
          .offset      (s_ldis_offset[p*`TKY_OFFSET_W+:`TKY_OFFSET_W]),
          .size        (s_ldis_size[p*`TKY_SIZE_W+:`TKY_SIZE_W]),
          .va          (agu_va),
          .next_word   (agu_next_word),
          .canonical_ok(),
          .split       (),
          .low_mask    (),
          .high_mask   ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      // Form the RAM addresses and the split from separate 12-bit adds, so that the bank check
      // and the pick wait only for the low bits and not for the 64-bit carry
      assign base_low = s_ldis_base[p*`TKY_XLEN+:RAM_ADDR_W];
      assign offset_low = s_ldis_offset[p*`TKY_OFFSET_W+:RAM_ADDR_W];
      assign ram_va = base_low + offset_low;
      assign save_sum = base_low ^ offset_low ^ WORD_STEP;
      assign save_carry = ((base_low & offset_low) | (base_low & WORD_STEP) |
          (offset_low & WORD_STEP)) << 1;
      assign ram_va_plus_word = save_sum + save_carry;

      // Place the access bytes across two words
      always @* begin
        case (s_ldis_size[p*`TKY_SIZE_W+:`TKY_SIZE_W])
          `TKY_SIZE_B:   size_mask = 8'h01;
          `TKY_SIZE_H:   size_mask = 8'h03;
          `TKY_SIZE_W32: size_mask = 8'h0f;
          default:       size_mask = 8'hff;
        endcase
      end

      assign span = {{`TKY_WORD_BYTES{1'b0}}, size_mask} << ram_va[WORD_OFFSET_W-1:0];

      assign candidate_valid[p] = s_ldis_valid[p] & rst_n;
      assign candidate_lq_idx[p] = s_ldis_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      assign candidate_tid[p] = s_ldis_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[p] = s_ldis_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[p] = agu_va;
      assign candidate_next_word[p] = agu_next_word;
      assign candidate_split[p] = |span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_mask[p] = span[`TKY_WORD_BYTES-1:0];
      assign candidate_high_mask[p] = span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_bank[p] = ram_va[BANK_LSB+:`TKY_BANK_W];
      assign candidate_low_set[p] = ram_va[SET_LSB+:`TKY_SET_W];
      assign candidate_high_bank[p] = ram_va_plus_word[BANK_LSB+:`TKY_BANK_W];
      assign candidate_high_set[p] = ram_va_plus_word[SET_LSB+:`TKY_SET_W];
      assign candidate_size[p] = s_ldis_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[p] = s_ldis_signed[p];
      assign candidate_prefault[p] = `TKY_FAULT_NONE;
      assign candidate_prefault_va[p] = agu_va;
      assign candidate_issue_ok[p] = 1'b1;
    end
  endgenerate

  // Unpack the replay offers
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_replay
      wire [`TKY_VA_W-1:0] offer_va;
      reg [`TKY_WORD_BYTES-1:0] size_mask;
      wire [2*`TKY_WORD_BYTES-1:0] span;

      assign offer_va = rpl_va[p*`TKY_VA_W+:`TKY_VA_W];

      always @* begin
        case (rpl_size[p*`TKY_SIZE_W+:`TKY_SIZE_W])
          `TKY_SIZE_B:   size_mask = 8'h01;
          `TKY_SIZE_H:   size_mask = 8'h03;
          `TKY_SIZE_W32: size_mask = 8'h0f;
          default:       size_mask = 8'hff;
        endcase
      end

      assign span = {{`TKY_WORD_BYTES{1'b0}}, size_mask} << offer_va[WORD_OFFSET_W-1:0];

      assign candidate_valid[ISSUE_PORTS+p] = rpl_valid[p];
      assign candidate_lq_idx[ISSUE_PORTS+p] = rpl_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      assign candidate_tid[ISSUE_PORTS+p] = rpl_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[ISSUE_PORTS+p] = rpl_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[ISSUE_PORTS+p] = offer_va;
      assign candidate_next_word[ISSUE_PORTS+p] = offer_va[`TKY_VA_W-1:WORD_OFFSET_W] + 1'b1;
      assign candidate_split[ISSUE_PORTS+p] = |span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_mask[ISSUE_PORTS+p] = span[`TKY_WORD_BYTES-1:0];
      assign candidate_high_mask[ISSUE_PORTS+p] = span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_bank[ISSUE_PORTS+p] = offer_va[BANK_LSB+:`TKY_BANK_W];
      assign candidate_low_set[ISSUE_PORTS+p] = offer_va[SET_LSB+:`TKY_SET_W];
      assign candidate_high_bank[ISSUE_PORTS+p] = candidate_next_word[ISSUE_PORTS+p][0+:`TKY_BANK_W];
      assign candidate_high_set[ISSUE_PORTS+p] =
          candidate_next_word[ISSUE_PORTS+p][`TKY_BANK_W+:`TKY_SET_W];
      assign candidate_size[ISSUE_PORTS+p] = rpl_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[ISSUE_PORTS+p] = rpl_signed[p];
      assign candidate_prefault[ISSUE_PORTS+p] = rpl_prefault[p*`TKY_FAULT_W+:`TKY_FAULT_W];
      assign candidate_prefault_va[ISSUE_PORTS+p] = rpl_prefault_va[p*`TKY_VA_W+:`TKY_VA_W];
      assign candidate_issue_ok[ISSUE_PORTS+p] = 1'b1;
    end
  endgenerate

  // Unpack the launches, which an issue of the same entry in this cycle withdraws
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_launch
      wire [`TKY_VA_W-1:0] launch_va;
      wire [`TKY_LQ_IDX_W-1:0] launch_idx;
      reg [`TKY_WORD_BYTES-1:0] size_mask;
      wire [2*`TKY_WORD_BYTES-1:0] span;
      wire withdrawn;

      assign launch_va  = lch_va[p*`TKY_VA_W+:`TKY_VA_W];
      assign launch_idx = lch_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];

      always @* begin
        case (lch_size[p*`TKY_SIZE_W+:`TKY_SIZE_W])
          `TKY_SIZE_B:   size_mask = 8'h01;
          `TKY_SIZE_H:   size_mask = 8'h03;
          `TKY_SIZE_W32: size_mask = 8'h0f;
          default:       size_mask = 8'hff;
        endcase
      end

      assign span = {{`TKY_WORD_BYTES{1'b0}}, size_mask} << launch_va[WORD_OFFSET_W-1:0];
      assign withdrawn = (s_ldis_valid[0] && s_ldis_lq_idx[0+:`TKY_LQ_IDX_W] == launch_idx) ||
          (s_ldis_valid[1] && s_ldis_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == launch_idx);

      assign candidate_valid[REGULAR+p] = lch_valid[p] & ~withdrawn;
      assign candidate_lq_idx[REGULAR+p] = launch_idx;
      assign candidate_tid[REGULAR+p] = lch_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[REGULAR+p] = lch_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[REGULAR+p] = launch_va;
      assign candidate_next_word[REGULAR+p] = launch_va[`TKY_VA_W-1:WORD_OFFSET_W] + 1'b1;
      assign candidate_split[REGULAR+p] = |span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_mask[REGULAR+p] = span[`TKY_WORD_BYTES-1:0];
      assign candidate_high_mask[REGULAR+p] = span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_low_bank[REGULAR+p] = launch_va[BANK_LSB+:`TKY_BANK_W];
      assign candidate_low_set[REGULAR+p] = launch_va[SET_LSB+:`TKY_SET_W];
      assign candidate_high_bank[REGULAR+p] = candidate_next_word[REGULAR+p][0+:`TKY_BANK_W];
      assign candidate_high_set[REGULAR+p] = candidate_next_word[REGULAR+p][`TKY_BANK_W+:`TKY_SET_W];
      assign candidate_size[REGULAR+p] = lch_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[REGULAR+p] = lch_signed[p];
      assign candidate_prefault[REGULAR+p] = `TKY_FAULT_NONE;
      assign candidate_prefault_va[REGULAR+p] = launch_va;
      assign candidate_issue_ok[REGULAR+p] = ~candidate_split[REGULAR+p];
    end
  endgenerate

  // Register the control pipe publish signals
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_busy_reg <= {`TKY_BANKS{1'b0}};
      set_wr_valid_reg <= 1'b0;
      set_wr_set_reg <= {`TKY_SET_W{1'b0}};
      set_wr_banks_reg <= {`TKY_BANKS{1'b0}};
    end else begin
      bank_busy_reg <= ctrl_bank_busy_next;
      set_wr_valid_reg <= ctrl_set_wr_next_valid;
      set_wr_set_reg <= ctrl_set_wr_next_set;
      set_wr_banks_reg <= ctrl_set_wr_next_banks;
    end
  end

  // Qualify each candidate
  generate
    for (p = 0; p < CANDIDATES; p = p + 1) begin : g_qualify
      wire [`TKY_ROB_W-1:0] flush_distance;
      wire low_set_written;
      wire high_set_written;

      assign candidate_need_ram[p] = candidate_prefault[p] == `TKY_FAULT_NONE;

      // Drop loads at or younger than a flush of their thread
      assign flush_distance = candidate_rob[p] - flush_rob[candidate_tid[p]*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_kill[p] = flush_valid[candidate_tid[p]] & (flush_distance < ROB_HALF);
      assign candidate_live[p] = candidate_valid[p] & ~candidate_kill[p];
      assign candidate_ready[p] = candidate_live[p] & candidate_issue_ok[p];

      // Keep loads off banks and sets the control pipe owns
      // Only E0 in the write cycle is unsafe. A load one cycle earlier reads the RAM row and samples
      // MESI before the write, and the drained CSB entry stays searchable through its E2. Banks
      // outside the published mask keep their data and tags, so their loads go ahead.
      assign low_set_written = set_wr_valid_reg & (set_wr_set_reg == candidate_low_set[p]) &
          set_wr_banks_reg[candidate_low_bank[p]];
      assign high_set_written = set_wr_valid_reg & (set_wr_set_reg == candidate_high_set[p]) &
          set_wr_banks_reg[candidate_high_bank[p]];
      assign candidate_blocked[p] = candidate_need_ram[p] &
          (bank_busy_reg[candidate_low_bank[p]] | low_set_written |
           (candidate_split[p] & (bank_busy_reg[candidate_high_bank[p]] | high_set_written)));
      assign candidate_eligible[p] = candidate_ready[p] & ~candidate_blocked[p];
    end
  endgenerate

  // Pick the priority thread
  generate
    if (THREADS > 1) begin : g_prio_two
      assign starving[0] = refusal_count_reg[0] >= REFUSAL_LIMIT;
      assign starving[1] = refusal_count_reg[1] >= REFUSAL_LIMIT;
      assign lead_thread = (starving[0] != starving[1]) ? starving[1] : turn_reg;
    end else begin : g_prio_one
      assign starving = {`TKY_MAX_THREADS{1'b0}};
      assign lead_thread = 1'b0;
    end
  endgenerate

  // Order candidates and find bank conflicts pairwise
  always @* begin : b_order
    integer i;
    integer j;
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        ahead[i][j] = 1'b0;
        conflict[i][j] = candidate_need_ram[i] & candidate_need_ram[j] &
            (candidate_low_bank[i] == candidate_low_bank[j]) &
            (candidate_low_set[i] != candidate_low_set[j]);
      end
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      for (j = i + 1; j < CANDIDATES; j = j + 1) begin
        // Launches take only what issues and replays leave
        if (i < REGULAR && j >= REGULAR) begin
          ahead[i][j] = 1'b1;
        end else if (candidate_tid[i] != candidate_tid[j]) begin
          ahead[i][j] = candidate_tid[i] == lead_thread;
        end else begin
          ahead[i][j] = rob_older(candidate_rob[i], candidate_rob[j]);
        end
        ahead[j][i] = ~ahead[i][j];
      end
    end
  end

  // Grant the first pick, then a second that fits beside it. A launch is never ahead of an issue
  // or a replay and never split, so the picks among issues and replays look at those four alone.
  // This keeps the launch offers off the replay takes and the issue records.
  always @* begin : b_grant
    integer i;
    integer j;
    first = {CANDIDATES{1'b0}};
    fits = {CANDIDATES{1'b0}};
    second = {CANDIDATES{1'b0}};
    lost_bank = {CANDIDATES{1'b0}};
    first_split = 1'b0;
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      first[i] = candidate_eligible[i];
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j != i && (i >= REGULAR || j < REGULAR) && candidate_eligible[j] && ahead[j][i]) begin
          first[i] = 1'b0;
        end
      end
    end
    for (i = 0; i < REGULAR; i = i + 1) begin
      first_split = first_split | (first[i] & candidate_split[i]);
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      fits[i] = candidate_eligible[i] & ~first[i] & ~candidate_split[i] & ~first_split;
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if ((i >= REGULAR || j < REGULAR) && first[j] && conflict[i][j]) begin
          fits[i] = 1'b0;
          lost_bank[i] = candidate_eligible[i] & ~first[i];
        end
      end
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      second[i] = fits[i];
      for (j = 0; j < CANDIDATES; j = j + 1) begin
        if (j != i && (i >= REGULAR || j < REGULAR) && fits[j] && ahead[j][i]) begin
          second[i] = 1'b0;
        end
      end
    end
    grant = first | second;
  end

  // Report issue-port loads to the LQ
  always @* begin : b_record
    integer i;
    for (i = 0; i < ISSUE_PORTS; i = i + 1) begin
      rec_valid[i] = candidate_live[i];
      rec_lq_idx[i*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] = candidate_lq_idx[i];
      rec_va[i*`TKY_VA_W+:`TKY_VA_W] = candidate_va[i];
      rec_park[i] = ~grant[i];
      if (candidate_blocked[i] || lost_bank[i]) begin
        rec_cause[i*`TKY_PARK_W+:`TKY_PARK_W] = `TKY_PARK_BANK;
      end else if (!grant[i]) begin
        rec_cause[i*`TKY_PARK_W+:`TKY_PARK_W] = `TKY_PARK_ARB;
      end else begin
        rec_cause[i*`TKY_PARK_W+:`TKY_PARK_W] = `TKY_PARK_NONE;
      end
      rpl_take[i] = grant[ISSUE_PORTS+i];
      lch_take[i] = grant[REGULAR+i];
    end
  end

  // Steer the first pick to pipe 0 and the second or a high part to pipe 1. The picks are
  // one-hot, so each field is an AND-OR of the candidates rather than a priority chain.
  always @* begin : b_steer
    integer i;
    sel_valid = 2'b00;
    sel_lq_idx = {2 * `TKY_LQ_IDX_W{1'b0}};
    sel_tid = {2 * `TKY_TID_W{1'b0}};
    sel_rob = {2 * `TKY_ROB_W{1'b0}};
    sel_va = {2 * `TKY_VA_W{1'b0}};
    sel_mask = {2 * `TKY_WORD_BYTES{1'b0}};
    sel_split = 2'b00;
    sel_high = 2'b00;
    sel_size = {2 * `TKY_SIZE_W{1'b0}};
    sel_signed = 2'b00;
    sel_prefault = {2 * `TKY_FAULT_W{1'b0}};
    sel_pred = 2'b00;
    sel_issue = 2'b00;
    sel_port = 2'b00;
    rd_en = 2'b00;
    rd_set = {2 * `TKY_SET_W{1'b0}};
    rd_bank = {2 * `TKY_BANK_W{1'b0}};
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      if (first[i]) begin
        sel_valid[0] = 1'b1;
        sel_lq_idx[0+:`TKY_LQ_IDX_W] = sel_lq_idx[0+:`TKY_LQ_IDX_W] | candidate_lq_idx[i];
        sel_tid[0+:`TKY_TID_W] = sel_tid[0+:`TKY_TID_W] | candidate_tid[i];
        sel_rob[0+:`TKY_ROB_W] = sel_rob[0+:`TKY_ROB_W] | candidate_rob[i];
        sel_va[0+:`TKY_VA_W] = sel_va[0+:`TKY_VA_W] | (candidate_need_ram[i] ? candidate_va[i] : candidate_prefault_va[i]);
        sel_mask[0+:`TKY_WORD_BYTES] = sel_mask[0+:`TKY_WORD_BYTES] | candidate_low_mask[i];
        sel_split[0] = sel_split[0] | candidate_split[i];
        sel_size[0+:`TKY_SIZE_W] = sel_size[0+:`TKY_SIZE_W] | candidate_size[i];
        sel_signed[0] = sel_signed[0] | candidate_signed[i];
        sel_prefault[0+:`TKY_FAULT_W] = sel_prefault[0+:`TKY_FAULT_W] | candidate_prefault[i];
        sel_pred[0] = sel_pred[0] | (i >= REGULAR);
        sel_issue[0] = sel_issue[0] | (i < ISSUE_PORTS);
        sel_port[0] = sel_port[0] | (i == 1);
        rd_en[0] = rd_en[0] | candidate_need_ram[i];
        rd_set[0+:`TKY_SET_W] = rd_set[0+:`TKY_SET_W] | candidate_low_set[i];
        rd_bank[0+:`TKY_BANK_W] = rd_bank[0+:`TKY_BANK_W] | candidate_low_bank[i];
      end
      if (first[i] && candidate_split[i]) begin
        sel_valid[1] = 1'b1;
        sel_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] = sel_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] | candidate_lq_idx[i];
        sel_tid[`TKY_TID_W+:`TKY_TID_W] = sel_tid[`TKY_TID_W+:`TKY_TID_W] | candidate_tid[i];
        sel_rob[`TKY_ROB_W+:`TKY_ROB_W] = sel_rob[`TKY_ROB_W+:`TKY_ROB_W] | candidate_rob[i];
        sel_va[`TKY_VA_W+:`TKY_VA_W] = sel_va[`TKY_VA_W+:`TKY_VA_W] | (candidate_need_ram[i] ?
            {candidate_next_word[i], {WORD_OFFSET_W{1'b0}}} : candidate_prefault_va[i]);
        sel_mask[`TKY_WORD_BYTES+:`TKY_WORD_BYTES] = sel_mask[`TKY_WORD_BYTES+:`TKY_WORD_BYTES] | candidate_high_mask[i];
        sel_split[1] = 1'b1;
        sel_high[1] = 1'b1;
        sel_issue[1] = sel_issue[1] | (i < ISSUE_PORTS);
        sel_port[1] = sel_port[1] | (i == 1);
        sel_size[`TKY_SIZE_W+:`TKY_SIZE_W] = sel_size[`TKY_SIZE_W+:`TKY_SIZE_W] | candidate_size[i];
        sel_signed[1] = sel_signed[1] | candidate_signed[i];
        sel_prefault[`TKY_FAULT_W+:`TKY_FAULT_W] = sel_prefault[`TKY_FAULT_W+:`TKY_FAULT_W] | candidate_prefault[i];
        rd_en[1] = rd_en[1] | candidate_need_ram[i];
        rd_set[`TKY_SET_W+:`TKY_SET_W] = rd_set[`TKY_SET_W+:`TKY_SET_W] | candidate_high_set[i];
        rd_bank[`TKY_BANK_W+:`TKY_BANK_W] = rd_bank[`TKY_BANK_W+:`TKY_BANK_W] | candidate_high_bank[i];
      end
      if (second[i]) begin
        sel_valid[1] = 1'b1;
        sel_pred[1] = sel_pred[1] | (i >= REGULAR);
        sel_issue[1] = sel_issue[1] | (i < ISSUE_PORTS);
        sel_port[1] = sel_port[1] | (i == 1);
        sel_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] = sel_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] | candidate_lq_idx[i];
        sel_tid[`TKY_TID_W+:`TKY_TID_W] = sel_tid[`TKY_TID_W+:`TKY_TID_W] | candidate_tid[i];
        sel_rob[`TKY_ROB_W+:`TKY_ROB_W] = sel_rob[`TKY_ROB_W+:`TKY_ROB_W] | candidate_rob[i];
        sel_va[`TKY_VA_W+:`TKY_VA_W] = sel_va[`TKY_VA_W+:`TKY_VA_W] | (candidate_need_ram[i] ?
            candidate_va[i] : candidate_prefault_va[i]);
        sel_mask[`TKY_WORD_BYTES+:`TKY_WORD_BYTES] = sel_mask[`TKY_WORD_BYTES+:`TKY_WORD_BYTES] | candidate_low_mask[i];
        sel_size[`TKY_SIZE_W+:`TKY_SIZE_W] = sel_size[`TKY_SIZE_W+:`TKY_SIZE_W] | candidate_size[i];
        sel_signed[1] = sel_signed[1] | candidate_signed[i];
        sel_prefault[`TKY_FAULT_W+:`TKY_FAULT_W] = sel_prefault[`TKY_FAULT_W+:`TKY_FAULT_W] | candidate_prefault[i];
        rd_en[1] = rd_en[1] | candidate_need_ram[i];
        rd_set[`TKY_SET_W+:`TKY_SET_W] = rd_set[`TKY_SET_W+:`TKY_SET_W] | candidate_low_set[i];
        rd_bank[`TKY_BANK_W+:`TKY_BANK_W] = rd_bank[`TKY_BANK_W+:`TKY_BANK_W] | candidate_low_bank[i];
      end
    end
  end

  // Count refusals per thread and rotate priority
  always @* begin : b_refusal
    integer i;
    integer t;
    thread_ready = {`TKY_MAX_THREADS{1'b0}};
    thread_grant = {`TKY_MAX_THREADS{1'b0}};
    for (i = 0; i < REGULAR; i = i + 1) begin
      thread_ready[candidate_tid[i]] = thread_ready[candidate_tid[i]] | candidate_ready[i];
      thread_grant[candidate_tid[i]] = thread_grant[candidate_tid[i]] | grant[i];
    end
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (thread_ready[t] && !thread_grant[t]) begin
        refusal_count_next[t] = starving[t] ? refusal_count_reg[t] : refusal_count_reg[t] + 1'b1;
      end else begin
        refusal_count_next[t] = {REFUSAL_W{1'b0}};
      end
    end
    turn_next = (|grant[REGULAR-1:0]) ? ~lead_thread : turn_reg;
  end

  always @(posedge clk) begin : b_refusal_reg
    integer t;
    if (!rst_n) begin
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
        refusal_count_reg[t] <= {REFUSAL_W{1'b0}};
      end
      turn_reg <= 1'b0;
    end else begin
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
        refusal_count_reg[t] <= refusal_count_next[t];
      end
      turn_reg <= turn_next;
    end
  end

  function automatic rob_older;
    input [`TKY_ROB_W-1:0] a;
    input [`TKY_ROB_W-1:0] b;
    reg [`TKY_ROB_W-1:0] distance;
    begin
      distance  = a - b;
      rob_older = distance >= ROB_HALF;
    end
  endfunction

endmodule
