// AMO arithmetic

`include "tky_lsu_defs.vh"

module tky_amo_alu (
    input  wire [`TKY_AMO_W-1:0] func,
    input  wire                  dword,
    input  wire [ `TKY_XLEN-1:0] old_value,
    input  wire [ `TKY_XLEN-1:0] operand,
    output reg  [ `TKY_XLEN-1:0] result
);

  localparam HALF = `TKY_XLEN / 2;

  wire [`TKY_XLEN-1:0] a;
  wire [`TKY_XLEN-1:0] b;
  wire                 a_less_signed;
  wire                 a_less_unsigned;

  // Extend word operands so that one 64-bit compare serves both widths
  assign a = dword ? old_value : {{HALF{old_value[HALF-1]}}, old_value[HALF-1:0]};
  assign b = dword ? operand : {{HALF{operand[HALF-1]}}, operand[HALF-1:0]};

  // Compare both ways; the signed result differs only when the signs differ
  assign a_less_unsigned = (a < b);
  assign a_less_signed = (a[`TKY_XLEN-1] != b[`TKY_XLEN-1]) ? a[`TKY_XLEN-1] : a_less_unsigned;

  // Select the function
  always @(*) begin
    case (func)
      `TKY_AMO_SWAP: result = b;
      `TKY_AMO_ADD:  result = a + b;
      `TKY_AMO_XOR:  result = a ^ b;
      `TKY_AMO_AND:  result = a & b;
      `TKY_AMO_OR:   result = a | b;
      `TKY_AMO_MIN:  result = a_less_signed ? a : b;
      `TKY_AMO_MAX:  result = a_less_signed ? b : a;
      `TKY_AMO_MINU: result = a_less_unsigned ? a : b;
      `TKY_AMO_MAXU: result = a_less_unsigned ? b : a;
      default:       result = b;
    endcase
  end

endmodule
