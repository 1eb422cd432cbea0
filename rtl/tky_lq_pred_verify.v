// Predicted launch verification

`include "tky_lsu_defs.vh"

module tky_lq_pred_verify #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch and entry release
    input wire [                1:0] s_disp_ld_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,
    input wire [       LQ_DEPTH-1:0] lq_freed,

    // Flush
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Issue lookup and issue record
    output reg  [                1:0] look_verify,
    input  wire [                1:0] rec_valid,
    input  wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,

    // Compare results
    input wire [                1:0] cmp_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] cmp_idx,
    input wire [                1:0] cmp_match,

    // Launch state
    input wire [           LQ_DEPTH-1:0] launched,
    input wire [           LQ_DEPTH-1:0] settled,
    input wire [           LQ_DEPTH-1:0] sent,
    input wire [           LQ_DEPTH-1:0] stale,
    input wire [           LQ_DEPTH-1:0] entry_tid,
    input wire [LQ_DEPTH*`TKY_ROB_W-1:0] entry_rob,

    // Launches found by the load-load ordering search
    input wire [LQ_DEPTH-1:0] ord_discard_vec,

    // Verification state for the launches
    output wire [LQ_DEPTH-1:0] verify,
    output wire [LQ_DEPTH-1:0] known,
    output wire [LQ_DEPTH-1:0] match,

    // Verification results
    output reg [                   LQ_DEPTH-1:0] vf_done_vec,
    output reg [                   LQ_DEPTH-1:0] vf_rerun_vec,
    output reg [                            1:0] m_ldvf_valid,
    output reg [               2*`TKY_TID_W-1:0] m_ldvf_tid,
    output reg [               2*`TKY_ROB_W-1:0] m_ldvf_rob,
    output reg [            2*`TKY_LQ_IDX_W-1:0] m_ldvf_lq_idx,
    output reg [           `TKY_MAX_THREADS-1:0] addr_cand_valid,
    output reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] addr_cand_rob
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Entry fields
  reg [LQ_DEPTH-1:0] verify_reg;
  reg [LQ_DEPTH-1:0] verify_next;
  reg [LQ_DEPTH-1:0] known_reg;
  reg [LQ_DEPTH-1:0] known_next;
  reg [LQ_DEPTH-1:0] match_reg;
  reg [LQ_DEPTH-1:0] match_next;

  assign verify = verify_reg;
  assign known  = known_reg;
  assign match  = match_reg;

  // Tell E1 which loads issued in the cycle before wait for their launch. The answer is read at
  // the issue record and registered here, because the index registered in the LQ entry unit
  // would reach this array and go back across two unit boundaries. A load is issued once, so
  // its entry holds no compare yet, and it waits exactly when its launch is in flight or sent.
  reg [1:0] look_verify_next;

  // The top index bit is unused in a 32-entry LQ build
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] look_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : issue_lookup
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      look_entry = rec_lq_idx[k*IDX_W+:IDX_W];
      look_verify_next[k] = rec_valid[k] && launched[look_entry] && !lq_freed[look_entry];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) look_verify <= 2'b00;
    else look_verify <= look_verify_next;
  end

  // Pick the two lowest entries ready to resolve. A release or a flush is left out of the pick and
  // only suppresses the reports of a picked entry, to keep it off the long pick path.
  wire [LQ_DEPTH-1:0] resolvable = verify_reg & known_reg & settled;
  wire                pick_resolve_valid                            [0:1];
  wire [   IDX_W-1:0] pick_resolve_idx                              [0:1];

  tky_lq_pred_pick #(
      .WIDTH(LQ_DEPTH),
      .IDX_W(IDX_W)
  ) u_resolve_pick (
      .request     (resolvable),
      .first_valid (pick_resolve_valid[0]),
      .first_idx   (pick_resolve_idx[0]),
      .second_valid(pick_resolve_valid[1]),
      .second_idx  (pick_resolve_idx[1])
  );

  // Sort resolved entries into completions, re-runs and replay candidates
  reg [                            1:0] resolve_done;
  reg [                            1:0] resolve_replay;
  reg [                 `TKY_ROB_W-1:0] resolve_rob     [0:1];
  reg [                 `TKY_TID_W-1:0] resolve_tid     [0:1];
  reg [                   LQ_DEPTH-1:0] done_next;
  reg [                   LQ_DEPTH-1:0] rerun_next;
  reg [           `TKY_MAX_THREADS-1:0] cand_valid_next;
  reg [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] cand_rob_next;

  always @* begin : sort_resolved
    integer k;
    reg resolve_live;
    reg resolve_sent;
    reg trusted;

    done_next = {LQ_DEPTH{1'b0}};
    rerun_next = {LQ_DEPTH{1'b0}};
    cand_valid_next = {`TKY_MAX_THREADS{1'b0}};
    cand_rob_next = {(`TKY_MAX_THREADS * `TKY_ROB_W) {1'b0}};
    for (k = 0; k < 2; k = k + 1) begin
      resolve_rob[k] = entry_rob[pick_resolve_idx[k]*`TKY_ROB_W+:`TKY_ROB_W];
      resolve_tid[k] = entry_tid[pick_resolve_idx[k]];

      // Report nothing for a load that lq_freed shows removed, or that the flush of this cycle
      // removes, because lq_freed shows it only in the next cycle
      resolve_live = pick_resolve_valid[k] && !lq_freed[pick_resolve_idx[k]] &&
          !(s_flush_valid[resolve_tid[k]] &&
            resolve_rob[k] - s_flush_rob[resolve_tid[k]*`TKY_ROB_W+:`TKY_ROB_W] < ROB_HALF);

      // Distrust data that the ordering search found, as if the address had differed
      resolve_sent = resolve_live && sent[pick_resolve_idx[k]];
      trusted = match_reg[pick_resolve_idx[k]] && !stale[pick_resolve_idx[k]] &&
          !ord_discard_vec[pick_resolve_idx[k]];
      resolve_done[k] = resolve_sent && trusted;
      resolve_replay[k] = resolve_sent && !trusted;
      if (resolve_done[k]) done_next[pick_resolve_idx[k]] = 1'b1;
      if (resolve_live && !resolve_done[k]) rerun_next[pick_resolve_idx[k]] = 1'b1;
    end

    // Name the older of two replays of one thread
    for (k = 0; k < 2; k = k + 1) begin
      if (resolve_replay[k] && !(k == 1 && resolve_replay[0] && resolve_tid[0] == resolve_tid[1] &&
                                 resolve_rob[0] - resolve_rob[1] >= ROB_HALF)) begin
        cand_valid_next[resolve_tid[k]] = 1'b1;
        cand_rob_next[resolve_tid[k]*`TKY_ROB_W+:`TKY_ROB_W] = resolve_rob[k];
      end
    end
  end

  // Compute the next state of every entry
  // The top index bit is unused in a 32-entry LQ build
  /* verilator lint_off UNUSEDSIGNAL */
  reg [IDX_W-1:0] idx;
  /* verilator lint_on UNUSEDSIGNAL */

  always @* begin : next_state
    integer k;

    verify_next = verify_reg;
    known_next  = known_reg;
    match_next  = match_reg;

    // Hold launches that an issue meets for the compare
    for (k = 0; k < 2; k = k + 1) begin
      idx = rec_lq_idx[k*IDX_W+:IDX_W];
      if (rec_valid[k] && launched[idx]) verify_next[idx] = 1'b1;
    end

    // Record the compare results
    for (k = 0; k < 2; k = k + 1) begin
      if (cmp_valid[k]) begin
        known_next[cmp_idx[k*IDX_W+:IDX_W]] = 1'b1;
        match_next[cmp_idx[k*IDX_W+:IDX_W]] = cmp_match[k];
      end
    end

    // Retire resolved entries
    for (k = 0; k < 2; k = k + 1) begin
      if (pick_resolve_valid[k]) verify_next[pick_resolve_idx[k]] = 1'b0;
    end

    // Clear released entries and set up dispatched ones
    verify_next = verify_next & ~lq_freed;
    known_next  = known_next & ~lq_freed;
    for (k = 0; k < 2; k = k + 1) begin
      idx = disp_ld_lq_idx[k*IDX_W+:IDX_W];
      if (s_disp_ld_valid[k]) begin
        verify_next[idx] = 1'b0;
        known_next[idx]  = 1'b0;
      end
    end
  end

  // Update control state
  always @(posedge clk) begin : update_control
    if (!rst_n) begin
      verify_reg <= {LQ_DEPTH{1'b0}};
      known_reg  <= {LQ_DEPTH{1'b0}};
    end else begin
      verify_reg <= verify_next;
      known_reg  <= known_next;
    end
  end

  // Keep the match bits without reset because they are read only with their known bits
  always @(posedge clk) begin : update_fields
    match_reg <= match_next;
  end

  // Register the reports
  always @(posedge clk) begin : report
    if (!rst_n) begin
      vf_done_vec <= {LQ_DEPTH{1'b0}};
      vf_rerun_vec <= {LQ_DEPTH{1'b0}};
      m_ldvf_valid <= 2'b00;
      m_ldvf_tid <= {(2 * `TKY_TID_W) {1'b0}};
      m_ldvf_rob <= {(2 * `TKY_ROB_W) {1'b0}};
      m_ldvf_lq_idx <= {(2 * IDX_W) {1'b0}};
      addr_cand_valid <= {`TKY_MAX_THREADS{1'b0}};
      addr_cand_rob <= {(`TKY_MAX_THREADS * `TKY_ROB_W) {1'b0}};
    end else begin
      vf_done_vec <= done_next;
      vf_rerun_vec <= rerun_next;
      m_ldvf_valid <= resolve_done;
      m_ldvf_tid <= {resolve_tid[1], resolve_tid[0]};
      m_ldvf_rob <= {resolve_rob[1], resolve_rob[0]};
      m_ldvf_lq_idx <= {pick_resolve_idx[1], pick_resolve_idx[0]};
      addr_cand_valid <= cand_valid_next;
      addr_cand_rob <= cand_rob_next;
    end
  end

endmodule
