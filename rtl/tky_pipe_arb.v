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
    output wire [                1:0] rpl_take,

    // LQ launches on predicted addresses
    input  wire [                1:0] lch_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    input  wire [   2*`TKY_TID_W-1:0] lch_tid,
    input  wire [   2*`TKY_ROB_W-1:0] lch_rob,
    input  wire [    2*`TKY_VA_W-1:0] lch_va,
    input  wire [  2*`TKY_SIZE_W-1:0] lch_size,
    input  wire [                1:0] lch_signed,
    output wire [                1:0] lch_take,

    // Control pipe, published one cycle ahead
    input wire [`TKY_BANKS-1:0] ctrl_bank_busy_next,
    input wire                  ctrl_set_wr_next_valid,
    input wire [`TKY_SET_W-1:0] ctrl_set_wr_next_set,
    input wire [`TKY_BANKS-1:0] ctrl_set_wr_next_banks,

    // Flush per thread
    input wire [           `TKY_MAX_THREADS-1:0] flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] flush_rob,

    // E1 registers of both pipes
    output reg [                  1:0] e1_valid,
    output reg [  2*`TKY_LQ_IDX_W-1:0] e1_lq_idx,
    output reg [     2*`TKY_TID_W-1:0] e1_tid,
    output reg [     2*`TKY_ROB_W-1:0] e1_rob,
    output reg [      2*`TKY_VA_W-1:0] e1_va,
    output reg [2*`TKY_WORD_BYTES-1:0] e1_mask,
    output reg [                  1:0] e1_split,
    output reg [                  1:0] e1_high,
    output reg [    2*`TKY_SIZE_W-1:0] e1_size,
    output reg [                  1:0] e1_signed,
    output reg [   2*`TKY_FAULT_W-1:0] e1_prefault,
    output reg [                  1:0] e1_pred,
    output reg [                  1:0] e1_issue,
    output reg [                  1:0] e1_port,

    // Tag and data read requests
    output reg [              1:0] rd_en,
    output reg [ 2*`TKY_SET_W-1:0] rd_set,
    output reg [2*`TKY_BANK_W-1:0] rd_bank
);

  localparam CANDIDATES = 6;
  localparam ISSUE_PORTS = 2;
  localparam REPLAY_BASE = 2;
  localparam LAUNCH_BASE = 4;
  localparam VARIANTS = 4;
  localparam WORD_OFFSET_W = 3;
  localparam WORD_ADDR_W = `TKY_VA_W - WORD_OFFSET_W;
  localparam BANK_LSB = WORD_OFFSET_W;
  localparam SET_LSB = BANK_LSB + `TKY_BANK_W;
  localparam RAM_ADDR_W = SET_LSB + `TKY_SET_W;
  localparam RAM_WORD_W = RAM_ADDR_W - WORD_OFFSET_W;
  localparam [RAM_ADDR_W-1:0] WORD_STEP = `TKY_WORD_BYTES;
  localparam ROB_HALF = 1 << (`TKY_ROB_W - 1);
  localparam REFUSAL_LIMIT = 16;
  localparam REFUSAL_W = 5;

  // Control pipe publish registers
  reg  [           `TKY_BANKS-1:0] bank_busy_reg;
  reg                              set_wr_valid_reg;
  reg  [           `TKY_SET_W-1:0] set_wr_set_reg;
  reg  [           `TKY_BANKS-1:0] set_wr_banks_reg;

  // Fairness state
  reg  [            REFUSAL_W-1:0] refusal_count_reg    [0:`TKY_MAX_THREADS-1];
  reg  [            REFUSAL_W-1:0] refusal_count_next   [0:`TKY_MAX_THREADS-1];
  reg                              turn_reg;
  reg                              turn_next;

  // Replay offers taken but not yet in a pipe
  reg  [                      1:0] rpl_hold_valid_reg;
  reg  [        `TKY_LQ_IDX_W-1:0] rpl_hold_lq_idx_reg  [     0:ISSUE_PORTS-1];
  reg  [           `TKY_TID_W-1:0] rpl_hold_tid_reg     [     0:ISSUE_PORTS-1];
  reg  [           `TKY_ROB_W-1:0] rpl_hold_rob_reg     [     0:ISSUE_PORTS-1];
  reg  [            `TKY_VA_W-1:0] rpl_hold_va_reg      [     0:ISSUE_PORTS-1];
  reg  [          `TKY_SIZE_W-1:0] rpl_hold_size_reg    [     0:ISSUE_PORTS-1];
  reg                              rpl_hold_signed_reg  [     0:ISSUE_PORTS-1];
  reg  [         `TKY_FAULT_W-1:0] rpl_hold_fault_reg   [     0:ISSUE_PORTS-1];
  reg  [            `TKY_VA_W-1:0] rpl_hold_fault_va_reg[     0:ISSUE_PORTS-1];
  reg  [                      1:0] rpl_hold_valid_next;

  // Candidate fields: issue ports, replays, then launches
  wire                             candidate_valid      [      0:CANDIDATES-1];
  wire [        `TKY_LQ_IDX_W-1:0] candidate_lq_idx     [      0:CANDIDATES-1];
  wire [           `TKY_TID_W-1:0] candidate_tid        [      0:CANDIDATES-1];
  wire [           `TKY_ROB_W-1:0] candidate_rob        [      0:CANDIDATES-1];
  wire [            `TKY_VA_W-1:0] candidate_va         [      0:CANDIDATES-1];
  wire [          WORD_ADDR_W-1:0] candidate_next_word  [      0:CANDIDATES-1];
  wire [           RAM_ADDR_W-1:0] candidate_ram_va     [      0:CANDIDATES-1];
  wire [           RAM_WORD_W-1:0] candidate_ram_next   [      0:CANDIDATES-1];
  wire [      `TKY_WORD_BYTES-1:0] candidate_low_mask   [      0:CANDIDATES-1];
  wire [      `TKY_WORD_BYTES-1:0] candidate_high_mask  [      0:CANDIDATES-1];
  wire [          `TKY_SIZE_W-1:0] candidate_size       [      0:CANDIDATES-1];
  wire                             candidate_signed     [      0:CANDIDATES-1];
  wire [         `TKY_FAULT_W-1:0] candidate_prefault   [      0:CANDIDATES-1];
  wire [            `TKY_VA_W-1:0] candidate_prefault_va[      0:CANDIDATES-1];

  wire [          `TKY_BANK_W-1:0] candidate_low_bank   [      0:CANDIDATES-1];
  wire [           `TKY_SET_W-1:0] candidate_low_set    [      0:CANDIDATES-1];
  wire [          `TKY_BANK_W-1:0] candidate_high_bank  [      0:CANDIDATES-1];
  wire [           `TKY_SET_W-1:0] candidate_high_set   [      0:CANDIDATES-1];
  wire [           CANDIDATES-1:0] candidate_split;
  wire [           CANDIDATES-1:0] candidate_need_ram;
  wire [           CANDIDATES-1:0] candidate_kill;
  wire [           CANDIDATES-1:0] candidate_late;
  wire [           CANDIDATES-1:0] candidate_ready;
  wire [           CANDIDATES-1:0] candidate_blocked;
  wire [           CANDIDATES-1:0] candidate_eligible;
  wire [          ISSUE_PORTS-1:0] launch_withdrawn;
  wire [           CANDIDATES-1:0] candidate_drop;

  wire [     `TKY_MAX_THREADS-1:0] starving;
  wire                             lead_thread;
  reg  [CANDIDATES*CANDIDATES-1:0] ahead;
  reg  [CANDIDATES*CANDIDATES-1:0] conflict;
  reg  [           CANDIDATES-1:0] first_variant        [        0:VARIANTS-1];
  reg  [           CANDIDATES-1:0] second_variant       [        0:VARIANTS-1];
  reg  [                      1:0] rd_en_variant        [        0:VARIANTS-1];
  reg  [         2*`TKY_SET_W-1:0] rd_set_variant       [        0:VARIANTS-1];
  reg  [        2*`TKY_BANK_W-1:0] rd_bank_variant      [        0:VARIANTS-1];
  wire [          ISSUE_PORTS-1:0] issue_pattern;
  reg  [           CANDIDATES-1:0] first;
  reg  [           CANDIDATES-1:0] second;
  reg  [           CANDIDATES-1:0] grant;
  reg  [           CANDIDATES-1:0] lost_bank;
  reg  [     `TKY_MAX_THREADS-1:0] thread_ready;
  reg  [     `TKY_MAX_THREADS-1:0] thread_grant;

  // E1 register inputs
  reg  [                      1:0] e1_valid_next;
  reg  [      2*`TKY_LQ_IDX_W-1:0] e1_lq_idx_next;
  reg  [         2*`TKY_TID_W-1:0] e1_tid_next;
  reg  [         2*`TKY_ROB_W-1:0] e1_rob_next;
  reg  [          2*`TKY_VA_W-1:0] e1_va_next;
  reg  [    2*`TKY_WORD_BYTES-1:0] e1_mask_next;
  reg  [                      1:0] e1_split_next;
  reg  [                      1:0] e1_high_next;
  reg  [        2*`TKY_SIZE_W-1:0] e1_size_next;
  reg  [                      1:0] e1_signed_next;
  reg  [       2*`TKY_FAULT_W-1:0] e1_prefault_next;
  reg  [                      1:0] e1_pred_next;
  reg  [                      1:0] e1_issue_next;
  reg  [                      1:0] e1_port_next;

  // Keep the issue ports ready whenever out of reset
  assign s_ldis_ready = {ISSUE_PORTS{rst_n}};

  // Take every replay offer that finds its holding register free
  // A replay taken here goes down a pipe in this cycle or waits in its holding register, so the
  // take is a flop and an AND gate and never waits for the pick, the issue ports or the flush.
  assign rpl_take = rpl_valid & ~rpl_hold_valid_reg;

  // Unpack the issue ports through their AGUs
  genvar p;
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_issue
      wire [  `TKY_VA_W-1:0] agu_va;
      wire [WORD_ADDR_W-1:0] agu_next_word;
      wire [ RAM_ADDR_W-1:0] base_low;
      wire [ RAM_ADDR_W-1:0] offset_low;
      wire [ RAM_ADDR_W-1:0] save_sum;
      wire [ RAM_ADDR_W-1:0] save_carry;
      wire [ RAM_ADDR_W-1:0] ram_va;
      // The low three bits of va + 8 equal those of va and are not used.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ RAM_ADDR_W-1:0] ram_va_plus_word;
      /* verilator lint_on UNUSEDSIGNAL */

      // Form the full address, which goes to the LQ and the E1 registers
      tky_agu u_agu (
          .base     (s_ldis_base[p*`TKY_XLEN+:`TKY_XLEN]),
          .offset   (s_ldis_offset[p*`TKY_OFFSET_W+:`TKY_OFFSET_W]),
          .va       (agu_va),
          .next_word(agu_next_word)
      );

      // Form the RAM addresses and the split from separate 12-bit adds, so that the bank check
      // and the pick wait only for the low bits and not for the 64-bit carry
      assign base_low = s_ldis_base[p*`TKY_XLEN+:RAM_ADDR_W];
      assign offset_low = s_ldis_offset[p*`TKY_OFFSET_W+:RAM_ADDR_W];
      assign ram_va = base_low + offset_low;
      assign save_sum = base_low ^ offset_low ^ WORD_STEP;
      assign save_carry = ((base_low & offset_low) | (base_low & WORD_STEP) |
          (offset_low & WORD_STEP)) << 1;
      assign ram_va_plus_word = save_sum + save_carry;

      assign candidate_valid[p] = s_ldis_valid[p] & rst_n;
      assign candidate_lq_idx[p] = s_ldis_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      assign candidate_tid[p] = s_ldis_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[p] = s_ldis_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[p] = agu_va;
      assign candidate_next_word[p] = agu_next_word;
      assign candidate_ram_va[p] = ram_va;
      assign candidate_ram_next[p] = ram_va_plus_word[RAM_ADDR_W-1:WORD_OFFSET_W];
      assign candidate_size[p] = s_ldis_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[p] = s_ldis_signed[p];
      assign candidate_prefault[p] = `TKY_FAULT_NONE;
      assign candidate_prefault_va[p] = agu_va;
    end
  endgenerate

  // Unpack the replays, a held one in place of its offer
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_replay
      localparam C = REPLAY_BASE + p;
      wire held;
      wire [`TKY_VA_W-1:0] replay_va;

      assign held = rpl_hold_valid_reg[p];
      assign replay_va = held ? rpl_hold_va_reg[p] : rpl_va[p*`TKY_VA_W+:`TKY_VA_W];

      assign candidate_valid[C] = held | rpl_valid[p];
      assign candidate_lq_idx[C] = held ? rpl_hold_lq_idx_reg[p] :
          rpl_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      assign candidate_tid[C] = held ? rpl_hold_tid_reg[p] : rpl_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[C] = held ? rpl_hold_rob_reg[p] : rpl_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[C] = replay_va;
      assign candidate_next_word[C] = replay_va[`TKY_VA_W-1:WORD_OFFSET_W] + 1'b1;
      assign candidate_ram_va[C] = replay_va[RAM_ADDR_W-1:0];
      assign candidate_ram_next[C] = candidate_next_word[C][RAM_WORD_W-1:0];
      assign candidate_size[C] = held ? rpl_hold_size_reg[p] : rpl_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[C] = held ? rpl_hold_signed_reg[p] : rpl_signed[p];
      assign candidate_prefault[C] = held ? rpl_hold_fault_reg[p] :
          rpl_prefault[p*`TKY_FAULT_W+:`TKY_FAULT_W];
      assign candidate_prefault_va[C] = held ? rpl_hold_fault_va_reg[p] :
          rpl_prefault_va[p*`TKY_VA_W+:`TKY_VA_W];
    end
  endgenerate

  // Unpack the launches, which take only what issues and replays leave
  generate
    for (p = 0; p < ISSUE_PORTS; p = p + 1) begin : g_launch
      localparam C = LAUNCH_BASE + p;
      wire [`TKY_VA_W-1:0] launch_va;
      wire [`TKY_LQ_IDX_W-1:0] launch_idx;

      assign launch_va = lch_va[p*`TKY_VA_W+:`TKY_VA_W];
      assign launch_idx = lch_lq_idx[p*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];

      // An issue of the same entry in this cycle withdraws the launch after the pick
      assign launch_withdrawn[p] =
          (s_ldis_valid[0] && s_ldis_lq_idx[0+:`TKY_LQ_IDX_W] == launch_idx) ||
          (s_ldis_valid[1] && s_ldis_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == launch_idx);

      assign candidate_valid[C] = lch_valid[p];
      assign candidate_lq_idx[C] = launch_idx;
      assign candidate_tid[C] = lch_tid[p*`TKY_TID_W+:`TKY_TID_W];
      assign candidate_rob[C] = lch_rob[p*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_va[C] = launch_va;
      assign candidate_next_word[C] = launch_va[`TKY_VA_W-1:WORD_OFFSET_W] + 1'b1;
      assign candidate_ram_va[C] = launch_va[RAM_ADDR_W-1:0];
      assign candidate_ram_next[C] = candidate_next_word[C][RAM_WORD_W-1:0];
      assign candidate_size[C] = lch_size[p*`TKY_SIZE_W+:`TKY_SIZE_W];
      assign candidate_signed[C] = lch_signed[p];
      assign candidate_prefault[C] = `TKY_FAULT_NONE;
      assign candidate_prefault_va[C] = launch_va;
      assign candidate_late[C] = 1'b1;
      assign candidate_drop[C] = candidate_kill[C] | launch_withdrawn[p];

      // Take a launch only as it enters a pipe, because the launch cycle is its E0
      assign lch_take[p] = grant[C] & ~candidate_drop[C];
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
      wire [2*`TKY_WORD_BYTES-1:0] span;
      wire [`TKY_ROB_W-1:0] flush_distance;
      wire low_set_written;
      wire high_set_written;

      // Place the bytes and find the bank and set of each word
      assign span = span_of(candidate_ram_va[p][WORD_OFFSET_W-1:0], candidate_size[p]);
      assign candidate_low_mask[p] = span[`TKY_WORD_BYTES-1:0];
      assign candidate_high_mask[p] = span[2*`TKY_WORD_BYTES-1:`TKY_WORD_BYTES];
      assign candidate_split[p] = |candidate_high_mask[p];
      assign candidate_low_bank[p] = candidate_ram_va[p][BANK_LSB+:`TKY_BANK_W];
      assign candidate_low_set[p] = candidate_ram_va[p][SET_LSB+:`TKY_SET_W];
      assign candidate_high_bank[p] = candidate_ram_next[p][0+:`TKY_BANK_W];
      assign candidate_high_set[p] = candidate_ram_next[p][`TKY_BANK_W+:`TKY_SET_W];

      assign candidate_need_ram[p] = candidate_prefault[p] == `TKY_FAULT_NONE;

      // Drop loads at or younger than a flush of their thread after the pick, which the flush
      // would otherwise have to cross before the read addresses
      assign flush_distance = candidate_rob[p] - flush_rob[candidate_tid[p]*`TKY_ROB_W+:`TKY_ROB_W];
      assign candidate_kill[p] = flush_valid[candidate_tid[p]] & (flush_distance < ROB_HALF);

      // Launch only loads that fit in one word
      assign candidate_ready[p] = candidate_valid[p] & ~(candidate_late[p] & candidate_split[p]);
      if (p < LAUNCH_BASE) begin : g_regular
        assign candidate_late[p] = 1'b0;
        assign candidate_drop[p] = candidate_kill[p];
      end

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
      // Leave the issue valids out of the pick, because each of the four pick variants assumes
      // one pattern of them
      if (p < ISSUE_PORTS) begin : g_issue_eligible
        assign candidate_eligible[p] = rst_n & ~candidate_blocked[p];
      end else begin : g_offer_eligible
        assign candidate_eligible[p] = candidate_ready[p] & ~candidate_blocked[p];
      end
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
        ahead[i*CANDIDATES+j] = 1'b0;
        conflict[i*CANDIDATES+j] = candidate_need_ram[i] & candidate_need_ram[j] &
            (candidate_low_bank[i] == candidate_low_bank[j]) &
            (candidate_low_set[i] != candidate_low_set[j]);
      end
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      for (j = i + 1; j < CANDIDATES; j = j + 1) begin
        // Launches take only what the other candidates leave
        if (candidate_late[i] != candidate_late[j]) begin
          ahead[i*CANDIDATES+j] = candidate_late[j];
        end else if (candidate_tid[i] != candidate_tid[j]) begin
          ahead[i*CANDIDATES+j] = candidate_tid[i] == lead_thread;
        end else begin
          ahead[i*CANDIDATES+j] = rob_older(candidate_rob[i], candidate_rob[j]);
        end
        ahead[j*CANDIDATES+i] = ~ahead[i*CANDIDATES+j];
      end
    end
  end

  // Pick for every pattern of the issue valids, which arrive last, and select the read
  // addresses with them at the end
  always @* begin : b_variants
    integer k;
    integer i;
    reg [2*CANDIDATES-1:0] picks;
    reg [CANDIDATES-1:0] eligible;
    reg split_pick;
    for (k = 0; k < VARIANTS; k = k + 1) begin
      eligible = {
        candidate_eligible[CANDIDATES-1:ISSUE_PORTS],
        candidate_eligible[ISSUE_PORTS-1:0] & k[ISSUE_PORTS-1:0]
      };
      picks = pick_two(eligible, ahead, conflict, candidate_split);
      first_variant[k] = picks[CANDIDATES-1:0];
      second_variant[k] = picks[2*CANDIDATES-1:CANDIDATES];
      rd_en_variant[k] = 2'b00;
      rd_set_variant[k] = {2 * `TKY_SET_W{1'b0}};
      rd_bank_variant[k] = {2 * `TKY_BANK_W{1'b0}};
      for (i = 0; i < CANDIDATES; i = i + 1) begin
        // Read the first pick's low word in pipe 0
        if (first_variant[k][i]) begin
          rd_en_variant[k][0] = candidate_need_ram[i];
          rd_set_variant[k][0+:`TKY_SET_W] = rd_set_variant[k][0+:`TKY_SET_W] | candidate_low_set[i];
          rd_bank_variant[k][0+:`TKY_BANK_W] = rd_bank_variant[k][0+:`TKY_BANK_W] |
              candidate_low_bank[i];
        end

        // Read its high word or the second pick in pipe 1
        split_pick = first_variant[k][i] & candidate_split[i];
        if (split_pick || second_variant[k][i]) begin
          rd_en_variant[k][1] = candidate_need_ram[i];
          rd_set_variant[k][`TKY_SET_W+:`TKY_SET_W] = rd_set_variant[k][`TKY_SET_W+:`TKY_SET_W] |
              (split_pick ? candidate_high_set[i] : candidate_low_set[i]);
          rd_bank_variant[k][`TKY_BANK_W+:`TKY_BANK_W] =
              rd_bank_variant[k][`TKY_BANK_W+:`TKY_BANK_W] |
              (split_pick ? candidate_high_bank[i] : candidate_low_bank[i]);
        end
      end
    end
  end

  // Select the picks and the read addresses by the issue valids
  assign issue_pattern = s_ldis_valid & {ISSUE_PORTS{rst_n}};

  always @* begin : b_select
    integer i;
    first   = first_variant[issue_pattern];
    second  = second_variant[issue_pattern];
    rd_en   = rd_en_variant[issue_pattern];
    rd_set  = rd_set_variant[issue_pattern];
    rd_bank = rd_bank_variant[issue_pattern];

    grant   = first | second;

    // Name the loads that lost a bank to the first pick
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      lost_bank[i] = ~first[i] & |(first & conflict[i*CANDIDATES+:CANDIDATES]);
    end
  end

  // Report issue-port loads to the LQ
  always @* begin : b_record
    integer i;
    for (i = 0; i < ISSUE_PORTS; i = i + 1) begin
      rec_valid[i] = candidate_valid[i] & ~candidate_kill[i];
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
    end
  end

  // Hold taken replays that found no pipe, and drop those that a flush removes
  always @* begin : b_hold
    integer i;
    for (i = 0; i < ISSUE_PORTS; i = i + 1) begin
      rpl_hold_valid_next[i] = candidate_valid[REPLAY_BASE+i] & ~grant[REPLAY_BASE+i] &
          ~candidate_kill[REPLAY_BASE+i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rpl_hold_valid_reg <= 2'b00;
    end else begin
      rpl_hold_valid_reg <= rpl_hold_valid_next;
    end
  end

  always @(posedge clk) begin : b_hold_fields
    integer i;
    for (i = 0; i < ISSUE_PORTS; i = i + 1) begin
      if (!rpl_hold_valid_reg[i]) begin
        rpl_hold_lq_idx_reg[i] <= rpl_lq_idx[i*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
        rpl_hold_tid_reg[i] <= rpl_tid[i*`TKY_TID_W+:`TKY_TID_W];
        rpl_hold_rob_reg[i] <= rpl_rob[i*`TKY_ROB_W+:`TKY_ROB_W];
        rpl_hold_va_reg[i] <= rpl_va[i*`TKY_VA_W+:`TKY_VA_W];
        rpl_hold_size_reg[i] <= rpl_size[i*`TKY_SIZE_W+:`TKY_SIZE_W];
        rpl_hold_signed_reg[i] <= rpl_signed[i];
        rpl_hold_fault_reg[i] <= rpl_prefault[i*`TKY_FAULT_W+:`TKY_FAULT_W];
        rpl_hold_fault_va_reg[i] <= rpl_prefault_va[i*`TKY_VA_W+:`TKY_VA_W];
      end
    end
  end

  // Steer the first pick to pipe 0 and the second pick or a high part to pipe 1. The picks are
  // one-hot, so each field is an AND-OR of the candidates rather than a priority chain.
  always @* begin : b_steer
    integer i;
    integer q;
    reg [1:0] steer;
    reg split_pick;
    reg high_word;
    e1_valid_next = 2'b00;
    e1_lq_idx_next = {2 * `TKY_LQ_IDX_W{1'b0}};
    e1_tid_next = {2 * `TKY_TID_W{1'b0}};
    e1_rob_next = {2 * `TKY_ROB_W{1'b0}};
    e1_va_next = {2 * `TKY_VA_W{1'b0}};
    e1_mask_next = {2 * `TKY_WORD_BYTES{1'b0}};
    e1_split_next = 2'b00;
    e1_high_next = 2'b00;
    e1_size_next = {2 * `TKY_SIZE_W{1'b0}};
    e1_signed_next = 2'b00;
    e1_prefault_next = {2 * `TKY_FAULT_W{1'b0}};
    e1_pred_next = 2'b00;
    e1_issue_next = 2'b00;
    e1_port_next = 2'b00;
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      split_pick = first[i] & candidate_split[i];
      steer[0]   = first[i];
      steer[1]   = split_pick | second[i];
      for (q = 0; q < 2; q = q + 1) begin
        high_word = (q == 1) & split_pick;
        if (steer[q]) begin
          e1_valid_next[q] = ~candidate_drop[i];
          e1_lq_idx_next[q*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] =
              e1_lq_idx_next[q*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] | candidate_lq_idx[i];
          e1_tid_next[q*`TKY_TID_W+:`TKY_TID_W] = e1_tid_next[q*`TKY_TID_W+:`TKY_TID_W] |
              candidate_tid[i];
          e1_rob_next[q*`TKY_ROB_W+:`TKY_ROB_W] = e1_rob_next[q*`TKY_ROB_W+:`TKY_ROB_W] |
              candidate_rob[i];
          e1_va_next[q*`TKY_VA_W+:`TKY_VA_W] = e1_va_next[q*`TKY_VA_W+:`TKY_VA_W] |
              (!candidate_need_ram[i] ? candidate_prefault_va[i] :
               high_word ? {candidate_next_word[i], {WORD_OFFSET_W{1'b0}}} : candidate_va[i]);
          e1_mask_next[q*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] =
              e1_mask_next[q*`TKY_WORD_BYTES+:`TKY_WORD_BYTES] |
              (high_word ? candidate_high_mask[i] : candidate_low_mask[i]);
          e1_split_next[q] = e1_split_next[q] | candidate_split[i];
          e1_high_next[q] = e1_high_next[q] | high_word;
          e1_size_next[q*`TKY_SIZE_W+:`TKY_SIZE_W] = e1_size_next[q*`TKY_SIZE_W+:`TKY_SIZE_W] |
              candidate_size[i];
          e1_signed_next[q] = e1_signed_next[q] | candidate_signed[i];
          e1_prefault_next[q*`TKY_FAULT_W+:`TKY_FAULT_W] =
              e1_prefault_next[q*`TKY_FAULT_W+:`TKY_FAULT_W] | candidate_prefault[i];
          e1_pred_next[q] = e1_pred_next[q] | (i >= LAUNCH_BASE);
          e1_issue_next[q] = e1_issue_next[q] | (i < ISSUE_PORTS);
          e1_port_next[q] = e1_port_next[q] | (i == 1);
        end
      end
    end
  end

  // Register E1 of both pipes
  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid <= 2'b00;
      e1_split <= 2'b00;
      e1_high <= 2'b00;
      e1_prefault <= {2{`TKY_FAULT_NONE}};
      e1_pred <= 2'b00;
      e1_issue <= 2'b00;
      e1_port <= 2'b00;
      e1_tid <= {2 * `TKY_TID_W{1'b0}};
      e1_rob <= {2 * `TKY_ROB_W{1'b0}};
    end else begin
      e1_valid <= e1_valid_next;
      e1_split <= e1_split_next;
      e1_high <= e1_high_next;
      e1_prefault <= e1_prefault_next;
      e1_pred <= e1_pred_next;
      e1_issue <= e1_issue_next;
      e1_port <= e1_port_next;
      e1_tid <= e1_tid_next;
      e1_rob <= e1_rob_next;
    end
  end

  always @(posedge clk) begin
    e1_lq_idx <= e1_lq_idx_next;
    e1_va <= e1_va_next;
    e1_mask <= e1_mask_next;
    e1_size <= e1_size_next;
    e1_signed <= e1_signed_next;
  end

  // Count refusals per thread and rotate priority
  always @* begin : b_refusal
    integer i;
    integer t;
    thread_ready = {`TKY_MAX_THREADS{1'b0}};
    thread_grant = {`TKY_MAX_THREADS{1'b0}};
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      thread_ready[candidate_tid[i]] = thread_ready[candidate_tid[i]] |
          (candidate_ready[i] & ~candidate_kill[i] & ~candidate_late[i]);
      thread_grant[candidate_tid[i]] = thread_grant[candidate_tid[i]] | (grant[i] & ~candidate_late[i]);
    end
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (thread_ready[t] && !thread_grant[t]) begin
        refusal_count_next[t] = starving[t] ? refusal_count_reg[t] : refusal_count_reg[t] + 1'b1;
      end else begin
        refusal_count_next[t] = {REFUSAL_W{1'b0}};
      end
    end
    turn_next = (|(grant & ~candidate_late)) ? ~lead_thread : turn_reg;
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

  // Pick the first candidate that no eligible one is ahead of, then a second that fits beside it
  function automatic [2*CANDIDATES-1:0] pick_two;
    input [CANDIDATES-1:0] eligible;
    input [CANDIDATES*CANDIDATES-1:0] order;
    input [CANDIDATES*CANDIDATES-1:0] clash;
    input [CANDIDATES-1:0] split;
    reg [CANDIDATES-1:0] pick_first;
    reg [CANDIDATES-1:0] fits;
    reg [CANDIDATES-1:0] pick_second;
    integer i;
    integer j;
    begin
      for (i = 0; i < CANDIDATES; i = i + 1) begin
        pick_first[i] = eligible[i];
        for (j = 0; j < CANDIDATES; j = j + 1) begin
          if (j != i && eligible[j] && order[j*CANDIDATES+i]) pick_first[i] = 1'b0;
        end
      end
      for (i = 0; i < CANDIDATES; i = i + 1) begin
        fits[i] = eligible[i] & ~pick_first[i] & ~split[i] & ~|(pick_first & split);
        for (j = 0; j < CANDIDATES; j = j + 1) begin
          if (pick_first[j] && clash[i*CANDIDATES+j]) fits[i] = 1'b0;
        end
      end
      for (i = 0; i < CANDIDATES; i = i + 1) begin
        pick_second[i] = fits[i];
        for (j = 0; j < CANDIDATES; j = j + 1) begin
          if (j != i && fits[j] && order[j*CANDIDATES+i]) pick_second[i] = 1'b0;
        end
      end
      pick_two = {pick_second, pick_first};
    end
  endfunction

  // Place the access bytes across two words
  function automatic [2*`TKY_WORD_BYTES-1:0] span_of;
    input [WORD_OFFSET_W-1:0] offset;
    input [`TKY_SIZE_W-1:0] size;
    reg [`TKY_WORD_BYTES-1:0] size_mask;
    begin
      case (size)
        `TKY_SIZE_B:   size_mask = 8'h01;
        `TKY_SIZE_H:   size_mask = 8'h03;
        `TKY_SIZE_W32: size_mask = 8'h0f;
        default:       size_mask = 8'hff;
      endcase
      span_of = {{`TKY_WORD_BYTES{1'b0}}, size_mask} << offset;
    end
  endfunction

endmodule
