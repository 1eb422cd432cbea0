// Address generation unit

`include "tky_lsu_defs.vh"

module tky_agu (
    input  wire [      `TKY_XLEN-1:0] base,
    input  wire [  `TKY_OFFSET_W-1:0] offset,
    input  wire [    `TKY_SIZE_W-1:0] size,
    output wire [      `TKY_VA_W-1:0] va,
    output wire [      `TKY_VA_W-4:0] next_word,
    output wire                       canonical_ok,
    output wire                       split,
    output wire [`TKY_WORD_BYTES-1:0] low_mask,
    output wire [`TKY_WORD_BYTES-1:0] high_mask
);

  localparam WORD_OFFSET_W = 3;
  localparam SPAN_W = 2 * `TKY_WORD_BYTES;

  wire [`TKY_XLEN-1:0] offset_ext;
  wire [`TKY_XLEN-1:0] word_step;
  wire [`TKY_XLEN-1:0] save_sum;
  wire [`TKY_XLEN-1:0] save_carry;
  // The low three bits of va + 8 equal those of va and are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`TKY_XLEN-1:0] va_plus_word;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`TKY_WORD_BYTES-1:0] size_mask;
  wire [SPAN_W-1:0] span;

  // Add base and offset
  assign offset_ext = {{(`TKY_XLEN - `TKY_OFFSET_W) {offset[`TKY_OFFSET_W-1]}}, offset};
  assign va = base + offset_ext;

  // Form va + 8 with a carry-save stage so it runs beside the main add
  assign word_step = `TKY_WORD_BYTES;
  assign save_sum = base ^ offset_ext ^ word_step;
  assign save_carry = ((base & offset_ext) | (base & word_step) | (offset_ext & word_step)) << 1;
  assign va_plus_word = save_sum + save_carry;
  assign next_word = va_plus_word[`TKY_VA_W-1:WORD_OFFSET_W];

  // Check Sv39 sign extension
  assign canonical_ok = (&va[`TKY_VA_W-1:`TKY_SV39_W-1]) | ~(|va[`TKY_VA_W-1:`TKY_SV39_W-1]);

  // Place the access bytes across two words
  always @* begin
    case (size)
      `TKY_SIZE_B:   size_mask = 8'h01;
      `TKY_SIZE_H:   size_mask = 8'h03;
      `TKY_SIZE_W32: size_mask = 8'h0f;
      default:       size_mask = 8'hff;
    endcase
  end

  assign span = {{`TKY_WORD_BYTES{1'b0}}, size_mask} << va[WORD_OFFSET_W-1:0];
  assign low_mask = span[`TKY_WORD_BYTES-1:0];
  assign high_mask = span[SPAN_W-1:`TKY_WORD_BYTES];
  assign split = |high_mask;

endmodule
