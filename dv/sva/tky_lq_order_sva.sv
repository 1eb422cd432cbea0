// Load-load ordering search checker

`include "tky_lsu_defs.vh"

module tky_lq_order_sva #(
    parameter THREADS  = 2,
    parameter LQ_DEPTH = 64,
    parameter PICKS    = 3
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            ldord_valid,
    input logic [                    `TKY_LINE_ADDR_W-1:0] ldord_line,
    input logic                                            dwr_valid,
    input logic [                          `TKY_TID_W-1:0] dwr_tid,
    input logic [                    `TKY_LINE_ADDR_W-1:0] dwr_line,
    input logic                                            xwr_valid,
    input logic [                          `TKY_TID_W-1:0] xwr_tid,
    input logic [                    `TKY_LINE_ADDR_W-1:0] xwr_line,
    input logic [                            LQ_DEPTH-1:0] lq_alloc,
    input logic [                            LQ_DEPTH-1:0] lq_freed,
    input logic [                            LQ_DEPTH-1:0] tid_vec,
    input logic [                 LQ_DEPTH*`TKY_ROB_W-1:0] rob_vec,
    input logic [                            LQ_DEPTH-1:0] exec_vec,
    input logic [             LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa0,
    input logic [             LQ_DEPTH*`TKY_PA_WORD_W-1:0] exec_pa1,
    input logic [                            LQ_DEPTH-1:0] exec_split,
    input logic [                                     1:0] stg_e2_valid,
    input logic [                     2*`TKY_LQ_IDX_W-1:0] stg_e2_lq_idx,
    input logic [                    2*`TKY_PA_WORD_W-1:0] stg_e2_pa,
    input logic [                                     1:0] stg_e3_valid,
    input logic [                     2*`TKY_LQ_IDX_W-1:0] stg_e3_lq_idx,
    input logic [                    2*`TKY_PA_WORD_W-1:0] stg_e3_pa,
    input logic [                            LQ_DEPTH-1:0] pred_unread_vec,
    input logic [                            LQ_DEPTH-1:0] pred_open_vec,
    input logic [                    `TKY_MAX_THREADS-1:0] sq_atomic_pending,
    input logic [         `TKY_MAX_THREADS*`TKY_ROB_W-1:0] sq_atomic_rob,
    input logic [              `TKY_MAX_THREADS*PICKS-1:0] ldld_pick_valid,
    input logic [`TKY_MAX_THREADS*PICKS*`TKY_LQ_IDX_W-1:0] ldld_pick_lq_idx,
    input logic [   `TKY_MAX_THREADS*PICKS*`TKY_ROB_W-1:0] ldld_pick_rob,
    input logic [                            LQ_DEPTH-1:0] discard_vec
);

  localparam int LINE_W = `TKY_LINE_ADDR_W;
  localparam int LINE_LSB = `TKY_PA_WORD_W - LINE_W;
  localparam int IDX_W = `TKY_LQ_IDX_W;

  function automatic logic rob_older(input logic [`TKY_ROB_W-1:0] a,
                                     input logic [`TKY_ROB_W-1:0] b);
    logic [`TKY_ROB_W-1:0] distance;
    distance = a - b;
    return distance[`TKY_ROB_W-1];
  endfunction

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  // Own copies of the search, the late E3 stage and the live entries
  logic srch_coh_q;
  logic srch_wr_q;
  logic [LINE_W-1:0] coh_line_q;
  logic [LINE_W-1:0] wr_line_q;
  logic [`TKY_TID_W-1:0] wr_tid_q;
  logic [1:0] late_valid_q;
  logic [2*IDX_W-1:0] late_idx_q;
  logic [2*`TKY_PA_WORD_W-1:0] late_pa_q;
  logic [LQ_DEPTH-1:0] live_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      srch_coh_q <= 1'b0;
      srch_wr_q <= 1'b0;
      late_valid_q <= 2'b00;
      live_q <= '0;
    end else begin
      srch_coh_q <= ldord_valid;
      srch_wr_q <= dwr_valid | xwr_valid;
      late_valid_q <= stg_e3_valid;
      live_q <= (live_q & ~lq_freed) | lq_alloc;
    end
    coh_line_q <= ldord_line;
    wr_line_q  <= xwr_valid ? xwr_line : dwr_line;
    wr_tid_q   <= xwr_valid ? xwr_tid : dwr_tid;
    late_idx_q <= stg_e3_lq_idx;
    late_pa_q  <= stg_e3_pa;
  end

  function automatic logic [LINE_W-1:0] line_of(input logic [`TKY_PA_WORD_W-1:0] word);
    return word[LINE_LSB+:LINE_W];
  endfunction

  // Own record of the lines each load touched at its last translated E3
  logic [LQ_DEPTH-1:0] seen_q;
  logic [  LINE_W-1:0] low_line_q [LQ_DEPTH];
  logic [  LINE_W-1:0] high_line_q[LQ_DEPTH];

  always @(posedge clk) begin
    logic [ IDX_W-1:0] idx0;
    logic [ IDX_W-1:0] idx1;
    logic [LINE_W-1:0] line0;
    logic [LINE_W-1:0] line1;
    idx0  = stg_e3_lq_idx[0+:IDX_W];
    idx1  = stg_e3_lq_idx[IDX_W+:IDX_W];
    line0 = line_of(stg_e3_pa[0+:`TKY_PA_WORD_W]);
    line1 = line_of(stg_e3_pa[`TKY_PA_WORD_W+:`TKY_PA_WORD_W]);
    if (!rst_n) begin
      seen_q <= '0;
    end else begin
      seen_q <= seen_q & ~lq_alloc;
      if (stg_e3_valid[0]) seen_q[idx0] <= idx0 != idx1 || stg_e3_valid[1];
      if (stg_e3_valid[1] && idx0 != idx1) seen_q[idx1] <= 1'b1;
    end
    if (stg_e3_valid[0]) begin
      low_line_q[idx0]  <= line0;
      high_line_q[idx0] <= (idx0 == idx1) ? line1 : line0;
    end
    if (stg_e3_valid[1] && idx0 != idx1) begin
      low_line_q[idx1]  <= line1;
      high_line_q[idx1] <= line1;
    end
  end

  // Decide, by ROB index, which loads the search must replay and which launches it discards
  logic [LQ_DEPTH-1:0] need;
  logic [LQ_DEPTH-1:0] found;
  logic [LQ_DEPTH-1:0] atomic_wait;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic [LINE_W-1:0] lines[2];
      logic [1:0] parts;
      logic [`TKY_ROB_W-1:0] rob_i;
      rob_i = rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W];
      lines[0] = line_of(exec_pa0[i*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]);
      lines[1] = line_of(exec_pa1[i*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]);
      parts = {exec_split[i], 1'b1} & {2{exec_vec[i]}};
      atomic_wait[i] = sq_atomic_pending[tid_vec[i]] &&
          rob_older(sq_atomic_rob[tid_vec[i]*`TKY_ROB_W+:`TKY_ROB_W], rob_i);
      found[i] = 1'b0;
      need[i] = 1'b0;
      for (int s = 0; s < 2; s++) begin
        logic on;
        logic hit;
        logic waits;
        logic [LINE_W-1:0] line;
        on   = (s == 0) ? srch_coh_q : (srch_wr_q && (tid_vec[i] != wr_tid_q));
        line = (s == 0) ? coh_line_q : wr_line_q;
        hit  = 1'b0;
        if (on) begin
          if ((parts[0] && lines[0] == line) || (parts[1] && lines[1] == line)) hit = 1'b1;
          for (int k = 0; k < 2; k++) begin
            if (stg_e2_valid[k] && stg_e2_lq_idx[k*IDX_W+:IDX_W] == IDX_W'(i) && line_of(
                    stg_e2_pa[k*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]
                ) == line)
              hit = 1'b1;
            if (stg_e3_valid[k] && stg_e3_lq_idx[k*IDX_W+:IDX_W] == IDX_W'(i) && line_of(
                    stg_e3_pa[k*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]
                ) == line)
              hit = 1'b1;
            if (late_valid_q[k] && late_idx_q[k*IDX_W+:IDX_W] == IDX_W'(i) && line_of(
                    late_pa_q[k*`TKY_PA_WORD_W+:`TKY_PA_WORD_W]
                ) == line)
              hit = 1'b1;
          end
        end

        // An older load counts when launched and not yet trusted, or unread and not known elsewhere
        waits = atomic_wait[i];
        for (int j = 0; j < LQ_DEPTH; j++) begin
          logic elsewhere;
          elsewhere = seen_q[j] && low_line_q[j] != line && high_line_q[j] != line;
          if (live_q[j] && !lq_freed[j] && (pred_unread_vec[j] || (!exec_vec[j] && !elsewhere)) &&
              tid_vec[j] == tid_vec[i] && rob_older(
                  rob_vec[j*`TKY_ROB_W+:`TKY_ROB_W], rob_i
              ))
            waits = 1'b1;
        end
        found[i] = found[i] || hit;
        need[i]  = need[i] || (hit && waits);
      end
      found[i] = found[i] && live_q[i] && !lq_freed[i];
      need[i]  = need[i] && live_q[i] && !lq_freed[i];
    end
  end

  // Discard every found launch that has not matched, and nothing else
  a_discard_found :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) discard_vec == $past(
      found & pred_open_vec
  ));

  // Follow each load two cycles to the pick output
  logic [  LQ_DEPTH-1:0] need1_q;
  logic [  LQ_DEPTH-1:0] need2_q;
  logic [`TKY_ROB_W-1:0] rob1_q  [LQ_DEPTH];
  logic [`TKY_ROB_W-1:0] rob2_q  [LQ_DEPTH];
  logic [  LQ_DEPTH-1:0] tid1_q;
  logic [  LQ_DEPTH-1:0] tid2_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      need1_q <= '0;
      need2_q <= '0;
    end else begin
      need1_q <= need;
      need2_q <= need1_q & ~lq_freed;
    end
    for (int i = 0; i < LQ_DEPTH; i++) begin
      rob1_q[i] <= rob_vec[i*`TKY_ROB_W+:`TKY_ROB_W];
      rob2_q[i] <= rob1_q[i];
    end
    tid1_q <= tid_vec;
    tid2_q <= tid1_q;
  end

  // A load that needs a replay has the first pick of its thread at or before it
  logic [LQ_DEPTH-1:0] covered;

  always_comb begin
    for (int i = 0; i < LQ_DEPTH; i++) begin
      logic [`TKY_ROB_W-1:0] first;
      first = ldld_pick_rob[tid2_q[i]*PICKS*`TKY_ROB_W+:`TKY_ROB_W];
      covered[i] = !need2_q[i] ||
          (ldld_pick_valid[tid2_q[i]*PICKS] && (first == rob2_q[i] || rob_older(first, rob2_q[i])));
    end
  end

  a_ldld_covered :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) &covered);

  // Each pick names a live load of its thread, the picks in age order after the ones before
  genvar gt;
  genvar gr;
  generate
    for (gt = 0; gt < `TKY_MAX_THREADS; gt = gt + 1) begin : g_thread
      for (gr = 0; gr < PICKS; gr = gr + 1) begin : g_pick
        localparam int N = gt * PICKS + gr;
        logic [IDX_W-1:0] idx;
        logic [`TKY_ROB_W-1:0] rob;
        logic named;

        assign idx = ldld_pick_lq_idx[N*IDX_W+:IDX_W];
        assign rob = ldld_pick_rob[N*`TKY_ROB_W+:`TKY_ROB_W];
        assign named = live_q[idx] && tid_vec[idx] == gt && rob_vec[idx*`TKY_ROB_W+:`TKY_ROB_W] == rob;

        // A load released in the pick cycle may still be named, and lq_freed shows it now
        a_pick_live :
        assert property (@(posedge clk) disable iff (!rst_n || !armed)
            ldld_pick_valid[N] |-> named || lq_freed[idx]);

        if (gr > 0) begin : g_later
          a_pick_order :
          assert property (@(posedge clk) disable iff (!rst_n || !armed)
              ldld_pick_valid[N] |-> ldld_pick_valid[N-1] &&
              rob_older(
              ldld_pick_rob[(N-1)*`TKY_ROB_W+:`TKY_ROB_W], rob
          ));
        end

        if (gt >= THREADS) begin : g_absent
          a_pick_absent :
          assert property (@(posedge clk) disable iff (!rst_n || !armed) !ldld_pick_valid[N]);
        end
      end
    end
  endgenerate

  // The control pipe writes one line per cycle
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || !armed) !(dwr_valid && xwr_valid));

endmodule

bind tky_lq_order tky_lq_order_sva #(
    .THREADS (THREADS),
    .LQ_DEPTH(LQ_DEPTH),
    .PICKS   (PICKS)
) u_tky_lq_order_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .ldord_valid      (ldord_valid),
    .ldord_line       (ldord_line),
    .dwr_valid        (dwr_valid),
    .dwr_tid          (dwr_tid),
    .dwr_line         (dwr_line),
    .xwr_valid        (xwr_valid),
    .xwr_tid          (xwr_tid),
    .xwr_line         (xwr_line),
    .lq_alloc         (lq_alloc),
    .lq_freed         (lq_freed),
    .tid_vec          (tid_vec),
    .rob_vec          (rob_vec),
    .exec_vec         (exec_vec),
    .exec_pa0         (exec_pa0),
    .exec_pa1         (exec_pa1),
    .exec_split       (exec_split),
    .stg_e2_valid     (stg_e2_valid),
    .stg_e2_lq_idx    (stg_e2_lq_idx),
    .stg_e2_pa        (stg_e2_pa),
    .stg_e3_valid     (stg_e3_valid),
    .stg_e3_lq_idx    (stg_e3_lq_idx),
    .stg_e3_pa        (stg_e3_pa),
    .pred_unread_vec  (pred_unread_vec),
    .pred_open_vec    (pred_open_vec),
    .sq_atomic_pending(sq_atomic_pending),
    .sq_atomic_rob    (sq_atomic_rob),
    .ldld_pick_valid  (ldld_pick_valid),
    .ldld_pick_lq_idx (ldld_pick_lq_idx),
    .ldld_pick_rob    (ldld_pick_rob),
    .discard_vec      (discard_vec)
);
