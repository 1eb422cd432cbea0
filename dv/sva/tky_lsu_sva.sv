// Top-level port assertions

`include "tky_lsu_defs.vh"

module tky_lsu_sva #(
    parameter THREADS = 2
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [2*`TKY_MAX_THREADS-1:0] s_disp_ld_credit,
    input logic [  `TKY_MAX_THREADS-1:0] s_disp_st_credit,
    input logic [                   1:0] s_disp_ld_valid,
    input logic [      2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input logic [      2*`TKY_ROB_W-1:0] s_disp_ld_rob,
    input logic [     2*`TKY_SIZE_W-1:0] s_disp_ld_size,
    input logic [                   1:0] s_disp_ld_signed,
    input logic [   2*`TKY_LQ_IDX_W-1:0] s_disp_ld_lq_idx,
    input logic [                   1:0] s_ldis_valid,
    input logic [   2*`TKY_LQ_IDX_W-1:0] s_ldis_lq_idx,
    input logic [      2*`TKY_TID_W-1:0] s_ldis_tid,
    input logic [      2*`TKY_ROB_W-1:0] s_ldis_rob,
    input logic [     2*`TKY_SIZE_W-1:0] s_ldis_size,
    input logic [                   1:0] s_ldis_signed,
    input logic [                   1:0] s_ldis_ready,
    input logic                          s_sta_ready,
    input logic                          s_std_ready,
    input logic [  `TKY_MAX_THREADS-1:0] s_stcmt_ready,
    input logic                          s_sfence_ready,
    input logic [                   1:0] m_ldwk_valid,
    input logic [      2*`TKY_TID_W-1:0] m_ldwk_tid,
    input logic [      2*`TKY_ROB_W-1:0] m_ldwk_rob,
    input logic [                   1:0] m_ldcan_valid,
    input logic [                   1:0] m_ldres_valid,
    input logic [      2*`TKY_TID_W-1:0] m_ldres_tid,
    input logic [      2*`TKY_ROB_W-1:0] m_ldres_rob,
    input logic [  `TKY_MAX_THREADS-1:0] m_rpl_valid,
    input logic                          m_stc_valid,
    input logic                          m_l2_req_valid,
    input logic                          m_l2_req_ready,
    input logic [     `TKY_L2_REQ_W-1:0] m_l2_req_op,
    input logic [      `TKY_L2_ID_W-1:0] m_l2_req_id,
    input logic [  `TKY_LINE_ADDR_W-1:0] m_l2_req_addr,
    input logic [    `TKY_BEAT_BITS-1:0] m_l2_req_data,
    input logic                          m_l2_req_last,
    input logic                          s_l2_rsp_valid,
    input logic                          s_l2_rsp_ready,
    input logic                          s_l2_snp_ready,
    input logic                          m_l2_srsp_valid,
    input logic                          m_l2_srsp_ready,
    input logic [    `TKY_L2_SRSP_W-1:0] m_l2_srsp_op,
    input logic [       `TKY_MESI_W-1:0] m_l2_srsp_state,
    input logic [  `TKY_LINE_ADDR_W-1:0] m_l2_srsp_addr,
    input logic [    `TKY_BEAT_BITS-1:0] m_l2_srsp_data,
    input logic                          m_l2_srsp_last,
    input logic                          m_l2_gack_valid,
    input logic                          m_l2_gack_ready,
    input logic [      `TKY_L2_ID_W-1:0] m_l2_gack_id,
    input logic                          m_tlb_req_valid,
    input logic                          m_tlb_req_ready,
    input logic [   `TKY_WALK_IDX_W-1:0] m_tlb_req_id,
    input logic [        `TKY_TID_W-1:0] m_tlb_req_tid,
    input logic [        `TKY_VPN_W-1:0] m_tlb_req_vpn,
    input logic [       `TKY_ASID_W-1:0] m_tlb_req_asid,
    input logic                          m_tlb_req_write,
    input logic                          s_tlb_rsp_ready,
    input logic                          s_apb_pready
);

  localparam int RSP_ACCEPT_BOUND = 8;

  // Check only after a reset, because flops start random
  logic reset_seen;
  wire  checks_on = rst_n & reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  logic [3:0] rsp_wait_reg;

  // Count cycles a response waits for ready
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_wait_reg <= '0;
    end else if (s_l2_rsp_valid && !s_l2_rsp_ready) begin
      if (rsp_wait_reg != 4'hF) begin
        rsp_wait_reg <= rsp_wait_reg + 4'd1;
      end
    end else begin
      rsp_wait_reg <= '0;
    end
  end

  // Quiet ports in reset
  // The checks start at the second edge of reset and take it from a sequence, not a flop. A flop
  // would start from a random value, and the first edge can find the block not yet reset.
  reset_readies_low :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      s_disp_ld_credit == '0 && s_disp_st_credit == '0 && s_ldis_ready == '0 && !s_sta_ready &&
      !s_std_ready && s_stcmt_ready == '0 && !s_sfence_ready && !s_l2_rsp_ready &&
      !s_l2_snp_ready && !s_tlb_rsp_ready && !s_apb_pready);

  reset_valids_low :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
      m_ldwk_valid == '0 && m_ldcan_valid == '0 && m_ldres_valid == '0 && m_rpl_valid == '0 &&
      !m_stc_valid && !m_l2_req_valid && !m_l2_srsp_valid && !m_l2_gack_valid && !m_tlb_req_valid);

  // Unused thread quiet
  generate
    if (THREADS == 1) begin : g_one_thread
      thread1_quiet :
      assert property (@(posedge clk) disable iff (!checks_on)
          s_disp_ld_credit[3:2] == 2'b00 && !s_disp_st_credit[1] && !s_stcmt_ready[1] && !m_rpl_valid[1]);
    end
  endgenerate

  // Hold requests until accepted
  l2_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && !m_l2_req_ready |=> m_l2_req_valid &&
      $stable(
      {m_l2_req_op, m_l2_req_id, m_l2_req_addr, m_l2_req_data, m_l2_req_last}
  ));

  l2_srsp_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_srsp_valid && !m_l2_srsp_ready |=> m_l2_srsp_valid &&
      $stable(
      {m_l2_srsp_op, m_l2_srsp_state, m_l2_srsp_addr, m_l2_srsp_data, m_l2_srsp_last}
  ));

  l2_gack_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_gack_valid && !m_l2_gack_ready |=> m_l2_gack_valid && $stable(
      m_l2_gack_id
  ));

  tlb_req_hold :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_tlb_req_valid && !m_tlb_req_ready |=> m_tlb_req_valid &&
      $stable(
      {m_tlb_req_id, m_tlb_req_tid, m_tlb_req_vpn, m_tlb_req_asid, m_tlb_req_write}
  ));

  // Keep WriteBack beats together
  l2_writeback_second_beat :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && m_l2_req_ready && m_l2_req_op == `TKY_L2_WRITEBACK && !m_l2_req_last |=>
      m_l2_req_valid && m_l2_req_op == `TKY_L2_WRITEBACK && m_l2_req_last &&
      $stable(
      m_l2_req_id
  ) && $stable(
      m_l2_req_addr
  ));

  l2_read_single_beat :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && m_l2_req_op != `TKY_L2_WRITEBACK |-> m_l2_req_last);

  // Accept responses in bounded time
  l2_rsp_accept_bound :
  assert property (@(posedge clk) disable iff (!checks_on) rsp_wait_reg <= 4'(RSP_ACCEPT_BOUND));

  // Keep what was dispatched into each LQ index
  localparam int LQ_SLOTS = 1 << `TKY_LQ_IDX_W;
  localparam int ENTRY_W = `TKY_TID_W + `TKY_ROB_W + `TKY_SIZE_W + 1;

  logic [ENTRY_W-1:0] dispatched_reg[LQ_SLOTS];

  always_ff @(posedge clk) begin
    for (int k = 0; k < 2; k++) begin
      if (rst_n && s_disp_ld_valid[k]) begin
        dispatched_reg[s_disp_ld_lq_idx[k*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]] <= {
          s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W],
          s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W],
          s_disp_ld_size[k*`TKY_SIZE_W+:`TKY_SIZE_W],
          s_disp_ld_signed[k]
        };
      end
    end
  end

  // Check the issue fields against the dispatch of their LQ index, which may be in the same cycle
  logic [ENTRY_W-1:0] dispatch_now[2];

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      dispatch_now[k] = {
        s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W],
        s_disp_ld_rob[k*`TKY_ROB_W+:`TKY_ROB_W],
        s_disp_ld_size[k*`TKY_SIZE_W+:`TKY_SIZE_W],
        s_disp_ld_signed[k]
      };
    end
  end

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_issue
      wire [`TKY_LQ_IDX_W-1:0] issue_idx = s_ldis_lq_idx[port*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W];
      wire [ENTRY_W-1:0] issued = {
        s_ldis_tid[port*`TKY_TID_W+:`TKY_TID_W],
        s_ldis_rob[port*`TKY_ROB_W+:`TKY_ROB_W],
        s_ldis_size[port*`TKY_SIZE_W+:`TKY_SIZE_W],
        s_ldis_signed[port]
      };
      wire [1:0] same_cycle = {
        s_disp_ld_valid[1] && s_disp_ld_lq_idx[`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W] == issue_idx,
        s_disp_ld_valid[0] && s_disp_ld_lq_idx[0+:`TKY_LQ_IDX_W] == issue_idx
      };
      wire [ENTRY_W-1:0] expected = same_cycle[1] ? dispatch_now[1] :
          same_cycle[0] ? dispatch_now[0] : dispatched_reg[issue_idx];

      issue_fields_match_dispatch :
      assert property (@(posedge clk) disable iff (!checks_on) s_ldis_valid[port] |->
          issued == expected)
      else
        $error(
            "issue port %0d: fields differ from the dispatch of LQ index %0d",
            port,
            s_ldis_lq_idx[port*`TKY_LQ_IDX_W+:`TKY_LQ_IDX_W]
        );
    end
  endgenerate

  // Pair wakeups with cancels and results
  genvar pipe;
  generate
    for (pipe = 0; pipe < 2; pipe = pipe + 1) begin : g_pipe
      cancel_after_wakeup :
      assert property (@(posedge clk) disable iff (!checks_on) m_ldcan_valid[pipe] |-> $past(
          m_ldwk_valid[pipe], 2
      ));

      result_after_wakeup :
      assert property (@(posedge clk) disable iff (!checks_on) m_ldres_valid[pipe] |-> $past(
          m_ldwk_valid[pipe], 3
      ) && !$past(
          m_ldcan_valid[pipe], 1
      ));

      result_names_woken_load :
      assert property (@(posedge clk) disable iff (!checks_on)
          m_ldres_valid[pipe] |->
          m_ldres_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W] == $past(
          m_ldwk_rob[pipe*`TKY_ROB_W+:`TKY_ROB_W], 3
      ) && m_ldres_tid[pipe*`TKY_TID_W+:`TKY_TID_W] == $past(
          m_ldwk_tid[pipe*`TKY_TID_W+:`TKY_TID_W], 3
      ));
    end
  endgenerate

endmodule

bind tky_lsu tky_lsu_sva #(
    .THREADS(THREADS)
) u_tky_lsu_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_disp_ld_credit(s_disp_ld_credit),
    .s_disp_st_credit(s_disp_st_credit),
    .s_disp_ld_valid (s_disp_ld_valid),
    .s_disp_ld_tid   (s_disp_ld_tid),
    .s_disp_ld_rob   (s_disp_ld_rob),
    .s_disp_ld_size  (s_disp_ld_size),
    .s_disp_ld_signed(s_disp_ld_signed),
    .s_disp_ld_lq_idx(s_disp_ld_lq_idx),
    .s_ldis_valid    (s_ldis_valid),
    .s_ldis_lq_idx   (s_ldis_lq_idx),
    .s_ldis_tid      (s_ldis_tid),
    .s_ldis_rob      (s_ldis_rob),
    .s_ldis_size     (s_ldis_size),
    .s_ldis_signed   (s_ldis_signed),
    .s_ldis_ready    (s_ldis_ready),
    .s_sta_ready     (s_sta_ready),
    .s_std_ready     (s_std_ready),
    .s_stcmt_ready   (s_stcmt_ready),
    .s_sfence_ready  (s_sfence_ready),
    .m_ldwk_valid    (m_ldwk_valid),
    .m_ldwk_tid      (m_ldwk_tid),
    .m_ldwk_rob      (m_ldwk_rob),
    .m_ldcan_valid   (m_ldcan_valid),
    .m_ldres_valid   (m_ldres_valid),
    .m_ldres_tid     (m_ldres_tid),
    .m_ldres_rob     (m_ldres_rob),
    .m_rpl_valid     (m_rpl_valid),
    .m_stc_valid     (m_stc_valid),
    .m_l2_req_valid  (m_l2_req_valid),
    .m_l2_req_ready  (m_l2_req_ready),
    .m_l2_req_op     (m_l2_req_op),
    .m_l2_req_id     (m_l2_req_id),
    .m_l2_req_addr   (m_l2_req_addr),
    .m_l2_req_data   (m_l2_req_data),
    .m_l2_req_last   (m_l2_req_last),
    .s_l2_rsp_valid  (s_l2_rsp_valid),
    .s_l2_rsp_ready  (s_l2_rsp_ready),
    .s_l2_snp_ready  (s_l2_snp_ready),
    .m_l2_srsp_valid (m_l2_srsp_valid),
    .m_l2_srsp_ready (m_l2_srsp_ready),
    .m_l2_srsp_op    (m_l2_srsp_op),
    .m_l2_srsp_state (m_l2_srsp_state),
    .m_l2_srsp_addr  (m_l2_srsp_addr),
    .m_l2_srsp_data  (m_l2_srsp_data),
    .m_l2_srsp_last  (m_l2_srsp_last),
    .m_l2_gack_valid (m_l2_gack_valid),
    .m_l2_gack_ready (m_l2_gack_ready),
    .m_l2_gack_id    (m_l2_gack_id),
    .m_tlb_req_valid (m_tlb_req_valid),
    .m_tlb_req_ready (m_tlb_req_ready),
    .m_tlb_req_id    (m_tlb_req_id),
    .m_tlb_req_tid   (m_tlb_req_tid),
    .m_tlb_req_vpn   (m_tlb_req_vpn),
    .m_tlb_req_asid  (m_tlb_req_asid),
    .m_tlb_req_write (m_tlb_req_write),
    .s_tlb_rsp_ready (s_tlb_rsp_ready),
    .s_apb_pready    (s_apb_pready)
);
