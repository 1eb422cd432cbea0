// Load-address predictor training match of both slots

`include "tky_lsu_defs.vh"

module tky_lap_match (
    input  wire [                 1:0] trn_valid,
    input  wire [2*`TKY_LAP_IDX_W-1:0] trn_entry,
    input  wire [                 1:0] trn_match,
    input  wire                        trn_pair_match,
    output wire                        same_train,
    output wire [                 1:0] match,
    output wire [                 1:0] clear
);

  localparam ENTRY_W = `TKY_LAP_IDX_W;

  // Take the younger slot's pair result when both slots train one entry
  assign same_train = &trn_valid && trn_entry[0+:ENTRY_W] == trn_entry[ENTRY_W+:ENTRY_W];

  assign match = {same_train ? trn_pair_match : trn_match[1], trn_match[0]};

  // Clear the entries of trainings that did not match
  assign clear = trn_valid & ~match;

endmodule
