// L1 data banks

`include "tky_lsu_defs.vh"

module tky_l1_data (
    input wire clk,
    input wire rst_n,

    // Load pipe reads, one bank each
    input  wire [                 1:0] rd_en,
    input  wire [   2*`TKY_BANK_W-1:0] rd_bank,
    input  wire [    2*`TKY_SET_W-1:0] rd_set,
    output wire [2*`TKY_LINE_BITS-1:0] pipe_rd_data,

    // Control pipe reads, any set of banks
    input  wire [               `TKY_BANKS-1:0] ctrl_rd_en_banks,
    input  wire [               `TKY_SET_W-1:0] ctrl_rd_set,
    output wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] ctrl_rd_data,

    // Write port, one set across banks
    input wire [               `TKY_BANKS-1:0] wr_en,
    input wire [               `TKY_SET_W-1:0] wr_set,
    input wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] wr_mask,
    input wire [`TKY_BANKS*`TKY_LINE_BITS-1:0] wr_data
);

  localparam PIPES = 2;

  wire [`TKY_BANK_W-1:0] pipe_bank[0:PIPES-1];
  wire [`TKY_SET_W-1:0] pipe_set[0:PIPES-1];

  reg [`TKY_BANK_W-1:0] pipe_bank_reg[0:PIPES-1];

  genvar pipe;
  generate
    for (pipe = 0; pipe < PIPES; pipe = pipe + 1) begin : g_pipe

      assign pipe_bank[pipe] = rd_bank[pipe*`TKY_BANK_W+:`TKY_BANK_W];
      assign pipe_set[pipe]  = rd_set[pipe*`TKY_SET_W+:`TKY_SET_W];

      // Remember the bank to steer its row back
      always @(posedge clk) begin
        if (!rst_n) begin
          pipe_bank_reg[pipe] <= {`TKY_BANK_W{1'b0}};
        end else if (rd_en[pipe]) begin
          pipe_bank_reg[pipe] <= pipe_bank[pipe];
        end
      end

      assign pipe_rd_data[pipe*`TKY_LINE_BITS+:`TKY_LINE_BITS] =
          ctrl_rd_data[pipe_bank_reg[pipe]*`TKY_LINE_BITS+:`TKY_LINE_BITS];

    end
  endgenerate

  genvar bank;
  generate
    for (bank = 0; bank < `TKY_BANKS; bank = bank + 1) begin : g_bank

      wire                  pipe0_hit = rd_en[0] & (pipe_bank[0] == bank);
      wire                  pipe1_hit = rd_en[1] & (pipe_bank[1] == bank);
      wire                  bank_rd;
      wire [`TKY_SET_W-1:0] bank_set;

      // Give the control pipe the bank first, then pipe 0
      assign bank_rd = ctrl_rd_en_banks[bank] | pipe0_hit | pipe1_hit;
      assign bank_set = ctrl_rd_en_banks[bank] ? ctrl_rd_set :
                        pipe0_hit              ? pipe_set[0] :
                                                 pipe_set[1];

      tky_ram_1r1w #(
          .DEPTH(`TKY_SETS),
          .WIDTH(`TKY_LINE_BITS)
      ) u_ram (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (bank_rd),
          .rd_addr(bank_set),
          .rd_data(ctrl_rd_data[bank*`TKY_LINE_BITS+:`TKY_LINE_BITS]),
          .wr_en  (wr_en[bank]),
          .wr_addr(wr_set),
          .wr_mask(wr_mask[bank*`TKY_LINE_BITS+:`TKY_LINE_BITS]),
          .wr_data(wr_data[bank*`TKY_LINE_BITS+:`TKY_LINE_BITS])
      );

    end
  endgenerate

endmodule
