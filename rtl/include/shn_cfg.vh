// ============================================================================
// shn_cfg.vh : localparams derived from the slice parameters
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body that has NUM_SETS, NUM_WAYS, LINE_BYTES,
// NUM_CLIENTS, NUM_TRACKERS and PADDR_WIDTH in scope.

localparam WORDS        = LINE_BYTES / 4;
localparam CHUNKS       = LINE_BYTES / 32;
localparam GRANULES     = LINE_BYTES / 8;
localparam LINE_W       = LINE_BYTES * 8;
localparam LINE_SHIFT   = (LINE_BYTES == 128) ? 7 : 6;
localparam SET_W        = (NUM_SETS > 1) ? $clog2(NUM_SETS) : 1;
localparam WAY_W        = $clog2(NUM_WAYS);
localparam LADDR_W      = PADDR_WIDTH - LINE_SHIFT;
localparam TAG_W        = LADDR_W - SET_W;
localparam TRK_W        = $clog2(NUM_TRACKERS);
localparam CLIENT_W     = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1;
localparam CHUNK_IDX_W  = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
localparam NUM_BANKS    = 4;
localparam BANK_ROWS    = NUM_SETS * NUM_WAYS * LINE_BYTES / 128;
localparam BANK_ROW_W   = 288;
/* verilator lint_on UNUSEDPARAM */
