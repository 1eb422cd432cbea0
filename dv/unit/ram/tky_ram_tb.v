// RAM wrapper testbench top

module tky_ram_tb #(
    parameter A_DEPTH = 64,
    parameter A_WIDTH = 352,
    parameter B_DEPTH = 200,
    parameter B_WIDTH = 70,
    parameter C_DEPTH = 16,
    parameter C_WIDTH = 40,
    parameter D_DEPTH = 256,
    parameter D_WIDTH = 100,
    parameter E_DEPTH = 64,
    parameter E_WIDTH = 64,
    parameter E_MACRO = 1
) (
    input wire clk,
    input wire rst_n,

    // Tag-shaped array
    input  wire                       a_rd_en,
    input  wire [$clog2(A_DEPTH)-1:0] a_rd_addr,
    output wire [        A_WIDTH-1:0] a_rd_data,
    input  wire                       a_wr_en,
    input  wire [$clog2(A_DEPTH)-1:0] a_wr_addr,
    input  wire [        A_WIDTH-1:0] a_wr_mask,
    input  wire [        A_WIDTH-1:0] a_wr_data,

    // Array with row tiles and a partial column
    input  wire                       b_rd_en,
    input  wire [$clog2(B_DEPTH)-1:0] b_rd_addr,
    output wire [        B_WIDTH-1:0] b_rd_data,
    input  wire                       b_wr_en,
    input  wire [$clog2(B_DEPTH)-1:0] b_wr_addr,
    input  wire [        B_WIDTH-1:0] b_wr_mask,
    input  wire [        B_WIDTH-1:0] b_wr_data,

    // Array small enough to stay in flops
    input  wire                       c_rd_en,
    input  wire [$clog2(C_DEPTH)-1:0] c_rd_addr,
    output wire [        C_WIDTH-1:0] c_rd_data,
    input  wire                       c_wr_en,
    input  wire [$clog2(C_DEPTH)-1:0] c_wr_addr,
    input  wire [        C_WIDTH-1:0] c_wr_mask,
    input  wire [        C_WIDTH-1:0] c_wr_data,

    // Array on 128-row tiles with a partial column
    input  wire                       d_rd_en,
    input  wire [$clog2(D_DEPTH)-1:0] d_rd_addr,
    output wire [        D_WIDTH-1:0] d_rd_data,
    input  wire                       d_wr_en,
    input  wire [$clog2(D_DEPTH)-1:0] d_wr_addr,
    input  wire [        D_WIDTH-1:0] d_wr_mask,
    input  wire [        D_WIDTH-1:0] d_wr_data,

    // Array of exactly one tile, mapped on request
    input  wire                       e_rd_en,
    input  wire [$clog2(E_DEPTH)-1:0] e_rd_addr,
    output wire [        E_WIDTH-1:0] e_rd_data,
    input  wire                       e_wr_en,
    input  wire [$clog2(E_DEPTH)-1:0] e_wr_addr,
    input  wire [        E_WIDTH-1:0] e_wr_mask,
    input  wire [        E_WIDTH-1:0] e_wr_data
);

  tky_ram_1r1w #(
      .DEPTH(A_DEPTH),
      .WIDTH(A_WIDTH)
  ) u_ram_a (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (a_rd_en),
      .rd_addr(a_rd_addr),
      .rd_data(a_rd_data),
      .wr_en  (a_wr_en),
      .wr_addr(a_wr_addr),
      .wr_mask(a_wr_mask),
      .wr_data(a_wr_data)
  );

  tky_ram_1r1w #(
      .DEPTH(B_DEPTH),
      .WIDTH(B_WIDTH)
  ) u_ram_b (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (b_rd_en),
      .rd_addr(b_rd_addr),
      .rd_data(b_rd_data),
      .wr_en  (b_wr_en),
      .wr_addr(b_wr_addr),
      .wr_mask(b_wr_mask),
      .wr_data(b_wr_data)
  );

  tky_ram_1r1w #(
      .DEPTH(C_DEPTH),
      .WIDTH(C_WIDTH)
  ) u_ram_c (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (c_rd_en),
      .rd_addr(c_rd_addr),
      .rd_data(c_rd_data),
      .wr_en  (c_wr_en),
      .wr_addr(c_wr_addr),
      .wr_mask(c_wr_mask),
      .wr_data(c_wr_data)
  );

  tky_ram_1r1w #(
      .DEPTH(D_DEPTH),
      .WIDTH(D_WIDTH)
  ) u_ram_d (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (d_rd_en),
      .rd_addr(d_rd_addr),
      .rd_data(d_rd_data),
      .wr_en  (d_wr_en),
      .wr_addr(d_wr_addr),
      .wr_mask(d_wr_mask),
      .wr_data(d_wr_data)
  );

  tky_ram_1r1w #(
      .DEPTH(E_DEPTH),
      .WIDTH(E_WIDTH),
      .MACRO(E_MACRO)
  ) u_ram_e (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (e_rd_en),
      .rd_addr(e_rd_addr),
      .rd_data(e_rd_data),
      .wr_en  (e_wr_en),
      .wr_addr(e_wr_addr),
      .wr_mask(e_wr_mask),
      .wr_data(e_wr_data)
  );

endmodule
