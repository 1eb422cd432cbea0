// Store queue age matrix checker

`include "tky_lsu_defs.vh"

module tky_sq_age_sva #(
    parameter N = 48
) (
    input wire           clk,
    input wire           rst_n,
    input wire [  N-1:0] disp_hot,
    input wire [  N-1:0] ent_valid,
    input wire [N*N-1:0] age_reg
);

  // Arm the checks once reset has been applied
  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      // A new entry is younger than every live entry and older than none
      a_age_new :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          disp_hot[i] |=> (age_reg[i*N+:N] == $past(ent_valid)) && ~|(age_reg & column(i)));
    end
  endgenerate

  // Mask of the bits of one column
  function automatic [N*N-1:0] column;
    input integer index;
    integer row;
    begin
      column = {(N * N) {1'b0}};
      for (row = 0; row < N; row = row + 1) column[row*N+index] = 1'b1;
    end
  endfunction

endmodule

bind tky_sq_age tky_sq_age_sva #(
    .N(SQ_DEPTH)
) u_tky_sq_age_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .disp_hot (disp_hot),
    .ent_valid(ent_valid),
    .age_reg  (age_reg)
);
