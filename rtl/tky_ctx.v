// Predictor context slots

`include "tky_lsu_defs.vh"

module tky_ctx #(
    parameter THREADS = 2
) (
    input wire clk,
    input wire rst_n,

    // Thread context
    input wire [`TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sv39,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,

    // Flush requests from CTX_FLUSH, bit 4t+s
    input wire [`TKY_MAX_THREADS*`TKY_CTX_SLOTS-1:0] ctx_flush,

    // Current slot per thread
    output wire [`TKY_MAX_THREADS*`TKY_CTX_W-1:0] ctx_slot,
    output wire [           `TKY_MAX_THREADS-1:0] ctx_ready,

    // Partition flush to every predictor
    output wire                  pflush_valid,
    output wire [`TKY_TID_W-1:0] pflush_tid,
    output wire [`TKY_CTX_W-1:0] pflush_slot
);

  localparam SLOTS = `TKY_CTX_SLOTS;
  localparam SLOT_W = `TKY_CTX_W;
  localparam KEY_W = `TKY_PRIV_W + 1 + `TKY_ASID_W;
  localparam PARTS = `TKY_MAX_THREADS * SLOTS;
  localparam PART_W = `TKY_TID_W + SLOT_W;
  localparam [SLOT_W-1:0] RANK_LAST = {SLOT_W{1'b1}};

  // Slot tags, recency ranks and current slot per thread
  reg [ KEY_W-1:0] tag_reg        [           0:PARTS-1];
  reg [ KEY_W-1:0] tag_next       [           0:PARTS-1];
  reg [ PARTS-1:0] tag_valid_reg;
  reg [ PARTS-1:0] tag_valid_next;
  reg [SLOT_W-1:0] rank_reg       [           0:PARTS-1];
  reg [SLOT_W-1:0] rank_next      [           0:PARTS-1];
  reg [SLOT_W-1:0] slot_reg       [0:`TKY_MAX_THREADS-1];
  reg [SLOT_W-1:0] slot_next      [0:`TKY_MAX_THREADS-1];

  // Pending partition flushes and the round-robin start
  reg [ PARTS-1:0] pending_reg;
  reg [ PARTS-1:0] pending_next;
  reg [PART_W-1:0] rr_reg;
  reg [ PARTS-1:0] change_flush;

  // Form the context key, with the ASID ignored while translation is off
  reg [ KEY_W-1:0] key            [0:`TKY_MAX_THREADS-1];
  always @(*) begin : form_keys
    integer t;
    reg [`TKY_PRIV_W-1:0] priv;
    reg translate;

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      priv = ctx_priv[t*`TKY_PRIV_W+:`TKY_PRIV_W];
      translate = ctx_sv39[t] && (priv != `TKY_PRIV_M);
      key[t] = {
        priv, translate, translate ? ctx_asid[t*`TKY_ASID_W+:`TKY_ASID_W] : {`TKY_ASID_W{1'b0}}
      };
    end
  end

  // Match the key, else take the first unused or the least recently used slot
  always @(*) begin : map_contexts
    integer t;
    integer s;
    reg [SLOTS-1:0] match;
    reg hit;
    reg [SLOT_W-1:0] hit_slot;
    reg found_free;
    reg [SLOT_W-1:0] victim;
    reg [SLOT_W-1:0] touched;
    reg touch;

    tag_valid_next = tag_valid_reg;
    change_flush   = {PARTS{1'b0}};
    for (s = 0; s < PARTS; s = s + 1) begin
      tag_next[s]  = tag_reg[s];
      rank_next[s] = rank_reg[s];
    end

    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      slot_next[t] = slot_reg[t];
      hit = 1'b0;
      hit_slot = {SLOT_W{1'b0}};
      found_free = 1'b0;
      victim = {SLOT_W{1'b0}};
      touch = 1'b0;
      touched = slot_reg[t];

      for (s = 0; s < SLOTS; s = s + 1) begin
        match[s] = tag_valid_reg[t*SLOTS+s] && (tag_reg[t*SLOTS+s] == key[t]);
        if (match[s]) begin
          hit = 1'b1;
          hit_slot = s[SLOT_W-1:0];
        end
      end
      for (s = SLOTS - 1; s >= 0; s = s - 1) begin
        if (!tag_valid_reg[t*SLOTS+s]) begin
          found_free = 1'b1;
          victim = s[SLOT_W-1:0];
        end
      end
      if (!found_free) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (rank_reg[t*SLOTS+s] == RANK_LAST) victim = s[SLOT_W-1:0];
        end
      end

      if (t < THREADS && !match[slot_reg[t]]) begin
        touch = 1'b1;
        if (hit) begin
          touched = hit_slot;
        end else begin
          touched = victim;
          tag_next[{t[`TKY_TID_W-1:0], victim}] = key[t];
          tag_valid_next[{t[`TKY_TID_W-1:0], victim}] = 1'b1;
          // A slot unused since reset holds no entries, so only a reused slot is flushed
          change_flush[{t[`TKY_TID_W-1:0], victim}] = !found_free;
        end
        slot_next[t] = touched;
      end

      // Move the touched slot to the front
      if (touch) begin
        for (s = 0; s < SLOTS; s = s + 1) begin
          if (s[SLOT_W-1:0] == touched) rank_next[t*SLOTS+s] = {SLOT_W{1'b0}};
          else if (rank_reg[t*SLOTS+s] < rank_reg[{t[`TKY_TID_W-1:0], touched}])
            rank_next[t*SLOTS+s] = rank_reg[t*SLOTS+s] + 1'b1;
        end
      end
    end
  end

  // Pick one pending flush per cycle, round-robin from rr_reg
  reg [2*PARTS-1:0] pending_twice;
  reg [ PART_W-1:0] pick;
  reg               pick_valid;
  always @(*) begin : pick_flush
    integer i;

    pending_twice = {pending_reg, pending_reg} >> rr_reg;
    pick_valid = 1'b0;
    pick = {PART_W{1'b0}};
    for (i = PARTS - 1; i >= 0; i = i - 1) begin
      if (pending_twice[i]) begin
        pick_valid = 1'b1;
        pick = rr_reg + i[PART_W-1:0];
      end
    end
  end

  // Collect new requests
  wire [PARTS-1:0] thread_mask = (THREADS > 1) ? {PARTS{1'b1}} : {{SLOTS{1'b0}}, {SLOTS{1'b1}}};
  always @(*) begin : collect_flush
    pending_next = pending_reg;
    if (pick_valid) pending_next[pick] = 1'b0;
    pending_next = (pending_next | change_flush | ctx_flush) & thread_mask;
  end

  // Update state
  always @(posedge clk) begin : update_state
    integer s;
    integer t;

    if (!rst_n) begin
      tag_valid_reg <= {PARTS{1'b0}};
      pending_reg <= {PARTS{1'b0}};
      rr_reg <= {PART_W{1'b0}};
      for (s = 0; s < PARTS; s = s + 1) begin
        tag_reg[s]  <= {KEY_W{1'b0}};
        rank_reg[s] <= s[SLOT_W-1:0];
      end
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) slot_reg[t] <= {SLOT_W{1'b0}};
    end else begin
      tag_valid_reg <= tag_valid_next;
      pending_reg   <= pending_next;
      if (pick_valid) rr_reg <= pick + 1'b1;
      for (s = 0; s < PARTS; s = s + 1) begin
        tag_reg[s]  <= tag_next[s];
        rank_reg[s] <= rank_next[s];
      end
      for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) slot_reg[t] <= slot_next[t];
    end
  end

  // Drive outputs
  genvar thread;
  generate
    for (thread = 0; thread < `TKY_MAX_THREADS; thread = thread + 1) begin : g_out
      assign ctx_slot[thread*SLOT_W+:SLOT_W] = slot_reg[thread];
      assign ctx_ready[thread] = !pending_reg[thread*SLOTS+slot_reg[thread]];
    end
  endgenerate

  assign pflush_valid = pick_valid;
  assign pflush_tid   = pick[PART_W-1:SLOT_W];
  assign pflush_slot  = pick[SLOT_W-1:0];

endmodule
