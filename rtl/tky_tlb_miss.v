// DTLB miss handling and walk tracking

`include "tky_lsu_defs.vh"

module tky_tlb_miss #(
    parameter THREADS    = 2,
    parameter MISS_PORTS = 3
) (
    input wire clk,
    input wire rst_n,

    // Misses from the pipes, registered here
    input  wire [                MISS_PORTS-1:0] miss_valid,
    input  wire [     MISS_PORTS*`TKY_TID_W-1:0] miss_tid,
    input  wire [     MISS_PORTS*`TKY_VPN_W-1:0] miss_vpn,
    input  wire [    MISS_PORTS*`TKY_ASID_W-1:0] miss_asid,
    input  wire [                MISS_PORTS-1:0] miss_write,
    output wire [                MISS_PORTS-1:0] miss_rsp_accepted,
    output wire [                MISS_PORTS-1:0] miss_rsp_full,
    output wire [MISS_PORTS*`TKY_WALK_IDX_W-1:0] miss_rsp_walk_id,

    // Walk request to the L2 TLB
    output wire                       m_tlb_req_valid,
    input  wire                       m_tlb_req_ready,
    output wire [`TKY_WALK_IDX_W-1:0] m_tlb_req_id,
    output wire [     `TKY_TID_W-1:0] m_tlb_req_tid,
    output wire [     `TKY_VPN_W-1:0] m_tlb_req_vpn,
    output wire [    `TKY_ASID_W-1:0] m_tlb_req_asid,
    output wire                       m_tlb_req_write,

    // Walk response
    input  wire                       s_tlb_rsp_valid,
    output wire                       s_tlb_rsp_ready,
    input  wire [`TKY_WALK_IDX_W-1:0] s_tlb_rsp_id,
    input  wire [ `TKY_TLB_FLT_W-1:0] s_tlb_rsp_fault,
    input  wire [     `TKY_PPN_W-1:0] s_tlb_rsp_ppn,
    input  wire [    `TKY_PGSZ_W-1:0] s_tlb_rsp_size,
    input  wire [`TKY_PTE_PERM_W-1:0] s_tlb_rsp_perm,

    // SFENCE.VMA
    input  wire                  s_sfence_valid,
    output wire                  s_sfence_ready,
    input  wire [`TKY_TID_W-1:0] s_sfence_tid,

    // Install into the DTLB
    output wire                       fill_valid,
    output wire [     `TKY_TID_W-1:0] fill_tid,
    output wire [     `TKY_VPN_W-1:0] fill_vpn,
    output wire [    `TKY_ASID_W-1:0] fill_asid,
    output wire [     `TKY_PPN_W-1:0] fill_ppn,
    output wire [    `TKY_PGSZ_W-1:0] fill_size,
    output wire [`TKY_PTE_PERM_W-1:0] fill_perm,

    // Walk completion broadcast
    output wire                       walk_done_valid,
    output wire [`TKY_WALK_IDX_W-1:0] walk_done_id,
    output wire [ `TKY_TLB_FLT_W-1:0] walk_done_fault,
    output wire                       walk_free,

    // Walk requests sent, per thread
    output wire [`TKY_MAX_THREADS-1:0] evt_walk
);

  localparam WALKS = `TKY_WALKS;
  localparam STATE_W = 2;
  localparam WALK_IDLE = 2'd0;
  localparam WALK_QUEUED = 2'd1;
  localparam WALK_SENT = 2'd2;

  // Registered misses
  reg  [                MISS_PORTS-1:0] req_valid_reg;
  reg  [     MISS_PORTS*`TKY_TID_W-1:0] req_tid_reg;
  reg  [     MISS_PORTS*`TKY_VPN_W-1:0] req_vpn_reg;
  reg  [    MISS_PORTS*`TKY_ASID_W-1:0] req_asid_reg;
  reg  [                MISS_PORTS-1:0] req_write_reg;

  // Walk slots
  reg  [                   STATE_W-1:0] state_reg         [0:WALKS-1];
  reg  [                   STATE_W-1:0] state_next        [0:WALKS-1];
  reg  [                `TKY_TID_W-1:0] tid_reg           [0:WALKS-1];
  reg  [                `TKY_VPN_W-1:0] vpn_reg           [0:WALKS-1];
  reg  [               `TKY_ASID_W-1:0] asid_reg          [0:WALKS-1];
  reg  [                     WALKS-1:0] write_reg;
  reg  [                     WALKS-1:0] cancel_reg;
  reg  [                     WALKS-1:0] cancel_next;

  // Request channel hold
  reg                                   present_valid_reg;
  reg  [           `TKY_WALK_IDX_W-1:0] present_id_reg;
  wire [           `TKY_WALK_IDX_W-1:0] send_id;
  wire [                     WALKS-1:0] queued_vec;
  wire                                  send_take;

  // Registered response
  reg                                   done_valid_reg;
  reg  [           `TKY_WALK_IDX_W-1:0] done_id_reg;
  reg  [            `TKY_TLB_FLT_W-1:0] done_fault_reg;
  reg  [                `TKY_PPN_W-1:0] done_ppn_reg;
  reg  [               `TKY_PGSZ_W-1:0] done_size_reg;
  reg  [           `TKY_PTE_PERM_W-1:0] done_perm_reg;
  wire                                  done_cancel;
  wire                                  rsp_take;
  reg  [          `TKY_MAX_THREADS-1:0] evt_walk_reg;

  // Per-request outcome
  reg  [                MISS_PORTS-1:0] accepted;
  reg  [                MISS_PORTS-1:0] full;
  reg  [MISS_PORTS*`TKY_WALK_IDX_W-1:0] walk_id;
  reg  [                     WALKS-1:0] busy;
  reg  [                     WALKS-1:0] taken;
  reg  [                MISS_PORTS-1:0] allocated;
  reg  [MISS_PORTS*`TKY_WALK_IDX_W-1:0] alloc_id;

  // Register the misses
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= {MISS_PORTS{1'b0}};
    end else begin
      req_valid_reg <= miss_valid;
    end
  end

  always @(posedge clk) begin
    req_tid_reg   <= miss_tid;
    req_vpn_reg   <= miss_vpn;
    req_asid_reg  <= miss_asid;
    req_write_reg <= miss_write;
  end

  // Merge or allocate each miss in port order
  always @(*) begin : b_merge
    integer q;
    integer r;
    integer s;
    reg found;
    reg page_walked;
    reg [`TKY_WALK_IDX_W-1:0] found_id;
    reg [`TKY_TID_W-1:0] tid;
    reg [`TKY_VPN_W-1:0] vpn;
    reg [`TKY_ASID_W-1:0] asid;
    reg write_intent;
    for (s = 0; s < WALKS; s = s + 1) begin
      busy[s] = (state_reg[s] != WALK_IDLE);
    end
    taken     = {WALKS{1'b0}};
    accepted  = {MISS_PORTS{1'b0}};
    full      = {MISS_PORTS{1'b0}};
    walk_id   = {MISS_PORTS * `TKY_WALK_IDX_W{1'b0}};
    allocated = {MISS_PORTS{1'b0}};
    alloc_id  = {MISS_PORTS * `TKY_WALK_IDX_W{1'b0}};
    for (r = 0; r < MISS_PORTS; r = r + 1) begin
      found        = 1'b0;
      page_walked  = 1'b0;
      found_id     = {`TKY_WALK_IDX_W{1'b0}};
      tid          = req_tid_reg[r*`TKY_TID_W+:`TKY_TID_W];
      vpn          = req_vpn_reg[r*`TKY_VPN_W+:`TKY_VPN_W];
      asid         = req_asid_reg[r*`TKY_ASID_W+:`TKY_ASID_W];
      write_intent = req_write_reg[r];

      // Join a walk already in flight. A miss without write intent is refused as full by a walk
      // of its page with write intent, whose fault may be the walker's refusal to set D, and
      // translates again once a walk finishes.
      for (s = WALKS - 1; s >= 0; s = s - 1) begin
        if (busy[s] && (tid_reg[s] == tid) && (vpn_reg[s] == vpn) && (asid_reg[s] == asid)) begin
          page_walked = 1'b1;
          found       = write_intent || !write_reg[s];
          found_id    = s[`TKY_WALK_IDX_W-1:0];
        end
      end

      // Join a walk started by an earlier port this cycle
      for (q = 0; q < r; q = q + 1) begin
        if (!page_walked && allocated[q] && (req_tid_reg[q*`TKY_TID_W+:`TKY_TID_W] == tid) &&
            (req_vpn_reg[q*`TKY_VPN_W+:`TKY_VPN_W] == vpn) &&
            (req_asid_reg[q*`TKY_ASID_W+:`TKY_ASID_W] == asid)) begin
          page_walked = 1'b1;
          found       = write_intent || !req_write_reg[q];
          found_id    = alloc_id[q*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W];
        end
      end

      // Start a new walk in a free slot
      if (!page_walked) begin
        for (s = WALKS - 1; s >= 0; s = s - 1) begin
          if (!busy[s] && !taken[s]) begin
            found    = 1'b1;
            found_id = s[`TKY_WALK_IDX_W-1:0];
          end
        end
        if (req_valid_reg[r] && found) begin
          allocated[r]                                 = 1'b1;
          alloc_id[r*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W] = found_id;
          taken[found_id]                              = 1'b1;
        end
      end

      accepted[r]                                 = req_valid_reg[r] && found;
      full[r]                                     = req_valid_reg[r] && !found;
      walk_id[r*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W] = found_id;
    end
  end

  assign miss_rsp_accepted = accepted;
  assign miss_rsp_full = full;
  assign miss_rsp_walk_id = walk_id;

  // Hold the presented walk until the channel takes it
  assign queued_vec[0] = (state_reg[0] == WALK_QUEUED);
  assign queued_vec[1] = (state_reg[1] == WALK_QUEUED);
  assign send_id = present_valid_reg ? present_id_reg : (queued_vec[0] ? 1'b0 : 1'b1);
  assign m_tlb_req_valid = |queued_vec;
  assign m_tlb_req_id = send_id;
  assign m_tlb_req_tid = tid_reg[send_id];
  assign m_tlb_req_vpn = vpn_reg[send_id];
  assign m_tlb_req_asid = asid_reg[send_id];
  assign m_tlb_req_write = write_reg[send_id];
  assign send_take = m_tlb_req_valid && m_tlb_req_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      present_valid_reg <= 1'b0;
      present_id_reg    <= {`TKY_WALK_IDX_W{1'b0}};
    end else begin
      present_valid_reg <= m_tlb_req_valid && !m_tlb_req_ready;
      present_id_reg    <= send_id;
    end
  end

  // Take responses and fences in every cycle out of reset, the first one included
  assign s_tlb_rsp_ready = rst_n;
  assign s_sfence_ready = rst_n;
  assign rsp_take = s_tlb_rsp_valid && rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_valid_reg <= 1'b0;
    end else begin
      done_valid_reg <= rsp_take;
    end
  end

  always @(posedge clk) begin
    if (rsp_take) begin
      done_id_reg    <= s_tlb_rsp_id;
      done_fault_reg <= s_tlb_rsp_fault;
      done_ppn_reg   <= s_tlb_rsp_ppn;
      done_size_reg  <= s_tlb_rsp_size;
      done_perm_reg  <= s_tlb_rsp_perm;
    end
  end

  // Drop the install when a fence of the thread came during the walk or comes now
  assign done_cancel = cancel_reg[done_id_reg] ||
      (s_sfence_valid && (s_sfence_tid == tid_reg[done_id_reg]));

  assign fill_valid = done_valid_reg && !done_cancel && (done_fault_reg == `TKY_TLB_FLT_NONE);
  assign fill_tid = tid_reg[done_id_reg];
  assign fill_vpn = vpn_reg[done_id_reg];
  assign fill_asid = asid_reg[done_id_reg];
  assign fill_ppn = done_ppn_reg;
  assign fill_size = done_size_reg;
  assign fill_perm = done_perm_reg;

  assign walk_done_valid = done_valid_reg;
  assign walk_done_id = done_id_reg;
  assign walk_done_fault = done_cancel ? `TKY_TLB_FLT_NONE : done_fault_reg;
  assign walk_free = done_valid_reg;

  // Advance the walk slots
  always @(*) begin : b_walk_next
    integer w;
    for (w = 0; w < WALKS; w = w + 1) begin
      state_next[w]  = state_reg[w];
      cancel_next[w] = cancel_reg[w];
      if (busy[w] && s_sfence_valid && (s_sfence_tid == tid_reg[w])) begin
        cancel_next[w] = 1'b1;
      end
      if (send_take && (send_id == w[`TKY_WALK_IDX_W-1:0])) begin
        state_next[w] = WALK_SENT;
      end
      if (done_valid_reg && (done_id_reg == w[`TKY_WALK_IDX_W-1:0])) begin
        state_next[w]  = WALK_IDLE;
        cancel_next[w] = 1'b0;
      end
      if (taken[w]) begin
        state_next[w]  = WALK_QUEUED;
        cancel_next[w] = 1'b0;
      end
    end
  end

  always @(posedge clk) begin : b_walk_state
    integer w;
    if (!rst_n) begin
      for (w = 0; w < WALKS; w = w + 1) begin
        state_reg[w] <= WALK_IDLE;
      end
      cancel_reg <= {WALKS{1'b0}};
    end else begin
      for (w = 0; w < WALKS; w = w + 1) begin
        state_reg[w] <= state_next[w];
      end
      cancel_reg <= cancel_next;
    end
  end

  // Record a new walk
  always @(posedge clk) begin : b_walk_record
    integer m;
    for (m = MISS_PORTS - 1; m >= 0; m = m - 1) begin
      if (allocated[m]) begin
        tid_reg[alloc_id[m*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]] <=
            (THREADS > 1) ? req_tid_reg[m*`TKY_TID_W+:`TKY_TID_W] : {`TKY_TID_W{1'b0}};
        vpn_reg[alloc_id[m*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]]  <= req_vpn_reg[m*`TKY_VPN_W+:`TKY_VPN_W];
        asid_reg[alloc_id[m*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]] <= req_asid_reg[m*`TKY_ASID_W+:`TKY_ASID_W];
        write_reg[alloc_id[m*`TKY_WALK_IDX_W+:`TKY_WALK_IDX_W]] <= req_write_reg[m];
      end
    end
  end

  // Count walk requests per thread
  always @(posedge clk) begin : b_walk_count
    integer t;
    for (t = 0; t < `TKY_MAX_THREADS; t = t + 1) begin
      if (!rst_n) begin
        evt_walk_reg[t] <= 1'b0;
      end else begin
        evt_walk_reg[t] <= send_take && (m_tlb_req_tid == t[`TKY_TID_W-1:0]);
      end
    end
  end

  assign evt_walk = evt_walk_reg;

endmodule
