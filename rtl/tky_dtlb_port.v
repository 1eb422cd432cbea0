// Data TLB lookup port

`include "tky_lsu_defs.vh"

module tky_dtlb_port #(
    parameter THREADS = 2
) (
    // Lookup
    input  wire                         lookup_valid,
    input  wire [       `TKY_TID_W-1:0] lookup_tid,
    input  wire [        `TKY_VA_W-1:0] lookup_va,
    input  wire                         lookup_store,
    output wire                         lookup_hit,
    output wire [       `TKY_PPN_W-1:0] lookup_ppn,
    output wire                         lookup_miss,
    output wire [     `TKY_FAULT_W-1:0] lookup_fault,
    output reg  [`TKY_DTLB_ENTRIES-1:0] lookup_match,

    // Thread context
    input wire [`TKY_MAX_THREADS*`TKY_PRIV_W-1:0] ctx_priv,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sv39,
    input wire [`TKY_MAX_THREADS*`TKY_ASID_W-1:0] ctx_asid,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_sum,
    input wire [            `TKY_MAX_THREADS-1:0] ctx_mxr,

    // Entries of the table
    input wire [                `TKY_DTLB_ENTRIES-1:0] ent_valid,
    input wire [     `TKY_DTLB_ENTRIES*`TKY_TID_W-1:0] ent_tid,
    input wire [    `TKY_DTLB_ENTRIES*`TKY_ASID_W-1:0] ent_asid,
    input wire [     `TKY_DTLB_ENTRIES*`TKY_VPN_W-1:0] ent_vpn,
    input wire [     `TKY_DTLB_ENTRIES*`TKY_PPN_W-1:0] ent_ppn,
    input wire [    `TKY_DTLB_ENTRIES*`TKY_PGSZ_W-1:0] ent_size,
    input wire [`TKY_DTLB_ENTRIES*`TKY_PTE_PERM_W-1:0] ent_perm
);

  localparam ENTRIES = `TKY_DTLB_ENTRIES;
  localparam LEVEL_W = 9;

  wire [`TKY_TID_W-1:0] tid = (THREADS > 1) ? lookup_tid : {`TKY_TID_W{1'b0}};
  wire [`TKY_PRIV_W-1:0] priv = ctx_priv[tid*`TKY_PRIV_W+:`TKY_PRIV_W];
  wire [`TKY_ASID_W-1:0] asid = ctx_asid[tid*`TKY_ASID_W+:`TKY_ASID_W];
  wire sum = ctx_sum[tid];
  wire mxr = ctx_mxr[tid];
  wire translate = ctx_sv39[tid] && (priv != `TKY_PRIV_M);

  // The page offset is not translated, but the port takes the whole VA so that the pipes connect
  // their address register directly.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TKY_VA_W-1:0] va = lookup_va;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bare_bad = |va[`TKY_VA_W-1:`TKY_PA_W];
  wire canonical = (&va[`TKY_VA_W-1:`TKY_SV39_W-1]) || !(|va[`TKY_VA_W-1:`TKY_SV39_W-1]);

  reg [`TKY_PPN_W-1:0] ppn;
  reg [`TKY_PGSZ_W-1:0] size;
  reg [`TKY_PTE_PERM_W-1:0] perm;
  reg [`TKY_PPN_W-1:0] merged_ppn;
  wire any_match = |lookup_match;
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
    reg [`TKY_VPN_W-1:0] vpn;
    reg [`TKY_PGSZ_W-1:0] entry_size;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      vpn = ent_vpn[i*`TKY_VPN_W+:`TKY_VPN_W];
      entry_size = ent_size[i*`TKY_PGSZ_W+:`TKY_PGSZ_W];
      lookup_match[i] = ent_valid[i] && (ent_tid[i*`TKY_TID_W+:`TKY_TID_W] == tid) &&
          (ent_perm[i*`TKY_PTE_PERM_W+`TKY_PTE_G] ||
           (ent_asid[i*`TKY_ASID_W+:`TKY_ASID_W] == asid)) &&
          (vpn[3*LEVEL_W-1:2*LEVEL_W] == va[38:30]) &&
          ((entry_size == `TKY_PGSZ_1G) || (vpn[2*LEVEL_W-1:LEVEL_W] == va[29:21])) &&
          ((entry_size != `TKY_PGSZ_4K) || (vpn[LEVEL_W-1:0] == va[20:12]));
    end
  end

  // Select the matching entry
  always @(*) begin : entry_select
    integer i;
    ppn  = {`TKY_PPN_W{1'b0}};
    size = {`TKY_PGSZ_W{1'b0}};
    perm = {`TKY_PTE_PERM_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      ppn = ppn | ({`TKY_PPN_W{lookup_match[i]}} & ent_ppn[i*`TKY_PPN_W+:`TKY_PPN_W]);
      size = size | ({`TKY_PGSZ_W{lookup_match[i]}} & ent_size[i*`TKY_PGSZ_W+:`TKY_PGSZ_W]);
      perm = perm |
          ({`TKY_PTE_PERM_W{lookup_match[i]}} & ent_perm[i*`TKY_PTE_PERM_W+:`TKY_PTE_PERM_W]);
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
  assign kind_ok = lookup_store ? perm[`TKY_PTE_W] : (perm[`TKY_PTE_R] || (perm[`TKY_PTE_X] && mxr));
  assign perm_ok = perm[`TKY_PTE_V] && perm[`TKY_PTE_A] && user_ok && kind_ok;

  // Classify the lookup
  assign access_fault = !translate && bare_bad;
  assign page_fault = translate && (!canonical || (any_match && !perm_ok));
  assign miss = translate && canonical &&
      (!any_match || (perm_ok && lookup_store && !perm[`TKY_PTE_D]));
  assign hit = !translate ? !bare_bad : (canonical && any_match && perm_ok &&
                                         (!lookup_store || perm[`TKY_PTE_D]));

  assign lookup_hit = lookup_valid && hit;
  assign lookup_miss = lookup_valid && miss;
  assign lookup_fault = !lookup_valid ? `TKY_FAULT_NONE :
      access_fault ? `TKY_FAULT_ACCESS : page_fault ? `TKY_FAULT_PAGE : `TKY_FAULT_NONE;
  assign lookup_ppn = translate ? merged_ppn : va[`TKY_PA_W-1:`TKY_PAGE_OFF_W];

endmodule
