// Address generation unit

`include "tky_lsu_defs.vh"

module tky_agu (
    input  wire [    `TKY_XLEN-1:0] base,
    input  wire [`TKY_OFFSET_W-1:0] offset,
    output wire [    `TKY_VA_W-1:0] va,
    output wire [    `TKY_VA_W-4:0] next_word
);

  localparam WORD_OFFSET_W = 3;

  wire [`TKY_XLEN-1:0] offset_ext;
  wire [`TKY_XLEN-1:0] word_step;
  wire [`TKY_XLEN-1:0] save_sum;
  wire [`TKY_XLEN-1:0] save_carry;
  // The low three bits of va + 8 equal those of va and are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TKY_XLEN-1:0] va_plus_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // Add base and offset
  assign offset_ext = {{(`TKY_XLEN - `TKY_OFFSET_W) {offset[`TKY_OFFSET_W-1]}}, offset};
  assign va = base + offset_ext;

  // Form va + 8 with a carry-save stage so it runs beside the main add
  assign word_step = `TKY_WORD_BYTES;
  assign save_sum = base ^ offset_ext ^ word_step;
  assign save_carry = ((base & offset_ext) | (base & word_step) | (offset_ext & word_step)) << 1;
  assign va_plus_word = save_sum + save_carry;
  assign next_word = va_plus_word[`TKY_VA_W-1:WORD_OFFSET_W];

endmodule
