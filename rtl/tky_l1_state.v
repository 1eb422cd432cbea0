// L1 MESI and PLRU state

`include "tky_lsu_defs.vh"

module tky_l1_state (
    input wire clk,
    input wire rst_n,

    // Load pipe MESI reads
    input  wire [           2*`TKY_SET_W-1:0] ld_set,
    output wire [2*`TKY_WAYS*`TKY_MESI_W-1:0] ld_mesi,

    // Control pipe read
    input  wire [           `TKY_SET_W-1:0] ctrl_set,
    output wire [`TKY_WAYS*`TKY_MESI_W-1:0] ctrl_mesi,
    output wire [          `TKY_PLRU_W-1:0] ctrl_plru,

    // MESI write from the control pipe
    input wire                   mesi_wr_en,
    input wire [ `TKY_SET_W-1:0] mesi_wr_set,
    input wire [ `TKY_WAY_W-1:0] mesi_wr_way,
    input wire [`TKY_MESI_W-1:0] mesi_wr_state,

    // PLRU touches from the load pipes
    input wire [             1:0] ld_touch_valid,
    input wire [2*`TKY_SET_W-1:0] ld_touch_set,
    input wire [2*`TKY_WAY_W-1:0] ld_touch_way,

    // PLRU touch from the control pipe
    input wire                  ctrl_touch_valid,
    input wire [`TKY_SET_W-1:0] ctrl_touch_set,
    input wire [`TKY_WAY_W-1:0] ctrl_touch_way
);

  localparam ROW_MESI_W = `TKY_WAYS * `TKY_MESI_W;
  localparam TOUCHES = 3;

  reg  [ ROW_MESI_W-1:0] mesi_reg    [0:`TKY_SETS-1];
  reg  [`TKY_PLRU_W-1:0] plru_reg    [0:`TKY_SETS-1];

  wire [    TOUCHES-1:0] touch_valid;
  wire [ `TKY_SET_W-1:0] touch_set   [  0:TOUCHES-1];
  wire [ `TKY_WAY_W-1:0] touch_way   [  0:TOUCHES-1];

  // Point every tree node on the way's path away from it
  function automatic [`TKY_PLRU_W-1:0] plru_touch;
    input [`TKY_PLRU_W-1:0] tree;
    input [`TKY_WAY_W-1:0] way;
    begin
      plru_touch = tree;
      plru_touch[0] = ~way[2];
      if (way[2]) begin
        plru_touch[2] = ~way[1];
        if (way[1]) begin
          plru_touch[6] = ~way[0];
        end else begin
          plru_touch[5] = ~way[0];
        end
      end else begin
        plru_touch[1] = ~way[1];
        if (way[1]) begin
          plru_touch[4] = ~way[0];
        end else begin
          plru_touch[3] = ~way[0];
        end
      end
    end
  endfunction

  // Gather the touches, control pipe applied last
  assign touch_valid  = {ctrl_touch_valid, ld_touch_valid};
  assign touch_set[0] = ld_touch_set[0+:`TKY_SET_W];
  assign touch_set[1] = ld_touch_set[`TKY_SET_W+:`TKY_SET_W];
  assign touch_set[2] = ctrl_touch_set;
  assign touch_way[0] = ld_touch_way[0+:`TKY_WAY_W];
  assign touch_way[1] = ld_touch_way[`TKY_WAY_W+:`TKY_WAY_W];
  assign touch_way[2] = ctrl_touch_way;

  genvar set;
  generate
    for (set = 0; set < `TKY_SETS; set = set + 1) begin : g_set

      reg     [`TKY_PLRU_W-1:0] plru_next;
      integer                   touch;

      // Apply this set's touches in port order
      always @(*) begin
        plru_next = plru_reg[set];
        for (touch = 0; touch < TOUCHES; touch = touch + 1) begin
          if (touch_valid[touch] && (touch_set[touch] == set)) begin
            plru_next = plru_touch(plru_next, touch_way[touch]);
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          plru_reg[set] <= {`TKY_PLRU_W{1'b0}};
        end else begin
          plru_reg[set] <= plru_next;
        end
      end

      // Write one way's MESI state
      always @(posedge clk) begin
        if (!rst_n) begin
          mesi_reg[set] <= {`TKY_WAYS{`TKY_MESI_I}};
        end else if (mesi_wr_en && (mesi_wr_set == set)) begin
          mesi_reg[set][mesi_wr_way*`TKY_MESI_W+:`TKY_MESI_W] <= mesi_wr_state;
        end
      end

    end
  endgenerate

  // Read rows straight from the flops
  assign ld_mesi[0+:ROW_MESI_W]          = mesi_reg[ld_set[0+:`TKY_SET_W]];
  assign ld_mesi[ROW_MESI_W+:ROW_MESI_W] = mesi_reg[ld_set[`TKY_SET_W+:`TKY_SET_W]];
  assign ctrl_mesi                       = mesi_reg[ctrl_set];
  assign ctrl_plru                       = plru_reg[ctrl_set];

endmodule
