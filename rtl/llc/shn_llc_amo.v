// ============================================================================
// shn_llc_amo.v : atomic ALU for 32- and 64-bit operations
// ============================================================================

module shn_llc_amo (
    input  wire [ 2:0] amo_op,
    input  wire        amo_size,
    input  wire [63:0] amo_old,
    input  wire [63:0] amo_operand,
    input  wire [63:0] amo_compare,
    output reg  [63:0] amo_new
);

  `include "shn_msg.vh"

  // ---------------------------------------------------------------------------
  // Compare and add
  // ---------------------------------------------------------------------------
  // A 32-bit operation is widened to 65 bits, sign or zero extended, so one
  // signed comparator serves all four min and max flavours at both sizes.
  wire        is_signed = (amo_op == AMO_SMIN) | (amo_op == AMO_SMAX);
  wire        is_wide = (amo_size == AMO_SIZE_64);
  wire [64:0] old_ext;
  wire [64:0] operand_ext;
  wire        old_less;
  wire        old_equal;
  wire [63:0] sum;

  assign old_ext = is_wide ? {is_signed & amo_old[63], amo_old} :
      {{33{is_signed & amo_old[31]}}, amo_old[31:0]};
  assign operand_ext = is_wide ? {is_signed & amo_operand[63], amo_operand} :
      {{33{is_signed & amo_operand[31]}}, amo_operand[31:0]};
  assign old_less = $signed(old_ext) < $signed(operand_ext);
  assign old_equal = is_wide ? (amo_old == amo_compare) : (amo_old[31:0] == amo_compare[31:0]);
  assign sum = amo_old + amo_operand;

  // ---------------------------------------------------------------------------
  // Result select
  // ---------------------------------------------------------------------------
  always @(*) begin
    case (amo_op)
      AMO_SWAP: amo_new = amo_operand;
      AMO_CAS: amo_new = old_equal ? amo_operand : amo_old;
      AMO_ADD: amo_new = sum;
      AMO_SMIN, AMO_UMIN: amo_new = old_less ? amo_old : amo_operand;
      AMO_SMAX, AMO_UMAX: amo_new = old_less ? amo_operand : amo_old;
      default: amo_new = amo_old;
    endcase
  end

endmodule
