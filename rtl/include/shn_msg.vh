// ============================================================================
// shn_msg.vh : link message opcodes and flit layouts
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */
// Included inside a module body. Flit layouts are fixed at the widest legal
// configuration, so one network carries every build.

// ---------------------------------------------------------------------------
// Field widths
// ---------------------------------------------------------------------------
localparam MSG_LADDR_W   = 46;
localparam MSG_WMASK_W   = 32;
localparam MSG_CLIENT_W  = 5;
localparam MSG_SLICE_W   = 4;
localparam MSG_TXN_W     = 8;
localparam MSG_TRK_W     = 6;
localparam MSG_ERR_W     = 4;
localparam MSG_AMO_OP_W  = 3;
localparam MSG_CHUNK_W   = 2;
localparam MSG_CWORDS    = 8;
localparam MSG_CBYTES    = 32;
localparam MSG_CGRAN     = 4;
localparam MSG_CDATA_W   = 256;

// ---------------------------------------------------------------------------
// REQ, client to home
// ---------------------------------------------------------------------------
localparam REQ_OP_LSB    = 0;
localparam REQ_OP_W      = 3;
localparam REQ_GRAN_LSB  = 3;
localparam REQ_WMASK_LSB = 4;
localparam REQ_LADDR_LSB = 36;
localparam REQ_SRC_LSB   = 82;
localparam REQ_TXN_LSB   = 87;
localparam REQ_AMO_LSB   = 95;
localparam REQ_AMOSZ_LSB = 98;
localparam REQ_W         = 99;

localparam [2:0] REQ_V       = 3'd0;
localparam [2:0] REQ_S       = 3'd1;
localparam [2:0] REQ_WT      = 3'd2;
localparam [2:0] REQ_O       = 3'd3;
localparam [2:0] REQ_WTDATA  = 3'd4;
localparam [2:0] REQ_ODATA   = 3'd5;
localparam [2:0] REQ_WB      = 3'd6;

localparam GRAN_WORD     = 1'b0;
localparam GRAN_LINE     = 1'b1;

// atomic operation of ReqWT+data
localparam [2:0] AMO_SWAP    = 3'd0;
localparam [2:0] AMO_CAS     = 3'd1;
localparam [2:0] AMO_ADD     = 3'd2;
localparam [2:0] AMO_SMIN    = 3'd3;
localparam [2:0] AMO_SMAX    = 3'd4;
localparam [2:0] AMO_UMIN    = 3'd5;
localparam [2:0] AMO_UMAX    = 3'd6;

localparam AMO_SIZE_32   = 1'b0;
localparam AMO_SIZE_64   = 1'b1;

// ---------------------------------------------------------------------------
// FWD, home to client
// ---------------------------------------------------------------------------
localparam FWD_OP_LSB    = 0;
localparam FWD_OP_W      = 3;
localparam FWD_DST_LSB   = 3;
localparam FWD_SLICE_LSB = 8;
localparam FWD_LADDR_LSB = 12;
localparam FWD_WMASK_LSB = 58;
localparam FWD_TRK_LSB   = 90;
localparam FWD_W         = 96;

localparam [2:0] FWD_REQV     = 3'd0;
localparam [2:0] FWD_REQO     = 3'd1;
localparam [2:0] FWD_REQODATA = 3'd2;
localparam [2:0] FWD_REQS     = 3'd3;
localparam [2:0] FWD_RVKO     = 3'd4;
localparam [2:0] FWD_INV      = 3'd5;

// ---------------------------------------------------------------------------
// RSP, both directions
// ---------------------------------------------------------------------------
localparam RSP_OP_LSB     = 0;
localparam RSP_OP_W       = 4;
localparam RSP_CLIENT_LSB = 4;
localparam RSP_SLICE_LSB  = 9;
localparam RSP_TXN_LSB    = 13;
localparam RSP_TRK_LSB    = 21;
localparam RSP_WMASK_LSB  = 27;
localparam RSP_ERR_LSB    = 59;
localparam RSP_W          = 63;

// home to client
localparam [3:0] RSP_RSPO     = 4'd0;
localparam [3:0] RSP_RSPWT    = 4'd1;
localparam [3:0] RSP_RSPWB    = 4'd2;
localparam [3:0] RSP_PULL     = 4'd3;
localparam [3:0] RSP_ERR      = 4'd4;
// client to home
localparam [3:0] RSP_FWDACK   = 4'd8;
localparam [3:0] RSP_INVACK   = 4'd9;
localparam [3:0] RSP_NOTOWNER = 4'd10;

// RspErr codes
localparam [3:0] ERR_NONE       = 4'd0;
localparam [3:0] ERR_ZERO_MASK  = 4'd1;
localparam [3:0] ERR_GRAN_MASK  = 4'd2;
localparam [3:0] ERR_REQS_WORD  = 4'd3;
localparam [3:0] ERR_REQS_OFF   = 4'd4;
localparam [3:0] ERR_AMO_MASK   = 4'd5;
localparam [3:0] ERR_OPCODE     = 4'd6;
localparam [3:0] ERR_AMO_OP     = 4'd7;
localparam [3:0] ERR_SRC        = 4'd8;
localparam [3:0] ERR_SLICE      = 4'd9;
localparam [3:0] ERR_OWNED      = 4'd10;
localparam [3:0] ERR_ADDR       = 4'd11;
localparam [3:0] ERR_MASK_RANGE = 4'd12;
localparam [3:0] ERR_FILL       = 4'd13;
localparam [3:0] ERR_TAG_PAR    = 4'd14;
localparam [3:0] ERR_PROTOCOL   = 4'd15;

// ---------------------------------------------------------------------------
// DAT, both directions, one 32-byte chunk per flit
// ---------------------------------------------------------------------------
localparam DAT_OP_LSB     = 0;
localparam DAT_OP_W       = 3;
localparam DAT_CLIENT_LSB = 3;
localparam DAT_SLICE_LSB  = 8;
localparam DAT_TXN_LSB    = 12;
localparam DAT_TRK_LSB    = 20;
localparam DAT_CHUNK_LSB  = 26;
localparam DAT_WVAL_LSB   = 28;
localparam DAT_BE_LSB     = 36;
localparam DAT_LAST_LSB   = 68;
localparam DAT_POISON_LSB = 69;
localparam DAT_KEEPS_LSB  = 73;
localparam DAT_DATA_LSB   = 74;
localparam DAT_W          = 330;

// home to client
localparam [2:0] DAT_RSPV      = 3'd0;
localparam [2:0] DAT_RSPS      = 3'd1;
localparam [2:0] DAT_RSPODATA  = 3'd2;
localparam [2:0] DAT_RSPWTDATA = 3'd3;
// client to home
localparam [2:0] DAT_PAYLOAD   = 3'd4;
localparam [2:0] DAT_FWDDATA   = 3'd5;

// ---------------------------------------------------------------------------
// AXI4 master
// ---------------------------------------------------------------------------
localparam AXI_ID_W      = 6;
localparam AXI_DATA_W    = 256;
localparam AXI_STRB_W    = 32;
localparam AXI_USER_W    = 4;
localparam [1:0] AXI_BURST_INCR = 2'b01;
localparam [2:0] AXI_SIZE_32B   = 3'd5;
localparam [1:0] AXI_RESP_OKAY  = 2'b00;
localparam [1:0] AXI_RESP_SLVERR = 2'b10;
localparam [1:0] AXI_RESP_DECERR = 2'b11;
/* verilator lint_on UNUSEDPARAM */
