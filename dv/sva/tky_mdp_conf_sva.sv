// Store distance and wait confidence checker

`include "tky_lsu_defs.vh"

module tky_mdp_conf_sva #(
    parameter ENTRIES = `TKY_MDP_ENTRIES,
    parameter INDEX_W = `TKY_MDP_IDX_W,
    parameter PART_W  = `TKY_TID_W + `TKY_CTX_W
) (
    input wire                                clk,
    input wire                                rst_n,
    input wire                                flush_valid,
    input wire [                  PART_W-1:0] flush_part,
    input wire                                clear,
    input wire                                raise_write,
    input wire [                 INDEX_W-1:0] raise_index,
    input wire [                         1:0] learn_write,
    input wire [                         1:0] learn_record,
    input wire [               2*INDEX_W-1:0] learn_index,
    input wire [ENTRIES*`TKY_MDP_DIST_W-1:0] dist_vec,
    input wire [ENTRIES*`TKY_MDP_CONF_W-1:0] conf_vec
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam DIST_W = `TKY_MDP_DIST_W;
  localparam CONF_W = `TKY_MDP_CONF_W;
  localparam [CONF_W-1:0] CONF_TOP = (1 << CONF_W) - 1;

  // Check nothing before the first reset, because the state starts random
  reg armed_reg;
  initial armed_reg = 1'b0;
  always @(posedge clk) if (!rst_n) armed_reg <= 1'b1;

  // Shadow the last cycle's reset, clear, flush and updates
  reg reset_d1_reg;
  reg clear_d1_reg;
  reg flush_d1_reg;
  reg [PART_W-1:0] flush_part_d1_reg;
  reg raise_d1_reg;
  reg [INDEX_W-1:0] raise_index_d1_reg;
  reg [1:0] lower_d1_reg;
  reg [2*INDEX_W-1:0] learn_index_d1_reg;

  always @(posedge clk) begin
    reset_d1_reg <= !rst_n;
    clear_d1_reg <= clear;
    flush_d1_reg <= flush_valid;
    flush_part_d1_reg <= flush_part;
    raise_d1_reg <= raise_write;
    raise_index_d1_reg <= raise_index;
    lower_d1_reg <= learn_write & ~learn_record;
    learn_index_d1_reg <= learn_index;
  end

  // Count the entries left with a distance or a confidence after a clear or a flush
  integer left_clear;
  integer left_flush;
  always @* begin : count_left
    integer i;

    left_clear = 0;
    left_flush = 0;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      if ((dist_vec[i*DIST_W+:DIST_W] != {DIST_W{1'b0}} ||
           conf_vec[i*CONF_W+:CONF_W] != {CONF_W{1'b0}}) &&
          !(raise_d1_reg && raise_index_d1_reg == i[INDEX_W-1:0])) begin
        left_clear = left_clear + 1;
        if (i[INDEX_W-1:LOCAL_W] == flush_part_d1_reg) left_flush = left_flush + 1;
      end
    end
  end

  // Come out of reset with every field zero
  assert property (@(posedge clk) disable iff (!armed_reg)
                   rst_n && reset_d1_reg |-> dist_vec == 0 && conf_vec == 0)
  else $error("mdp conf: distances or confidences not zero after reset");

  // Clear every field in the clear cycle, keeping only the raise of that cycle
  assert property (@(posedge clk) disable iff (!rst_n || !armed_reg)
                   !reset_d1_reg && clear_d1_reg |-> left_clear == 0)
  else $error("mdp conf: %0d entries kept a field through a clear", left_clear);

  assert property (@(posedge clk) disable iff (!rst_n || !armed_reg)
                   !reset_d1_reg && flush_d1_reg |-> left_flush == 0)
  else $error("mdp conf: %0d entries of partition %0d kept a field through its flush", left_flush,
              flush_part_d1_reg);

  // Let a raise win over a lowering of the same entry
  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_learn
      wire [INDEX_W-1:0] index = learn_index_d1_reg[g*INDEX_W+:INDEX_W];

      assert property (@(posedge clk) disable iff (!rst_n || !armed_reg)
                       !reset_d1_reg && raise_d1_reg && lower_d1_reg[g] &&
                       index == raise_index_d1_reg |->
                       conf_vec[index*CONF_W+:CONF_W] == CONF_TOP &&
                       dist_vec[index*DIST_W+:DIST_W] == {DIST_W{1'b0}})
      else $error("mdp conf: lowering of entry %0d won over its raise", index);
    end
  endgenerate

endmodule

bind tky_mdp_conf tky_mdp_conf_sva #(
    .ENTRIES(ENTRIES),
    .INDEX_W(INDEX_W),
    .PART_W (PART_W)
) u_tky_mdp_conf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush_valid (flush_valid),
    .flush_part  (flush_part),
    .clear       (clear),
    .raise_write (raise_write),
    .raise_index (raise_index),
    .learn_write (learn_write),
    .learn_record(learn_record),
    .learn_index (learn_index),
    .dist_vec    (dist_vec),
    .conf_vec    (conf_vec)
);
