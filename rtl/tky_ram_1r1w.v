// One-read one-write RAM wrapper

module tky_ram_1r1w #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter MACRO  = 0,
    parameter ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input wire clk,
    input wire rst_n,

    // Read port
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data,

    // Write port
    input wire              wr_en,
    input wire [ADDR_W-1:0] wr_addr,
    input wire [ WIDTH-1:0] wr_mask,
    input wire [ WIDTH-1:0] wr_data
);

  // Block writes in reset so no port accepts a transfer then
  wire write = wr_en & rst_n;

`ifdef TKY_ASAP7_MACROS
  // Keep arrays of 4,096 bits or less in flops unless MACRO asks for tiles
  localparam USE_MACROS = (DEPTH * WIDTH > 4096 || MACRO == 1) ? 1 : 0;
`else
  localparam USE_MACROS = 0;
`endif

  generate
    if (USE_MACROS == 0) begin : g_flops

      reg     [WIDTH-1:0] mem       [0:DEPTH-1];
      reg     [WIDTH-1:0] data_reg;
      integer             bit_index;

      // Read the old row, then merge the masked write
      always @(posedge clk) begin
        if (rd_en) begin
          data_reg <= mem[rd_addr];
        end
        if (write) begin
          for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
            if (wr_mask[bit_index]) begin
              mem[wr_addr][bit_index] <= wr_data[bit_index];
            end
          end
        end
      end

      assign rd_data = data_reg;

    end else begin : g_macros

      // Take the 128-row macro when whole tiles of it fill the depth
      localparam TALL_TILES = (DEPTH % 128 == 0) ? 1 : 0;
      localparam TILE_ROWS = (TALL_TILES == 1) ? 128 : 64;
      localparam TILE_BITS = 64;
      localparam TILE_ADDR_W = (TALL_TILES == 1) ? 7 : 6;
      localparam ROW_TILES = (DEPTH + TILE_ROWS - 1) / TILE_ROWS;
      localparam COL_TILES = (WIDTH + TILE_BITS - 1) / TILE_BITS;
      localparam ROW_SEL_W = (ROW_TILES > 1) ? $clog2(ROW_TILES) : 1;

      wire [TILE_ADDR_W-1:0] tile_rd_addr;
      wire [TILE_ADDR_W-1:0] tile_wr_addr;

      // The last column tile drives more bits than the array uses
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COL_TILES*TILE_BITS-1:0] tile_rd_data[0:ROW_TILES-1];
      /* verilator lint_on UNUSEDSIGNAL */

      // Zero-extend short addresses
      if (ADDR_W >= TILE_ADDR_W) begin : g_addr_wide
        assign tile_rd_addr = rd_addr[TILE_ADDR_W-1:0];
        assign tile_wr_addr = wr_addr[TILE_ADDR_W-1:0];
      end else begin : g_addr_short
        assign tile_rd_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign tile_wr_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
      end

      genvar row, col;
      for (row = 0; row < ROW_TILES; row = row + 1) begin : g_row

        wire row_rd;
        wire row_wr;

        // Select one row tile
        if (ROW_TILES > 1) begin : g_row_sel
          assign row_rd = rd_en & (rd_addr[ADDR_W-1:TILE_ADDR_W] == row);
          assign row_wr = write & (wr_addr[ADDR_W-1:TILE_ADDR_W] == row);
        end else begin : g_row_one
          assign row_rd = rd_en;
          assign row_wr = write;
        end

        for (col = 0; col < COL_TILES; col = col + 1) begin : g_col

          wire [TILE_BITS-1:0] tile_mask;
          wire [TILE_BITS-1:0] tile_data;

          // Mask off the unused bits of a partial tile
          if ((col + 1) * TILE_BITS <= WIDTH) begin : g_full
            assign tile_mask = wr_mask[col*TILE_BITS+:TILE_BITS];
            assign tile_data = wr_data[col*TILE_BITS+:TILE_BITS];
          end else begin : g_part
            localparam PART_BITS = WIDTH - col * TILE_BITS;
            assign tile_mask = {{(TILE_BITS - PART_BITS) {1'b0}}, wr_mask[WIDTH-1:col*TILE_BITS]};
            assign tile_data = {{(TILE_BITS - PART_BITS) {1'b0}}, wr_data[WIDTH-1:col*TILE_BITS]};
          end

          if (TALL_TILES == 1) begin : g_tall
            fakeregfile_128x64 u_tile (
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[row][col*TILE_BITS+:TILE_BITS]),
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (tile_wr_addr),
                .wmask_in (tile_mask),
                .wdata_in (tile_data)
            );
          end else begin : g_short
            fakeregfile_64x64 u_tile (
                .rclk     (clk),
                .ren_in   (row_rd),
                .raddr_in (tile_rd_addr),
                .rdata_out(tile_rd_data[row][col*TILE_BITS+:TILE_BITS]),
                .wclk     (clk),
                .wen_in   (row_wr),
                .waddr_in (tile_wr_addr),
                .wmask_in (tile_mask),
                .wdata_in (tile_data)
            );
          end

        end

      end

      if (ROW_TILES > 1) begin : g_row_mux

        reg [ROW_SEL_W-1:0] row_sel_reg;

        // Remember which row tile was read
        always @(posedge clk) begin
          if (!rst_n) begin
            row_sel_reg <= {ROW_SEL_W{1'b0}};
          end else if (rd_en) begin
            row_sel_reg <= rd_addr[ADDR_W-1:TILE_ADDR_W];
          end
        end

        assign rd_data = tile_rd_data[row_sel_reg][WIDTH-1:0];

      end else begin : g_row_direct
        assign rd_data = tile_rd_data[0][WIDTH-1:0];
      end

    end
  endgenerate

endmodule
