// Store queue data fields

`include "tky_lsu_defs.vh"

module tky_sq_data #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,

    // Entry state
    input wire [SQ_DEPTH-1:0] ent_valid,
    input wire [SQ_DEPTH-1:0] ent_tid,
    input wire [SQ_DEPTH-1:0] ent_issued,
    input wire [SQ_DEPTH-1:0] ent_answered,

    // Store data
    input wire                     s_std_valid,
    input wire [`TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input wire [    `TKY_XLEN-1:0] s_std_data,

    // Atomic result
    input wire                  s_amo_valid,
    input wire [`TKY_TID_W-1:0] s_amo_tid,
    input wire [ `TKY_XLEN-1:0] s_amo_data,

    // Entry data
    output wire [SQ_DEPTH*`TKY_XLEN-1:0] ent_data
);

  localparam N = SQ_DEPTH;

  reg [          N-1:0] std_hot;
  reg [          N-1:0] answer_hot;
  reg [N*`TKY_XLEN-1:0] data_reg;
  reg [N*`TKY_XLEN-1:0] data_next;

  // Decode the store data and the atomic result
  always @(*) begin : event_decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      std_hot[i] = s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && ent_valid[i];
      answer_hot[i] = s_amo_valid && ent_valid[i] && ent_issued[i] && !ent_answered[i] &&
          (ent_tid[i] == s_amo_tid);
    end
  end

  // Take the data, then an atomic result in place of the operand
  always @(*) begin : entry_next
    integer i;
    data_next = data_reg;
    for (i = 0; i < N; i = i + 1) begin
      if (std_hot[i]) data_next[i*`TKY_XLEN+:`TKY_XLEN] = s_std_data;
      if (answer_hot[i]) data_next[i*`TKY_XLEN+:`TKY_XLEN] = s_amo_data;
    end
  end

  // Store the data without reset, because the data valid bit guards it
  always @(posedge clk) begin : update_entries
    data_reg <= data_next;
  end

  assign ent_data = data_reg;

endmodule
