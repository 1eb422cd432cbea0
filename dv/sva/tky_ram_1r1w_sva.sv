// RAM wrapper checker

module tky_ram_1r1w_sva #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input wire              clk,
    input wire              rst_n,
    input wire              rd_en,
    input wire [ADDR_W-1:0] rd_addr,
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_mask
);

  // Check only after the first reset, because inputs are random before it
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  wire checking = rst_n & reset_seen;

  // Enables are always known
  a_rd_en_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(rd_en));
  a_wr_en_known :
  assert property (@(posedge clk) disable iff (!checking) !$isunknown(wr_en));

  // Addresses are known and in range
  a_rd_addr_valid :
  assert property (@(posedge clk) disable iff (!checking) rd_en |-> !$isunknown(
      rd_addr
  ) && (int'(rd_addr) < DEPTH));
  a_wr_addr_valid :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> !$isunknown(
      wr_addr
  ) && (int'(wr_addr) < DEPTH));

  // A write carries a known mask
  a_wr_mask_known :
  assert property (@(posedge clk) disable iff (!checking) wr_en |-> !$isunknown(wr_mask));

  // Reach a read and a write of one row together
  c_same_row :
  cover property (@(posedge clk) disable iff (!checking) rd_en && wr_en && (rd_addr == wr_addr));

endmodule

bind tky_ram_1r1w tky_ram_1r1w_sva #(
    .DEPTH (DEPTH),
    .WIDTH (WIDTH),
    .ADDR_W(ADDR_W)
) u_tky_ram_1r1w_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .wr_mask(wr_mask)
);
