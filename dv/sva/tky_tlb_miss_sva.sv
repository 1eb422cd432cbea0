// DTLB miss unit checker

`include "tky_lsu_defs.vh"

module tky_tlb_miss_sva #(
    parameter THREADS    = 2,
    parameter MISS_PORTS = 3
) (
    input wire                                  clk,
    input wire                                  rst_n,
    input wire [                MISS_PORTS-1:0] req_valid_reg,
    input wire [     MISS_PORTS*`TKY_TID_W-1:0] req_tid_reg,
    input wire [     MISS_PORTS*`TKY_VPN_W-1:0] req_vpn_reg,
    input wire [    MISS_PORTS*`TKY_ASID_W-1:0] req_asid_reg,
    input wire [                MISS_PORTS-1:0] req_write_reg,
    input wire [                MISS_PORTS-1:0] miss_rsp_accepted,
    input wire [                MISS_PORTS-1:0] miss_rsp_full,
    input wire [MISS_PORTS*`TKY_WALK_IDX_W-1:0] miss_rsp_walk_id,
    input wire [                           1:0] write_reg,
    input wire                                  m_tlb_req_valid,
    input wire                                  m_tlb_req_ready,
    input wire [           `TKY_WALK_IDX_W-1:0] m_tlb_req_id,
    input wire [                `TKY_TID_W-1:0] m_tlb_req_tid,
    input wire [                `TKY_VPN_W-1:0] m_tlb_req_vpn,
    input wire [               `TKY_ASID_W-1:0] m_tlb_req_asid,
    input wire                                  m_tlb_req_write,
    input wire                                  s_tlb_rsp_valid,
    input wire                                  s_tlb_rsp_ready,
    input wire [           `TKY_WALK_IDX_W-1:0] s_tlb_rsp_id,
    input wire [                           1:0] state_0,
    input wire [                           1:0] state_1,
    input wire [                `TKY_TID_W-1:0] tid_0,
    input wire [                `TKY_TID_W-1:0] tid_1,
    input wire [                `TKY_VPN_W-1:0] vpn_0,
    input wire [                `TKY_VPN_W-1:0] vpn_1,
    input wire [               `TKY_ASID_W-1:0] asid_0,
    input wire [               `TKY_ASID_W-1:0] asid_1,
    input wire                                  walk_done_valid,
    input wire [           `TKY_WALK_IDX_W-1:0] walk_done_id,
    input wire                                  fill_valid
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

  localparam WALK_IDLE = 2'd0;
  localparam WALK_SENT = 2'd2;

  wire [1:0] state_of_rsp = s_tlb_rsp_id ? state_1 : state_0;
  wire [1:0] state_of_done = walk_done_id ? state_1 : state_0;
  wire [1:0] busy = {state_1 != WALK_IDLE, state_0 != WALK_IDLE};

  genvar r;
  generate
    for (r = 0; r < MISS_PORTS; r = r + 1) begin : g_port
      // Answer every registered miss once
      assert property (@(posedge clk) disable iff (!checks_on)
                       req_valid_reg[r] |-> (miss_rsp_accepted[r] ^ miss_rsp_full[r]))
      else $error("tlb_miss port %0d: miss not answered exactly once", r);

      assert property (@(posedge clk) disable iff (!checks_on)
                       !req_valid_reg[r] |-> !miss_rsp_accepted[r] && !miss_rsp_full[r])
      else $error("tlb_miss port %0d: answer without a miss", r);

      // Hold the page of an accepted miss in its slot until the slot's answer, so that every
      // later answer of that slot is the miss's own
      wire [`TKY_WALK_IDX_W-1:0] id = miss_rsp_walk_id[r*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W];
      wire answered = walk_done_valid && (walk_done_id == id);
      reg held_check;
      reg held_accept;
      reg held_id;
      reg held_write;
      reg [`TKY_TID_W-1:0] held_tid;
      reg [`TKY_VPN_W-1:0] held_vpn;
      reg [`TKY_ASID_W-1:0] held_asid;

      always @(posedge clk) begin
        held_check  <= rst_n && miss_rsp_accepted[r] && !answered;
        held_accept <= rst_n && miss_rsp_accepted[r];
        held_id     <= id;
        held_write  <= req_write_reg[r];
        held_tid    <= req_tid_reg[r*`TKY_TID_W+:`TKY_TID_W];
        held_vpn    <= req_vpn_reg[r*`TKY_VPN_W+:`TKY_VPN_W];
        held_asid   <= req_asid_reg[r*`TKY_ASID_W+:`TKY_ASID_W];
      end

      wire same_tid = (THREADS == 1) || ((held_id ? tid_1 : tid_0) == held_tid);
      wire same_page = same_tid && ((held_id ? vpn_1 : vpn_0) == held_vpn) &&
          ((held_id ? asid_1 : asid_0) == held_asid);

      assert property (@(posedge clk) disable iff (!checks_on)
                       held_check |-> busy[held_id] && same_page)
      else $error("tlb_miss port %0d: accepted miss left its walk slot before the answer", r);

      // Never let a miss without write intent wait for a walk with write intent
      assert property (@(posedge clk) disable iff (!checks_on)
                       held_accept && !held_write |-> !write_reg[held_id])
      else $error("tlb_miss port %0d: miss without write intent joined a write walk", r);
    end
  endgenerate

  // Hold the request until it is taken
  assert property (@(posedge clk) disable iff (!checks_on)
                   m_tlb_req_valid && !m_tlb_req_ready |=>
                   m_tlb_req_valid && $stable(
      m_tlb_req_id
  ) && $stable(
      m_tlb_req_tid
  ) && $stable(
      m_tlb_req_vpn
  ) && $stable(
      m_tlb_req_asid
  ) && $stable(
      m_tlb_req_write
  ))
  else $error("tlb_miss: request changed before it was taken");

  // Take a response only for a walk that was sent
  assert property (@(posedge clk) disable iff (!checks_on)
                   s_tlb_rsp_valid && s_tlb_rsp_ready |-> (state_of_rsp == WALK_SENT) &&
                   !(walk_done_valid && (walk_done_id == s_tlb_rsp_id)))
  else $error("tlb_miss: response for walk %0d that is not outstanding", s_tlb_rsp_id);

  assert property (@(posedge clk) disable iff (!checks_on)
                   walk_done_valid |-> (state_of_done == WALK_SENT))
  else $error("tlb_miss: walk done for an idle slot");

  assert property (@(posedge clk) disable iff (!checks_on) fill_valid |-> walk_done_valid)
  else $error("tlb_miss: install without a finished walk");

  // Never run two walks of one page, whatever their intent
  assert property (@(posedge clk) disable iff (!checks_on)
                   (state_0 != WALK_IDLE) && (state_1 != WALK_IDLE) |->
                   !((tid_0 == tid_1) && (vpn_0 == vpn_1) && (asid_0 == asid_1)))
  else $error("tlb_miss: two walks for the same page");

endmodule

bind tky_tlb_miss tky_tlb_miss_sva #(
    .THREADS(THREADS),
    .MISS_PORTS(MISS_PORTS)
) u_tky_tlb_miss_sva (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid_reg(req_valid_reg),
    .req_tid_reg(req_tid_reg),
    .req_vpn_reg(req_vpn_reg),
    .req_asid_reg(req_asid_reg),
    .req_write_reg(req_write_reg),
    .miss_rsp_accepted(miss_rsp_accepted),
    .miss_rsp_full(miss_rsp_full),
    .miss_rsp_walk_id(miss_rsp_walk_id),
    .write_reg(write_reg),
    .m_tlb_req_valid(m_tlb_req_valid),
    .m_tlb_req_ready(m_tlb_req_ready),
    .m_tlb_req_id(m_tlb_req_id),
    .m_tlb_req_tid(m_tlb_req_tid),
    .m_tlb_req_vpn(m_tlb_req_vpn),
    .m_tlb_req_asid(m_tlb_req_asid),
    .m_tlb_req_write(m_tlb_req_write),
    .s_tlb_rsp_valid(s_tlb_rsp_valid),
    .s_tlb_rsp_ready(s_tlb_rsp_ready),
    .s_tlb_rsp_id(s_tlb_rsp_id),
    .state_0(state_reg[0]),
    .state_1(state_reg[1]),
    .tid_0(tid_reg[0]),
    .tid_1(tid_reg[1]),
    .vpn_0(vpn_reg[0]),
    .vpn_1(vpn_reg[1]),
    .asid_0(asid_reg[0]),
    .asid_1(asid_reg[1]),
    .walk_done_valid(walk_done_valid),
    .walk_done_id(walk_done_id),
    .fill_valid(fill_valid)
);
