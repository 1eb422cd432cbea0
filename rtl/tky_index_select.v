// Store queue field select by index

`include "tky_lsu_defs.vh"

module tky_index_select #(
    parameter DEPTH = 48,
    parameter WIDTH = 1
) (
    input  wire [  DEPTH*WIDTH-1:0] vector,
    input  wire [`TKY_SQ_IDX_W-1:0] index,
    output reg  [        WIDTH-1:0] value
);

  localparam IDX_W = `TKY_SQ_IDX_W;

  // Give zero for an index past the last entry
  always @(*) begin : select_field
    integer n;

    value = {WIDTH{1'b0}};
    for (n = 0; n < DEPTH; n = n + 1) begin
      if (index == n[IDX_W-1:0]) value = value | vector[n*WIDTH+:WIDTH];
    end
  end

endmodule
