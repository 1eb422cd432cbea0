// Store queue data fields

`include "tky_lsu_defs.vh"

module tky_sq_data #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,

    // Entry state
    input wire [SQ_DEPTH-1:0] ent_valid,

    // Store data
    input wire                     s_std_valid,
    input wire [`TKY_SQ_IDX_W-1:0] s_std_sq_idx,
    input wire [    `TKY_XLEN-1:0] s_std_data,

    // Atomic operand, read a cycle after its pick
    input  wire [ `TKY_MAX_THREADS*SQ_DEPTH-1:0] atomic_hot,
    output reg  [`TKY_MAX_THREADS*`TKY_XLEN-1:0] m_amo_data,

    // Entry data
    output wire [SQ_DEPTH*`TKY_XLEN-1:0] ent_data
);

  localparam N = SQ_DEPTH;

  reg [          N-1:0] std_hot;
  reg [N*`TKY_XLEN-1:0] data_reg;
  reg [N*`TKY_XLEN-1:0] data_next;

  // Decode the store data
  always @(*) begin : event_decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      std_hot[i] = s_std_valid && (s_std_sq_idx == i[`TKY_SQ_IDX_W-1:0]) && ent_valid[i];
    end
  end

  // Take the data
  always @(*) begin : entry_next
    integer i;
    data_next = data_reg;
    for (i = 0; i < N; i = i + 1) begin
      if (std_hot[i]) data_next[i*`TKY_XLEN+:`TKY_XLEN] = s_std_data;
    end
  end

  // Store the data without reset, because the data valid bit guards it
  always @(posedge clk) begin : update_entries
    data_reg <= data_next;
  end

  // Read the operand of each thread's atomic
  always @(posedge clk) begin : atomic_read
    integer i;
    integer t;
    reg [`TKY_XLEN-1:0] picked;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      picked = {`TKY_XLEN{1'b0}};
      for (i = 0; i < N; i = i + 1) begin
        if (atomic_hot[t*N+i]) picked = picked | data_reg[i*`TKY_XLEN+:`TKY_XLEN];
      end
      m_amo_data[t*`TKY_XLEN+:`TKY_XLEN] <= picked;
    end
  end

  assign ent_data = data_reg;

endmodule
