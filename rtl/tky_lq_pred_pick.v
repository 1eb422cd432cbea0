// Two lowest requests

module tky_lq_pred_pick #(
    parameter WIDTH = 64,
    parameter IDX_W = 6
) (
    input  wire [WIDTH-1:0] request,
    output reg              first_valid,
    output reg  [IDX_W-1:0] first_idx,
    output reg              second_valid,
    output reg  [IDX_W-1:0] second_idx
);

  // Scan down, so that the lowest request ends up first
  always @* begin : pick_two
    integer i;

    first_valid  = 1'b0;
    first_idx    = {IDX_W{1'b0}};
    second_valid = 1'b0;
    second_idx   = {IDX_W{1'b0}};
    for (i = WIDTH - 1; i >= 0; i = i - 1) begin
      if (request[i]) begin
        second_valid = first_valid;
        second_idx   = first_idx;
        first_valid  = 1'b1;
        first_idx    = i[IDX_W-1:0];
      end
    end
  end

endmodule
