// L2 interface checker

`include "tky_lsu_defs.vh"

module tky_l2_if_sva (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        m_l2_req_valid,
    input wire                        m_l2_req_ready,
    input wire [   `TKY_L2_REQ_W-1:0] m_l2_req_op,
    input wire [    `TKY_L2_ID_W-1:0] m_l2_req_id,
    input wire [`TKY_LINE_ADDR_W-1:0] m_l2_req_addr,
    input wire [  `TKY_BEAT_BITS-1:0] m_l2_req_data,
    input wire                        m_l2_req_last,
    input wire                        s_l2_rsp_ready,
    input wire                        s_l2_snp_ready,
    input wire                        m_l2_srsp_valid,
    input wire                        m_l2_srsp_ready,
    input wire [  `TKY_L2_SRSP_W-1:0] m_l2_srsp_op,
    input wire [     `TKY_MESI_W-1:0] m_l2_srsp_state,
    input wire [`TKY_LINE_ADDR_W-1:0] m_l2_srsp_addr,
    input wire [  `TKY_BEAT_BITS-1:0] m_l2_srsp_data,
    input wire                        m_l2_srsp_last,
    input wire                        m_l2_gack_valid,
    input wire                        m_l2_gack_ready,
    input wire [    `TKY_L2_ID_W-1:0] m_l2_gack_id,
    input wire                        fill_valid,
    input wire                        fill_take,
    input wire                        snoop_valid,
    input wire                        snoop_take,
    input wire                        srsp_push,
    input wire                        srsp_empty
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

  // Hold every offer steady until it is taken
  a_req_stable :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && !m_l2_req_ready |=> m_l2_req_valid && $stable(
      {m_l2_req_op, m_l2_req_id, m_l2_req_addr, m_l2_req_data, m_l2_req_last}
  ));
  a_srsp_stable :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_srsp_valid && !m_l2_srsp_ready |=> m_l2_srsp_valid && $stable(
      {m_l2_srsp_op, m_l2_srsp_state, m_l2_srsp_addr, m_l2_srsp_data, m_l2_srsp_last}
  ));

  // An Ack carries no line, so its data bits are zero
  a_srsp_ack_zero :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_srsp_valid && (m_l2_srsp_op == `TKY_L2_SRSP_ACK) |-> m_l2_srsp_data == {`TKY_BEAT_BITS{1'b0}});

  a_gack_stable :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_gack_valid && !m_l2_gack_ready |=> m_l2_gack_valid && $stable(
      m_l2_gack_id
  ));

  // Never reuse an MSHR number whose grant ack the L2 has not taken
  a_req_id_acked :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && (m_l2_req_op != `TKY_L2_WRITEBACK) && m_l2_gack_valid
      |-> m_l2_gack_id != m_l2_req_id);

  // WriteBacks carry two beats and every other request one
  a_req_beats :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && m_l2_req_ready && !m_l2_req_last |-> m_l2_req_op == `TKY_L2_WRITEBACK);
  a_wb_second_beat :
  assert property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && m_l2_req_ready && !m_l2_req_last |=> m_l2_req_valid && m_l2_req_last &&
      (m_l2_req_op == `TKY_L2_WRITEBACK));

  // Responses are accepted within the stated bound of 4 cycles
  reg [2:0] rsp_wait_reg;

  always @(posedge clk) begin
    if (!rst_n || s_l2_rsp_ready) begin
      rsp_wait_reg <= 3'd0;
    end else if (rsp_wait_reg != 3'd7) begin
      rsp_wait_reg <= rsp_wait_reg + 3'd1;
    end
  end

  a_rsp_ready_bound :
  assert property (@(posedge clk) disable iff (!checks_on) rsp_wait_reg <= 3'd4);

  // Internal handshakes
  a_fill_take :
  assert property (@(posedge clk) disable iff (!checks_on) fill_take |-> fill_valid);
  a_snoop_take :
  assert property (@(posedge clk) disable iff (!checks_on) snoop_take |-> snoop_valid);
  a_srsp_room :
  assert property (@(posedge clk) disable iff (!checks_on) srsp_push |-> srsp_empty);

  // No snoop is taken while one is held
  a_snoop_ready :
  assert property (@(posedge clk) disable iff (!checks_on) snoop_valid |-> !s_l2_snp_ready);

  // Reach a stalled WriteBack and a held response buffer
  c_wb_stall :
  cover property (@(posedge clk) disable iff (!checks_on)
      m_l2_req_valid && !m_l2_req_ready && (m_l2_req_op == `TKY_L2_WRITEBACK));
  c_rsp_held :
  cover property (@(posedge clk) disable iff (!checks_on) !s_l2_rsp_ready [* 3]);

endmodule

bind tky_l2_if tky_l2_if_sva u_tky_l2_if_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .m_l2_req_valid (m_l2_req_valid),
    .m_l2_req_ready (m_l2_req_ready),
    .m_l2_req_op    (m_l2_req_op),
    .m_l2_req_id    (m_l2_req_id),
    .m_l2_req_addr  (m_l2_req_addr),
    .m_l2_req_data  (m_l2_req_data),
    .m_l2_req_last  (m_l2_req_last),
    .s_l2_rsp_ready (s_l2_rsp_ready),
    .s_l2_snp_ready (s_l2_snp_ready),
    .m_l2_srsp_valid(m_l2_srsp_valid),
    .m_l2_srsp_ready(m_l2_srsp_ready),
    .m_l2_srsp_op   (m_l2_srsp_op),
    .m_l2_srsp_state(m_l2_srsp_state),
    .m_l2_srsp_addr (m_l2_srsp_addr),
    .m_l2_srsp_data (m_l2_srsp_data),
    .m_l2_srsp_last (m_l2_srsp_last),
    .m_l2_gack_valid(m_l2_gack_valid),
    .m_l2_gack_ready(m_l2_gack_ready),
    .m_l2_gack_id   (m_l2_gack_id),
    .fill_valid     (fill_valid),
    .fill_take      (fill_take),
    .snoop_valid    (snoop_valid),
    .snoop_take     (snoop_take),
    .srsp_push      (srsp_push),
    .srsp_empty     (srsp_empty)
);
