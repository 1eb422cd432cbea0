// L2 channel interface

`include "tky_lsu_defs.vh"

module tky_l2_if (
    input wire clk,
    input wire rst_n,

    // Read requests from the MSHRs
    input  wire                        mreq_valid,
    input  wire [   `TKY_L2_REQ_W-1:0] mreq_op,
    input  wire [ `TKY_MSHR_IDX_W-1:0] mreq_idx,
    input  wire [`TKY_LINE_ADDR_W-1:0] mreq_line,
    output wire                        mreq_take,

    // WriteBacks from the write-back buffer
    input  wire                        wbreq_valid,
    input  wire [  `TKY_WBB_IDX_W-1:0] wbreq_idx,
    input  wire [`TKY_LINE_ADDR_W-1:0] wbreq_line,
    input  wire [  `TKY_LINE_BITS-1:0] wbreq_data,
    output wire                        wbreq_take,

    // Grant acks from the MSHRs
    input  wire                       gack_valid,
    input  wire [`TKY_MSHR_IDX_W-1:0] gack_idx,
    output wire                       gack_take,

    // Fill offered to the control pipe
    output wire                       fill_valid,
    output wire [`TKY_MSHR_IDX_W-1:0] fill_idx,
    output wire [    `TKY_MESI_W-1:0] fill_state,
    output wire                       fill_upgrade,
    output wire [ `TKY_LINE_BITS-1:0] fill_data,
    input  wire                       fill_take,

    // Errored responses and write-back acks
    output wire                       rsp_err_valid,
    output wire [`TKY_MSHR_IDX_W-1:0] rsp_err_idx,
    output wire                       wbb_ack_valid,
    output wire [ `TKY_WBB_IDX_W-1:0] wbb_ack_idx,

    // Snoop offered to the control pipe
    output wire                        snoop_valid,
    output wire [   `TKY_L2_SNP_W-1:0] snoop_op,
    output wire [`TKY_LINE_ADDR_W-1:0] snoop_line,
    input  wire                        snoop_take,

    // Snoop response from the control pipe
    input  wire                        srsp_push,
    input  wire [  `TKY_L2_SRSP_W-1:0] srsp_op,
    input  wire [     `TKY_MESI_W-1:0] srsp_state,
    input  wire [`TKY_LINE_ADDR_W-1:0] srsp_line,
    input  wire [  `TKY_LINE_BITS-1:0] srsp_data,
    output wire                        srsp_empty,

    // L2 request
    output wire                        m_l2_req_valid,
    input  wire                        m_l2_req_ready,
    output wire [   `TKY_L2_REQ_W-1:0] m_l2_req_op,
    output wire [    `TKY_L2_ID_W-1:0] m_l2_req_id,
    output wire [`TKY_LINE_ADDR_W-1:0] m_l2_req_addr,
    output wire [  `TKY_BEAT_BITS-1:0] m_l2_req_data,
    output wire                        m_l2_req_last,

    // L2 response
    input  wire                      s_l2_rsp_valid,
    output wire                      s_l2_rsp_ready,
    input  wire [ `TKY_L2_RSP_W-1:0] s_l2_rsp_op,
    input  wire [  `TKY_L2_ID_W-1:0] s_l2_rsp_id,
    input  wire [   `TKY_MESI_W-1:0] s_l2_rsp_state,
    input  wire                      s_l2_rsp_error,
    input  wire [`TKY_BEAT_BITS-1:0] s_l2_rsp_data,
    input  wire                      s_l2_rsp_last,

    // L2 snoop
    input  wire                        s_l2_snp_valid,
    output wire                        s_l2_snp_ready,
    input  wire [   `TKY_L2_SNP_W-1:0] s_l2_snp_op,
    input  wire [`TKY_LINE_ADDR_W-1:0] s_l2_snp_addr,

    // L2 snoop response
    output wire                        m_l2_srsp_valid,
    input  wire                        m_l2_srsp_ready,
    output wire [  `TKY_L2_SRSP_W-1:0] m_l2_srsp_op,
    output wire [     `TKY_MESI_W-1:0] m_l2_srsp_state,
    output wire [`TKY_LINE_ADDR_W-1:0] m_l2_srsp_addr,
    output wire [  `TKY_BEAT_BITS-1:0] m_l2_srsp_data,
    output wire                        m_l2_srsp_last,

    // L2 grant ack
    output wire                    m_l2_gack_valid,
    input  wire                    m_l2_gack_ready,
    output wire [`TKY_L2_ID_W-1:0] m_l2_gack_id
);

  // Request output register
  reg                         request_valid_reg;
  reg  [   `TKY_L2_REQ_W-1:0] request_op_reg;
  reg  [    `TKY_L2_ID_W-1:0] request_id_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] request_addr_reg;
  reg  [  `TKY_BEAT_BITS-1:0] request_low_reg;
  reg  [  `TKY_BEAT_BITS-1:0] request_high_reg;
  reg                         request_two_beats_reg;
  reg                         request_beat_reg;

  // Response buffer
  reg                         response_full_reg;
  reg                         response_beat_reg;
  reg  [   `TKY_L2_RSP_W-1:0] response_op_reg;
  reg  [ `TKY_MSHR_IDX_W-1:0] response_idx_reg;
  reg  [     `TKY_MESI_W-1:0] response_state_reg;
  reg                         response_error_reg;
  reg  [  `TKY_BEAT_BITS-1:0] response_low_reg;
  reg  [  `TKY_BEAT_BITS-1:0] response_high_reg;
  reg                         ack_valid_reg;
  reg  [  `TKY_WBB_IDX_W-1:0] ack_idx_reg;

  // Snoop register and snoop response buffer
  reg                         snoop_valid_reg;
  reg  [   `TKY_L2_SNP_W-1:0] snoop_op_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] snoop_line_reg;
  reg                         srsp_valid_reg;
  reg  [  `TKY_L2_SRSP_W-1:0] srsp_op_reg;
  reg  [     `TKY_MESI_W-1:0] srsp_state_reg;
  reg  [`TKY_LINE_ADDR_W-1:0] srsp_line_reg;
  reg  [  `TKY_BEAT_BITS-1:0] srsp_low_reg;
  reg  [  `TKY_BEAT_BITS-1:0] srsp_high_reg;
  reg                         srsp_beat_reg;

  // Grant ack register
  reg                         gack_valid_reg;
  reg  [ `TKY_MSHR_IDX_W-1:0] gack_idx_reg;

  wire                        request_last = ~request_two_beats_reg | request_beat_reg;
  wire                        request_load = ~request_valid_reg | (m_l2_req_ready & request_last);
  wire                        rsp_beat = s_l2_rsp_valid & s_l2_rsp_ready;
  wire                        srsp_last = (srsp_op_reg == `TKY_L2_SRSP_ACK) | srsp_beat_reg;
  wire                        gack_load = ~gack_valid_reg | m_l2_gack_ready;
  wire                        mreq_ok;

  // Hold back a request whose MSHR number still names a grant ack the L2 has not taken. The MSHR
  // is freed when its ack enters the output register, so the number can come back before then.
  assign mreq_ok = mreq_valid & ~(gack_valid_reg & (gack_idx_reg == mreq_idx));

  // Load the request register, WriteBacks first
  assign wbreq_take = request_load & wbreq_valid;
  assign mreq_take = request_load & ~wbreq_valid & mreq_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_valid_reg <= 1'b0;
      request_beat_reg <= 1'b0;
      request_two_beats_reg <= 1'b0;
    end else if (request_load) begin
      request_valid_reg <= wbreq_valid | mreq_ok;
      request_beat_reg <= 1'b0;
      request_two_beats_reg <= wbreq_valid;
    end else if (m_l2_req_ready) begin
      request_beat_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (wbreq_take) begin
      request_op_reg   <= `TKY_L2_WRITEBACK;
      request_id_reg   <= {{(`TKY_L2_ID_W - `TKY_WBB_IDX_W) {1'b0}}, wbreq_idx};
      request_addr_reg <= wbreq_line;
      request_low_reg  <= wbreq_data[0+:`TKY_BEAT_BITS];
      request_high_reg <= wbreq_data[`TKY_BEAT_BITS+:`TKY_BEAT_BITS];
    end else if (mreq_take) begin
      request_op_reg   <= mreq_op;
      request_id_reg   <= mreq_idx;
      request_addr_reg <= mreq_line;
      request_low_reg  <= {`TKY_BEAT_BITS{1'b0}};
      request_high_reg <= {`TKY_BEAT_BITS{1'b0}};
    end
  end

  assign m_l2_req_valid = request_valid_reg;
  assign m_l2_req_op    = request_op_reg;
  assign m_l2_req_id    = request_id_reg;
  assign m_l2_req_addr  = request_addr_reg;
  assign m_l2_req_data  = request_beat_reg ? request_high_reg : request_low_reg;
  assign m_l2_req_last  = request_last;

  // Collect response beats
  assign s_l2_rsp_ready = rst_n & ~response_full_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      response_full_reg <= 1'b0;
      response_beat_reg <= 1'b0;
      response_error_reg <= 1'b0;
      ack_valid_reg <= 1'b0;
    end else begin
      ack_valid_reg <= rsp_beat & (s_l2_rsp_op == `TKY_L2_RSP_WB_ACK);
      if (response_full_reg & (fill_take | response_error_reg)) begin
        response_full_reg  <= 1'b0;
        response_beat_reg  <= 1'b0;
        response_error_reg <= 1'b0;
      end else if (rsp_beat & (s_l2_rsp_op != `TKY_L2_RSP_WB_ACK)) begin
        response_error_reg <= response_error_reg | s_l2_rsp_error;
        if (s_l2_rsp_last) begin
          response_full_reg <= 1'b1;
        end else begin
          response_beat_reg <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rsp_beat) begin
      ack_idx_reg <= s_l2_rsp_id[`TKY_WBB_IDX_W-1:0];
    end
    if (rsp_beat & (s_l2_rsp_op != `TKY_L2_RSP_WB_ACK)) begin
      response_op_reg    <= s_l2_rsp_op;
      response_idx_reg   <= s_l2_rsp_id;
      response_state_reg <= s_l2_rsp_state;
      if (response_beat_reg) begin
        response_high_reg <= s_l2_rsp_data;
      end else begin
        response_low_reg <= s_l2_rsp_data;
      end
    end
  end

  assign fill_valid = response_full_reg & ~response_error_reg;
  assign fill_idx = response_idx_reg;
  assign fill_state = (response_op_reg == `TKY_L2_RSP_UPG_ACK) ? `TKY_MESI_E : response_state_reg;
  assign fill_upgrade = (response_op_reg == `TKY_L2_RSP_UPG_ACK);
  assign fill_data = {response_high_reg, response_low_reg};
  assign rsp_err_valid = response_full_reg & response_error_reg;
  assign rsp_err_idx = response_idx_reg;
  assign wbb_ack_valid = ack_valid_reg;
  assign wbb_ack_idx = ack_idx_reg;

  // Hold one snoop until the control pipe takes it
  assign s_l2_snp_ready = rst_n & ~snoop_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snoop_valid_reg <= 1'b0;
    end else if (s_l2_snp_valid & s_l2_snp_ready) begin
      snoop_valid_reg <= 1'b1;
    end else if (snoop_take) begin
      snoop_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_l2_snp_valid & s_l2_snp_ready) begin
      snoop_op_reg   <= s_l2_snp_op;
      snoop_line_reg <= s_l2_snp_addr;
    end
  end

  assign snoop_valid = snoop_valid_reg;
  assign snoop_op    = snoop_op_reg;
  assign snoop_line  = snoop_line_reg;

  // Send the snoop response
  always @(posedge clk) begin
    if (!rst_n) begin
      srsp_valid_reg <= 1'b0;
      srsp_beat_reg  <= 1'b0;
    end else if (srsp_push) begin
      srsp_valid_reg <= 1'b1;
      srsp_beat_reg  <= 1'b0;
    end else if (srsp_valid_reg & m_l2_srsp_ready) begin
      if (srsp_last) begin
        srsp_valid_reg <= 1'b0;
      end else begin
        srsp_beat_reg <= 1'b1;
      end
    end
  end

  // Send zero data with an Ack. The control pipe passes the write-back
  // buffer's first entry when no entry holds the snooped line, which is
  // unknown before the first eviction and another line's data after it.
  wire [`TKY_LINE_BITS-1:0] srsp_line_data;

  assign srsp_line_data = (srsp_op == `TKY_L2_SRSP_DATA) ? srsp_data : {`TKY_LINE_BITS{1'b0}};

  always @(posedge clk) begin
    if (srsp_push) begin
      srsp_op_reg    <= srsp_op;
      srsp_state_reg <= srsp_state;
      srsp_line_reg  <= srsp_line;
      srsp_low_reg    <= srsp_line_data[0+:`TKY_BEAT_BITS];
      srsp_high_reg    <= srsp_line_data[`TKY_BEAT_BITS+:`TKY_BEAT_BITS];
    end
  end

  assign srsp_empty      = ~srsp_valid_reg;
  assign m_l2_srsp_valid = srsp_valid_reg;
  assign m_l2_srsp_op    = srsp_op_reg;
  assign m_l2_srsp_state = srsp_state_reg;
  assign m_l2_srsp_addr  = srsp_line_reg;
  assign m_l2_srsp_data  = srsp_beat_reg ? srsp_high_reg : srsp_low_reg;
  assign m_l2_srsp_last  = srsp_last;

  // Send grant acks
  assign gack_take       = gack_load & gack_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      gack_valid_reg <= 1'b0;
    end else if (gack_load) begin
      gack_valid_reg <= gack_valid;
    end
  end

  always @(posedge clk) begin
    if (gack_take) begin
      gack_idx_reg <= gack_idx;
    end
  end

  assign m_l2_gack_valid = gack_valid_reg;
  assign m_l2_gack_id    = gack_idx_reg;

endmodule
