// ============================================================================
// shn_core.vh : tracker, tag pipeline and response constants
// ============================================================================
// Included inside a module body next to shn_cfg.vh. Each includer uses only
// some of these names.
/* verilator lint_off UNUSEDPARAM */

// ---------------------------------------------------------------------------
// Tracker entry phase
// ---------------------------------------------------------------------------
localparam TS_W = 4;
localparam [3:0] TS_FREE    = 4'd0;   // unallocated
localparam [3:0] TS_PULL    = 4'd1;   // DataPull to send
localparam [3:0] TS_PAYLD   = 4'd2;   // payload flits arriving
localparam [3:0] TS_NEW     = 4'd3;   // first issue pending
localparam [3:0] TS_PIPE    = 4'd4;   // between issue and T3
localparam [3:0] TS_PARK    = 4'd5;   // parked or replay pending
localparam [3:0] TS_WAIT    = 4'd6;   // data, answers, fill or victim
localparam [3:0] TS_COMMIT  = 4'd7;   // commit pass pending
localparam [3:0] TS_INSTALL = 4'd8;   // install pass pending
localparam [3:0] TS_RSP     = 4'd9;   // RSP response to send
localparam [3:0] TS_DRSP    = 4'd10;  // DAT response from the line buffer
localparam [3:0] TS_DPRSP   = 4'd11;  // DAT response from the data result

// ---------------------------------------------------------------------------
// Tag pipeline pass
// ---------------------------------------------------------------------------
localparam PASS_W = 2;
localparam [1:0] PASS_REQ     = 2'd0;
localparam [1:0] PASS_COMMIT  = 2'd1;
localparam [1:0] PASS_INSTALL = 2'd2;

// ---------------------------------------------------------------------------
// Outcome of a T3 pass
// ---------------------------------------------------------------------------
localparam NX_W = 3;
localparam [2:0] NX_PARK   = 3'd0;  // park, or replay once the vector is empty
localparam [2:0] NX_RSP    = 3'd1;  // send an RSP response, release holds
localparam [2:0] NX_DPRSP  = 3'd2;  // response leaves with the data result
localparam [2:0] NX_DRSP   = 3'd3;  // DAT response from the line buffer
localparam [2:0] NX_WAIT   = 3'd4;  // wait for data, answers or fill
localparam [2:0] NX_FREE   = 3'd5;  // done, response already sent

// step taken once a waiting entry has everything
localparam AF_W = 2;
localparam [1:0] AF_RSP     = 2'd0;
localparam [1:0] AF_DRSP    = 2'd1;
localparam [1:0] AF_COMMIT  = 2'd2;
localparam [1:0] AF_INSTALL = 2'd3;

// what a parked entry waits for besides holds
localparam RR_W = 3;
localparam [2:0] RR_NONE = 3'b000;
localparam [2:0] RR_WAY  = 3'b001;  // an unheld victim way
localparam [2:0] RR_OWN  = 3'b010;  // owner-engine room
localparam [2:0] RR_INV  = 3'b100;  // Inv fan-out room

// ---------------------------------------------------------------------------
// Data command tag kind
// ---------------------------------------------------------------------------
localparam DK_W = 3;
localparam [2:0] DK_NONE = 3'd0;  // result unused
localparam [2:0] DK_RESP = 3'd1;  // DAT response from the result
localparam [2:0] DK_LBUF = 3'd2;  // unforwarded words to the line buffer
localparam [2:0] DK_OWN  = 3'd3;  // owner IDs only
localparam [2:0] DK_VIC  = 3'd4;  // victim line to its victim buffer
localparam [2:0] DK_WB   = 3'd5;  // writeback owner match
localparam [2:0] DK_LOST = 3'd6;  // owner IDs of a dropped way, to the log

// ---------------------------------------------------------------------------
// Queue sizes
// ---------------------------------------------------------------------------
localparam RS_DAT_DEPTH = 8;  // DAT response queue, whole lines
localparam OE_DEPTH     = 4;  // owner engine jobs
localparam SD_DEPTH     = 4;  // Inv fan-out jobs
// ---------------------------------------------------------------------------
// Maintenance
// ---------------------------------------------------------------------------
// A maintenance line operation sits in a tracker under an opcode that no
// client request uses.
localparam [2:0] OP_MAINT     = 3'd7;
localparam MAINT_STARVE       = 16;
localparam MAINT_STARVE_W     = 5;
/* verilator lint_on UNUSEDPARAM */
