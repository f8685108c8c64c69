// ============================================================================
// shn_llc_merge.v : chunk merge, owner-ID words and atomics
// ============================================================================

module shn_llc_merge #(
    parameter CLIENT_W = 5
) (
    input wire [  1:0] mrg_op,
    input wire [255:0] mrg_old,
    input wire [  3:0] mrg_old_bad,

    input wire [         7:0] mrg_wmask,
    input wire [        31:0] mrg_be,
    input wire [       255:0] mrg_wdata,
    input wire [         7:0] mrg_own_mask,
    input wire [CLIENT_W-1:0] mrg_owner,
    input wire                mrg_own_check,
    input wire [         2:0] mrg_amo_op,
    input wire                mrg_amo_size,
    input wire [         3:0] mrg_wpoison,

    output reg  [255:0] mrg_new,
    output reg  [  3:0] mrg_new_poison,
    output reg  [  7:0] mrg_own_match,
    output wire [  7:0] mrg_whole,
    output wire [ 39:0] mrg_vote
);

  `include "shn_data.vh"
  `include "shn_msg.vh"
  `include "shn_state.vh"

  localparam CHUNK_WORDS = DP_CHUNK_WORDS;
  localparam CHUNK_GRAN = DP_CHUNK_GRAN;
  localparam OWNID_PAD = 32 - OWNID_COPIES * OWNID_W;

  // ---------------------------------------------------------------------------
  // Owner-ID vote
  // ---------------------------------------------------------------------------
  reg     [CHUNK_WORDS*OWNID_W-1:0] vote_full;
  reg     [                    2:0] ones;
  integer                           vote_idx;
  integer                           field_bit;
  integer                           copy;

  always @(*) begin
    for (vote_idx = 0; vote_idx < CHUNK_WORDS; vote_idx = vote_idx + 1) begin
      for (field_bit = 0; field_bit < OWNID_W; field_bit = field_bit + 1) begin
        ones = 3'd0;
        for (copy = 0; copy < OWNID_COPIES; copy = copy + 1) begin
          ones = ones + {2'd0, mrg_old[32*vote_idx+OWNID_W*copy+field_bit]};
        end
        vote_full[OWNID_W*vote_idx+field_bit] = (ones >= 3'd3);
      end
    end
  end

  assign mrg_vote = vote_full;

  // ---------------------------------------------------------------------------
  // Atomic operands
  // ---------------------------------------------------------------------------
  // The target is the lowest named word. For CAS the compare value sits in the
  // other half of the chunk (word index XOR 4).
  reg     [ 2:0] amo_index;
  wire    [ 2:0] amo_high = amo_index | 3'd1;
  wire    [ 2:0] compare_index = amo_index ^ 3'd4;
  wire    [ 2:0] compare_high = compare_index | 3'd1;
  wire    [63:0] amo_old = {mrg_old[32*amo_high+:32], mrg_old[32*amo_index+:32]};
  wire    [63:0] amo_operand = {mrg_wdata[32*amo_high+:32], mrg_wdata[32*amo_index+:32]};
  wire    [63:0] amo_compare = {mrg_wdata[32*compare_high+:32], mrg_wdata[32*compare_index+:32]};
  wire    [63:0] amo_new;
  integer        scan_idx;

  always @(*) begin
    amo_index = 3'd0;
    for (scan_idx = CHUNK_WORDS - 1; scan_idx >= 0; scan_idx = scan_idx - 1) begin
      if (mrg_wmask[scan_idx]) amo_index = scan_idx[2:0];
    end
  end

  shn_llc_amo u_amo (
      .amo_op     (mrg_amo_op),
      .amo_size   (mrg_amo_size),
      .amo_old    (amo_old),
      .amo_operand(amo_operand),
      .amo_compare(amo_compare),
      .amo_new    (amo_new)
  );

  // ---------------------------------------------------------------------------
  // Word merge
  // ---------------------------------------------------------------------------
  reg     [    OWNID_W-1:0] owner_field;
  wire    [           31:0] ownid_word = {{OWNID_PAD{1'b0}}, {OWNID_COPIES{owner_field}}};
  wire                      is_write = (mrg_op == DOP_WRITE);
  wire                      is_amo = (mrg_op == DOP_AMO);

  reg     [CHUNK_WORDS-1:0] word_full;
  reg                       own_word;
  reg                       amo_word;
  reg     [           31:0] merged;
  integer                   word;
  integer                   byte_idx;

  always @(*) begin
    owner_field = {OWNID_W{1'b0}};
    owner_field[CLIENT_W-1:0] = mrg_owner;
  end

  always @(*) begin
    for (word = 0; word < CHUNK_WORDS; word = word + 1) begin
      own_word = is_write & mrg_own_mask[word];
      amo_word = is_amo & mrg_wmask[word];
      mrg_own_match[word] = is_write & mrg_wmask[word] & ~mrg_own_mask[word] &
          (~mrg_own_check | (vote_full[OWNID_W*word+:OWNID_W] == owner_field));
      for (byte_idx = 0; byte_idx < 4; byte_idx = byte_idx + 1) begin
        merged[8*byte_idx+:8] = mrg_be[4*word+byte_idx] ? mrg_wdata[32*word+8*byte_idx+:8] :
            mrg_old[32*word+8*byte_idx+:8];
      end
      if (own_word) begin
        mrg_new[32*word+:32] = ownid_word;
      end else if (amo_word) begin
        mrg_new[32*word+:32] = (mrg_amo_size == AMO_SIZE_64 && word[0]) ? amo_new[63:32] : amo_new[31:0];
      end else if (mrg_own_match[word]) begin
        mrg_new[32*word+:32] = merged;
      end else begin
        mrg_new[32*word+:32] = mrg_old[32*word+:32];
      end
      word_full[word] = own_word | (mrg_own_match[word] & (&mrg_be[4*word+:4]));
    end
  end

  assign mrg_whole = word_full;

  // ---------------------------------------------------------------------------
  // Poison
  // ---------------------------------------------------------------------------
  // A granule that read uncorrectable stays poisoned unless both of its words
  // are written whole. An atomic never clears poison, and a poisoned operand
  // poisons its granule. A write's poison reaches only a granule in which it
  // changes a word, so a stale writeback leaves the other owner's granules.
  reg     [CHUNK_WORDS-1:0] word_written;
  integer                   granule;

  always @(*) begin
    for (granule = 0; granule < CHUNK_GRAN; granule = granule + 1) begin
      word_written[2*granule] = (is_write & mrg_own_mask[2*granule]) | mrg_own_match[2*granule];
      word_written[2*granule+1] = (is_write & mrg_own_mask[2*granule+1]) |
          mrg_own_match[2*granule+1];
      mrg_new_poison[granule] = (is_amo & mrg_wpoison[granule]) |
          (is_write & mrg_wpoison[granule] & (word_written[2*granule] | word_written[2*granule+1])) |
          (mrg_old_bad[granule] & ~(word_full[2*granule] & word_full[2*granule+1]));
    end
  end

endmodule
