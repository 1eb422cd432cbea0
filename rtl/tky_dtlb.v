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

  wire [                ENTRIES-1:0] ent_valid;
  wire [     ENTRIES*`TKY_TID_W-1:0] ent_tid;
  wire [    ENTRIES*`TKY_ASID_W-1:0] ent_asid;
  wire [     ENTRIES*`TKY_VPN_W-1:0] ent_vpn;
  wire [     ENTRIES*`TKY_PPN_W-1:0] ent_ppn;
  wire [    ENTRIES*`TKY_PGSZ_W-1:0] ent_size;
  wire [ENTRIES*`TKY_PTE_PERM_W-1:0] ent_perm;

  // Keep the match vectors visible to the bound checker, which checks that one entry at most
  // matches.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [   LOOKUP_PORTS*ENTRIES-1:0] lookup_match;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry table
  tky_dtlb_table u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .fill_valid       (fill_valid),
      .fill_tid         (fill_tid),
      .fill_vpn         (fill_vpn),
      .fill_asid        (fill_asid),
      .fill_ppn         (fill_ppn),
      .fill_size        (fill_size),
      .fill_perm        (fill_perm),
      .sfence_valid     (sfence_valid),
      .sfence_tid       (sfence_tid),
      .sfence_va_valid  (sfence_va_valid),
      .sfence_vpn       (sfence_vpn),
      .sfence_asid_valid(sfence_asid_valid),
      .sfence_asid      (sfence_asid),
      .ent_valid        (ent_valid),
      .ent_tid          (ent_tid),
      .ent_asid         (ent_asid),
      .ent_vpn          (ent_vpn),
      .ent_ppn          (ent_ppn),
      .ent_size         (ent_size),
      .ent_perm         (ent_perm)
  );

  // One lookup per port
  genvar p;
  generate
    for (p = 0; p < LOOKUP_PORTS; p = p + 1) begin : g_port
      tky_dtlb_port #(
          .THREADS(THREADS)
      ) u_lookup (
          .lookup_valid(lookup_valid[p]),
          .lookup_tid  (lookup_tid[p*`TKY_TID_W+:`TKY_TID_W]),
          .lookup_va   (lookup_va[p*`TKY_VA_W+:`TKY_VA_W]),
          .lookup_store(lookup_store[p]),
          .lookup_hit  (lookup_hit[p]),
          .lookup_ppn  (lookup_ppn[p*`TKY_PPN_W+:`TKY_PPN_W]),
          .lookup_miss (lookup_miss[p]),
          .lookup_fault(lookup_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W]),
          .lookup_match(lookup_match[p*ENTRIES+:ENTRIES]),
          .ctx_priv    (ctx_priv),
          .ctx_sv39    (ctx_sv39),
          .ctx_asid    (ctx_asid),
          .ctx_sum     (ctx_sum),
          .ctx_mxr     (ctx_mxr),
          .ent_valid   (ent_valid),
          .ent_tid     (ent_tid),
          .ent_asid    (ent_asid),
          .ent_vpn     (ent_vpn),
          .ent_ppn     (ent_ppn),
          .ent_size    (ent_size),
          .ent_perm    (ent_perm)
      );
    end
  endgenerate

endmodule
