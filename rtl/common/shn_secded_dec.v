// ============================================================================
// shn_secded_dec.v : SECDED(72,64) decoder and corrector
// ============================================================================

module shn_secded_dec (
    input  wire [63:0] dec_data,
    input  wire [ 7:0] dec_check,
    output wire [63:0] dec_fixed,
    output wire        dec_single,
    output wire        dec_double,
    output wire        dec_poison,
    output wire [ 7:0] dec_syndrome
);

  `include "shn_data.vh"

  // ---------------------------------------------------------------------------
  // Syndrome
  // ---------------------------------------------------------------------------
  wire [ECC_CHECK_W-1:0] recomputed;

  shn_secded_enc u_enc (
      .enc_data  (dec_data),
      .enc_poison(1'b0),
      .enc_check (recomputed)
  );

  assign dec_syndrome = recomputed ^ dec_check;

  // ---------------------------------------------------------------------------
  // Column match
  // ---------------------------------------------------------------------------
  reg     [ECC_DATA_W-1:0] data_flip;
  reg                      check_hit;
  integer                  bit_idx;

  always @(*) begin
    for (bit_idx = 0; bit_idx < ECC_DATA_W; bit_idx = bit_idx + 1) begin
      data_flip[bit_idx] = (dec_syndrome == ECC_COLUMNS[bit_idx*ECC_CHECK_W+:ECC_CHECK_W]);
    end
    check_hit = 1'b0;
    for (bit_idx = 0; bit_idx < ECC_CHECK_W; bit_idx = bit_idx + 1) begin
      check_hit = check_hit | (dec_syndrome == (8'd1 << bit_idx));
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  assign dec_fixed  = dec_data ^ data_flip;
  assign dec_single = (|data_flip) | check_hit;
  assign dec_double = (|dec_syndrome) & ~dec_single;
  assign dec_poison = (dec_syndrome == ECC_POISON_MASK);

endmodule
