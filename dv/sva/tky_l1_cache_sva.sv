// L1 grant-ack bound checker

`include "tky_lsu_defs.vh"
`include "tky_mem_defs.vh"

module tky_l1_cache_sva (
    input wire                       clk,
    input wire                       rst_n,
    input wire                       fill_done_valid,
    input wire [`TKY_MSHR_IDX_W-1:0] fill_done_idx,
    input wire                       mshr_fill_valid,
    input wire                       mshr_fill_error,
    input wire [`TKY_MSHR_IDX_W-1:0] mshr_fill_idx,
    input wire                       m_l2_gack_valid,
    input wire                       m_l2_gack_ready,
    input wire [   `TKY_L2_ID_W-1:0] m_l2_gack_id
);

  localparam SLOTS = 1 << `TKY_MSHR_IDX_W;
  localparam [31:0] BOUND = {27'd0, `TKY_GACK_HOLD_MAX};

  // Check only after a reset, because flops start random
  reg         reset_seen;
  wire        checks_on = rst_n & reset_seen;

  // Acks owed, with the cycle of their install or errored response
  reg  [31:0] now_reg;
  reg         owed_reg                                      [0:SLOTS-1];
  reg         installed_reg                                 [0:SLOTS-1];
  reg  [31:0] stamp_reg                                     [0:SLOTS-1];
  wire        gack_take = m_l2_gack_valid & m_l2_gack_ready;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // Track the owed acks
  always @(posedge clk) begin : owed_track
    integer i;
    if (!rst_n) begin
      now_reg <= 32'd0;
      for (i = 0; i < SLOTS; i = i + 1) begin
        owed_reg[i]      <= 1'b0;
        installed_reg[i] <= 1'b0;
        stamp_reg[i]     <= 32'd0;
      end
    end else begin
      now_reg <= now_reg + 32'd1;
      if (gack_take) begin
        owed_reg[m_l2_gack_id] <= 1'b0;
      end
      if (fill_done_valid) begin
        owed_reg[fill_done_idx]      <= 1'b1;
        installed_reg[fill_done_idx] <= 1'b1;
        stamp_reg[fill_done_idx]     <= now_reg;
      end
      if (mshr_fill_valid && mshr_fill_error) begin
        owed_reg[mshr_fill_idx]      <= 1'b1;
        installed_reg[mshr_fill_idx] <= 1'b0;
        stamp_reg[mshr_fill_idx]     <= now_reg;
      end
    end
  end

  // Offer only owed acks
  a_gack_owed :
  assert property (@(posedge clk) disable iff (!checks_on) m_l2_gack_valid |-> owed_reg[m_l2_gack_id])
  else $error("grant ack for MSHR %0d that owes none", m_l2_gack_id);

  genvar entry;
  generate
    for (entry = 0; entry < SLOTS; entry = entry + 1) begin : g_entry

      // Offer acks in the order of their installs and errored responses
      a_gack_order :
      assert property (@(posedge clk) disable iff (!checks_on)
          m_l2_gack_valid && owed_reg[entry] && (m_l2_gack_id != entry) |->
          stamp_reg[entry] > stamp_reg[m_l2_gack_id])
      else
        $error(
            "grant ack of MSHR %0d offered ahead of the older one of MSHR %0d", m_l2_gack_id, entry
        );

      // Keep the port busy once an install is 16 cycles old, whatever the L2's ready does
      a_gack_bound :
      assert property (@(posedge clk) disable iff (!checks_on)
          owed_reg[entry] && installed_reg[entry] && (now_reg - stamp_reg[entry] >= BOUND) |->
          m_l2_gack_valid)
      else $error("grant ack of MSHR %0d not offered %0d cycles after its install", entry, BOUND);
    end
  endgenerate

  // Reach an ack that the L2 stalls
  c_gack_stalled :
  cover property (@(posedge clk) disable iff (!checks_on)
      m_l2_gack_valid && !m_l2_gack_ready ##1 m_l2_gack_valid && !m_l2_gack_ready);

endmodule

bind tky_l1_cache tky_l1_cache_sva u_tky_l1_cache_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .fill_done_valid(fill_done_valid),
    .fill_done_idx  (fill_done_idx),
    .mshr_fill_valid(mshr_fill_valid),
    .mshr_fill_error(mshr_fill_error),
    .mshr_fill_idx  (mshr_fill_idx),
    .m_l2_gack_valid(m_l2_gack_valid),
    .m_l2_gack_ready(m_l2_gack_ready),
    .m_l2_gack_id   (m_l2_gack_id)
);
