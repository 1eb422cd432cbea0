// Replay request port

`include "tky_lsu_defs.vh"

module tky_rpl #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter PICKS    = 5
) (
    input wire clk,
    input wire rst_n,

    // Oldest candidate of each source per thread
    input wire [           `TKY_MAX_THREADS-1:0] viol_cand_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob,
    input wire [           `TKY_MAX_THREADS-1:0] addr_cand_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] addr_cand_rob,
    input wire [           `TKY_MAX_THREADS-1:0] recl_cand_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] recl_cand_rob,

    // Oldest loads found by the ordering search, oldest first, and the loads committing or freed
    input wire [              `TKY_MAX_THREADS*PICKS-1:0] ldld_pick_valid,
    input wire [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] ldld_pick_lq_idx,
    input wire [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] ldld_pick_rob,
    input wire [                                     1:0] s_ldcmt_valid,
    input wire [                     2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [                            LQ_DEPTH-1:0] lq_freed,

    // Flush per thread, inclusive
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Request to the core
    output reg [           `TKY_MAX_THREADS-1:0] m_rpl_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] m_rpl_rob,
    output reg [`TKY_MAX_THREADS*`TKY_RPL_W-1:0] m_rpl_cause,

    // Pulses for the counters
    output reg [`TKY_MAX_THREADS*4-1:0] rpl_evt
);

  localparam ROB_W = `TKY_ROB_W;
  localparam [ROB_W-1:0] ROB_HALF = 1 << (ROB_W - 1);
  localparam SOURCES = 4;

  reg [`TKY_MAX_THREADS-1:0] valid_next;
  reg [`TKY_MAX_THREADS*ROB_W-1:0] rob_next;
  reg [`TKY_MAX_THREADS*`TKY_RPL_W-1:0] cause_next;
  reg [`TKY_MAX_THREADS*SOURCES-1:0] evt_next;

  // Take the load-load candidate from the picks that do not commit now
  wire [      `TKY_MAX_THREADS-1:0] ldld_cand_valid;
  wire [`TKY_MAX_THREADS*ROB_W-1:0] ldld_cand_rob;
  wire [`TKY_MAX_THREADS*PICKS-1:0] ldld_offer_valid;

  tky_rpl_ldld #(
      .LQ_DEPTH(LQ_DEPTH),
      .PICKS   (PICKS)
  ) u_ldld (
      .pick_valid    (ldld_pick_valid),
      .pick_lq_idx   (ldld_pick_lq_idx),
      .pick_rob      (ldld_pick_rob),
      .s_ldcmt_valid (s_ldcmt_valid),
      .s_ldcmt_lq_idx(s_ldcmt_lq_idx),
      .lq_freed      (lq_freed),
      .cand_valid    (ldld_cand_valid),
      .cand_rob      (ldld_cand_rob),
      .offer_valid   (ldld_offer_valid)
  );

  // Test whether rob sits at or after a flush point
  function automatic at_or_after;
    input [ROB_W-1:0] rob;
    input [ROB_W-1:0] point;
    reg [ROB_W-1:0] distance;
    begin
      distance = rob - point;
      at_or_after = distance < ROB_HALF;
    end
  endfunction

  // Keep the oldest of the held request and the candidates, held request first on a tie. Each
  // load-load pick enters on its own, so that the commit compare only qualifies its valid late in
  // the cycle. At most one pick is offered, so the picks are not compared with each other.
  localparam ENTRIES = SOURCES + PICKS;
  localparam LDLD_FIRST = 2;
  localparam LDLD_LAST = LDLD_FIRST + PICKS - 1;

  reg [               ENTRIES-1:0] entry_valid;
  reg [                 ROB_W-1:0] entry_rob          [0:ENTRIES-1];
  reg [            `TKY_RPL_W-1:0] entry_cause        [0:ENTRIES-1];
  reg [                       2:0] entry_rank         [0:ENTRIES-1];
  reg [               ENTRIES-1:0] winner;
  reg                              flush_now;
  reg [                 ROB_W-1:0] flush_point;

  // Flush of the previous cycle, for candidates registered before they could see it
  reg [      `TKY_MAX_THREADS-1:0] flush_last_reg;
  reg [`TKY_MAX_THREADS*ROB_W-1:0] flush_last_rob_reg;
  reg                              beats;
  reg                              ldld_a;
  reg                              ldld_b;

  always @* begin : merge_requests
    integer t;
    integer a;
    integer b;
    integer j;

    valid_next = {`TKY_MAX_THREADS{1'b0}};
    rob_next   = {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
    cause_next = {(`TKY_MAX_THREADS * `TKY_RPL_W) {1'b0}};
    evt_next   = {(`TKY_MAX_THREADS * SOURCES) {1'b0}};
    beats      = 1'b0;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      flush_now = s_flush_valid[t];
      flush_point = s_flush_rob[t*ROB_W+:ROB_W];

      // Gather the held request and the sources in cause order
      entry_valid[0] = m_rpl_valid[t];
      entry_rob[0] = m_rpl_rob[t*ROB_W+:ROB_W];
      entry_cause[0] = m_rpl_cause[t*`TKY_RPL_W+:`TKY_RPL_W];
      entry_rank[0] = 3'd0;
      entry_valid[1] = viol_cand_valid[t];
      entry_rob[1] = viol_cand_rob[t*ROB_W+:ROB_W];
      entry_cause[1] = `TKY_RPL_ORDER;
      entry_rank[1] = 3'd1;
      for (j = 0; j < PICKS; j = j + 1) begin
        entry_valid[LDLD_FIRST+j] = ldld_offer_valid[t*PICKS+j];
        entry_rob[LDLD_FIRST+j] = ldld_pick_rob[(t*PICKS+j)*ROB_W+:ROB_W];
        entry_cause[LDLD_FIRST+j] = `TKY_RPL_LDLD;
        entry_rank[LDLD_FIRST+j] = 3'd2;
      end
      entry_valid[LDLD_LAST+1] = addr_cand_valid[t];
      entry_rob[LDLD_LAST+1] = addr_cand_rob[t*ROB_W+:ROB_W];
      entry_cause[LDLD_LAST+1] = `TKY_RPL_ADDR;
      entry_rank[LDLD_LAST+1] = 3'd3;
      entry_valid[LDLD_LAST+2] = recl_cand_valid[t];
      entry_rob[LDLD_LAST+2] = recl_cand_rob[t*ROB_W+:ROB_W];
      entry_cause[LDLD_LAST+2] = `TKY_RPL_RECLAIM;
      entry_rank[LDLD_LAST+2] = 3'd4;

      // Drop what this cycle's flush removes. A candidate is also dropped when the flush of the
      // previous cycle removes it, because its source registered it before the release showed.
      for (a = 0; a < ENTRIES; a = a + 1) begin
        if (flush_now && at_or_after(entry_rob[a], flush_point)) entry_valid[a] = 1'b0;
        if (a > 0 && flush_last_reg[t] && at_or_after(
                entry_rob[a], flush_last_rob_reg[t*ROB_W+:ROB_W]
            ))
          entry_valid[a] = 1'b0;
      end

      // Compare every pair in parallel
      for (a = 0; a < ENTRIES; a = a + 1) begin
        winner[a] = entry_valid[a];
        ldld_a = a >= LDLD_FIRST && a <= LDLD_LAST;
        for (b = 0; b < ENTRIES; b = b + 1) begin
          ldld_b = b >= LDLD_FIRST && b <= LDLD_LAST;
          if (b != a && !(ldld_a && ldld_b)) begin
            beats = !entry_valid[b] || (entry_rob[a] - entry_rob[b] >= ROB_HALF) ||
                ((entry_rob[a] == entry_rob[b]) && (entry_rank[a] < entry_rank[b]));
            winner[a] = winner[a] && beats;
          end
        end
      end

      // Select the winner
      if (t < THREADS) begin
        valid_next[t] = |winner;
        for (a = 0; a < ENTRIES; a = a + 1) begin
          if (winner[a]) begin
            rob_next[t*ROB_W+:ROB_W] = rob_next[t*ROB_W+:ROB_W] | entry_rob[a];
            cause_next[t*`TKY_RPL_W+:`TKY_RPL_W] = cause_next[t*`TKY_RPL_W+:`TKY_RPL_W] |
                entry_cause[a];
          end
        end
        evt_next[t*SOURCES+:SOURCES] = {
          winner[LDLD_LAST+2], winner[LDLD_LAST+1], |winner[LDLD_LAST:LDLD_FIRST], winner[1]
        };
      end
    end
  end

  // Register the request and its event pulses
  always @(posedge clk) begin
    if (!rst_n) begin
      m_rpl_valid <= {`TKY_MAX_THREADS{1'b0}};
      m_rpl_rob   <= {(`TKY_MAX_THREADS * ROB_W) {1'b0}};
      m_rpl_cause <= {(`TKY_MAX_THREADS * `TKY_RPL_W) {1'b0}};
      rpl_evt     <= {(`TKY_MAX_THREADS * SOURCES) {1'b0}};
    end else begin
      m_rpl_valid <= valid_next;
      m_rpl_rob   <= rob_next;
      m_rpl_cause <= cause_next;
      rpl_evt     <= evt_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) flush_last_reg <= {`TKY_MAX_THREADS{1'b0}};
    else flush_last_reg <= s_flush_valid;
    flush_last_rob_reg <= s_flush_rob;
  end

endmodule
