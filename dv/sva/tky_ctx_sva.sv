// Context slot checker

`include "tky_lsu_defs.vh"

module tky_ctx_sva #(
    parameter THREADS = 2
) (
    input wire                                       clk,
    input wire                                       rst_n,
    input wire [   `TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [               `TKY_MAX_THREADS-1:0] ctx_sv39,
    input wire [   `TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,
    input wire [`TKY_MAX_THREADS*`TKY_CTX_SLOTS-1:0] ctx_flush,
    input wire [    `TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    input wire [               `TKY_MAX_THREADS-1:0] ctx_ready,
    input wire [`TKY_MAX_THREADS*`TKY_CTX_SLOTS-1:0] pending_reg,
    input wire                                       pflush_valid,
    input wire [                     `TKY_TID_W-1:0] pflush_tid,
    input wire [                     `TKY_CTX_W-1:0] pflush_slot
);

  localparam SLOTS = `TKY_CTX_SLOTS;
  localparam PARTS = `TKY_MAX_THREADS * SLOTS;
  localparam FLUSH_BOUND = PARTS;

  wire [PARTS-1:0] served = pflush_valid ? ({{(PARTS - 1) {1'b0}}, 1'b1} << {pflush_tid, pflush_slot}) :
      {PARTS{1'b0}};

  // Check nothing before the first reset, because the state starts random
  reg armed_reg;
  initial armed_reg = 1'b0;
  always @(posedge clk) if (!rst_n) armed_reg <= 1'b1;
  wire off = !rst_n || !armed_reg;

  // Count the cycles each request and each pending flush has waited
  reg [PARTS-1:0] request_reg;
  reg [3:0] request_age_reg[0:PARTS-1];
  reg [3:0] pending_age_reg[0:PARTS-1];
  always @(posedge clk) begin : age_requests
    integer i;

    for (i = 0; i < PARTS; i = i + 1) begin
      if (!rst_n) begin
        request_reg[i] <= 1'b0;
        request_age_reg[i] <= 4'd0;
        pending_age_reg[i] <= 4'd0;
      end else begin
        request_reg[i] <= ctx_flush[i] || (request_reg[i] && !served[i]);
        request_age_reg[i] <= (request_reg[i] && !served[i]) ? request_age_reg[i] + 4'd1 : 4'd0;
        pending_age_reg[i] <= (pending_reg[i] && !served[i]) ? pending_age_reg[i] + 4'd1 : 4'd0;
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_part
      // Serve every flush within one cycle per partition
      assert property (@(posedge clk) disable iff (off) pending_age_reg[g] < FLUSH_BOUND)
      else $error("ctx: flush of partition %0d pending for %0d cycles", g, FLUSH_BOUND);

      assert property (@(posedge clk) disable iff (off) request_age_reg[g] <= FLUSH_BOUND)
      else $error("ctx: CTX_FLUSH request of partition %0d not served in time", g);
    end

    for (g = 0; g < `TKY_MAX_THREADS; g = g + 1) begin : g_thread
      wire [`TKY_PRIV_W-1:0] priv = ctx_priv[g*`TKY_PRIV_W+:`TKY_PRIV_W];
      wire translate = ctx_sv39[g] && (priv != `TKY_PRIV_M);
      wire [`TKY_PRIV_W+`TKY_ASID_W:0] key = {
        priv, translate, translate ? ctx_asid[g*`TKY_ASID_W+:`TKY_ASID_W] : {`TKY_ASID_W{1'b0}}
      };

      // Keep the slot while the context holds
      reg [`TKY_PRIV_W+`TKY_ASID_W:0] key_d1_reg;
      reg [`TKY_PRIV_W+`TKY_ASID_W:0] key_d2_reg;
      reg [`TKY_CTX_W-1:0] slot_d1_reg;
      reg live_d1_reg;
      reg live_d2_reg;
      always @(posedge clk) begin
        key_d1_reg  <= key;
        key_d2_reg  <= key_d1_reg;
        slot_d1_reg <= ctx_slot[g*`TKY_CTX_W+:`TKY_CTX_W];
        live_d1_reg <= rst_n;
        live_d2_reg <= rst_n && live_d1_reg;
      end

      assert property (@(posedge clk) disable iff (off)
                       live_d2_reg && key_d1_reg == key_d2_reg |->
                       ctx_slot[g*`TKY_CTX_W+:`TKY_CTX_W] == slot_d1_reg)
      else $error("ctx: thread %0d slot moved without a context change", g);

      // Hold ready low while the current slot waits for its flush
      assert property (@(posedge clk) disable iff (off)
                       ctx_ready[g] == !pending_reg[g*SLOTS+ctx_slot[g*`TKY_CTX_W+:`TKY_CTX_W]])
      else $error("ctx: thread %0d ready while its slot has a flush pending", g);
    end
  endgenerate

  // Flush only a pending partition of a present thread
  assert property (@(posedge clk) disable iff (off) pflush_valid |-> |(served & pending_reg))
  else $error("ctx: flush of a partition with no request");

  assert property (@(posedge clk) disable iff (off) pflush_valid |-> (THREADS > 1) || !pflush_tid)
  else $error("ctx: flush of an absent thread");

endmodule

bind tky_ctx tky_ctx_sva #(
    .THREADS(THREADS)
) u_tky_ctx_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .ctx_priv    (ctx_priv),
    .ctx_sv39    (ctx_sv39),
    .ctx_asid    (ctx_asid),
    .ctx_flush   (ctx_flush),
    .ctx_slot    (ctx_slot),
    .ctx_ready   (ctx_ready),
    .pending_reg (pending_reg),
    .pflush_valid(pflush_valid),
    .pflush_tid  (pflush_tid),
    .pflush_slot (pflush_slot)
);
