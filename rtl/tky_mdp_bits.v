// Dependence predictor valid, alias and violation bits

`include "tky_lsu_defs.vh"

module tky_mdp_bits #(
    parameter ENTRIES = `TKY_MDP_ENTRIES,
    parameter INDEX_W = `TKY_MDP_IDX_W,
    parameter PART_W  = `TKY_TID_W + `TKY_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // Partition flush and interval clear
    input wire                       flush_valid,
    input wire [         PART_W-1:0] flush_part,
    input wire [`TKY_APB_DATA_W-1:0] clear_interval,

    // Training update merged in this cycle
    input wire               train_valid,
    input wire [INDEX_W-1:0] train_load_index,
    input wire [INDEX_W-1:0] train_store_index,
    input wire               train_load_owner,
    input wire               train_load_fresh,

    // Entry bits
    output reg [ENTRIES-1:0] set_valid_vec,
    output reg [ENTRIES-1:0] alias_vec,
    output reg [ENTRIES-1:0] epoch_vec
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam DATA_W = `TKY_APB_DATA_W;
  localparam VIOL_W = `TKY_MDP_VIOL_W;
  localparam [VIOL_W:0] STICKY = `TKY_MDP_STICKY;

  reg [ENTRIES-1:0] set_valid_next;
  reg [ENTRIES-1:0] alias_next;
  reg [ENTRIES-1:0] epoch_next;
  reg [ENTRIES*VIOL_W-1:0] viol_vec;
  reg [ENTRIES*VIOL_W-1:0] viol_next;
  reg [DATA_W-1:0] timer_reg;

  // Count the interval on a copy of the lookup's clear timer, because clear_interval may cross only
  // one unit boundary on its way to these flops
  wire [DATA_W:0] timer_plus = {1'b0, timer_reg} + 1'b1;
  wire clear = (clear_interval != {DATA_W{1'b0}}) && (timer_plus >= {1'b0, clear_interval});

  always @(posedge clk) begin : update_timer
    if (!rst_n) timer_reg <= {DATA_W{1'b0}};
    else if (clear || clear_interval == {DATA_W{1'b0}}) timer_reg <= {DATA_W{1'b0}};
    else timer_reg <= timer_plus[DATA_W-1:0];
  end

  // Count the load entry's violations since the last clear, and set its alias bit at the
  // configured count. A violation of another PC takes the entry over and restarts the count,
  // unless the owner's alias bit is set, which holds the entry until the clear.
  wire [PART_W-1:0] load_part = train_load_index[INDEX_W-1:LOCAL_W];
  wire [VIOL_W-1:0] load_viol = viol_vec[train_load_index*VIOL_W+:VIOL_W];
  wire load_alias = alias_vec[train_load_index] && !clear;
  wire take = !load_alias || train_load_owner;
  wire restart = clear || !train_load_owner;
  wire [VIOL_W:0] viol_count = {1'b0, restart ? {VIOL_W{1'b0}} : load_viol} + 1'b1;
  wire [VIOL_W-1:0] viol_saturated = (viol_count > STICKY) ? STICKY[VIOL_W-1:0] :
      viol_count[VIOL_W-1:0];
  wire sticky = viol_count >= STICKY;

  // Flip the load entry's epoch on a fresh violation and on the first one of its PC, so that the
  // instances already in flight at that training count as stale
  wire first = !take || viol_count == {{VIOL_W{1'b0}}, 1'b1};
  wire flip = train_load_fresh || first;

  // Drop an update that lands on a partition being flushed
  wire train_write = train_valid && !(flush_valid && load_part == flush_part);

  // Clear and flush first, then apply the update, so an update in the clear cycle survives. Each
  // entry decodes the indices itself, because dynamic writes into the 1,024-bit vectors make
  // synthesis slow and large.
  always @* begin : next_bits
    integer i;
    reg emptied;
    reg load_hit;
    reg store_hit;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      emptied = clear || (flush_valid && i[INDEX_W-1:LOCAL_W] == flush_part);
      load_hit = train_write && train_load_index == i[INDEX_W-1:0];
      store_hit = train_write && train_store_index == i[INDEX_W-1:0];
      set_valid_next[i] = (set_valid_vec[i] && !emptied) || load_hit || store_hit;
      alias_next[i] = (alias_vec[i] && !emptied) || (load_hit && take && sticky);
      epoch_next[i] = epoch_vec[i] && !emptied;
      viol_next[i*VIOL_W+:VIOL_W] = emptied ? {VIOL_W{1'b0}} : viol_vec[i*VIOL_W+:VIOL_W];
      if (load_hit && take) viol_next[i*VIOL_W+:VIOL_W] = viol_saturated;
      if (load_hit && flip) epoch_next[i] = !epoch_next[i];
    end
  end

  always @(posedge clk) begin : update_bits
    if (!rst_n) begin
      set_valid_vec <= {ENTRIES{1'b0}};
      alias_vec <= {ENTRIES{1'b0}};
      epoch_vec <= {ENTRIES{1'b0}};
      viol_vec <= {(ENTRIES * VIOL_W) {1'b0}};
    end else begin
      set_valid_vec <= set_valid_next;
      alias_vec <= alias_next;
      epoch_vec <= epoch_next;
      viol_vec <= viol_next;
    end
  end

endmodule
