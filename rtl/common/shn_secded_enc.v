// ============================================================================
// shn_secded_enc.v : SECDED(72,64) check bit encoder
// ============================================================================

module shn_secded_enc (
    input  wire [63:0] enc_data,
    input  wire        enc_poison,
    output wire [ 7:0] enc_check
);

  `include "shn_data.vh"

  reg     [ECC_CHECK_W-1:0] parity;
  integer                   bit_idx;

  always @(*) begin
    parity = {ECC_CHECK_W{1'b0}};
    for (bit_idx = 0; bit_idx < ECC_DATA_W; bit_idx = bit_idx + 1) begin
      parity = parity ^ ({ECC_CHECK_W{enc_data[bit_idx]}} & ECC_COLUMNS[bit_idx*ECC_CHECK_W+:ECC_CHECK_W]);
    end
  end

  assign enc_check = parity ^ ({ECC_CHECK_W{enc_poison}} & ECC_POISON_MASK);

endmodule
