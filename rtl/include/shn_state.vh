// ============================================================================
// shn_state.vh : line states and tag entry layout
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body that has NUM_WAYS and LINE_BYTES in scope.

// ---------------------------------------------------------------------------
// Line state
// ---------------------------------------------------------------------------
localparam LS_W = 3;
localparam [2:0] LS_I    = 3'd0;
localparam [2:0] LS_V    = 3'd1;
localparam [2:0] LS_S    = 3'd2;
localparam [2:0] LS_O    = 3'd3;
localparam [2:0] LS_FILL = 3'd4;

// ---------------------------------------------------------------------------
// Owner-ID word
// ---------------------------------------------------------------------------
// An owned word holds its owner's client ID five times, read by majority vote.
localparam OWNID_COPIES  = 5;
localparam OWNID_W       = 5;
/* verilator lint_on UNUSEDPARAM */
