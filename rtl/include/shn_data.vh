// ============================================================================
// shn_data.vh : data array commands, sizing and ECC constants
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body. Holds constants only, so any unit can include
// it next to shn_cfg.vh.

// ---------------------------------------------------------------------------
// Data command
// ---------------------------------------------------------------------------
localparam DOP_W = 2;
localparam [1:0] DOP_READ = 2'd0;
localparam [1:0] DOP_WRITE = 2'd1;
localparam [1:0] DOP_AMO = 2'd2;

// ---------------------------------------------------------------------------
// Queues and timing
// ---------------------------------------------------------------------------
// dp_room promises DP_ROOM_OPS free entries in every bank queue and in the
// result buffer. A command may arrive up to DP_ROOM_LAG cycles after the last
// cycle in which dp_room was high.
localparam DP_ROOM_OPS = 4;
localparam DP_ROOM_LAG = 3;
localparam DP_QUEUE_DEPTH = 8;
localparam DP_ROB_DEPTH = 16;
localparam DP_LATENCY = 4;
localparam DP_NUM_BANKS = 4;
localparam DP_CHUNK_W = 256;
localparam DP_CHUNK_WORDS = 8;
localparam DP_CHUNK_GRAN = 4;
localparam DP_ROW_W = 288;

// ---------------------------------------------------------------------------
// SECDED(72,64)
// ---------------------------------------------------------------------------
// A poisoned granule is stored with its check bits XORed with ECC_POISON_MASK,
// so it always reads with this syndrome. Weight 7 is neither zero nor a code
// column, and one more bit error gives an even non-zero syndrome, so a
// poisoned granule stays uncorrectable after any single upset.
localparam ECC_DATA_W = 64;
localparam ECC_CHECK_W = 8;
localparam ECC_CODE_W = 72;
localparam [7:0] ECC_POISON_MASK = 8'h7F;

// Data bit i has code column ECC_COLUMNS[8*i +: 8]: the 56 weight-3 bytes in
// ascending order, then 8'h1F rotated left by 0 to 7. Check bit j has column
// 1 << j. Every row covers 26 data bits.
localparam [511:0] ECC_COLUMNS = {
  64'h8fc7e3f1f87c3e1f,
  64'he0d0c8c4c2c1b0a8,
  64'ha4a2a1989492918c,
  64'h8a89868583706864,
  64'h6261585452514c4a,
  64'h4946454338343231,
  64'h2c2a292625231c1a,
  64'h191615130e0d0b07
};
/* verilator lint_on UNUSEDPARAM */
