// Replay request checker

`include "tky_lsu_defs.vh"

module tky_rpl_sva #(
    parameter THREADS = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic [           `TKY_MAX_THREADS-1:0] viol_cand_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] viol_cand_rob,
    input logic [           `TKY_MAX_THREADS-1:0] ldld_cand_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] ldld_cand_rob,
    input logic [           `TKY_MAX_THREADS-1:0] addr_cand_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] addr_cand_rob,
    input logic [           `TKY_MAX_THREADS-1:0] recl_cand_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] recl_cand_rob,
    input logic [           `TKY_MAX_THREADS-1:0] s_flush_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] s_flush_rob,
    input logic [           `TKY_MAX_THREADS-1:0] m_rpl_valid,
    input logic [`TKY_MAX_THREADS*`TKY_ROB_W-1:0] m_rpl_rob
);

  localparam int ROB_W = `TKY_ROB_W;

  // Arm the checks at the first reset because inputs are random before it
  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
  end

  function automatic logic removed(input logic [ROB_W-1:0] rob, input logic flush,
                                   input logic [ROB_W-1:0] point);
    logic [ROB_W-1:0] distance;
    distance = rob - point;
    return flush && !distance[ROB_W-1];
  endfunction

  function automatic logic not_younger(input logic [ROB_W-1:0] rob, input logic [ROB_W-1:0] base);
    logic [ROB_W-1:0] distance;
    distance = rob - base;
    return distance == '0 || distance[ROB_W-1];
  endfunction

  assert property (@(posedge clk) !rst_n |=> m_rpl_valid == '0)
  else $error("rpl: request during reset");

  // Flatten the candidates of each thread
  logic [ROB_W-1:0] held[`TKY_MAX_THREADS];
  logic [ROB_W-1:0] point[`TKY_MAX_THREADS];
  logic [`TKY_MAX_THREADS-1:0] kept;
  logic [3:0] cand_valid[`TKY_MAX_THREADS];
  logic [`TKY_MAX_THREADS*4*ROB_W-1:0] cand_rob;
  logic [3:0] cand_live[`TKY_MAX_THREADS];
  logic [`TKY_MAX_THREADS-1:0] flush_last;
  logic [`TKY_MAX_THREADS*ROB_W-1:0] flush_last_rob;

  // A candidate that the previous cycle's flush removed names a removed operation
  always @(posedge clk) begin
    flush_last <= rst_n ? s_flush_valid : '0;
    flush_last_rob <= s_flush_rob;
  end

  always_comb begin
    for (int t = 0; t < `TKY_MAX_THREADS; t++) begin
      held[t] = m_rpl_rob[t*ROB_W+:ROB_W];
      point[t] = s_flush_rob[t*ROB_W+:ROB_W];
      kept[t] = m_rpl_valid[t] && !removed(held[t], s_flush_valid[t], point[t]);
      cand_valid[t] = {
        recl_cand_valid[t], addr_cand_valid[t], ldld_cand_valid[t], viol_cand_valid[t]
      };
      cand_rob[(t*4+0)*ROB_W+:ROB_W] = viol_cand_rob[t*ROB_W+:ROB_W];
      cand_rob[(t*4+1)*ROB_W+:ROB_W] = ldld_cand_rob[t*ROB_W+:ROB_W];
      cand_rob[(t*4+2)*ROB_W+:ROB_W] = addr_cand_rob[t*ROB_W+:ROB_W];
      cand_rob[(t*4+3)*ROB_W+:ROB_W] = recl_cand_rob[t*ROB_W+:ROB_W];
      for (int s = 0; s < 4; s++)
      cand_live[t][s] = cand_valid[t][s] &&
          !removed(cand_rob[(t*4+s)*ROB_W+:ROB_W], s_flush_valid[t], point[t]) &&
          !removed(cand_rob[(t*4+s)*ROB_W+:ROB_W], flush_last[t], flush_last_rob[t*ROB_W+:ROB_W]);
    end
  end

  for (genvar t = 0; t < THREADS; t++) begin : g_thread

    // Hold the request until a flush at or before it
    assert property (@(posedge clk) disable iff (!armed || !rst_n) kept[t] |=> m_rpl_valid[t])
    else $error("rpl: thread %0d request dropped without a flush", t);

    // Move only to an older operation
    assert property (@(posedge clk) disable iff (!armed || !rst_n) kept[t] |=> not_younger(
        m_rpl_rob[t*ROB_W+:ROB_W], $past(m_rpl_rob[t*ROB_W+:ROB_W])
    ))
    else $error("rpl: thread %0d request moved to a younger operation", t);

    // Take every candidate that the flush leaves, or hold an older request
    for (genvar s = 0; s < 4; s++) begin : g_source
      assert property (@(posedge clk) disable iff (!armed || !rst_n)
                       cand_live[t][s] |=> m_rpl_valid[t] &&
                       not_younger(
          m_rpl_rob[t*ROB_W+:ROB_W], $past(cand_rob[(t*4+s)*ROB_W+:ROB_W])
      ))
      else $error("rpl: thread %0d candidate of source %0d lost", t, s);
    end

    // Raise nothing that nobody asked for
    assert property (@(posedge clk) disable iff (!armed || !rst_n)
                     !kept[t] && cand_live[t] == '0 |=> !m_rpl_valid[t])
    else $error("rpl: thread %0d request without a candidate", t);
  end

endmodule

bind tky_rpl tky_rpl_sva #(
    .THREADS(THREADS)
) u_tky_rpl_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .viol_cand_valid(viol_cand_valid),
    .viol_cand_rob  (viol_cand_rob),
    .ldld_cand_valid(ldld_cand_valid),
    .ldld_cand_rob  (ldld_cand_rob),
    .addr_cand_valid(addr_cand_valid),
    .addr_cand_rob  (addr_cand_rob),
    .recl_cand_valid(recl_cand_valid),
    .recl_cand_rob  (recl_cand_rob),
    .s_flush_valid  (s_flush_valid),
    .s_flush_rob    (s_flush_rob),
    .m_rpl_valid    (m_rpl_valid),
    .m_rpl_rob      (m_rpl_rob)
);
