// Data TLB entry table

`include "tky_lsu_defs.vh"

module tky_dtlb_table (
    input wire clk,
    input wire rst_n,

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
    input wire [`TKY_ASID_W-1:0] sfence_asid,

    // Entries, straight from their registers
    output wire [                `TKY_DTLB_ENTRIES-1:0] ent_valid,
    output wire [     `TKY_DTLB_ENTRIES*`TKY_TID_W-1:0] ent_tid,
    output wire [    `TKY_DTLB_ENTRIES*`TKY_ASID_W-1:0] ent_asid,
    output wire [     `TKY_DTLB_ENTRIES*`TKY_VPN_W-1:0] ent_vpn,
    output wire [     `TKY_DTLB_ENTRIES*`TKY_PPN_W-1:0] ent_ppn,
    output wire [    `TKY_DTLB_ENTRIES*`TKY_PGSZ_W-1:0] ent_size,
    output wire [`TKY_DTLB_ENTRIES*`TKY_PTE_PERM_W-1:0] ent_perm
);

  localparam ENTRIES = `TKY_DTLB_ENTRIES;
  localparam ENTRY_IDX_W = 6;
  localparam LEVEL_W = 9;
  localparam GROUP_SIZE = 8;
  localparam GROUP_W = 3;
  localparam GROUPS = ENTRIES / GROUP_SIZE;

  // Entry storage
  reg  [        ENTRIES-1:0] valid_reg;
  reg  [        ENTRIES-1:0] valid_next;
  reg  [     `TKY_TID_W-1:0] tid_reg       [0:ENTRIES-1];
  reg  [    `TKY_ASID_W-1:0] asid_reg      [0:ENTRIES-1];
  reg  [     `TKY_VPN_W-1:0] vpn_reg       [0:ENTRIES-1];
  reg  [     `TKY_PPN_W-1:0] ppn_reg       [0:ENTRIES-1];
  reg  [    `TKY_PGSZ_W-1:0] size_reg      [0:ENTRIES-1];
  reg  [`TKY_PTE_PERM_W-1:0] perm_reg      [0:ENTRIES-1];
  reg  [    ENTRY_IDX_W-1:0] pointer_reg;
  reg  [    ENTRY_IDX_W-1:0] pointer_next;

  // Install victim and overlap clean-up
  reg  [        ENTRIES-1:0] overlap_vec;
  reg  [        ENTRIES-1:0] fence_vec;
  wire                       overlap_found;
  wire [    ENTRY_IDX_W-1:0] overlap_idx;
  wire                       free_found;
  wire [    ENTRY_IDX_W-1:0] free_idx;
  wire [    ENTRY_IDX_W-1:0] victim_idx;
  wire                       fill_global;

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

  // Compare two VPNs down to the level of the larger page
  function automatic same_page;
    input [`TKY_VPN_W-1:0] vpn_a;
    input [`TKY_VPN_W-1:0] vpn_b;
    input gigapage;
    input superpage;
    begin
      same_page = (vpn_a[3*LEVEL_W-1:2*LEVEL_W] == vpn_b[3*LEVEL_W-1:2*LEVEL_W]) &&
          (gigapage || (vpn_a[2*LEVEL_W-1:LEVEL_W] == vpn_b[2*LEVEL_W-1:LEVEL_W])) &&
          (superpage || (vpn_a[LEVEL_W-1:0] == vpn_b[LEVEL_W-1:0]));
    end
  endfunction

  // Reuse an overlapped entry first, so an install into a full table evicts nothing else
  assign {free_found, free_idx} = first_set(~valid_reg);
  assign {overlap_found, overlap_idx} = first_set(overlap_vec);

  assign victim_idx = overlap_found ? overlap_idx : free_found ? free_idx : pointer_reg;

  // Match entries that the new page overlaps or the fence names
  always @(*) begin : overlap_match
    integer e;
    reg entry_gigapage;
    reg entry_superpage;
    reg either_gigapage;
    reg either_superpage;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      entry_gigapage = size_reg[e] == `TKY_PGSZ_1G;
      entry_superpage = size_reg[e] != `TKY_PGSZ_4K;
      either_gigapage = entry_gigapage || (fill_size == `TKY_PGSZ_1G);
      either_superpage = entry_superpage || (fill_size != `TKY_PGSZ_4K);
      overlap_vec[e] = valid_reg[e] && (tid_reg[e] == fill_tid) &&
          (perm_reg[e][`TKY_PTE_G] || fill_global || (asid_reg[e] == fill_asid)) &&
          same_page(vpn_reg[e], fill_vpn, either_gigapage, either_superpage);

      fence_vec[e] = valid_reg[e] && (tid_reg[e] == sfence_tid) &&
          (!sfence_asid_valid || (!perm_reg[e][`TKY_PTE_G] && (asid_reg[e] == sfence_asid))) &&
          (!sfence_va_valid || same_page(vpn_reg[e], sfence_vpn, entry_gigapage, entry_superpage));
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

  // Drive the entry vectors
  assign ent_valid = valid_reg;

  genvar e;
  generate
    for (e = 0; e < ENTRIES; e = e + 1) begin : g_entry
      assign ent_tid[e*`TKY_TID_W+:`TKY_TID_W] = tid_reg[e];
      assign ent_asid[e*`TKY_ASID_W+:`TKY_ASID_W] = asid_reg[e];
      assign ent_vpn[e*`TKY_VPN_W+:`TKY_VPN_W] = vpn_reg[e];
      assign ent_ppn[e*`TKY_PPN_W+:`TKY_PPN_W] = ppn_reg[e];
      assign ent_size[e*`TKY_PGSZ_W+:`TKY_PGSZ_W] = size_reg[e];
      assign ent_perm[e*`TKY_PTE_PERM_W+:`TKY_PTE_PERM_W] = perm_reg[e];
    end
  endgenerate

endmodule
