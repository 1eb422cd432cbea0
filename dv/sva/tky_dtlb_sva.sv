// DTLB checker

`include "tky_lsu_defs.vh"

module tky_dtlb_sva #(
    parameter LOOKUP_PORTS = 3
) (
    input wire                                      clk,
    input wire                                      rst_n,
    input wire [                  LOOKUP_PORTS-1:0] lookup_valid,
    input wire [                  LOOKUP_PORTS-1:0] lookup_hit,
    input wire [                  LOOKUP_PORTS-1:0] lookup_miss,
    input wire [     LOOKUP_PORTS*`TKY_FAULT_W-1:0] lookup_fault,
    input wire [LOOKUP_PORTS*`TKY_DTLB_ENTRIES-1:0] lookup_match,
    input wire                                      fill_valid,
    input wire [                    `TKY_TID_W-1:0] fill_tid,
    input wire                                      sfence_valid,
    input wire [                    `TKY_TID_W-1:0] sfence_tid
);

  genvar p;
  generate
    for (p = 0; p < LOOKUP_PORTS; p = p + 1) begin : g_port
      wire faulted = (lookup_fault[p*`TKY_FAULT_W+:`TKY_FAULT_W] != `TKY_FAULT_NONE);

      // Give exactly one outcome per lookup
      assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[p] |-> $onehot(
          {lookup_hit[p], lookup_miss[p], faulted}
      ))
      else $error("dtlb port %0d: lookup outcome not one-hot", p);

      assert property (@(posedge clk) disable iff (!rst_n)
                       !lookup_valid[p] |-> !lookup_hit[p] && !lookup_miss[p] && !faulted)
      else $error("dtlb port %0d: outcome without a lookup", p);

      // Never match two entries
      assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[p] |-> $onehot0(
          lookup_match[p*`TKY_DTLB_ENTRIES+:`TKY_DTLB_ENTRIES]
      ))
      else $error("dtlb port %0d: more than one entry matches", p);
    end
  endgenerate

  // Keep installs and fences of one thread apart
  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_valid && sfence_valid |-> (fill_tid != sfence_tid))
  else $error("dtlb: install and fence of the same thread in one cycle");

endmodule

bind tky_dtlb tky_dtlb_sva #(
    .LOOKUP_PORTS(LOOKUP_PORTS)
) u_tky_dtlb_sva (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_valid(lookup_valid),
    .lookup_hit(lookup_hit),
    .lookup_miss(lookup_miss),
    .lookup_fault(lookup_fault),
    .lookup_match(lookup_match),
    .fill_valid(fill_valid),
    .fill_tid(fill_tid),
    .sfence_valid(sfence_valid),
    .sfence_tid(sfence_tid)
);
