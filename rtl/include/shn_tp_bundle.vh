// ============================================================================
// shn_tp_bundle.vh : tag pipeline request bundle layout
// ============================================================================

// Included inside a module body after shn_cfg.vh and shn_core.vh. The bundle
// carries a pass from issue to T3.
/* verilator lint_off UNUSEDPARAM */

localparam RB_TRK = 0;
localparam RB_PASS = RB_TRK + TRK_W;
localparam RB_REPLAY = RB_PASS + PASS_W;
localparam RB_REPORTED = RB_REPLAY + 1;
localparam RB_OP = RB_REPORTED + 1;
localparam RB_WMASK = RB_OP + 3;
localparam RB_LADDR = RB_WMASK + WORDS;
localparam RB_SRC = RB_LADDR + LADDR_W;
localparam RB_AMO_OP = RB_SRC + CLIENT_W;
localparam RB_AMO_SIZE = RB_AMO_OP + 3;
localparam RB_BE = RB_AMO_SIZE + 1;
localparam RB_FWD = RB_BE + LINE_BYTES;
localparam RB_NOTOWN = RB_FWD + WORDS;
localparam RB_KEEPS = RB_NOTOWN + WORDS;
localparam RB_SOWNER = RB_KEEPS + 1;
localparam RB_WBMISS = RB_SOWNER + CLIENT_W;
localparam RB_FILL_ERR = RB_WBMISS + WORDS;
localparam RB_FPOIS = RB_FILL_ERR + 1;
localparam RB_WAY = RB_FPOIS + GRANULES;
localparam RB_APOIS = RB_WAY + WAY_W;
localparam RB_MNT = RB_APOIS + GRANULES;
localparam RB_MINV = RB_MNT + 1;
localparam RB_MSW = RB_MINV + 1;
localparam RB_W = RB_MSW + 1;
/* verilator lint_on UNUSEDPARAM */
