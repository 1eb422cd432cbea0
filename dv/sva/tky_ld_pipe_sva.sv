// Load pipe checker

`include "tky_lsu_defs.vh"

module tky_ld_pipe_sva (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    m_ldwk_valid,
    input wire                    m_ldcan_valid,
    input wire                    m_ldres_valid,
    input wire [`TKY_FAULT_W-1:0] m_ldres_fault,
    input wire                    result_next,
    input wire                    e1_kill,
    input wire                    e2_kill,
    input wire                    e3_kill,
    input wire                    e3_hold_reg,
    input wire                    e2_valid_reg,
    input wire                    e2_translated,
    input wire [   `TKY_WAYS-1:0] e2_way_hit,
    input wire                    e3_valid_reg,
    input wire                    e3_split_reg,
    input wire                    e3_high_reg,
    input wire                    dtlb_valid,
    input wire                    dtlb_hit,
    input wire                    dtlb_miss,
    input wire [`TKY_FAULT_W-1:0] dtlb_fault,
    input wire                    e2_hold_reg,
    input wire                    sq_fwd_cand,
    input wire                    sq_fwd_hit,
    input wire                    csb_cand,
    input wire                    csb_fwd_hit,
    input wire                    e2_fwd,
    input wire [ `TKY_PARK_W-1:0] e2_cause,
    input wire                    miss_valid,
    input wire                    hit_valid,
    input wire                    walk_req_valid,
    input wire                    walk_rsp_accepted,
    input wire                    walk_rsp_full,
    input wire                    peer_in_valid,
    input wire                    wb_valid,
    input wire                    wb_park,
    input wire [ `TKY_PARK_W-1:0] wb_cause
);

  // Hold the checks off until a reset has been seen, because inputs start undefined
  reg  seen_reset;
  wire armed = rst_n & seen_reset;

  initial seen_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end
  end

  // Follow every wakeup with exactly one of a cancel or a result unless flushed in E1 to E3
  assert property (@(posedge clk) disable iff (!armed)
                   m_ldwk_valid && !e1_kill ##1 !e2_kill ##1 !e3_kill |-> m_ldcan_valid != result_next)
  else $error("ld_pipe: wakeup without exactly one cancel or result");

  // Cancel a load held by the issue check and keep it from the LQ
  assert property (@(posedge clk) disable iff (!armed)
                   e3_valid_reg && e3_hold_reg && !e3_high_reg |-> m_ldcan_valid && !wb_valid)
  else $error("ld_pipe: held load not cancelled, or written back");

  assert property (@(posedge clk) disable iff (!armed)
                   e3_hold_reg |-> !result_next)
  else $error("ld_pipe: result for a held load");

  assert property (@(posedge clk) disable iff (!armed) m_ldcan_valid |-> !result_next)
  else $error("ld_pipe: cancel and result for one load");

  assert property (@(posedge clk) disable iff (!armed) m_ldres_valid |-> $past(m_ldwk_valid, 3))
  else $error("ld_pipe: result without a wakeup three cycles before");

  assert property (@(posedge clk) !rst_n |=> !m_ldres_valid && !m_ldwk_valid)
  else $error("ld_pipe: valid output in reset");

  // Expect one DTLB answer per lookup
  assert property (@(posedge clk) disable iff (!armed) dtlb_valid |-> $onehot(
      {dtlb_hit, dtlb_miss, dtlb_fault != `TKY_FAULT_NONE}
  ))
  else $error("ld_pipe: DTLB answer not one-hot");

  // Forward from a candidate or park on it, and never read the cache past one
  assert property (@(posedge clk) disable iff (!armed)
                   e2_valid_reg && e2_translated && !e2_hold_reg && (sq_fwd_cand || csb_cand) |->
                   e2_fwd != (e2_cause != `TKY_PARK_NONE))
  else $error("ld_pipe: candidate neither forwarded nor parked");

  assert property (@(posedge clk) disable iff (!armed)
                   e2_valid_reg && e2_fwd |-> sq_fwd_cand ? sq_fwd_hit : csb_fwd_hit)
  else $error("ld_pipe: forward without a covering candidate");

  // Hit at most one way
  assert property (@(posedge clk) disable iff (!armed) e2_valid_reg && e2_translated |-> $onehot0(
      e2_way_hit
  ))
  else $error("ld_pipe: tag hit in two ways");

  // Send at most one of miss, hit and walk per part
  assert property (@(posedge clk) disable iff (!armed) $onehot0(
      {miss_valid, hit_valid, walk_req_valid}
  ))
  else $error("ld_pipe: more than one E2 request");

  assert property (@(posedge clk) disable iff (!armed) walk_req_valid |=> $onehot(
      {walk_rsp_accepted, walk_rsp_full}
  ))
  else $error("ld_pipe: walk response not one-hot");

  // Pair every low part with its high part in E3
  assert property (@(posedge clk) disable iff (!armed)
                   e3_valid_reg && e3_split_reg && !e3_high_reg |-> peer_in_valid)
  else $error("ld_pipe: low part without its high part");

  // Name a cause for every park and no result for a high part
  assert property (@(posedge clk) disable iff (!armed)
                   wb_valid |-> wb_park == (wb_cause != `TKY_PARK_NONE))
  else $error("ld_pipe: park and cause disagree");

  assert property (@(posedge clk) disable iff (!armed)
                   e3_high_reg |-> !result_next && !wb_valid && !m_ldcan_valid)
  else $error("ld_pipe: high part reported on its own");

  assert property (@(posedge clk) disable iff (!armed)
                   m_ldres_valid |-> m_ldres_fault != `TKY_FAULT_MISALIGN)
  else $error("ld_pipe: misaligned fault on a load");

endmodule

bind tky_ld_pipe tky_ld_pipe_sva u_tky_ld_pipe_sva (
    .clk(clk),
    .rst_n(rst_n),
    .m_ldwk_valid(m_ldwk_valid),
    .m_ldcan_valid(m_ldcan_valid),
    .m_ldres_valid(m_ldres_valid),
    .m_ldres_fault(m_ldres_fault),
    .result_next(result_next),
    .e1_kill(e1_kill),
    .e2_kill(e2_kill),
    .e3_kill(e3_kill),
    .e3_hold_reg(e3_hold_reg),
    .e2_valid_reg(e2_valid_reg),
    .e2_translated(e2_translated),
    .e2_way_hit(e2_way_hit),
    .e3_valid_reg(e3_valid_reg),
    .e3_split_reg(e3_split_reg),
    .e3_high_reg(e3_high_reg),
    .dtlb_valid(dtlb_valid),
    .dtlb_hit(dtlb_hit),
    .dtlb_miss(dtlb_miss),
    .dtlb_fault(dtlb_fault),
    .e2_hold_reg(e2_hold_reg),
    .sq_fwd_cand(sq_fwd_cand),
    .sq_fwd_hit(sq_fwd_hit),
    .csb_cand(csb_cand),
    .csb_fwd_hit(csb_fwd_hit),
    .e2_fwd(e2_fwd),
    .e2_cause(e2_cause),
    .miss_valid(miss_valid),
    .hit_valid(hit_valid),
    .walk_req_valid(walk_req_valid),
    .walk_rsp_accepted(walk_rsp_accepted),
    .walk_rsp_full(walk_rsp_full),
    .peer_in_valid(peer_in_valid),
    .wb_valid(wb_valid),
    .wb_park(wb_park),
    .wb_cause(wb_cause)
);
