// Atomic unit checker

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_amo_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        lock_valid,
    input wire                        lock_amo,
    input wire [      `TKY_TID_W-1:0] lock_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] lock_line,
    input wire                        snoop_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] snoop_line,
    input wire                        atom_take,
    input wire [    `TKY_APASS_W-1:0] atom_pass,
    input wire [`TKY_LINE_ADDR_W-1:0] atom_line,
    input wire                        c2_valid,
    input wire [      `TKY_TID_W-1:0] c2_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] c2_line,
    input wire [      `TKY_TID_W-1:0] pipe_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] pipe_line,
    input wire                        lock_set,
    input wire                        c3_valid,
    input wire [      `TKY_TID_W-1:0] c3_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] c3_line,
    input wire                        c3_lock,
    input wire                        c3_write,
    input wire                        c3_sc,
    input wire [`TKY_MAX_THREADS-1:0] resv_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] resv_line0,
    input wire [`TKY_LINE_ADDR_W-1:0] resv_line1,
    input wire                        ldord_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] ldord_line,
    input wire                        dwrite_valid,
    input wire [      `TKY_TID_W-1:0] dwrite_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] dwrite_line,
    input wire                        xwr_valid,
    input wire [      `TKY_TID_W-1:0] xwr_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] xwr_line,
    input wire                        m_amo_valid,
    input wire [`TKY_MAX_THREADS-1:0] accept,
    input wire [`TKY_LINE_ADDR_W-1:0] amo_line0,
    input wire [`TKY_LINE_ADDR_W-1:0] amo_line1,
    input wire                        c3_again,
    input wire                        c3_snooped,
    input wire                        c3_miss
);

  // Check only after a reset, because flops start random
  reg  reset_seen;
  wire checks_on = rst_n & reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Count each atomic's late write passes, unless its line was taken from it
  localparam [1:0] AGAIN_MAX = 2'd2;
  reg [1:0] again_count[0:`TKY_MAX_THREADS-1];
  reg       line_lost  [0:`TKY_MAX_THREADS-1];

  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_again
      wire [`TKY_LINE_ADDR_W-1:0] own_line = (thread == 0) ? amo_line0 : amo_line1;
      wire c3_own = c3_valid && (c3_tid == thread);

      always @(posedge clk) begin
        if (!rst_n || accept[thread]) begin
          again_count[thread] <= 2'd0;
          line_lost[thread]   <= 1'b0;
        end else begin
          if (c3_own && c3_again && (again_count[thread] != 2'd3)) begin
            again_count[thread] <= again_count[thread] + 2'd1;
          end
          if ((ldord_valid && (ldord_line == own_line)) || (c3_own && (c3_snooped || c3_miss))) begin
            line_lost[thread] <= 1'b1;
          end
        end
      end

      // Read an AMO's line at most three times while it keeps the line
      a_amo_retry_bound :
      assert property (@(posedge clk) disable iff (!checks_on)
          c3_own && c3_again && !line_lost[thread] |-> again_count[thread] < AGAIN_MAX)
      else $error("AMO of thread %0d sent back a third time behind fills and snoops", thread);
    end
  endgenerate

  // Count the cycles a snoop has waited on the lock, across any new lock of its line
  reg [7:0] held_count;
  wire snoop_held = snoop_valid & lock_valid & (lock_line == snoop_line);

  always @(posedge clk) begin
    if (!rst_n || !snoop_held) begin
      held_count <= 8'd0;
    end else if (held_count != 8'hff) begin
      held_count <= held_count + 8'd1;
    end
  end

  // A snoop waits no longer than the lock that holds it
  a_snoop_bound_amo :
  assert property (@(posedge clk) disable iff (!checks_on)
      snoop_held && lock_amo |-> held_count <= {2'b00, `TKY_LOCK_AMO_LAST});
  a_snoop_bound_lr :
  assert property (@(posedge clk) disable iff (!checks_on)
      snoop_held |-> held_count <= {2'b00, `TKY_LOCK_LR_LAST});

  // No lock is taken on a line whose snoop waits
  a_no_renewal :
  assert property (@(posedge clk) disable iff (!checks_on)
      lock_set |-> !(snoop_valid && (snoop_line == c3_line)));

  // No acquire is offered behind a snoop to its line that waited in the cycle before
  a_acquire_held :
  assert property (@(posedge clk) disable iff (!checks_on)
      atom_take && (atom_pass == `TKY_APASS_ACQUIRE) |->
          !($past(snoop_valid) && ($past(snoop_line) == atom_line)));

  // The atomic in the pipe is the op in C2
  a_c2_thread :
  assert property (@(posedge clk) disable iff (!checks_on)
      c2_valid |-> (c2_tid == pipe_tid) && (c2_line == pipe_line));

  // One result per C3 pass at most, and only one lock at a time
  a_c3_result :
  assert property (@(posedge clk) disable iff (!checks_on) $onehot0({c3_lock, c3_write}));
  a_lock_owner :
  assert property (@(posedge clk) disable iff (!checks_on)
      c3_valid && c3_lock && lock_valid |-> lock_tid == c3_tid);

  // Reservations end on a snoop or eviction of the line, the other thread's write, and the SC
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_resv
      wire [`TKY_LINE_ADDR_W-1:0] line = (thread == 0) ? resv_line0 : resv_line1;

      a_resv_lost :
      assert property (@(posedge clk) disable iff (!checks_on)
          resv_valid[thread] && ldord_valid && (ldord_line == line) |=> !resv_valid[thread]);
      a_resv_drain :
      assert property (@(posedge clk) disable iff (!checks_on)
          resv_valid[thread] && dwrite_valid && (dwrite_tid != thread) && (dwrite_line == line)
          |=> !resv_valid[thread]);
      a_resv_atomic :
      assert property (@(posedge clk) disable iff (!checks_on)
          resv_valid[thread] && xwr_valid && (xwr_tid != thread) && (xwr_line == line)
          |=> !resv_valid[thread]);
      a_resv_sc :
      assert property (@(posedge clk) disable iff (!checks_on)
          c3_valid && c3_sc && (c3_tid == thread) |=> !resv_valid[thread]);
    end
  endgenerate

  // Reach a held snoop and an SC that completes while one waits
  c_snoop_held :
  cover property (@(posedge clk) disable iff (!checks_on) snoop_held && (held_count == 8'd20));
  c_sc_past_snoop :
  cover property (@(posedge clk) disable iff (!checks_on) snoop_held && c3_valid && c3_sc && c3_write);

endmodule

bind tky_amo tky_amo_sva u_tky_amo_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .lock_valid  (lock_valid_reg),
    .lock_amo    (lock_amo_reg),
    .lock_tid    (lock_tid_reg),
    .lock_line   (lock_line_reg),
    .snoop_valid (snoop_valid),
    .snoop_line  (snoop_line),
    .atom_take   (atom_take),
    .atom_pass   (atom_pass),
    .atom_line   (atom_line),
    .c2_valid    (c2_valid),
    .c2_tid      (c2_tid),
    .c2_line     (c2_line),
    .pipe_tid    (pipe_tid),
    .pipe_line   (pipe_line),
    .lock_set    (lock_set),
    .c3_valid    (c3_valid),
    .c3_tid      (c3_tid),
    .c3_line     (c3_line),
    .c3_lock     (c3_lock),
    .c3_write    (c3_write),
    .c3_sc       (c3_sc),
    .resv_valid  (reservation_valid_reg),
    .resv_line0  (reservation_line_reg[0]),
    .resv_line1  (reservation_line_reg[`TKY_MAX_THREADS-1]),
    .ldord_valid (ldord_valid),
    .ldord_line  (ldord_line),
    .dwrite_valid(dwrite_valid),
    .dwrite_tid  (dwrite_tid),
    .dwrite_line (dwrite_line),
    .xwr_valid   (xwr_valid),
    .xwr_tid     (xwr_tid),
    .xwr_line    (xwr_line),
    .m_amo_valid (m_amo_valid),
    .accept      (s_amo_valid & s_amo_ready),
    .amo_line0   (pa_reg[0][`TKY_PA_W-1:OFF_W]),
    .amo_line1   (pa_reg[`TKY_MAX_THREADS-1][`TKY_PA_W-1:OFF_W]),
    .c3_again    (c3_again),
    .c3_snooped  (c3_snooped),
    .c3_miss     (c3_miss)
);
