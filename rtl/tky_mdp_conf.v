// Dependence predictor store distances, wait confidences and frozen marks

`include "tky_lsu_defs.vh"

module tky_mdp_conf #(
    parameter THREADS = 2,
    parameter HASH_W  = 7,
    parameter SLOTS   = 1 << `TKY_CTX_W,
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

    // Training update merged in this cycle, which raises the load's entry
    input wire                      raise_valid,
    input wire [       INDEX_W-1:0] raise_index,
    input wire [`TKY_MDP_TAG_W-1:0] raise_tag,
    input wire [       INDEX_W-1:0] raise_store_index,
    input wire [`TKY_MDP_TAG_W-1:0] raise_store_tag,
    input wire                      raise_sticky,
    input wire                      raise_fresh,

    // Distance records and lowerings from the load pipes
    input wire [                  1:0] learn_valid,
    input wire [        2*INDEX_W-1:0] learn_index,
    input wire [                  1:0] learn_record,
    input wire [ 2*`TKY_MDP_TAG_W-1:0] learn_tag,
    input wire [2*`TKY_MDP_DIST_W-1:0] learn_dist,

    // Load dispatch, and the fields of every slot of each load's row one cycle later
    input  wire [                        1:0] s_disp_ld_valid,
    input  wire [           2*`TKY_TID_W-1:0] s_disp_ld_tid,
    input  wire [            2*`TKY_PC_W-1:0] s_disp_ld_pc,
    output reg  [2*SLOTS*`TKY_MDP_DIST_W-1:0] ld1_dist_row,
    output reg  [2*SLOTS*`TKY_MDP_CONF_W-1:0] ld1_conf_row
);

  localparam LOCAL_W = INDEX_W - PART_W;
  localparam DATA_W = `TKY_APB_DATA_W;
  localparam DIST_W = `TKY_MDP_DIST_W;
  localparam CONF_W = `TKY_MDP_CONF_W;
  localparam [CONF_W:0] CONF_TOP = (1 << CONF_W) - 1;
  localparam [CONF_W:0] CONF_UP = `TKY_MDP_CONF_UP;
  localparam [CONF_W:0] CONF_DOWN = `TKY_MDP_CONF_DOWN;

  reg [DATA_W-1:0] timer_reg;
  reg [ENTRIES*DIST_W-1:0] dist_vec;
  reg [ENTRIES*CONF_W-1:0] conf_vec;
  reg [ENTRIES-1:0] frozen_vec;
  reg [ENTRIES-1:0] frozen_next;

  // Count the interval on a copy of the lookup's clear timer, because clear_interval may cross only
  // one unit boundary on its way to these flops
  wire [DATA_W:0] timer_plus = {1'b0, timer_reg} + 1'b1;
  wire clear = (clear_interval != {DATA_W{1'b0}}) && (timer_plus >= {1'b0, clear_interval});

  always @(posedge clk) begin : update_timer
    if (!rst_n) timer_reg <= {DATA_W{1'b0}};
    else if (clear || clear_interval == {DATA_W{1'b0}}) timer_reg <= {DATA_W{1'b0}};
    else timer_reg <= timer_plus[DATA_W-1:0];
  end

  // Drop a raise on a partition being flushed, and a learning update in a clear or a flush of its
  // partition. A load entry that is also the store's entry is not raised.
  wire train_write = raise_valid && !(flush_valid && raise_index[INDEX_W-1:LOCAL_W] == flush_part);
  wire raise_write = train_write && raise_index != raise_store_index;
  reg [1:0] learn_write;

  always @* begin : drop_learning
    integer k;
    reg [INDEX_W-1:0] index;
    reg [`TKY_MDP_TAG_W-1:0] tag;

    for (k = 0; k < 2; k = k + 1) begin
      index = learn_index[k*INDEX_W+:INDEX_W];
      tag = learn_tag[k*`TKY_MDP_TAG_W+:`TKY_MDP_TAG_W];
      learn_write[k] = learn_valid[k] && !clear &&
          !(flush_valid && index[INDEX_W-1:LOCAL_W] == flush_part);

      // Skip the lowering of an entry that the training hands to another PC in this cycle
      if (!learn_record[k] && train_write &&
          ((raise_store_index == index && raise_store_tag != tag) ||
           (raise_write && raise_index == index && raise_tag != tag))) begin
        learn_write[k] = 1'b0;
      end
    end
  end

  // Step one confidence up or down, saturating at both ends
  function automatic [CONF_W-1:0] conf_step;
    input [CONF_W-1:0] confidence;
    input up;
    reg [CONF_W:0] sum;
    begin
      if (up) begin
        sum = {1'b0, confidence} + CONF_UP;
        conf_step = (sum > CONF_TOP) ? CONF_TOP[CONF_W-1:0] : sum[CONF_W-1:0];
      end else begin
        conf_step = ({1'b0, confidence} > CONF_DOWN) ? confidence - CONF_DOWN[CONF_W-1:0] : {CONF_W{1'b0}};
      end
    end
  endfunction

  // Clear and flush first, then the learning updates, then the raise, which wins over both. Only the
  // first distance after a violation or a clear is recorded, and it stands until the next one.
  reg [ENTRIES*DIST_W-1:0] dist_next;
  reg [ENTRIES*CONF_W-1:0] conf_next;

  always @* begin : next_fields
    integer i;
    integer k;
    reg [DIST_W-1:0] distance;
    reg [CONF_W-1:0] confidence;

    for (i = 0; i < ENTRIES; i = i + 1) begin
      distance = dist_vec[i*DIST_W+:DIST_W];
      confidence = conf_vec[i*CONF_W+:CONF_W];
      frozen_next[i] = frozen_vec[i];
      if (clear || (flush_valid && i[INDEX_W-1:LOCAL_W] == flush_part)) begin
        distance = {DIST_W{1'b0}};
        confidence = {CONF_W{1'b0}};
        frozen_next[i] = 1'b0;
      end
      for (k = 0; k < 2; k = k + 1) begin
        if (learn_write[k] && learn_index[k*INDEX_W+:INDEX_W] == i[INDEX_W-1:0]) begin
          if (learn_record[k]) begin
            if (distance == {DIST_W{1'b0}} && !frozen_vec[i])
              distance = learn_dist[k*DIST_W+:DIST_W];
          end else confidence = conf_step(confidence, 1'b0);
        end
      end
      // Freeze the distance of a load that violates again after its alias bit was set, so that it
      // waits for its whole set until the clear. Only a fresh violation freezes it, because the
      // instances in flight at the last training would freeze a loop on its first encounter.
      if (raise_write && raise_index == i[INDEX_W-1:0]) begin
        distance = {DIST_W{1'b0}};
        if (raise_sticky && raise_fresh && !clear) frozen_next[i] = 1'b1;
        confidence = conf_step(clear ? {CONF_W{1'b0}} : conf_vec[i*CONF_W+:CONF_W], 1'b1);
      end
      dist_next[i*DIST_W+:DIST_W] = distance;
      conf_next[i*CONF_W+:CONF_W] = confidence;
    end
  end

  always @(posedge clk) begin : update_fields
    if (!rst_n) begin
      dist_vec   <= {(ENTRIES * DIST_W) {1'b0}};
      conf_vec   <= {(ENTRIES * CONF_W) {1'b0}};
      frozen_vec <= {ENTRIES{1'b0}};
    end else begin
      dist_vec   <= dist_next;
      conf_vec   <= conf_next;
      frozen_vec <= frozen_next;
    end
  end

  // Read the row of each dispatched load, all four slots, from the fields as they stand after this
  // cycle's updates, so that the lookup selects the slot in the next cycle as it does for the RAM rows
  always @(posedge clk) begin : read_rows
    integer k;
    integer slot;
    reg [`TKY_TID_W-1:0] tid;
    reg [HASH_W-1:0] hash;
    reg [INDEX_W-1:0] index;

    for (k = 0; k < 2; k = k + 1) begin
      tid  = (THREADS > 1) ? s_disp_ld_tid[k*`TKY_TID_W+:`TKY_TID_W] : {`TKY_TID_W{1'b0}};
      hash = s_disp_ld_pc[k*`TKY_PC_W+1+:HASH_W] ^ s_disp_ld_pc[k*`TKY_PC_W+1+HASH_W+:HASH_W];
      if (s_disp_ld_valid[k]) begin
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin
          index = {tid, slot[`TKY_CTX_W-1:0], hash};
          ld1_dist_row[(k*SLOTS+slot)*DIST_W+:DIST_W] <= dist_next[index*DIST_W+:DIST_W];
          ld1_conf_row[(k*SLOTS+slot)*CONF_W+:CONF_W] <= conf_next[index*CONF_W+:CONF_W];
        end
      end
    end
  end

endmodule
