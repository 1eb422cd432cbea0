// Atomics, reservations and line lock

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_amo #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Requests from the store queue, one per thread
    input  wire [           `TKY_MAX_THREADS-1:0] s_amo_valid,
    output wire [           `TKY_MAX_THREADS-1:0] s_amo_ready,
    input  wire [`TKY_MAX_THREADS*`TKY_SOP_W-1:0] s_amo_op,
    input  wire [`TKY_MAX_THREADS*`TKY_AMO_W-1:0] s_amo_func,
    input  wire [           `TKY_MAX_THREADS-1:0] s_amo_dword,
    input  wire [ `TKY_MAX_THREADS*`TKY_PA_W-1:0] s_amo_pa,
    input  wire [ `TKY_MAX_THREADS*`TKY_XLEN-1:0] s_amo_data,

    // Completion
    output reg                  m_amo_valid,
    output reg [`TKY_TID_W-1:0] m_amo_tid,
    output reg                  m_amo_error,
    output reg [ `TKY_XLEN-1:0] m_amo_data,

    // Offer to the control pipe
    output wire                        atom_valid,
    output wire [      `TKY_TID_W-1:0] atom_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] atom_line,
    output wire [    `TKY_APASS_W-1:0] atom_pass,
    output wire                        atom_held,
    output wire                        atom_urgent,
    input  wire                        atom_take,

    // Snoop waiting at the L2 interface
    input wire                        snoop_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] snoop_line,

    // C2 decision
    input  wire                        c2_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `TKY_TID_W-1:0] c2_tid,
    input  wire [`TKY_LINE_ADDR_W-1:0] c2_line,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        c2_owned,
    output wire                        c2_write,
    output wire                        c2_miss,
    output wire [  `TKY_LINE_BITS-1:0] c2_wdata,
    output wire [ `TKY_LINE_BYTES-1:0] c2_wmask,

    // C3 result
    input wire                        c3_valid,
    input wire [      `TKY_TID_W-1:0] c3_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] c3_line,
    input wire [      `TKY_WAY_W-1:0] c3_way,
    input wire                        c3_lock,
    input wire                        c3_write,
    input wire                        c3_miss,
    input wire [  `TKY_LINE_BITS-1:0] c3_bank_line,
    input wire [ `TKY_MISS_RSP_W-1:0] c3_miss_kind,
    input wire [ `TKY_MSHR_IDX_W-1:0] c3_miss_idx,

    // Fill broadcast
    input wire                       mshr_fill_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                       mshr_fill_error,
    input wire                       mshr_free_any,

    // Reservation kill events
    input wire                        ldord_valid,
    input wire [`TKY_LINE_ADDR_W-1:0] ldord_line,
    input wire                        dwrite_valid,
    input wire [      `TKY_TID_W-1:0] dwrite_tid,
    input wire [`TKY_LINE_ADDR_W-1:0] dwrite_line,

    // Lock published to the control pipe
    output wire                        lock_valid,
    output wire [      `TKY_TID_W-1:0] lock_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] lock_line,
    input  wire [      `TKY_SET_W-1:0] lock_way_set,
    output wire [       `TKY_WAYS-1:0] lock_ways,

    // Atomic writes for the ordering search, and events
    output wire                        xwr_valid,
    output wire [      `TKY_TID_W-1:0] xwr_tid,
    output wire [`TKY_LINE_ADDR_W-1:0] xwr_line,
    output wire [`TKY_MAX_THREADS-1:0] evt_amo,
    output wire [`TKY_MAX_THREADS-1:0] evt_sc_fail
);

  localparam T = `TKY_MAX_THREADS;
  localparam OFF_W = `TKY_PA_W - `TKY_LINE_ADDR_W;
  localparam HALF = `TKY_XLEN / 2;
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_READY = 2'd1;
  localparam [ST_W-1:0] ST_PIPE = 2'd2;
  localparam [ST_W-1:0] ST_WAIT = 2'd3;

  // Atomic of each thread
  reg  [            ST_W-1:0] state_reg             [0:T-1];
  reg  [    `TKY_APASS_W-1:0] pass_reg              [0:T-1];
  reg                         held_reg              [0:T-1];
  reg                         urgent_reg            [0:T-1];
  reg                         full_reg              [0:T-1];
  reg  [ `TKY_MSHR_IDX_W-1:0] wait_idx_reg          [0:T-1];
  reg  [      `TKY_SOP_W-1:0] op_reg                [0:T-1];
  reg  [      `TKY_AMO_W-1:0] func_reg              [0:T-1];
  reg                         dword_reg             [0:T-1];
  reg  [       `TKY_PA_W-1:0] pa_reg                [0:T-1];
  reg  [       `TKY_XLEN-1:0] operand_reg           [0:T-1];
  reg  [       `TKY_XLEN-1:0] old_reg               [0:T-1];

  // Reservations
  reg  [               T-1:0] reservation_valid_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] reservation_line_reg  [0:T-1];

  // Line lock
  reg                         lock_valid_reg;
  reg                         lock_amo_reg;
  reg  [      `TKY_TID_W-1:0] lock_tid_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] lock_line_reg;
  reg  [       `TKY_WAYS-1:0] lock_way_hot_reg;
  reg  [     `TKY_LOCK_W-1:0] lock_count_reg;
  reg                         turn_reg;

  wire [               T-1:0] offer;
  wire                        pick;
  wire                        c2_lock_match;
  wire                        c2_reservation_match;
  wire [       `TKY_XLEN-1:0] alu_result;
  wire [       `TKY_XLEN-1:0] c3_bank_word;
  wire [       `TKY_XLEN-1:0] c3_old;
  wire [           OFF_W-1:2] c3_off;
  wire                        c3_amo;
  wire                        c3_sc;
  wire                        c3_lr;
  wire                        c3_again;
  wire                        c3_sc_fail;
  wire                        c3_wait;
  wire                        c3_full;
  wire                        lock_last;
  wire                        lock_set;
  wire                        lock_drop;
  wire                        c3_done;
  wire                        c3_snooped;
  wire                        fail_send;
  wire [      `TKY_TID_W-1:0] fail_tid;
  wire                        in_pipe;
  reg  [               T-1:0] fail_reg;

  // Atomic in the control pipe and its registered write pass
  wire                        pipe_tid;
  wire [`TKY_LINE_ADDR_W-1:0] pipe_line;
  reg  [               T-1:0] snoop_block_reg;
  reg  [       `TKY_XLEN-1:0] alu_word_reg;
  wire [       `TKY_XLEN-1:0] c2_word;
  wire [ `TKY_WORD_BYTES-1:0] c2_word_mask;
  wire [           OFF_W-1:2] c2_off;
  reg                         c3_write_reg;
  reg                         c3_amo_reg;
  reg                         c3_sc_fail_reg;
  reg  [      `TKY_TID_W-1:0] c3_tid_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] c3_line_reg;

  genvar thread;

  // Offer a ready atomic, one pass in the pipe at a time. Only the lock owner offers while a
  // lock is held, and a new lock is never taken on a line whose snoop is waiting.
  assign in_pipe = (state_reg[0] == ST_PIPE) | (state_reg[T-1] == ST_PIPE);

  // Hold back an acquire behind the snoop seen a cycle earlier. A snoop that arrives in the
  // cycle of the take is caught in C3, where the read pass takes no lock.
  generate
    for (thread = 0; thread < T; thread = thread + 1) begin : g_offer
      wire accept_here = s_amo_valid[thread] & s_amo_ready[thread];
      wire [`TKY_LINE_ADDR_W-1:0] line_next = accept_here ?
          s_amo_pa[thread*`TKY_PA_W+OFF_W+:`TKY_LINE_ADDR_W] : pa_reg[thread][`TKY_PA_W-1:OFF_W];

      always @(posedge clk) begin
        if (!rst_n) snoop_block_reg[thread] <= 1'b0;
        else snoop_block_reg[thread] <= snoop_valid & (snoop_line == line_next);
      end

      assign offer[thread] = (thread < THREADS) & (state_reg[thread] == ST_READY) & ~in_pipe &
          (~lock_valid_reg | (lock_tid_reg == thread)) &
          ~((pass_reg[thread] == `TKY_APASS_ACQUIRE) & snoop_block_reg[thread]);
      assign s_amo_ready[thread] = (thread < THREADS) & rst_n & (state_reg[thread] == ST_IDLE);
    end
  endgenerate

  // Alternate threads, a held thread first
  assign pick = (offer[1] & held_reg[1] & ~(offer[0] & held_reg[0])) ? 1'b1 :
                (offer[0] & held_reg[0]) ? 1'b0 :
                offer[turn_reg] ? turn_reg : ~turn_reg;

  assign atom_valid = |offer;
  assign atom_tid = pick;
  assign atom_line = pa_reg[pick][`TKY_PA_W-1:OFF_W];
  assign atom_pass = pass_reg[pick];
  assign atom_held = held_reg[pick];
  assign atom_urgent = urgent_reg[pick];

  // Take the C2 op's thread and line from the atomic in the pipe, of which there is only one, so
  // that no C2 input but the valid and the hit reaches an output. The checker compares them with
  // c2_tid and c2_line.
  assign pipe_tid = (state_reg[T-1] == ST_PIPE);
  assign pipe_line = pa_reg[pipe_tid][`TKY_PA_W-1:OFF_W];

  // C2: check the lock or reservation of the op's thread
  assign c2_lock_match = lock_valid_reg & lock_amo_reg & (lock_tid_reg == pipe_tid) &
                         (lock_line_reg == pipe_line);
  assign c2_reservation_match = reservation_valid_reg[pipe_tid] & (reservation_line_reg[pipe_tid] == pipe_line);
  assign c2_write = c2_valid & c2_owned &
                    (((pass_reg[pipe_tid] == `TKY_APASS_WRITE) & c2_lock_match) |
                     ((pass_reg[pipe_tid] == `TKY_APASS_SC) & c2_reservation_match));
  assign c2_miss = c2_valid & ~c2_owned & (pass_reg[pipe_tid] == `TKY_APASS_ACQUIRE);

  // Compute the new value of the lock owner, the only thread that can have a write pass that
  // writes, and register it, so that the ALU stays off the C2 port paths
  tky_amo_alu u_alu (
      .func     (func_reg[lock_tid_reg]),
      .dword    (dword_reg[lock_tid_reg]),
      .old_value(old_reg[lock_tid_reg]),
      .operand  (operand_reg[lock_tid_reg]),
      .result   (alu_result)
  );

  always @(posedge clk) begin
    alu_word_reg <= dword_reg[lock_tid_reg] ? alu_result : {2{alu_result[HALF-1:0]}};
  end

  // Place the stored word in its bank, a 32-bit value twice
  assign c2_off = pa_reg[pipe_tid][OFF_W-1:2];
  assign c2_word = (pass_reg[pipe_tid] == `TKY_APASS_SC) ?
                   (dword_reg[pipe_tid] ? operand_reg[pipe_tid] : {2{operand_reg[pipe_tid][HALF-1:0]}}) :
                   alu_word_reg;
  assign c2_word_mask = dword_reg[pipe_tid] ? 8'hff : (c2_off[2] ? 8'hf0 : 8'h0f);
  assign c2_wdata = {(`TKY_LINE_BYTES / `TKY_WORD_BYTES) {c2_word}};
  assign c2_wmask = {{(`TKY_LINE_BYTES - `TKY_WORD_BYTES) {1'b0}}, c2_word_mask} <<
                    {c2_off[OFF_W-1:3], 3'b000};

  // C3: take the old value out of the bank row
  assign c3_off = pa_reg[c3_tid][OFF_W-1:2];
  assign c3_bank_word = c3_bank_line[c3_off[OFF_W-1:3]*`TKY_XLEN+:`TKY_XLEN];
  assign c3_old = dword_reg[c3_tid] ? c3_bank_word :
                  (c3_off[2] ? {{HALF{c3_bank_word[`TKY_XLEN-1]}}, c3_bank_word[`TKY_XLEN-1:HALF]} :
                               {{HALF{c3_bank_word[HALF-1]}}, c3_bank_word[HALF-1:0]});

  // C3: classify the result
  assign c3_amo = c3_valid & (op_reg[c3_tid] == `TKY_SOP_AMO);
  assign c3_lr = c3_valid & (op_reg[c3_tid] == `TKY_SOP_LR);
  assign c3_sc = c3_valid & (pass_reg[c3_tid] == `TKY_APASS_SC);
  assign c3_again = c3_valid & (pass_reg[c3_tid] == `TKY_APASS_WRITE) & ~c3_write;
  assign c3_sc_fail = c3_sc & ~c3_write;
  assign c3_wait = c3_miss & ((c3_miss_kind == `TKY_MISS_ALLOC) | (c3_miss_kind == `TKY_MISS_JOIN));

  // Wait for an MSHR to free after a full answer. Offered again at once, the read pass would
  // keep its set busy in C1 to C3 and hold off the evictions that free a way of it.
  assign c3_full = c3_miss & (c3_miss_kind == `TKY_MISS_FULL);

  // A snoop to the line that arrived behind the acquire keeps it from taking the lock. An LR
  // completes unlocked, and an AMO reads again after the snoop.
  assign c3_snooped = snoop_valid & (snoop_line == c3_line);

  // Send a failed ownership request in a cycle without a C3 completion
  assign c3_done = c3_valid & ((c3_lock & c3_lr) | c3_write | c3_sc_fail);
  assign fail_send = ~c3_done & (|fail_reg);
  assign fail_tid = ~fail_reg[0];

  // Advance each thread's atomic
  generate
    for (thread = 0; thread < T; thread = thread + 1) begin : g_thread
      wire take_here = atom_take & (atom_tid == thread);
      wire c3_here = c3_valid & (c3_tid == thread);
      wire wake_here = mshr_fill_valid & (state_reg[thread] == ST_WAIT) & ~fail_reg[thread] &
                       ~full_reg[thread] & (wait_idx_reg[thread] == mshr_fill_idx);
      wire free_here = mshr_free_any & (state_reg[thread] == ST_WAIT) & full_reg[thread];

      always @(posedge clk) begin
        if (!rst_n) begin
          state_reg[thread]  <= ST_IDLE;
          pass_reg[thread]   <= `TKY_APASS_ACQUIRE;
          held_reg[thread]   <= 1'b0;
          fail_reg[thread]   <= 1'b0;
          full_reg[thread]   <= 1'b0;
          urgent_reg[thread] <= 1'b0;
        end else if (fail_send & (fail_tid == thread)) begin
          state_reg[thread] <= ST_IDLE;
          fail_reg[thread]  <= 1'b0;
        end else if (s_amo_valid[thread] & s_amo_ready[thread]) begin
          state_reg[thread] <= ST_READY;
          urgent_reg[thread] <= 1'b0;
          pass_reg[thread] <= (s_amo_op[thread*`TKY_SOP_W+:`TKY_SOP_W] == `TKY_SOP_SC) ?
                              `TKY_APASS_SC : `TKY_APASS_ACQUIRE;
          held_reg[thread] <= 1'b0;
        end else if (take_here) begin
          state_reg[thread] <= ST_PIPE;
          held_reg[thread]  <= 1'b0;
        end else if (c3_here) begin
          if (c3_lock & (op_reg[thread] == `TKY_SOP_AMO)) begin
            state_reg[thread] <= ST_READY;
            pass_reg[thread]  <= c3_snooped ? `TKY_APASS_ACQUIRE : `TKY_APASS_WRITE;
          end else if (c3_lock | c3_write | c3_sc_fail) begin
            state_reg[thread] <= ST_IDLE;
          end else if (c3_again) begin
            state_reg[thread]  <= ST_READY;
            pass_reg[thread]   <= `TKY_APASS_ACQUIRE;
            urgent_reg[thread] <= 1'b1;
          end else begin
            state_reg[thread] <= (c3_wait | c3_full) ? ST_WAIT : ST_READY;
            full_reg[thread]  <= c3_full;
          end
        end else if (free_here) begin
          state_reg[thread] <= ST_READY;
          full_reg[thread]  <= 1'b0;
        end else if (wake_here) begin
          state_reg[thread] <= mshr_fill_error ? ST_WAIT : ST_READY;
          held_reg[thread]  <= ~mshr_fill_error;
          fail_reg[thread]  <= mshr_fill_error;
        end
      end

      // Request fields, and the old value an AMO read under its lock
      always @(posedge clk) begin
        if (s_amo_valid[thread] & s_amo_ready[thread]) begin
          op_reg[thread]    <= s_amo_op[thread*`TKY_SOP_W+:`TKY_SOP_W];
          func_reg[thread]  <= s_amo_func[thread*`TKY_AMO_W+:`TKY_AMO_W];
          dword_reg[thread] <= s_amo_dword[thread];
          pa_reg[thread]    <= s_amo_pa[thread*`TKY_PA_W+:`TKY_PA_W];
          operand_reg[thread]  <= s_amo_data[thread*`TKY_XLEN+:`TKY_XLEN];
        end
        if (c3_here & c3_lock) begin
          old_reg[thread] <= c3_old;
        end
        if (c3_here & c3_wait) begin
          wait_idx_reg[thread] <= c3_miss_idx;
        end
      end

      // Set the reservation on LR, and clear it on the SC, on a snoop or eviction of the line and
      // on the other thread's drain or atomic write to it
      always @(posedge clk) begin
        if (!rst_n) begin
          reservation_valid_reg[thread] <= 1'b0;
        end else if (c3_here & c3_lock & (op_reg[thread] == `TKY_SOP_LR)) begin
          reservation_valid_reg[thread] <= 1'b1;
        end else if ((c3_here & c3_sc) |
                     (ldord_valid & (ldord_line == reservation_line_reg[thread])) |
                     (dwrite_valid & (dwrite_tid != thread) & (dwrite_line == reservation_line_reg[thread])) |
                     (xwr_valid & (xwr_tid != thread) & (xwr_line == reservation_line_reg[thread]))) begin
          reservation_valid_reg[thread] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (c3_here & c3_lock & (op_reg[thread] == `TKY_SOP_LR)) begin
          reservation_line_reg[thread] <= c3_line;
        end
      end
    end
  endgenerate

  // Take the lock on a read pass, and drop it on the owner's write or SC or at its last cycle
  assign lock_set = c3_valid & c3_lock & ~c3_snooped;
  assign lock_last = lock_amo_reg ? (lock_count_reg == `TKY_LOCK_AMO_LAST) :
                                    (lock_count_reg == `TKY_LOCK_LR_LAST);
  assign lock_drop = lock_valid_reg &
                     (lock_last | (c3_valid & (c3_tid == lock_tid_reg) & (c3_write | c3_sc)));

  always @(posedge clk) begin
    if (!rst_n) begin
      lock_valid_reg <= 1'b0;
      lock_amo_reg   <= 1'b0;
      lock_count_reg <= {`TKY_LOCK_W{1'b0}};
      turn_reg       <= 1'b0;
    end else begin
      if (lock_set) begin
        lock_valid_reg <= 1'b1;
        lock_amo_reg   <= c3_amo;
        lock_count_reg <= {`TKY_LOCK_W{1'b0}};
      end else if (lock_drop) begin
        lock_valid_reg <= 1'b0;
      end else if (lock_valid_reg) begin
        lock_count_reg <= lock_count_reg + 1'b1;
      end
      if (atom_take) begin
        turn_reg <= ~atom_tid;
      end
    end
  end

  always @(posedge clk) begin
    if (lock_set) begin
      lock_tid_reg <= c3_tid;
      lock_line_reg <= c3_line;
      lock_way_hot_reg <= {{(`TKY_WAYS - 1) {1'b0}}, 1'b1} << c3_way;
    end
  end

  assign lock_valid = lock_valid_reg;
  assign lock_tid = lock_tid_reg;
  assign lock_line = lock_line_reg;
  assign lock_ways = {`TKY_WAYS{lock_valid_reg & (lock_line_reg[`TKY_SET_W-1:0] == lock_way_set)}} &
                     lock_way_hot_reg;

  // Complete an LR with its value, an AMO with the old value, an SC with 0 or 1, and an
  // atomic whose ownership request failed with an error
  always @(posedge clk) begin
    if (!rst_n) begin
      m_amo_valid <= 1'b0;
      m_amo_tid   <= {`TKY_TID_W{1'b0}};
      m_amo_error <= 1'b0;
      m_amo_data  <= {`TKY_XLEN{1'b0}};
    end else begin
      m_amo_valid <= c3_done | fail_send;
      m_amo_tid   <= c3_done ? c3_tid : fail_tid;
      m_amo_error <= ~c3_done & fail_send;
      if (c3_lock) begin
        m_amo_data <= c3_old;
      end else if (c3_sc) begin
        m_amo_data <= {{(`TKY_XLEN - 1) {1'b0}}, ~c3_write};
      end else if (c3_write) begin
        m_amo_data <= old_reg[c3_tid];
      end else begin
        m_amo_data <= {`TKY_XLEN{1'b0}};
      end
    end
  end

  // Register the C2 outcome for the C3 exports, so that they leave flops of this unit
  always @(posedge clk) begin
    if (!rst_n) begin
      c3_write_reg   <= 1'b0;
      c3_amo_reg     <= 1'b0;
      c3_sc_fail_reg <= 1'b0;
    end else begin
      c3_write_reg   <= c2_write;
      c3_amo_reg     <= c2_write & (op_reg[pipe_tid] == `TKY_SOP_AMO);
      c3_sc_fail_reg <= c2_valid & (pass_reg[pipe_tid] == `TKY_APASS_SC) & ~c2_write;
    end
  end

  always @(posedge clk) begin
    c3_tid_reg  <= pipe_tid;
    c3_line_reg <= pipe_line;
  end

  // Export writes and events
  assign xwr_valid = c3_write_reg;
  assign xwr_tid   = c3_tid_reg;
  assign xwr_line  = c3_line_reg;

  generate
    for (thread = 0; thread < T; thread = thread + 1) begin : g_evt
      assign evt_amo[thread] = c3_amo_reg & (c3_tid_reg == thread);
      assign evt_sc_fail[thread] = c3_sc_fail_reg & (c3_tid_reg == thread);
    end
  endgenerate

endmodule
