// Load-address predictor training fields

`include "tky_lsu_defs.vh"

module tky_lap_table #(
    parameter READS = 4,
    parameter HINTS = 2,
    parameter ROW_W = 110
) (
    input wire clk,
    input wire rst_n,

    // Reads, data in the next cycle
    input  wire [               READS-1:0] rd_en,
    input  wire [READS*`TKY_LAP_IDX_W-1:0] rd_entry,
    output reg  [         READS*ROW_W-1:0] rd_data,

    // Buffer hits and newest set of the last HINTS read ports, worked out by the reader
    input wire [  HINTS-1:0] hint_set,
    input wire [2*HINTS-1:0] hint_pend,
    input wire [2*HINTS-1:0] hint_done,

    // Buffer state for the hints
    output wire [                 1:0] pend_valid,
    output wire [2*`TKY_LAP_IDX_W-1:0] pend_entry,
    output wire [                 1:0] write_keep,
    output wire [           READS-1:0] read_set,

    // Training writes, slot 1 younger
    input wire [                 1:0] wr_valid,
    input wire [2*`TKY_LAP_IDX_W-1:0] wr_entry,
    input wire [         2*ROW_W-1:0] wr_data
);

  localparam ENTRIES = `TKY_LAP_ENTRIES;
  localparam ENTRY_W = `TKY_LAP_IDX_W;
  localparam SETS = 2;
  localparam HALVES = 2;
  localparam COPIES = SETS * HALVES;

  // Rows being written
  reg  [        1:0] pend_valid_reg;
  reg  [ENTRY_W-1:0] pend_entry_reg [             0:1];
  reg  [  ROW_W-1:0] pend_data_reg  [             0:1];

  // Write set holding the newest copy of each row
  reg  [ENTRIES-1:0] newest_reg;
  reg  [ENTRIES-1:0] newest_next;

  wire [  ROW_W-1:0] ram_data       [0:READS*COPIES-1];

  // Keep only the younger of two writes to one row
  wire [        1:0] wr_keep;

  assign wr_keep[1] = wr_valid[1];
  assign wr_keep[0] = wr_valid[0] &&
      !(wr_valid[1] && wr_entry[0+:ENTRY_W] == wr_entry[ENTRY_W+:ENTRY_W]);

  // Duplicate each write set for every read port, and split it into halves by the top entry bit.
  // A half fills one row of macros, so the wrapper needs no row select, whose single flop would
  // drive every bit of the row. The half is chosen with the set below.
  genvar port, set, half;
  generate
    for (port = 0; port < READS; port = port + 1) begin : g_port
      for (set = 0; set < SETS; set = set + 1) begin : g_set
        for (half = 0; half < HALVES; half = half + 1) begin : g_half
          tky_ram_1r1w #(
              .DEPTH(ENTRIES / HALVES),
              .WIDTH(ROW_W)
          ) u_ram (
              .clk    (clk),
              .rst_n  (rst_n),
              .rd_en  (rd_en[port]),
              .rd_addr(rd_entry[port*ENTRY_W+:ENTRY_W-1]),
              .rd_data(ram_data[(port*SETS+set)*HALVES+half]),
              .wr_en  (pend_valid_reg[set] && pend_entry_reg[set][ENTRY_W-1] == half),
              .wr_addr(pend_entry_reg[set][ENTRY_W-2:0]),
              .wr_mask({ROW_W{1'b1}}),
              .wr_data(pend_data_reg[set])
          );
        end
      end
    end
  endgenerate

  // Find the buffer hits and the newest set of each read while its address is presented, so the
  // read cycle only selects. The pending rows become the written rows, and the new writes the
  // pending rows, at the same edge as the address.
  reg [READS*SETS-1:0] pend_hit_next;
  reg [READS*SETS-1:0] done_hit_next;
  reg [     READS-1:0] set_next;

  always @* begin : find_hits
    integer p;
    integer s;

    for (p = 0; p < READS - HINTS; p = p + 1) begin
      set_next[p] = newest_next[rd_entry[p*ENTRY_W+:ENTRY_W]];
      for (s = 0; s < SETS; s = s + 1) begin
        pend_hit_next[p*SETS+s] = wr_keep[s] && wr_entry[s*ENTRY_W+:ENTRY_W] == rd_entry[p*ENTRY_W+:ENTRY_W];
        done_hit_next[p*SETS+s] = pend_valid_reg[s] && pend_entry_reg[s] == rd_entry[p*ENTRY_W+:ENTRY_W];
      end
    end
    for (p = READS - HINTS; p < READS; p = p + 1) begin
      set_next[p] = hint_set[p-(READS-HINTS)];
      pend_hit_next[p*SETS+:SETS] = hint_pend[(p-(READS-HINTS))*SETS+:SETS];
      done_hit_next[p*SETS+:SETS] = hint_done[(p-(READS-HINTS))*SETS+:SETS];
    end
  end

  // Show the buffer state to the reader
  assign pend_valid = pend_valid_reg;
  assign pend_entry = {pend_entry_reg[1], pend_entry_reg[0]};
  assign write_keep = wr_keep;
  assign read_set   = set_next;

  // Choose each bit of a read while its address is presented, from the four copies of its row
  // and the row that the write buffer will hold. A select shared by the whole row would fan out to
  // every bit, which costs the read cycle a long buffer chain, so each bit keeps its own select
  // per copy. A buffered row loads its own bits into every select, and the AND of the first two
  // selects returns them.
  reg [READS*COPIES*ROW_W-1:0] sel_next;
  reg [READS*COPIES*ROW_W-1:0] sel_reg;
  reg [             ROW_W-1:0] buffer_row;
  reg                          buffer_hit;

  always @* begin : choose_bits
    integer p;
    integer s;
    integer c;

    for (p = 0; p < READS; p = p + 1) begin
      buffer_hit = (|pend_hit_next[p*SETS+:SETS]) || (|done_hit_next[p*SETS+:SETS]);
      buffer_row = pend_data_reg[0];
      for (s = 0; s < SETS; s = s + 1) begin
        if (done_hit_next[p*SETS+s]) buffer_row = pend_data_reg[s];
      end
      for (s = 0; s < SETS; s = s + 1) begin
        if (pend_hit_next[p*SETS+s]) buffer_row = wr_data[s*ROW_W+:ROW_W];
      end
      for (c = 0; c < COPIES; c = c + 1) begin
        if (buffer_hit) begin
          sel_next[(p*COPIES+c)*ROW_W+:ROW_W] = buffer_row;
        end else begin
          sel_next[(p*COPIES+c)*ROW_W+:ROW_W] = {ROW_W{
            c[1:0] == {set_next[p], rd_entry[p*ENTRY_W+ENTRY_W-1]}
          }};
        end
      end
    end
  end

  // Merge the copies and the buffered row bit by bit
  always @* begin : merge_bits
    integer p;
    integer c;

    for (p = 0; p < READS; p = p + 1) begin
      rd_data[p*ROW_W+:ROW_W] = sel_reg[(p*COPIES)*ROW_W+:ROW_W] &
          sel_reg[(p*COPIES+1)*ROW_W+:ROW_W];
      for (c = 0; c < COPIES; c = c + 1) begin
        rd_data[p*ROW_W+:ROW_W] = rd_data[p*ROW_W+:ROW_W] |
            (ram_data[p*COPIES+c] & sel_reg[(p*COPIES+c)*ROW_W+:ROW_W]);
      end
    end
  end

  // Point each written row at its set
  always @* begin : find_newest
    integer s;

    newest_next = newest_reg;
    for (s = 0; s < SETS; s = s + 1) begin
      if (pend_valid_reg[s]) newest_next[pend_entry_reg[s]] = s[0];
    end
  end

  always @(posedge clk) begin : update_control
    if (!rst_n) begin
      pend_valid_reg <= 2'b00;
      newest_reg <= {ENTRIES{1'b0}};
    end else begin
      pend_valid_reg <= wr_keep;
      newest_reg <= newest_next;
    end
  end

  // Keep buffered rows without reset because their valid bits guard them
  always @(posedge clk) begin : update_buffer
    integer s;
    integer p;

    for (s = 0; s < SETS; s = s + 1) begin
      pend_entry_reg[s] <= wr_entry[s*ENTRY_W+:ENTRY_W];
      pend_data_reg[s]  <= wr_data[s*ROW_W+:ROW_W];
    end
    for (p = 0; p < READS; p = p + 1) begin
      if (rd_en[p]) sel_reg[p*COPIES*ROW_W+:COPIES*ROW_W] <= sel_next[p*COPIES*ROW_W+:COPIES*ROW_W];
    end
  end

endmodule
