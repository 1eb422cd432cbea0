// Cache control pipe arbiter

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_l1_ctrl_arb #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Candidates
    input wire                                   fill_valid,
    input wire [                 `TKY_SET_W-1:0] fill_set,
    input wire                                   snoop_valid,
    input wire [                 `TKY_SET_W-1:0] snoop_set,
    input wire                                   snoop_locked,
    input wire                                   srsp_empty,
    input wire                                   atom_valid,
    input wire [                 `TKY_SET_W-1:0] atom_set,
    input wire                                   atom_held,
    input wire                                   atom_urgent,
    input wire                                   evict_valid,
    input wire [                 `TKY_SET_W-1:0] evict_set,
    input wire                                   evict_dirty,
    input wire [                            2:0] wbb_free_count,
    input wire [           `TKY_MAX_THREADS-1:0] drain_valid,
    input wire [`TKY_MAX_THREADS*`TKY_SET_W-1:0] drain_set,
    input wire [           `TKY_MAX_THREADS-1:0] drain_block,
    input wire [           `TKY_MAX_THREADS-1:0] drain_held,
    input wire [           `TKY_MAX_THREADS-1:0] drain_locked,

    // Ops in C1, C2 and C3
    input wire [             2:0] stage_valid,
    input wire [             2:0] stage_drain,
    input wire [             2:0] stage_snoop,
    input wire [             2:0] stage_evict,
    input wire [3*`TKY_SET_W-1:0] stage_set,

    // Grant
    output wire                        fill_take,
    output wire                        snoop_take,
    output wire                        evict_take,
    output wire [`TKY_MAX_THREADS-1:0] drain_take,
    output wire                        atom_take,
    output wire                        grant_valid,
    output reg  [      `TKY_COP_W-1:0] grant_op,
    output wire [      `TKY_TID_W-1:0] grant_tid
);

  reg                            rr_reg;
  reg  [`TKY_DRAIN_STARVE_W-1:0] starve_reg;
  reg  [`TKY_DRAIN_STREAK_W-1:0] streak_reg;
  wire                           streak_full;

  reg                            fill_busy;
  reg                            snoop_busy;
  reg                            evict_busy;
  reg                            atom_busy;
  reg                            drain_first_reg;
  reg  [   `TKY_MAX_THREADS-1:0] drain_busy;
  reg  [   `TKY_MAX_THREADS-1:0] drain_yield;
  reg  [   `TKY_MAX_THREADS-1:0] drain_yield_fill;
  reg  [   `TKY_MAX_THREADS-1:0] drain_yield_atom;
  reg  [   `TKY_MAX_THREADS-1:0] drain_hot;
  reg                            snoop_inflight;
  reg  [                    2:0] evicts_inflight;

  wire                           fill_ok;
  wire                           snoop_ok;
  wire                           evict_ok;
  wire                           atom_ok;
  wire                           atom_first;
  wire                           atom_hold_set;
  wire                           pick_atom;
  wire [   `TKY_MAX_THREADS-1:0] drain_ok;
  wire [   `TKY_MAX_THREADS-1:0] drain_live;
  wire [   `TKY_MAX_THREADS-1:0] drain_priority;
  wire [   `TKY_MAX_THREADS-1:0] drain_priority_ok;
  wire [   `TKY_MAX_THREADS-1:0] drain_pick_set;
  wire                           drain_any;
  wire                           drain_priority_any;
  wire                           drain_waiting;
  wire                           starved;
  wire                           pick_fill;
  wire                           pick_drain;
  wire                           pick_snoop;
  wire                           pick_evict;
  wire                           drain_tid;

  // Compare candidate sets with the ops ahead
  always @(*) begin : set_compare
    integer k;
    integer t;
    fill_busy       = 1'b0;
    snoop_busy      = 1'b0;
    evict_busy      = 1'b0;
    atom_busy       = 1'b0;
    drain_busy      = {`TKY_MAX_THREADS{1'b0}};
    drain_hot       = {`TKY_MAX_THREADS{1'b0}};
    snoop_inflight  = 1'b0;
    evicts_inflight = 3'd0;
    for (k = 0; k < 3; k = k + 1) begin
      if (stage_valid[k]) begin
        if (stage_set[k*`TKY_SET_W+:`TKY_SET_W] == fill_set) begin
          fill_busy = 1'b1;
        end
        if (stage_set[k*`TKY_SET_W+:`TKY_SET_W] == snoop_set) begin
          snoop_busy = 1'b1;
        end
        if (stage_set[k*`TKY_SET_W+:`TKY_SET_W] == evict_set) begin
          evict_busy = 1'b1;
        end
        if (stage_set[k*`TKY_SET_W+:`TKY_SET_W] == atom_set) begin
          atom_busy = 1'b1;
        end
        for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
          if (stage_set[k*`TKY_SET_W+:`TKY_SET_W] == drain_set[t*`TKY_SET_W+:`TKY_SET_W]) begin
            if (~stage_drain[k] | streak_full) begin
              drain_busy[t] = 1'b1;
            end
            if (stage_drain[k]) begin
              drain_hot[t] = 1'b1;
            end
          end
        end
        if (stage_snoop[k]) begin
          snoop_inflight = 1'b1;
        end
        if (stage_evict[k]) begin
          evicts_inflight = evicts_inflight + 3'd1;
        end
      end
    end
  end

  // Hold drains off a set that a fill, snoop or eviction waits for
  always @(*) begin : drain_hold
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      drain_yield_fill[t] = fill_valid & (fill_set == drain_set[t*`TKY_SET_W+:`TKY_SET_W]);
      drain_yield_atom[t] = atom_hold_set & (atom_set == drain_set[t*`TKY_SET_W+:`TKY_SET_W]);
      drain_yield[t] = (snoop_valid & ~snoop_locked &
                        (snoop_set == drain_set[t*`TKY_SET_W+:`TKY_SET_W])) |
                       (evict_valid & (evict_set == drain_set[t*`TKY_SET_W+:`TKY_SET_W])) |
                       (atom_valid & (atom_set == drain_set[t*`TKY_SET_W+:`TKY_SET_W]));
    end
  end

  // Keep snoops, evictions and drains off the set of an atomic that had to read again. Only fills
  // already requested for that set can then hold it off, which bounds its retries.
  assign atom_hold_set = atom_valid & atom_urgent;

  assign fill_ok = fill_valid & ~fill_busy;
  assign snoop_ok = snoop_valid & ~snoop_locked & ~snoop_busy & srsp_empty & ~snoop_inflight &
                    ~(atom_hold_set & (snoop_set == atom_set));
  assign atom_ok = atom_valid & ~atom_busy;
  assign evict_ok = evict_valid & ~evict_busy & (~evict_dirty | (wbb_free_count > evicts_inflight)) &
                    ~(atom_hold_set & (evict_set == atom_set));

  // Ignore the absent thread of a one-thread build
  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_drain
      assign drain_live[thread] = (thread < THREADS);
    end
  endgenerate

  // Let a starved drain, or one to a line whose grant ack is held, pass a waiting snoop or
  // eviction. The held line would otherwise reach the L2 unused once the hold runs out. A
  // waiting fill is never passed, because the response channel may stall only a few cycles.
  assign starved = (starve_reg == `TKY_DRAIN_STARVE_MAX);
  assign drain_priority = drain_held | {`TKY_MAX_THREADS{starved}};
  assign drain_ok = drain_live & drain_valid & ~drain_block & ~drain_busy & ~drain_yield_fill &
                    ~drain_locked & (~drain_yield | drain_priority) & ~drain_yield_atom;
  assign drain_priority_ok = drain_ok & drain_priority;
  assign drain_any = |drain_ok;
  assign drain_priority_any = |drain_priority_ok;

  // Fill first, then an atomic that had to read again, then a priority drain or an atomic whose
  // ownership fill has landed, in the order their fills landed, then snoop, atomic, eviction and
  // drain. The grant ack of each held line waits for its user, so neither may pass the other
  // indefinitely.
  assign atom_first = atom_ok & (atom_urgent | (atom_held & ~(drain_priority_any & drain_first_reg)));
  assign pick_fill = fill_ok;
  assign pick_drain = ~pick_fill & ~atom_first &
                      (drain_priority_any | (drain_any & ~(snoop_ok | atom_ok | evict_ok)));
  assign pick_atom = ~pick_fill & ~pick_drain & (atom_first | (~snoop_ok & atom_ok));
  assign pick_snoop = ~pick_fill & ~pick_drain & ~pick_atom & snoop_ok;
  assign pick_evict = ~pick_fill & ~pick_drain & ~pick_atom & ~pick_snoop & evict_ok;

  // Alternate threads among the drains of the highest class
  assign drain_pick_set = drain_priority_any ? drain_priority_ok : drain_ok;
  assign drain_tid = drain_pick_set[rr_reg] ? rr_reg : ~rr_reg;

  assign fill_take = pick_fill;
  assign snoop_take = pick_snoop;
  assign evict_take = pick_evict;
  assign atom_take = pick_atom;
  assign drain_take = pick_drain ? ({{(`TKY_MAX_THREADS - 1) {1'b0}}, 1'b1} << drain_tid) :
                                   {`TKY_MAX_THREADS{1'b0}};
  assign grant_valid = pick_fill | pick_drain | pick_snoop | pick_evict | pick_atom;
  assign grant_tid = drain_tid;

  always @(*) begin
    if (pick_fill) begin
      grant_op = `TKY_COP_FILL;
    end else if (pick_drain) begin
      grant_op = `TKY_COP_DRAIN;
    end else if (pick_snoop) begin
      grant_op = `TKY_COP_SNOOP;
    end else if (pick_atom) begin
      grant_op = `TKY_COP_ATOMIC;
    end else if (pick_evict) begin
      grant_op = `TKY_COP_EVICT;
    end else begin
      grant_op = `TKY_COP_NONE;
    end
  end

  // Let a long run of drains to one set pause until that set has left C3, because the load
  // pipes cannot read a set in or just before its write cycle
  assign streak_full = (streak_reg == `TKY_DRAIN_STREAK_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      streak_reg <= {`TKY_DRAIN_STREAK_W{1'b0}};
    end else if (pick_drain) begin
      streak_reg <= drain_hot[drain_tid] ? (streak_reg + 1'b1) : {`TKY_DRAIN_STREAK_W{1'b0}};
    end
  end

  // Remember whether the priority drains were waiting before the atomic was held
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_first_reg <= 1'b0;
    end else if (~drain_priority_any) begin
      drain_first_reg <= 1'b0;
    end else if (~(atom_valid & atom_held)) begin
      drain_first_reg <= 1'b1;
    end
  end

  // Count every cycle an offered drain is not taken, whatever held it back
  assign drain_waiting = |(drain_live & drain_valid);

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg     <= 1'b0;
      starve_reg <= {`TKY_DRAIN_STARVE_W{1'b0}};
    end else begin
      if (pick_drain) begin
        rr_reg     <= ~drain_tid;
        starve_reg <= {`TKY_DRAIN_STARVE_W{1'b0}};
      end else if (drain_waiting & ~starved) begin
        starve_reg <= starve_reg + 1'b1;
      end
    end
  end

endmodule
