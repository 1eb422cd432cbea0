// Predicted launch state and offers

`include "tky_lsu_defs.vh"

module tky_lq_pred_launch #(
    parameter LQ_DEPTH = 64
) (
    input wire clk,
    input wire rst_n,

    // Load dispatch
    input wire [                1:0] s_disp_ld_valid,
    input wire [   2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input wire [   2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input wire [  2*`TKY_SIZE_W-1:0] s_disp_ld_size,
    input wire [                1:0] s_disp_ld_signed,
    input wire [2*`TKY_LQ_IDX_W-1:0] disp_ld_lq_idx,

    // Predictions
    input wire [                1:0] lap_ld_valid,
    input wire [                1:0] lap_ld_launch,
    input wire [2*`TKY_LQ_IDX_W-1:0] lap_ld_lq_idx,
    input wire [    2*`TKY_VA_W-1:0] lap_ld_va,

    // Issue rule and entry release from the LQ
    input wire [LQ_DEPTH-1:0] blocked_vec,
    input wire [LQ_DEPTH-1:0] lq_freed,

    // Flush
    input wire [`TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Launch offers to the arbiter
    output wire [                1:0] lch_valid,
    output wire [2*`TKY_LQ_IDX_W-1:0] lch_lq_idx,
    output reg  [   2*`TKY_TID_W-1:0] lch_tid,
    output reg  [   2*`TKY_ROB_W-1:0] lch_rob,
    output reg  [  2*`TKY_SIZE_W-1:0] lch_size,
    output reg  [                1:0] lch_signed,
    input  wire [                1:0] lch_take,

    // Issue record
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,

    // Predicted-launch writeback from E3
    input wire [                1:0] wbp_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wbp_lq_idx,
    input wire [                1:0] wbp_sent,
    input wire [  2*`TKY_PARK_W-1:0] wbp_cause,
    input wire [2*`TKY_SQ_IDX_W-1:0] wbp_wait,

    // Issued-load writeback from E3 with data read
    input wire [                1:0] wbx_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wbx_lq_idx,

    // Fills that wake launches waiting on an MSHR, with the LQ's history of the two cycles before
    input wire                         mshr_fill_valid,
    input wire [  `TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                         mshr_fill_error,
    input wire [                  1:0] fill_hist_valid,
    input wire [2*`TKY_MSHR_IDX_W-1:0] fill_hist_idx,
    input wire [                  1:0] fill_hist_error,

    // Launches found by the load-load ordering search
    input wire [LQ_DEPTH-1:0] ord_discard_vec,

    // Verification state
    input wire [LQ_DEPTH-1:0] issued,
    input wire [LQ_DEPTH-1:0] verify,
    input wire [LQ_DEPTH-1:0] known,
    input wire [LQ_DEPTH-1:0] match,

    // Launch state for the verification
    output reg  [           LQ_DEPTH-1:0] armed,
    output reg  [           LQ_DEPTH-1:0] launched,
    output reg  [           LQ_DEPTH-1:0] settled,
    output reg  [           LQ_DEPTH-1:0] sent,
    output wire [           LQ_DEPTH-1:0] stale,
    output wire [           LQ_DEPTH-1:0] entry_tid,
    output wire [LQ_DEPTH*`TKY_ROB_W-1:0] entry_rob,
    output wire [           LQ_DEPTH-1:0] pred_unread_vec,
    output reg  [           LQ_DEPTH-1:0] pred_open_vec,

    // Launches for the counters
    output reg [             1:0] evt_launch_valid,
    output reg [2*`TKY_TID_W-1:0] evt_launch_tid
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam MSHR_W = `TKY_MSHR_IDX_W;
  localparam WAIT_W = `TKY_SQ_IDX_W;
  localparam WORD_OFFSET_W = 3;
  localparam FILL_HISTORY = 2;

  // Launch states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] PS_NONE = 3'd0;
  localparam [STATE_W-1:0] PS_ARMED = 3'd1;
  localparam [STATE_W-1:0] PS_FLIGHT = 3'd2;
  localparam [STATE_W-1:0] PS_SENT = 3'd3;
  localparam [STATE_W-1:0] PS_DROPPED = 3'd4;
  localparam [STATE_W-1:0] PS_FILL = 3'd5;

  // Entry fields
  reg [    STATE_W-1:0] pstate_reg  [0:LQ_DEPTH-1];
  reg [    STATE_W-1:0] pstate_next [0:LQ_DEPTH-1];
  reg [   LQ_DEPTH-1:0] stale_reg;
  reg [   LQ_DEPTH-1:0] stale_next;
  reg [   LQ_DEPTH-1:0] unread_reg;
  reg [   LQ_DEPTH-1:0] unread_next;
  reg [   LQ_DEPTH-1:0] tid_reg;
  reg [   LQ_DEPTH-1:0] signed_reg;
  reg [ `TKY_ROB_W-1:0] rob_reg     [0:LQ_DEPTH-1];
  reg [`TKY_SIZE_W-1:0] size_reg    [0:LQ_DEPTH-1];
  reg [     MSHR_W-1:0] mshr_reg    [0:LQ_DEPTH-1];
  reg [     MSHR_W-1:0] mshr_next   [0:LQ_DEPTH-1];

  genvar gi;
  generate
    for (gi = 0; gi < LQ_DEPTH; gi = gi + 1) begin : g_export
      assign entry_rob[gi*`TKY_ROB_W+:`TKY_ROB_W] = rob_reg[gi];
    end
  endgenerate

  assign stale = stale_reg;
  assign entry_tid = tid_reg;
  assign pred_unread_vec = unread_reg;

  // Tell whether an access crosses an aligned word
  function automatic crosses_word;
    input [WORD_OFFSET_W-1:0] offset;
    input [`TKY_SIZE_W-1:0] size;
    reg [WORD_OFFSET_W:0] last_byte;
    begin
      last_byte = {1'b0, offset} + ((4'd1 << size) - 4'd1);
      crosses_word = last_byte[WORD_OFFSET_W];
    end
  endfunction

  // Offer armed entries to the arbiter
  wire [LQ_DEPTH-1:0] issuing;
  wire [ 2*IDX_W-1:0] offer_idx;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 2*IDX_W-1:0] next_offer_idx;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [   IDX_W-1:0] offer_entry[0:1];

  tky_lq_pred_offer #(
      .LQ_DEPTH(LQ_DEPTH)
  ) u_offer (
      .clk           (clk),
      .rst_n         (rst_n),
      .armed         (armed),
      .entry_tid     (tid_reg),
      .blocked_vec   (blocked_vec),
      .rec_valid     (rec_valid),
      .rec_lq_idx    (rec_lq_idx),
      .lch_valid     (lch_valid),
      .offer_idx     (offer_idx),
      .next_offer_idx(next_offer_idx),
      .lch_take      (lch_take),
      .issuing       (issuing)
  );

  assign lch_lq_idx = offer_idx;

  always @* begin : split_offers
    integer k;

    for (k = 0; k < 2; k = k + 1) offer_entry[k] = offer_idx[k*IDX_W+:IDX_W];
  end

  // Decode the next launch states into the flops that the other units read, so that every
  // launch state bit leaves this unit straight from a flop
  reg [LQ_DEPTH-1:0] armed_next;
  reg [LQ_DEPTH-1:0] launched_next;
  reg [LQ_DEPTH-1:0] settled_next;
  reg [LQ_DEPTH-1:0] sent_next;
  reg [LQ_DEPTH-1:0] open_next;

  always @* begin : decode_states
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      armed_next[i] = pstate_next[i] == PS_ARMED;
      launched_next[i] = pstate_next[i] == PS_FLIGHT || pstate_next[i] == PS_SENT;
      settled_next[i] = pstate_next[i] == PS_SENT || pstate_next[i] == PS_DROPPED ||
          pstate_next[i] == PS_FILL;
      sent_next[i] = pstate_next[i] == PS_SENT;
      open_next[i] = launched_next[i] || pstate_next[i] == PS_DROPPED || pstate_next[i] == PS_FILL;
    end
  end

  // Find the entries ready to resolve
  wire [LQ_DEPTH-1:0] resolvable = verify & known & settled;

  // Pick the two lowest entries ready to resolve
  wire                pick_resolve_valid                    [0:1];
  wire [   IDX_W-1:0] pick_resolve_idx                      [0:1];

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

  // Read the fields of the offered entries
  always @* begin : drive_offers
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      lch_tid[k] = tid_reg[offer_entry[k]];
      lch_rob[k*`TKY_ROB_W+:`TKY_ROB_W] = rob_reg[offer_entry[k]];
      lch_size[k*`TKY_SIZE_W+:`TKY_SIZE_W] = size_reg[offer_entry[k]];
      lch_signed[k] = signed_reg[offer_entry[k]];
    end
  end

  // Sort each writeback by its outcome for an entry with and without a pending compare.
  // This keeps the fill match and the cause decode off the per-entry select.
  reg [STATE_W-1:0] wbp_state_open[0:1];
  reg [STATE_W-1:0] wbp_state_held[0:1];

  always @* begin : sort_writebacks
    integer h;
    integer k;
    reg [MSHR_W-1:0] wait_idx;
    reg filled;
    reg fill_error;

    for (k = 0; k < 2; k = k + 1) begin
      wait_idx = wbp_wait[k*WAIT_W+:MSHR_W];
      filled = mshr_fill_valid && mshr_fill_idx == wait_idx;
      fill_error = filled && mshr_fill_error;
      for (h = 1; h <= FILL_HISTORY; h = h + 1) begin
        if (fill_hist_valid[h-1] && fill_hist_idx[(h-1)*MSHR_W+:MSHR_W] == wait_idx) begin
          filled = 1'b1;
          fill_error = fill_error | fill_hist_error[h-1];
        end
      end
      if (wbp_sent[k]) begin
        wbp_state_open[k] = PS_SENT;
        wbp_state_held[k] = PS_SENT;
      end else if (wbp_cause[k*`TKY_PARK_W+:`TKY_PARK_W] != `TKY_PARK_MISS || fill_error) begin
        wbp_state_open[k] = PS_DROPPED;
        wbp_state_held[k] = PS_DROPPED;
      end else begin
        wbp_state_open[k] = filled ? PS_ARMED : PS_FILL;
        wbp_state_held[k] = PS_FILL;
      end
    end
  end

  // Sort resolved entries into completions
  reg [1:0] resolve_done;

  always @* begin : sort_resolved
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      resolve_done[k] = pick_resolve_valid[k] && sent[pick_resolve_idx[k]] &&
          match[pick_resolve_idx[k]] && !stale_reg[pick_resolve_idx[k]] &&
          !ord_discard_vec[pick_resolve_idx[k]];
    end
  end

  // Find the entries that the flush of this cycle removes. They leave the launch state now,
  // because lq_freed shows them only in the next cycle, when the arbiter no longer drops their
  // offer.
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  reg [LQ_DEPTH-1:0] flushed;

  always @* begin : find_flushed
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      flushed[i] = s_flush_valid[tid_reg[i]] &&
          (rob_reg[i] - s_flush_rob[tid_reg[i]*`TKY_ROB_W+:`TKY_ROB_W] < ROB_HALF);
    end
  end

  // Compute the next state of every entry. Each step tests its index against the entry rather
  // than reading the entry through a mux, so the writeback inputs meet no mux before the state.
  always @* begin : next_state
    integer i;
    integer k;
    reg emptied;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      pstate_next[i] = pstate_reg[i];
      stale_next[i]  = stale_reg[i];
      unread_next[i] = unread_reg[i];
      mshr_next[i]   = mshr_reg[i];

      // Arm loads whose prediction arrives before their issue
      for (k = 0; k < 2; k = k + 1) begin
        if (lap_ld_valid[k] && lap_ld_launch[k] && lap_ld_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0] &&
            !lq_freed[i] && !issued[i] && !issuing[i] &&
            !crosses_word(
                lap_ld_va[k*`TKY_VA_W+:WORD_OFFSET_W], size_reg[i]
            ))
          pstate_next[i] = PS_ARMED;
      end

      // Start launches the arbiter took
      for (k = 0; k < 2; k = k + 1) begin
        if (lch_take[k] && offer_entry[k] == i[IDX_W-1:0]) begin
          pstate_next[i] = PS_FLIGHT;
          unread_next[i] = 1'b1;
        end
      end

      // Mark launches whose line changed before their address matched
      if (ord_discard_vec[i] && launched[i]) stale_next[i] = 1'b1;

      // End launches at their writeback, parking a miss on its MSHR until the fill
      for (k = 0; k < 2; k = k + 1) begin
        if (wbp_valid[k] && wbp_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0] &&
            pstate_reg[i] == PS_FLIGHT) begin
          pstate_next[i] = verify[i] ? wbp_state_held[k] : wbp_state_open[k];
          if (!wbp_sent[k]) begin
            stale_next[i] = 1'b0;
            mshr_next[i]  = wbp_wait[k*WAIT_W+:MSHR_W];
          end
        end
      end

      // Launch again on the fill, or drop the launch on an error
      if (pstate_reg[i] == PS_FILL && !verify[i] && mshr_fill_valid && mshr_reg[i] == mshr_fill_idx)
        pstate_next[i] = mshr_fill_error ? PS_DROPPED : PS_ARMED;

      // Withdraw launches without data on issue, hold the others for the compare
      for (k = 0; k < 2; k = k + 1) begin
        if (rec_valid[k] && rec_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          case (pstate_reg[i])
            PS_ARMED, PS_FILL, PS_DROPPED: pstate_next[i] = PS_NONE;
            PS_FLIGHT, PS_SENT: begin
              // A launch that ends in this cycle without data is not launched again
              if (pstate_next[i] == PS_ARMED) pstate_next[i] = PS_DROPPED;
            end
            default: ;
          endcase
        end
      end

      // Retire resolved entries
      for (k = 0; k < 2; k = k + 1) begin
        if (pick_resolve_valid[k] && pick_resolve_idx[k] == i[IDX_W-1:0]) begin
          stale_next[i]  = 1'b0;
          pstate_next[i] = PS_NONE;
          if (resolve_done[k]) unread_next[i] = 1'b0;
        end
      end

      // Count a launched load as read once its issued run reads data
      for (k = 0; k < 2; k = k + 1) begin
        if (wbx_valid[k] && wbx_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) unread_next[i] = 1'b0;
      end

      // Clear flushed and released entries and set up dispatched ones
      emptied = flushed[i] || lq_freed[i];
      for (k = 0; k < 2; k = k + 1) begin
        if (s_disp_ld_valid[k] && disp_ld_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) emptied = 1'b1;
      end
      if (emptied) begin
        pstate_next[i] = PS_NONE;
        stale_next[i]  = 1'b0;
        unread_next[i] = 1'b0;
      end
    end
  end

  // Update control state
  always @(posedge clk) begin : update_control
    integer i;

    if (!rst_n) begin
      stale_reg <= {LQ_DEPTH{1'b0}};
      unread_reg <= {LQ_DEPTH{1'b0}};
      armed <= {LQ_DEPTH{1'b0}};
      launched <= {LQ_DEPTH{1'b0}};
      settled <= {LQ_DEPTH{1'b0}};
      sent <= {LQ_DEPTH{1'b0}};
      pred_open_vec <= {LQ_DEPTH{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) pstate_reg[i] <= PS_NONE;
    end else begin
      stale_reg <= stale_next;
      unread_reg <= unread_next;
      armed <= armed_next;
      launched <= launched_next;
      settled <= settled_next;
      sent <= sent_next;
      pred_open_vec <= open_next;
      for (i = 0; i < LQ_DEPTH; i = i + 1) pstate_reg[i] <= pstate_next[i];
    end
  end

  // Keep entry fields without reset because the launch state guards them
  always @(posedge clk) begin : update_fields
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) mshr_reg[i] <= mshr_next[i];
    for (k = 0; k < 2; k = k + 1) begin
      if (s_disp_ld_valid[k]) begin
        tid_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= s_disp_ld_tid[k];
        rob_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
        size_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= s_disp_ld_size[k*`TKY_SIZE_W+:`TKY_SIZE_W];
        signed_reg[disp_ld_lq_idx[k*IDX_W+:IDX_W]] <= s_disp_ld_signed[k];
      end
    end
  end

  // Register the launch events
  always @(posedge clk) begin : report
    if (!rst_n) begin
      evt_launch_valid <= 2'b00;
      evt_launch_tid   <= {(2 * `TKY_TID_W) {1'b0}};
    end else begin
      evt_launch_valid <= lch_take;
      evt_launch_tid   <= lch_tid;
    end
  end

endmodule
