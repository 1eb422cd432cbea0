// Load queue entry state

`include "tky_lsu_defs.vh"

module tky_lq_entry #(
    parameter LQ_DEPTH = 64,
    parameter SQ_DEPTH = 48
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

    // Store queue events
    input wire [     SQ_DEPTH-1:0] sq_release,
    input wire                     sq_data_valid,
    input wire [`TKY_SQ_IDX_W-1:0] sq_data_idx,

    // Store waits
    input wire [LQ_DEPTH-1:0] blocked_vec,
    input wire [LQ_DEPTH-1:0] fenced_vec,

    // Issue check in E1
    output wire [2*`TKY_LQ_IDX_W-1:0] look_lq_idx,
    input  wire [                1:0] look_verify,

    // Issue record from the arbiter
    input wire [                1:0] rec_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] rec_lq_idx,
    input wire [                1:0] rec_park,
    input wire [  2*`TKY_PARK_W-1:0] rec_cause,

    // Replay offers, their candidates and the arbiter's takes
    input wire [     2*LQ_DEPTH-1:0] offer_onehot,
    input wire [                1:0] offer_hold,
    input wire [2*`TKY_LQ_IDX_W-1:0] cand_lq_idx,
    input wire [                1:0] rpl_take,

    // Offer fields
    output reg [ 2*`TKY_SIZE_W-1:0] rpl_size,
    output reg [               1:0] rpl_signed,
    output reg [2*`TKY_FAULT_W-1:0] rpl_prefault,

    // Writeback from E3
    input wire [                1:0] wb_valid,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_lq_idx,
    input wire [                1:0] wb_park,
    input wire [  2*`TKY_PARK_W-1:0] wb_cause,
    input wire [2*`TKY_LQ_IDX_W-1:0] wb_wait,

    // Wake events
    input wire                                       mshr_fill_valid,
    input wire [                `TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                                       mshr_fill_error,
    input wire                                       mshr_free_any,
    input wire [               `TKY_MAX_THREADS-1:0] mshr_credit_wake,
    input wire                                       walk_done_valid,
    input wire [                `TKY_WALK_IDX_W-1:0] walk_done_id,
    input wire [                 `TKY_TLB_FLT_W-1:0] walk_done_fault,
    input wire                                       walk_free,
    input wire [               `TKY_MAX_THREADS-1:0] csb_free_valid,
    input wire [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_free_idx,

    // Commit and flush
    input wire [                            1:0] s_ldcmt_valid,
    input wire [            2*`TKY_LQ_IDX_W-1:0] s_ldcmt_lq_idx,
    input wire [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input wire [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,

    // Predicted launches
    input wire [LQ_DEPTH-1:0] vf_done_vec,
    input wire [LQ_DEPTH-1:0] vf_rerun_vec,

    // Entries freed in the previous cycle
    output reg [LQ_DEPTH-1:0] lq_freed,

    // Fills of the two cycles before, newest first
    output wire [1:0] fill_hist_valid,
    output wire [2*`TKY_MSHR_IDX_W-1:0] fill_hist_idx,
    output wire [1:0] fill_hist_error,

    // Entry views
    output wire [           LQ_DEPTH-1:0] tid_vec,
    output reg  [LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    output reg  [           LQ_DEPTH-1:0] free_vec,
    output reg  [           LQ_DEPTH-1:0] ready_vec
);

  localparam IDX_W = `TKY_LQ_IDX_W;
  localparam WAIT_W = `TKY_LQ_IDX_W;
  localparam HISTORY = 3;
  localparam [`TKY_ROB_W-1:0] ROB_HALF = 1 << (`TKY_ROB_W - 1);

  // Entry states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_FREE = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT = 3'd1;
  localparam [STATE_W-1:0] ST_FLIGHT = 3'd2;
  localparam [STATE_W-1:0] ST_PARK = 3'd3;
  localparam [STATE_W-1:0] ST_READY = 3'd4;
  localparam [STATE_W-1:0] ST_DONE = 3'd5;
  localparam [STATE_W-1:0] ST_VERIFY = 3'd6;

  // Entry fields
  reg [                        STATE_W-1:0] state_reg          [0:LQ_DEPTH-1];
  reg [                        STATE_W-1:0] state_next         [0:LQ_DEPTH-1];
  reg [                       LQ_DEPTH-1:0] tid_reg;
  reg [                       LQ_DEPTH-1:0] tid_next;
  reg [                     `TKY_ROB_W-1:0] rob_reg            [0:LQ_DEPTH-1];
  reg [                     `TKY_ROB_W-1:0] rob_next           [0:LQ_DEPTH-1];
  reg [                    `TKY_SIZE_W-1:0] size_reg           [0:LQ_DEPTH-1];
  reg [                    `TKY_SIZE_W-1:0] size_next          [0:LQ_DEPTH-1];
  reg [                       LQ_DEPTH-1:0] signed_reg;
  reg [                       LQ_DEPTH-1:0] signed_next;
  reg [                    `TKY_PARK_W-1:0] cause_reg          [0:LQ_DEPTH-1];
  reg [                    `TKY_PARK_W-1:0] cause_next         [0:LQ_DEPTH-1];
  reg [                         WAIT_W-1:0] wait_reg           [0:LQ_DEPTH-1];
  reg [                         WAIT_W-1:0] wait_next          [0:LQ_DEPTH-1];
  reg [                   `TKY_FAULT_W-1:0] fault_reg          [0:LQ_DEPTH-1];
  reg [                   `TKY_FAULT_W-1:0] fault_next         [0:LQ_DEPTH-1];

  // Issue record stage
  reg [                                1:0] rec_valid_reg;
  reg [                2*`TKY_LQ_IDX_W-1:0] rec_lq_idx_reg;
  reg [                                1:0] rec_park_reg;
  reg [                  2*`TKY_PARK_W-1:0] rec_cause_reg;

  // Writeback stage
  reg [                                1:0] wb_valid_reg;
  reg [                2*`TKY_LQ_IDX_W-1:0] wb_lq_idx_reg;
  reg [                                1:0] wb_park_reg;
  reg [                  2*`TKY_PARK_W-1:0] wb_cause_reg;
  reg [                2*`TKY_LQ_IDX_W-1:0] wb_wait_reg;

  // Wake event history, oldest at the top index
  reg [                          HISTORY:1] fill_valid_hist;
  reg [                `TKY_MSHR_IDX_W-1:0] fill_idx_hist      [   1:HISTORY];
  reg [                                2:1] fill_error_hist;
  reg [                          HISTORY:1] free_any_hist;
  reg                                       walk_valid_last;
  reg [                `TKY_WALK_IDX_W-1:0] walk_id_last;
  reg [                 `TKY_TLB_FLT_W-1:0] walk_fault_last;
  reg [                          HISTORY:1] walk_free_hist;
  reg [                          HISTORY:1] sq_data_valid_hist;
  reg [                  `TKY_SQ_IDX_W-1:0] sq_data_idx_hist   [   1:HISTORY];
  reg [                       SQ_DEPTH-1:0] sq_release_hist    [   1:HISTORY];
  reg [               `TKY_MAX_THREADS-1:0] csb_valid_hist     [   1:HISTORY];
  reg [`TKY_MAX_THREADS*`TKY_CSB_IDX_W-1:0] csb_idx_hist       [   1:HISTORY];

  // Find flush, commit and take hits
  reg [                       LQ_DEPTH-1:0] kill_vec;
  reg [                       LQ_DEPTH-1:0] commit_vec;
  reg [                       LQ_DEPTH-1:0] taken_vec;
  reg [                       LQ_DEPTH-1:0] release_vec;
  reg [                     `TKY_ROB_W-1:0] flush_rob_entry;

  always @* begin : find_hits
    integer i;
    integer k;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      flush_rob_entry = s_flush_rob[tid_reg[i]*`TKY_ROB_W+:`TKY_ROB_W];
      kill_vec[i] = (state_reg[i] != ST_FREE) && s_flush_valid[tid_reg[i]] &&
          (rob_reg[i] - flush_rob_entry < ROB_HALF);
      commit_vec[i] = 1'b0;
      for (k = 0; k < 2; k = k + 1) begin
        if (s_ldcmt_valid[k] && s_ldcmt_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0])
          commit_vec[i] = 1'b1;
      end
      release_vec[i] = (state_reg[i] != ST_FREE) && (kill_vec[i] || commit_vec[i]);
      taken_vec[i] = (rpl_take[0] && offer_onehot[i]) || (rpl_take[1] && offer_onehot[LQ_DEPTH+i]);
    end
  end

  // Export the entry views
  assign tid_vec = tid_reg;

  always @* begin : export_views
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W] = rob_reg[i];
      free_vec[i] = state_reg[i] == ST_FREE;
    end
  end

  // Read the fields of both replay candidates. A candidate is ready, so its fields hold still.
  reg [ `TKY_SIZE_W-1:0] cand_size  [0:1];
  reg                    cand_signed[0:1];
  reg [`TKY_FAULT_W-1:0] cand_fault [0:1];

  always @* begin : read_candidates
    integer i;
    integer k;

    for (k = 0; k < 2; k = k + 1) begin
      cand_size[k]   = {`TKY_SIZE_W{1'b0}};
      cand_signed[k] = 1'b0;
      cand_fault[k]  = `TKY_FAULT_NONE;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        if (cand_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          cand_size[k]   = size_reg[i];
          cand_signed[k] = signed_reg[i];
          cand_fault[k]  = fault_reg[i];
        end
      end
    end
  end

  // Load the offer fields of each free slot the way the pick loads its index, the first free
  // slot from candidate 0
  always @(posedge clk) begin : load_offers
    integer k;
    reg source;
    reg [1:0] keep;

    keep = offer_hold & ~rpl_take;
    if (!rst_n) begin
      rpl_size <= {(2 * `TKY_SIZE_W) {1'b0}};
      rpl_signed <= 2'b00;
      rpl_prefault <= {(2 * `TKY_FAULT_W) {1'b0}};
    end else begin
      for (k = 0; k < 2; k = k + 1) begin
        source = k == 1 && !keep[0];
        if (!keep[k]) begin
          rpl_size[k*`TKY_SIZE_W+:`TKY_SIZE_W] <= cand_size[source];
          rpl_signed[k] <= cand_signed[source];
          rpl_prefault[k*`TKY_FAULT_W+:`TKY_FAULT_W] <= cand_fault[source];
        end
      end
    end
  end

  // Keep the MSHR credit wakes of the last cycles
  reg [`TKY_MAX_THREADS-1:0] credit_wake_hist[1:HISTORY];
  reg [`TKY_MAX_THREADS-1:0] credit_wake_recent;

  always @* begin : recent_credit_wakes
    integer h;

    credit_wake_recent = mshr_credit_wake;
    for (h = 1; h <= HISTORY; h = h + 1) begin
      credit_wake_recent = credit_wake_recent | credit_wake_hist[h];
    end
  end

  always @(posedge clk) begin : register_credit_wakes
    integer h;

    if (!rst_n) begin
      for (h = 1; h <= HISTORY; h = h + 1) credit_wake_hist[h] <= {`TKY_MAX_THREADS{1'b0}};
    end else begin
      credit_wake_hist[1] <= mshr_credit_wake;
      for (h = 2; h <= HISTORY; h = h + 1) credit_wake_hist[h] <= credit_wake_hist[h-1];
    end
  end

  // Match parked writebacks against recent events
  reg [             1:0] wb_wake;
  reg [`TKY_FAULT_W-1:0] wb_fault       [0:1];
  reg [ `TKY_PARK_W-1:0] park_cause;
  reg [      WAIT_W-1:0] park_wait;
  reg                    park_tid;
  reg [    SQ_DEPTH-1:0] release_recent;
  reg                    event_hit;

  always @* begin : match_parks
    integer i;
    integer k;
    integer h;

    release_recent = sq_release;
    for (h = 1; h <= HISTORY; h = h + 1) release_recent = release_recent | sq_release_hist[h];
    for (k = 0; k < 2; k = k + 1) begin
      park_cause = wb_cause_reg[k*`TKY_PARK_W+:`TKY_PARK_W];
      park_wait  = wb_wait_reg[k*WAIT_W+:WAIT_W];
      park_tid   = 1'b0;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        park_tid = park_tid | (tid_reg[i] & (wb_lq_idx_reg[k*IDX_W+:IDX_W] == i[IDX_W-1:0]));
      end
      wb_fault[k] = `TKY_FAULT_NONE;
      event_hit   = 1'b0;
      case (park_cause)
        `TKY_PARK_MISS: begin
          event_hit = mshr_fill_valid && park_wait[`TKY_MSHR_IDX_W-1:0] == mshr_fill_idx;
          if (event_hit && mshr_fill_error) wb_fault[k] = `TKY_FAULT_ACCESS;
          if (fill_valid_hist[1] && park_wait[`TKY_MSHR_IDX_W-1:0] == fill_idx_hist[1] &&
              fill_error_hist[1])
            wb_fault[k] = `TKY_FAULT_ACCESS;
          for (h = 1; h <= HISTORY; h = h + 1) begin
            if (fill_valid_hist[h] && park_wait[`TKY_MSHR_IDX_W-1:0] == fill_idx_hist[h])
              event_hit = 1'b1;
          end
        end
        `TKY_PARK_MSHR_FULL:
        event_hit = mshr_free_any || (|free_any_hist) || credit_wake_recent[park_tid];
        `TKY_PARK_TLB: begin
          // Take only answers from E3 on, when the slot already holds this load's walk
          event_hit = walk_done_valid && park_wait[`TKY_WALK_IDX_W-1:0] == walk_done_id;
          if (event_hit) wb_fault[k] = tlb_fault(walk_done_fault);
          if (walk_valid_last && park_wait[`TKY_WALK_IDX_W-1:0] == walk_id_last) begin
            if (wb_fault[k] == `TKY_FAULT_NONE) wb_fault[k] = tlb_fault(walk_fault_last);
            event_hit = 1'b1;
          end
        end
        `TKY_PARK_WALK_FULL: event_hit = walk_free || (|walk_free_hist);
        `TKY_PARK_FWD_DATA: begin
          event_hit = (sq_data_valid && park_wait == sq_data_idx) ||
              select_sq(release_recent, park_wait);
          for (h = 1; h <= HISTORY; h = h + 1) begin
            if (sq_data_valid_hist[h] && park_wait == sq_data_idx_hist[h]) event_hit = 1'b1;
          end
        end
        `TKY_PARK_PARTIAL, `TKY_PARK_ALIAS: event_hit = select_sq(release_recent, park_wait);
        `TKY_PARK_CSB: begin
          event_hit = csb_free_valid[park_tid] &&
              csb_free_idx[park_tid*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] ==
              park_wait[`TKY_CSB_IDX_W-1:0];
          for (h = 1; h <= HISTORY; h = h + 1) begin
            if (csb_valid_hist[h][park_tid] &&
                csb_idx_hist[h][park_tid*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] ==
                park_wait[`TKY_CSB_IDX_W-1:0])
              event_hit = 1'b1;
          end
        end
        `TKY_PARK_STORES, `TKY_PARK_FENCE: event_hit = 1'b0;
        default: event_hit = 1'b1;
      endcase
      wb_wake[k] = event_hit;
    end
  end

  // Map a walk fault onto a load fault
  function automatic [`TKY_FAULT_W-1:0] tlb_fault;
    input [`TKY_TLB_FLT_W-1:0] fault;
    begin
      case (fault)
        `TKY_TLB_FLT_PAGE: tlb_fault = `TKY_FAULT_PAGE;
        `TKY_TLB_FLT_ACCESS: tlb_fault = `TKY_FAULT_ACCESS;
        default: tlb_fault = `TKY_FAULT_NONE;
      endcase
    end
  endfunction

  // Select one store-queue bit by index
  function automatic select_sq;
    input [SQ_DEPTH-1:0] vector;
    input [WAIT_W-1:0] index;
    integer n;
    begin
      select_sq = 1'b0;
      for (n = 0; n < SQ_DEPTH; n = n + 1) begin
        select_sq = select_sq | (vector[n] & (index == n[WAIT_W-1:0]));
      end
    end
  endfunction

  // Compute the next state of every entry
  reg                    wake_now;
  reg [`TKY_FAULT_W-1:0] wake_fault;

  always @* begin : next_state
    integer i;
    integer k;

    tid_next = tid_reg;
    signed_next = signed_reg;
    for (i = 0; i < LQ_DEPTH; i = i + 1) begin
      state_next[i] = state_reg[i];
      rob_next[i]   = rob_reg[i];
      size_next[i]  = size_reg[i];
      cause_next[i] = cause_reg[i];
      wait_next[i]  = wait_reg[i];
      fault_next[i] = fault_reg[i];

      // Wake a parked entry on its event
      wake_fault    = `TKY_FAULT_NONE;
      case (cause_reg[i])
        `TKY_PARK_MISS: begin
          wake_now = mshr_fill_valid && wait_reg[i][`TKY_MSHR_IDX_W-1:0] == mshr_fill_idx;
          if (mshr_fill_error) wake_fault = `TKY_FAULT_ACCESS;
        end
        `TKY_PARK_MSHR_FULL: wake_now = mshr_free_any || mshr_credit_wake[tid_reg[i]];
        `TKY_PARK_TLB: begin
          wake_now   = walk_done_valid && wait_reg[i][`TKY_WALK_IDX_W-1:0] == walk_done_id;
          wake_fault = tlb_fault(walk_done_fault);
        end
        `TKY_PARK_WALK_FULL: wake_now = walk_free;
        `TKY_PARK_FWD_DATA:
        wake_now = (sq_data_valid && wait_reg[i] == sq_data_idx) ||
            select_sq(sq_release, wait_reg[i]);
        `TKY_PARK_PARTIAL, `TKY_PARK_ALIAS: wake_now = select_sq(sq_release, wait_reg[i]);
        `TKY_PARK_CSB:
        wake_now = csb_free_valid[tid_reg[i]] &&
            csb_free_idx[tid_reg[i]*`TKY_CSB_IDX_W+:`TKY_CSB_IDX_W] ==
            wait_reg[i][`TKY_CSB_IDX_W-1:0];
        `TKY_PARK_STORES, `TKY_PARK_FENCE: wake_now = !blocked_vec[i];
        default: wake_now = 1'b1;
      endcase
      if (state_reg[i] == ST_PARK && wake_now) begin
        state_next[i] = ST_READY;
        fault_next[i] = wake_fault;
      end

      // Hand a ready entry to a pipe
      if (state_reg[i] == ST_READY && taken_vec[i]) state_next[i] = ST_FLIGHT;

      // Record an issued load in E1, parking it behind its launch or its older stores
      for (k = 0; k < 2; k = k + 1) begin
        if (state_reg[i] == ST_WAIT && rec_valid_reg[k] &&
            rec_lq_idx_reg[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          wait_next[i] = {WAIT_W{1'b0}};
          if (look_verify[k]) begin
            cause_next[i] = `TKY_PARK_VERIFY;
            state_next[i] = ST_VERIFY;
          end else if (blocked_vec[i]) begin
            cause_next[i] = fenced_vec[i] ? `TKY_PARK_FENCE : `TKY_PARK_STORES;
            state_next[i] = ST_PARK;
          end else if (rec_park_reg[k]) begin
            cause_next[i] = rec_cause_reg[k*`TKY_PARK_W+:`TKY_PARK_W];
            state_next[i] = ST_READY;
          end else begin
            state_next[i] = ST_FLIGHT;
          end
        end
      end

      // Apply a registered writeback
      for (k = 0; k < 2; k = k + 1) begin
        if (state_reg[i] == ST_FLIGHT && wb_valid_reg[k] &&
            wb_lq_idx_reg[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          if (wb_park_reg[k]) begin
            cause_next[i] = wb_cause_reg[k*`TKY_PARK_W+:`TKY_PARK_W];
            wait_next[i]  = wb_wait_reg[k*WAIT_W+:WAIT_W];
            fault_next[i] = wb_fault[k];
            state_next[i] = wb_wake[k] ? ST_READY : ST_PARK;
          end else begin
            state_next[i] = ST_DONE;
          end
        end
      end

      // Finish a load whose predicted launch was verified, or run it again
      if (state_reg[i] == ST_VERIFY && vf_done_vec[i]) state_next[i] = ST_DONE;
      if (state_reg[i] == ST_VERIFY && vf_rerun_vec[i]) state_next[i] = ST_READY;

      // Allocate on dispatch
      for (k = 0; k < 2; k = k + 1) begin
        if (state_reg[i] == ST_FREE && s_disp_ld_valid[k] &&
            disp_ld_lq_idx[k*IDX_W+:IDX_W] == i[IDX_W-1:0]) begin
          state_next[i] = ST_WAIT;
          tid_next[i] = s_disp_ld_tid[k];
          rob_next[i] = s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W];
          size_next[i] = s_disp_ld_size[k*`TKY_SIZE_W+:`TKY_SIZE_W];
          signed_next[i] = s_disp_ld_signed[k];
          cause_next[i] = `TKY_PARK_NONE;
          wait_next[i] = {WAIT_W{1'b0}};
          fault_next[i] = `TKY_FAULT_NONE;
        end
      end

      // Free on commit or flush
      if (release_vec[i]) state_next[i] = ST_FREE;
    end
  end

  // Keep a ready flag per entry beside the state, so the replay pick reads flops
  reg [LQ_DEPTH-1:0] ready_next;

  always @* begin : decode_ready
    integer i;

    for (i = 0; i < LQ_DEPTH; i = i + 1) ready_next[i] = state_next[i] == ST_READY;
  end

  // Update entries
  always @(posedge clk) begin : update_entries
    integer i;

    if (!rst_n) begin
      tid_reg <= {LQ_DEPTH{1'b0}};
      signed_reg <= {LQ_DEPTH{1'b0}};
      ready_vec <= {LQ_DEPTH{1'b0}};
      lq_freed <= {LQ_DEPTH{1'b0}};
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        state_reg[i] <= ST_FREE;
        rob_reg[i]   <= {`TKY_ROB_W{1'b0}};
        size_reg[i]  <= {`TKY_SIZE_W{1'b0}};
        cause_reg[i] <= `TKY_PARK_NONE;
        wait_reg[i]  <= {WAIT_W{1'b0}};
        fault_reg[i] <= `TKY_FAULT_NONE;
      end
    end else begin
      tid_reg <= tid_next;
      signed_reg <= signed_next;
      ready_vec <= ready_next;
      lq_freed <= release_vec;
      for (i = 0; i < LQ_DEPTH; i = i + 1) begin
        state_reg[i] <= state_next[i];
        rob_reg[i]   <= rob_next[i];
        size_reg[i]  <= size_next[i];
        cause_reg[i] <= cause_next[i];
        wait_reg[i]  <= wait_next[i];
        fault_reg[i] <= fault_next[i];
      end
    end
  end

  // Register writebacks and wake events
  always @(posedge clk) begin : register_events
    integer h;

    if (!rst_n) begin
      wb_valid_reg <= 2'b00;
      wb_lq_idx_reg <= {(2 * IDX_W) {1'b0}};
      wb_park_reg <= 2'b00;
      wb_cause_reg <= {(2 * `TKY_PARK_W) {1'b0}};
      wb_wait_reg <= {(2 * WAIT_W) {1'b0}};
      fill_valid_hist <= {HISTORY{1'b0}};
      fill_error_hist <= 2'b00;
      free_any_hist <= {HISTORY{1'b0}};
      walk_valid_last <= 1'b0;
      walk_id_last <= {`TKY_WALK_IDX_W{1'b0}};
      walk_fault_last <= `TKY_TLB_FLT_NONE;
      walk_free_hist <= {HISTORY{1'b0}};
      sq_data_valid_hist <= {HISTORY{1'b0}};
      for (h = 1; h <= HISTORY; h = h + 1) begin
        fill_idx_hist[h] <= {`TKY_MSHR_IDX_W{1'b0}};
        sq_data_idx_hist[h] <= {`TKY_SQ_IDX_W{1'b0}};
        sq_release_hist[h] <= {SQ_DEPTH{1'b0}};
        csb_valid_hist[h] <= {`TKY_MAX_THREADS{1'b0}};
        csb_idx_hist[h] <= {(`TKY_MAX_THREADS * `TKY_CSB_IDX_W) {1'b0}};
      end
    end else begin
      wb_valid_reg <= wb_valid;
      wb_lq_idx_reg <= wb_lq_idx;
      wb_park_reg <= wb_park;
      wb_cause_reg <= wb_cause;
      wb_wait_reg <= wb_wait;
      fill_valid_hist <= {fill_valid_hist[HISTORY-1:1], mshr_fill_valid};
      fill_error_hist <= {fill_error_hist[1], mshr_fill_error};
      free_any_hist <= {free_any_hist[HISTORY-1:1], mshr_free_any};
      walk_valid_last <= walk_done_valid;
      walk_id_last <= walk_done_id;
      walk_fault_last <= walk_done_fault;
      walk_free_hist <= {walk_free_hist[HISTORY-1:1], walk_free};
      sq_data_valid_hist <= {sq_data_valid_hist[HISTORY-1:1], sq_data_valid};
      fill_idx_hist[1] <= mshr_fill_idx;
      sq_data_idx_hist[1] <= sq_data_idx;
      sq_release_hist[1] <= sq_release;
      csb_valid_hist[1] <= csb_free_valid;
      csb_idx_hist[1] <= csb_free_idx;
      for (h = 2; h <= HISTORY; h = h + 1) begin
        fill_idx_hist[h] <= fill_idx_hist[h-1];
        sq_data_idx_hist[h] <= sq_data_idx_hist[h-1];
        sq_release_hist[h] <= sq_release_hist[h-1];
        csb_valid_hist[h] <= csb_valid_hist[h-1];
        csb_idx_hist[h] <= csb_idx_hist[h-1];
      end
    end
  end

  // Share the fill history with the predicted launches
  assign fill_hist_valid = fill_valid_hist[2:1];
  assign fill_hist_idx   = {fill_idx_hist[2], fill_idx_hist[1]};
  assign fill_hist_error = fill_error_hist;

  // Register the issue record for the check in E1
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg  <= 2'b00;
      rec_lq_idx_reg <= {(2 * IDX_W) {1'b0}};
      rec_park_reg   <= 2'b00;
      rec_cause_reg  <= {(2 * `TKY_PARK_W) {1'b0}};
    end else begin
      rec_valid_reg  <= rec_valid;
      rec_lq_idx_reg <= rec_lq_idx;
      rec_park_reg   <= rec_park;
      rec_cause_reg  <= rec_cause;
    end
  end

  assign look_lq_idx = rec_lq_idx_reg;

endmodule
