// Write-back buffer

`include "tky_lsu_defs.vh"

module tky_wbb (
    input wire clk,
    input wire rst_n,

    // Dirty victim from the control pipe
    input  wire                        alloc_valid,
    input  wire [`TKY_LINE_ADDR_W-1:0] alloc_line,
    input  wire [  `TKY_LINE_BITS-1:0] alloc_data,
    output reg  [                 2:0] free_count,

    // Contents for miss matching
    output wire [                 `TKY_WBB_ENTRIES-1:0] entry_valid,
    output wire [`TKY_WBB_ENTRIES*`TKY_LINE_ADDR_W-1:0] entry_line,

    // Snoop lookup, and the snoop answered from the buffer one cycle later
    input  wire [`TKY_LINE_ADDR_W-1:0] snoop_line,
    output reg                         snoop_hit,
    output reg                         snoop_shared,
    output reg  [  `TKY_LINE_BITS-1:0] snoop_data,
    input  wire                        snoop_take,
    input  wire                        snoop_inval,

    // WriteBack requests
    output wire                        wbreq_valid,
    output wire [  `TKY_WBB_IDX_W-1:0] wbreq_idx,
    output wire [`TKY_LINE_ADDR_W-1:0] wbreq_line,
    output wire [  `TKY_LINE_BITS-1:0] wbreq_data,
    input  wire                        wbreq_take,

    // WriteBackAck
    input wire                      ack_valid,
    input wire [`TKY_WBB_IDX_W-1:0] ack_idx
);

  reg [`TKY_WBB_ENTRIES-1:0] valid_reg;
  reg [`TKY_WBB_ENTRIES-1:0] sent_reg;
  reg [`TKY_WBB_ENTRIES-1:0] shared_reg;
  reg [`TKY_WBB_ENTRIES-1:0] inval_reg;
  reg [`TKY_WBB_ENTRIES-1:0] snoop_vec;
  reg [`TKY_WBB_ENTRIES-1:0] snoop_vec_reg;
  reg [`TKY_WBB_ENTRIES-1:0] alloc_vec;
  reg [`TKY_LINE_ADDR_W-1:0] line_reg      [0:`TKY_WBB_ENTRIES-1];
  reg [  `TKY_LINE_BITS-1:0] data_reg      [0:`TKY_WBB_ENTRIES-1];

  reg                        alloc_found;
  reg [  `TKY_WBB_IDX_W-1:0] alloc_pick;
  reg                        send_found;
  reg [  `TKY_WBB_IDX_W-1:0] send_pick;

  // Pick the first free entry and the first unsent one
  always @(*) begin : entry_pick
    integer i;
    alloc_found = 1'b0;
    alloc_pick  = {`TKY_WBB_IDX_W{1'b0}};
    send_found  = 1'b0;
    send_pick   = {`TKY_WBB_IDX_W{1'b0}};
    free_count  = 3'd0;
    for (i = `TKY_WBB_ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) begin
        alloc_found = 1'b1;
        alloc_pick  = i[`TKY_WBB_IDX_W-1:0];
        free_count  = free_count + 3'd1;
      end
      if (valid_reg[i] & ~sent_reg[i]) begin
        send_found = 1'b1;
        send_pick  = i[`TKY_WBB_IDX_W-1:0];
      end
    end
    alloc_vec = {{(`TKY_WBB_ENTRIES - 1) {1'b0}}, alloc_valid & alloc_found} << alloc_pick;
  end

  // Track entry state
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {`TKY_WBB_ENTRIES{1'b0}};
      sent_reg  <= {`TKY_WBB_ENTRIES{1'b0}};
    end else begin
      if (wbreq_take) begin
        sent_reg[send_pick] <= 1'b1;
      end
      if (ack_valid) begin
        valid_reg[ack_idx] <= 1'b0;
      end
      if (alloc_valid & alloc_found) begin
        valid_reg[alloc_pick] <= 1'b1;
        sent_reg[alloc_pick]  <= 1'b0;
      end
    end
  end

  // Mark a copy that a snoop took, shared after a SnoopShared and gone after a SnoopInvalidate,
  // so that later snoops of the line answer without data
  always @(posedge clk) begin
    if (!rst_n) begin
      shared_reg <= {`TKY_WBB_ENTRIES{1'b0}};
      inval_reg <= {`TKY_WBB_ENTRIES{1'b0}};
      snoop_vec_reg <= {`TKY_WBB_ENTRIES{1'b0}};
    end else begin
      snoop_vec_reg <= snoop_vec;
      shared_reg <= (shared_reg | ({`TKY_WBB_ENTRIES{snoop_take & ~snoop_inval}} & snoop_vec_reg)) &
          ~alloc_vec;
      inval_reg <= (inval_reg | ({`TKY_WBB_ENTRIES{snoop_take & snoop_inval}} & snoop_vec_reg)) &
          ~alloc_vec;
    end
  end

  // Store the victim
  always @(posedge clk) begin
    if (alloc_valid & alloc_found) begin
      line_reg[alloc_pick] <= alloc_line;
      data_reg[alloc_pick] <= alloc_data;
    end
  end

  // Answer snoops from the buffer, with data only from a copy that no snoop has taken
  always @(*) begin : snoop_match
    integer i;
    snoop_hit    = 1'b0;
    snoop_shared = 1'b0;
    snoop_data   = data_reg[0];
    for (i = 0; i < `TKY_WBB_ENTRIES; i = i + 1) begin
      snoop_vec[i] = valid_reg[i] & ~inval_reg[i] & (line_reg[i] == snoop_line);
      if (snoop_vec[i]) begin
        snoop_hit    = ~shared_reg[i];
        snoop_shared = shared_reg[i];
        snoop_data   = data_reg[i];
      end
    end
  end

  genvar entry;
  generate
    for (entry = 0; entry < `TKY_WBB_ENTRIES; entry = entry + 1) begin : g_entry
      assign entry_line[entry*`TKY_LINE_ADDR_W+:`TKY_LINE_ADDR_W] = line_reg[entry];
    end
  endgenerate

  assign entry_valid = valid_reg;
  assign wbreq_valid = send_found;
  assign wbreq_idx   = send_pick;
  assign wbreq_line  = line_reg[send_pick];
  assign wbreq_data  = data_reg[send_pick];

endmodule
