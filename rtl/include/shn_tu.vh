// ============================================================================
// shn_tu.vh : translation unit L1-side opcodes and sizes
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body that has LINE_BYTES and PADDR_WIDTH in scope.

// ---------------------------------------------------------------------------
// Line geometry seen by the L1
// ---------------------------------------------------------------------------
localparam TU_WORDS       = LINE_BYTES / 4;
localparam TU_CHUNKS      = LINE_BYTES / 32;
localparam TU_GRANULES    = LINE_BYTES / 8;
localparam TU_LINE_W      = LINE_BYTES * 8;
localparam TU_LINE_SHIFT  = (LINE_BYTES == 128) ? 7 : 6;
localparam TU_LADDR_W     = PADDR_WIDTH - TU_LINE_SHIFT;
localparam TU_CHUNK_IDX_W = (TU_CHUNKS > 1) ? $clog2(TU_CHUNKS) : 1;

// ---------------------------------------------------------------------------
// MESI L1 requests
// ---------------------------------------------------------------------------
localparam MTU_OP_W = 2;
localparam [1:0] MTU_OP_GETS    = 2'd0;
localparam [1:0] MTU_OP_GETM    = 2'd1;
localparam [1:0] MTU_OP_UPGRADE = 2'd2;
localparam [1:0] MTU_OP_PUTM    = 2'd3;

// ---------------------------------------------------------------------------
// MESI L1 responses
// ---------------------------------------------------------------------------
localparam [1:0] MTU_RSP_S      = 2'd0;
localparam [1:0] MTU_RSP_M      = 2'd1;
localparam [1:0] MTU_RSP_PUT    = 2'd2;

// ---------------------------------------------------------------------------
// MESI L1 snoops
// ---------------------------------------------------------------------------
localparam [1:0] MTU_SNP_INV    = 2'd0;
localparam [1:0] MTU_SNP_READ   = 2'd1;
localparam [1:0] MTU_SNP_DOWN   = 2'd2;
localparam [1:0] MTU_SNP_TAKE   = 2'd3;

// ---------------------------------------------------------------------------
// GPU L1 accesses
// ---------------------------------------------------------------------------
localparam GTU_OP_W = 3;
localparam [2:0] GTU_OP_LOAD    = 3'd0;
localparam [2:0] GTU_OP_STORE   = 3'd1;
localparam [2:0] GTU_OP_ATOMIC  = 3'd2;
localparam [2:0] GTU_OP_ACQUIRE = 3'd3;
localparam [2:0] GTU_OP_RELEASE = 3'd4;

// ---------------------------------------------------------------------------
// Transaction IDs on the link
// ---------------------------------------------------------------------------
// The top txn bit separates the two entry pools of a unit (MESI request
// slots and writeback buffers, GPU miss entries and write entries), and the
// low bits index the entry, so a response finds its entry without a search.
localparam TU_TXN_POOL    = 7;
localparam TU_TXN_IDX_W   = 7;

// ---------------------------------------------------------------------------
// Widening to link fields
// ---------------------------------------------------------------------------
// Written as functions so a field that already has the link width needs no
// zero-width padding (128-byte lines, 46-bit line addresses).

function automatic [MSG_WMASK_W-1:0] tu_wmask_ext;
  input [TU_WORDS-1:0] mask;
  begin
    tu_wmask_ext = {MSG_WMASK_W{1'b0}};
    tu_wmask_ext[TU_WORDS-1:0] = mask;
  end
endfunction

function automatic [MSG_LADDR_W-1:0] tu_laddr_ext;
  input [TU_LADDR_W-1:0] laddr;
  begin
    tu_laddr_ext = {MSG_LADDR_W{1'b0}};
    tu_laddr_ext[TU_LADDR_W-1:0] = laddr;
  end
endfunction

function automatic [MSG_CHUNK_W-1:0] tu_chunk_ext;
  input [TU_CHUNK_IDX_W-1:0] chunk;
  begin
    tu_chunk_ext = {MSG_CHUNK_W{1'b0}};
    tu_chunk_ext[TU_CHUNK_IDX_W-1:0] = chunk;
  end
endfunction
/* verilator lint_on UNUSEDPARAM */
