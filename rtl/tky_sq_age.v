// Store queue age matrix

`include "tky_lsu_defs.vh"

module tky_sq_age #(
    parameter SQ_DEPTH = 48
) (
    input wire clk,
    input wire rst_n,

    // Dispatch
    input wire                     s_disp_st_valid,
    input wire [`TKY_SQ_IDX_W-1:0] disp_sq_idx,
    input wire [     SQ_DEPTH-1:0] ent_valid,

    // Row i holds the entries older than entry i
    output wire [SQ_DEPTH*SQ_DEPTH-1:0] ent_age
);

  localparam N = SQ_DEPTH;

  reg [  N-1:0] disp_hot;
  reg [N*N-1:0] age_reg;
  reg [N*N-1:0] age_next;

  // Decode the dispatch
  always @(*) begin : dispatch_decode
    integer i;
    for (i = 0; i < N; i = i + 1) begin
      disp_hot[i] = s_disp_st_valid && (disp_sq_idx == i[`TKY_SQ_IDX_W-1:0]);
    end
  end

  // Order a new entry after every live one
  always @(*) begin : age_update
    integer i;
    integer j;
    age_next = age_reg;
    for (i = 0; i < N; i = i + 1) begin
      if (disp_hot[i]) begin
        age_next[i*N+:N] = ent_valid;
        for (j = 0; j < N; j = j + 1) age_next[j*N+i] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) age_reg <= {(N * N) {1'b0}};
    else age_reg <= age_next;
  end

  assign ent_age = age_reg;

endmodule
