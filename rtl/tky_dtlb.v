// Data TLB

`include "tky_lsu_defs.vh"

module tky_dtlb #(
    parameter THREADS      = 2,
    parameter LOOKUP_PORTS = 3
) (
    input wire clk,
    input wire rst_n,

    // Lookup, one port per pipe
    input  wire [             LOOKUP_PORTS-1:0] lookup_valid,
    input  wire [  LOOKUP_PORTS*`TKY_TID_W-1:0] lookup_tid,
    input  wire [   LOOKUP_PORTS*`TKY_VA_W-1:0] lookup_va,
    input  wire [             LOOKUP_PORTS-1:0] lookup_store,
    output wire [             LOOKUP_PORTS-1:0] lookup_hit,
    output wire [  LOOKUP_PORTS*`TKY_PPN_W-1:0] lookup_ppn,
    output wire [             LOOKUP_PORTS-1:0] lookup_miss,
    output wire [LOOKUP_PORTS*`TKY_FAULT_W-1:0] lookup_fault,

    // Thread context
    input wire [`TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sv39,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sum,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_mxr,

    // Install from the walk unit
    input wire                       fill_valid,
    input wire [     `TKY_TID_W-1:0] fill_tid,
    input wire [     `TKY_VPN_W-1:0] fill_vpn,
    input wire [    `TKY_ASID_W-1:0] fill_asid,
    input wire [     `TKY_PPN_W-1:0] fill_ppn,
    input wire [    `TKY_PGSZ_W-1:0] fill_size,
    input wire [`TKY_PTE_PERM_W-1:0] fill_perm,

    // SFENCE.VMA
    input wire                   sfence_valid,
    input wire [ `TKY_TID_W-1:0] sfence_tid,
    input wire                   sfence_va_valid,
    input wire [ `TKY_VPN_W-1:0] sfence_vpn,
    input wire                   sfence_asid_valid,
    input wire [`TKY_ASID_W-1:0] sfence_asid
);

  localparam ENTRIES = `TKY_DTLB_ENTRIES;
  localparam ENTRY_IDX_W = 6;
  localparam LEVEL_W = 9;
  localparam GROUP_SIZE = 8;
  localparam GROUP_W = 3;
  localparam GROUPS = ENTRIES / GROUP_SIZE;

  // Entry storage
  reg  [             ENTRIES-1:0] valid_reg;
  reg  [             ENTRIES-1:0] valid_next;
  reg  [          `TKY_TID_W-1:0] tid_reg       [0:ENTRIES-1];
  reg  [         `TKY_ASID_W-1:0] asid_reg      [0:ENTRIES-1];
  reg  [          `TKY_VPN_W-1:0] vpn_reg       [0:ENTRIES-1];
  reg  [          `TKY_PPN_W-1:0] ppn_reg       [0:ENTRIES-1];
  reg  [         `TKY_PGSZ_W-1:0] size_reg      [0:ENTRIES-1];
  reg  [     `TKY_PTE_PERM_W-1:0] perm_reg      [0:ENTRIES-1];
  reg  [         ENTRY_IDX_W-1:0] pointer_reg;
  reg  [         ENTRY_IDX_W-1:0] pointer_next;

  // Install victim and overlap clean-up
  reg  [             ENTRIES-1:0] overlap_vec;
  reg  [             ENTRIES-1:0] fence_vec;
  wire                            overlap_found;
  wire [         ENTRY_IDX_W-1:0] overlap_idx;
  wire                            free_found;
  wire [         ENTRY_IDX_W-1:0] free_idx;
  wire [         ENTRY_IDX_W-1:0] victim_idx;
  wire                            fill_global;

  // Keep the match vectors visible to the bound checker, which checks that one entry at most
  // matches.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOOKUP_PORTS*ENTRIES-1:0] lookup_match;
  /* verilator lint_on UNUSEDSIGNAL */


  assign fill_global = fill_perm[`TKY_PTE_G];

  // Find the lowest set bit by groups of eight so that the search stays shallow
  function automatic [ENTRY_IDX_W:0] first_set;
    input [ENTRIES-1:0] vector;
    reg [GROUP_W*GROUPS-1:0] group_idx;
    reg [GROUPS-1:0] group_any;
    integer g;
    integer b;
    begin
      group_idx = {GROUP_W * GROUPS{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        group_any[g] = |vector[g*GROUP_SIZE+:GROUP_SIZE];
        for (b = GROUP_SIZE - 1; b >= 0; b = b - 1) begin
          if (vector[g*GROUP_SIZE+b]) begin
            group_idx[g*GROUP_W+:GROUP_W] = b[GROUP_W-1:0];
          end
        end
      end
      first_set = {(ENTRY_IDX_W + 1) {1'b0}};
      for (g = GROUPS - 1; g >= 0; g = g - 1) begin
        if (group_any[g]) begin
          first_set = {1'b1, g[ENTRY_IDX_W-GROUP_W-1:0], group_idx[g*GROUP_W+:GROUP_W]};
        end
      end
    end
  endfunction

  // Reuse an overlapped entry first, so an install into a full table evicts nothing else
  assign {free_found, free_idx} = first_set(~valid_reg);
  assign {overlap_found, overlap_idx} = first_set(overlap_vec);

  assign victim_idx = overlap_found ? overlap_idx : free_found ? free_idx : pointer_reg;

  // Match entries that the new page overlaps or the fence names
  always @(*) begin : overlap_match
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      overlap_vec[e] = valid_reg[e] && (tid_reg[e] == fill_tid) &&
          (perm_reg[e][`TKY_PTE_G] || fill_global || (asid_reg[e] == fill_asid)) &&
          (vpn_reg[e][3*LEVEL_W-1:2*LEVEL_W] == fill_vpn[3*LEVEL_W-1:2*LEVEL_W]) &&
          ((size_reg[e] == `TKY_PGSZ_1G) || (fill_size == `TKY_PGSZ_1G) ||
           (vpn_reg[e][2*LEVEL_W-1:LEVEL_W] == fill_vpn[2*LEVEL_W-1:LEVEL_W])) &&
          ((size_reg[e] != `TKY_PGSZ_4K) || (fill_size != `TKY_PGSZ_4K) ||
           (vpn_reg[e][LEVEL_W-1:0] == fill_vpn[LEVEL_W-1:0]));

      fence_vec[e] = valid_reg[e] && (tid_reg[e] == sfence_tid) &&
          (!sfence_asid_valid || (!perm_reg[e][`TKY_PTE_G] && (asid_reg[e] == sfence_asid))) &&
          (!sfence_va_valid ||
           ((vpn_reg[e][3*LEVEL_W-1:2*LEVEL_W] == sfence_vpn[3*LEVEL_W-1:2*LEVEL_W]) &&
            ((size_reg[e] == `TKY_PGSZ_1G) || (vpn_reg[e][2*LEVEL_W-1:LEVEL_W] == sfence_vpn[2*LEVEL_W-1:LEVEL_W])) &&
            ((size_reg[e] != `TKY_PGSZ_4K) || (vpn_reg[e][LEVEL_W-1:0] == sfence_vpn[LEVEL_W-1:0]))));
    end
  end

  // Update valid bits
  always @(*) begin
    valid_next   = valid_reg;
    pointer_next = pointer_reg;
    if (sfence_valid) begin
      valid_next = valid_next & ~fence_vec;
    end
    if (fill_valid) begin
      valid_next             = valid_next & ~overlap_vec;
      valid_next[victim_idx] = 1'b1;
      if (!overlap_found && !free_found) begin
        pointer_next = (pointer_reg == ENTRIES - 1) ? {ENTRY_IDX_W{1'b0}} : pointer_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= {ENTRIES{1'b0}};
      pointer_reg <= {ENTRY_IDX_W{1'b0}};
    end else begin
      valid_reg   <= valid_next;
      pointer_reg <= pointer_next;
    end
  end

  // Write the entry payload
  always @(posedge clk) begin
    if (fill_valid) begin
      tid_reg[victim_idx]  <= fill_tid;
      asid_reg[victim_idx] <= fill_asid;
      vpn_reg[victim_idx]  <= fill_vpn;
      ppn_reg[victim_idx]  <= fill_ppn;
      size_reg[victim_idx] <= fill_size;
      perm_reg[victim_idx] <= fill_perm;
    end
  end

  // Look up every port
  genvar p;
  generate
    for (p = 0; p < LOOKUP_PORTS; p = p + 1) begin : g_port
      wire [    `TKY_TID_W-1:0] tid = (THREADS > 1) ? lookup_tid[p*`TKY_TID_W+:`TKY_TID_W] : {`TKY_TID_W{1'b0}};
      // The page offset is not translated, but the port takes the whole VA so that the pipes
      // connect their address register directly.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`TKY_VA_W-1:0] va = lookup_va[p*`TKY_VA_W+:`TKY_VA_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire store = lookup_store[p];
      wire [`TKY_PRIV_W-1:0] priv = ctx_priv[tid*`TKY_PRIV_W+:`TKY_PRIV_W];
      wire [`TKY_ASID_W-1:0] asid = ctx_asid[tid*`TKY_ASID_W+:`TKY_ASID_W];
      wire sum = ctx_sum[tid];
      wire mxr = ctx_mxr[tid];
      wire translate = ctx_sv39[tid] && (priv != `TKY_PRIV_M);
      wire bare_bad = |va[`TKY_VA_W-1:`TKY_PA_W];
      wire canonical = (&va[`TKY_VA_W-1:`TKY_SV39_W-1]) || !(|va[`TKY_VA_W-1:`TKY_SV39_W-1]);
      reg [ENTRIES-1:0] match;
      reg [`TKY_PPN_W-1:0] ppn;
      reg [`TKY_PGSZ_W-1:0] size;
      reg [`TKY_PTE_PERM_W-1:0] perm;
      reg [`TKY_PPN_W-1:0] merged_ppn;
      wire any_match = |match;
      wire user_ok;
      wire kind_ok;
      wire perm_ok;
      wire hit;
      wire miss;
      wire page_fault;
      wire access_fault;

      // Compare the tags
      always @(*) begin : tag_compare
        integer i;
        for (i = 0; i < ENTRIES; i = i + 1) begin
          match[i] = valid_reg[i] && (tid_reg[i] == tid) &&
              (perm_reg[i][`TKY_PTE_G] || (asid_reg[i] == asid)) &&
              (vpn_reg[i][3*LEVEL_W-1:2*LEVEL_W] == va[38:30]) &&
              ((size_reg[i] == `TKY_PGSZ_1G) || (vpn_reg[i][2*LEVEL_W-1:LEVEL_W] == va[29:21])) &&
              ((size_reg[i] != `TKY_PGSZ_4K) || (vpn_reg[i][LEVEL_W-1:0] == va[20:12]));
        end
      end

      // Select the matching entry
      always @(*) begin : entry_select
        integer i;
        ppn  = {`TKY_PPN_W{1'b0}};
        size = {`TKY_PGSZ_W{1'b0}};
        perm = {`TKY_PTE_PERM_W{1'b0}};
        for (i = 0; i < ENTRIES; i = i + 1) begin
          ppn  = ppn | ({`TKY_PPN_W{match[i]}} & ppn_reg[i]);
          size = size | ({`TKY_PGSZ_W{match[i]}} & size_reg[i]);
          perm = perm | ({`TKY_PTE_PERM_W{match[i]}} & perm_reg[i]);
        end
      end

      // Merge superpage offsets
      always @(*) begin
        merged_ppn = ppn;
        if (size == `TKY_PGSZ_1G) begin
          merged_ppn[2*LEVEL_W-1:0] = va[29:12];
        end else if (size == `TKY_PGSZ_2M) begin
          merged_ppn[LEVEL_W-1:0] = va[20:12];
        end
      end

      // Check permissions
      assign user_ok = (priv == `TKY_PRIV_U) ? perm[`TKY_PTE_U] : (!perm[`TKY_PTE_U] || sum);
      assign kind_ok = store ? perm[`TKY_PTE_W] : (perm[`TKY_PTE_R] || (perm[`TKY_PTE_X] && mxr));
      assign perm_ok = perm[`TKY_PTE_V] && perm[`TKY_PTE_A] && user_ok && kind_ok;

      // Classify the lookup
      assign access_fault = !translate && bare_bad;
      assign page_fault = translate && (!canonical || (any_match && !perm_ok));
      assign miss = translate && canonical && (!any_match || (perm_ok && store && !perm[`TKY_PTE_D]));
      assign hit = !translate ? !bare_bad : (canonical && any_match && perm_ok &&
                                             (!store || perm[`TKY_PTE_D]));

      assign lookup_hit[p] = lookup_valid[p] && hit;
      assign lookup_miss[p] = lookup_valid[p] && miss;
      assign lookup_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W] = !lookup_valid[p] ? `TKY_FAULT_NONE :
          access_fault ? `TKY_FAULT_ACCESS : page_fault ? `TKY_FAULT_PAGE : `TKY_FAULT_NONE;
      assign lookup_ppn[p*`TKY_PPN_W+:`TKY_PPN_W] = translate ? merged_ppn :
          va[`TKY_PA_W-1:`TKY_PAGE_OFF_W];
      assign lookup_match[p*ENTRIES+:ENTRIES] = match;
    end
  endgenerate

endmodule
