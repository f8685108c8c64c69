// ============================================================================
// shn_regs.vh : APB register map
// ============================================================================

// Included whole into every module, which uses only some of the names.
/* verilator lint_off UNUSEDPARAM */

localparam REG_ADDR_W = 12;

// ---------------------------------------------------------------------------
// Global registers
// ---------------------------------------------------------------------------
localparam [11:0] REG_ID           = 12'h000;
localparam [11:0] REG_VERSION      = 12'h004;
localparam [11:0] REG_CFG0         = 12'h008;
localparam [11:0] REG_CFG1         = 12'h00C;
localparam [11:0] REG_STATUS       = 12'h010;
localparam [11:0] REG_S_CAPABLE    = 12'h014;
localparam [11:0] REG_IRQ_STATUS   = 12'h018;
localparam [11:0] REG_IRQ_ENABLE   = 12'h01C;
localparam [11:0] REG_CFG2         = 12'h020;

// maintenance
localparam [11:0] REG_MAINT_CMD    = 12'h040;
localparam [11:0] REG_MAINT_ADDR_LO = 12'h044;
localparam [11:0] REG_MAINT_ADDR_HI = 12'h048;
localparam [11:0] REG_MAINT_SETWAY = 12'h04C;
localparam [11:0] REG_MAINT_STATUS = 12'h050;

localparam [31:0] REG_ID_VALUE      = 32'h5348_4E4C;
localparam [31:0] REG_VERSION_VALUE = 32'h0001_0001;

// ---------------------------------------------------------------------------
// Per-slice registers, at REG_SLICE_BASE + slice * REG_SLICE_STRIDE
// ---------------------------------------------------------------------------
localparam [11:0] REG_SLICE_BASE   = 12'h400;
localparam [11:0] REG_SLICE_STRIDE = 12'h080;

localparam [6:0] SREG_CNT_HIT      = 7'h00;
localparam [6:0] SREG_CNT_MISS     = 7'h04;
localparam [6:0] SREG_CNT_RVK      = 7'h08;
localparam [6:0] SREG_CNT_INV      = 7'h0C;
localparam [6:0] SREG_CNT_FWD      = 7'h10;
localparam [6:0] SREG_CNT_REJ      = 7'h14;
localparam [6:0] SREG_ECC_CE_CNT   = 7'h20;
localparam [6:0] SREG_ECC_UE_CNT   = 7'h24;
localparam [6:0] SREG_ECC_CE_ADDR_LO = 7'h28;
localparam [6:0] SREG_ECC_CE_ADDR_HI = 7'h2C;
localparam [6:0] SREG_ECC_CE_INFO  = 7'h30;
localparam [6:0] SREG_ECC_UE_ADDR_LO = 7'h34;
localparam [6:0] SREG_ECC_UE_ADDR_HI = 7'h38;
localparam [6:0] SREG_ECC_UE_INFO  = 7'h3C;
localparam [6:0] SREG_TPAR_INFO    = 7'h40;
localparam [6:0] SREG_TPAR_CNT     = 7'h44;
localparam [6:0] SREG_AXI_ERR_ADDR_LO = 7'h48;
localparam [6:0] SREG_AXI_ERR_ADDR_HI = 7'h4C;
localparam [6:0] SREG_AXI_ERR_INFO = 7'h50;
localparam [6:0] SREG_PROTO_INFO   = 7'h54;
localparam [6:0] SREG_LOST_INFO    = 7'h58;
localparam [6:0] SREG_LOST_WORDS   = 7'h5C;
localparam [6:0] SREG_LOST_OWNERS  = 7'h60;
localparam [6:0] SREG_LOST_CNT     = 7'h64;

// PROTO_INFO client field, wide enough for any voted owner ID
localparam PROTO_CLIENT_W = 5;

// ---------------------------------------------------------------------------
// Interrupt status bits
// ---------------------------------------------------------------------------
localparam IRQ_ECC_CE     = 0;
localparam IRQ_ECC_UE     = 1;
localparam IRQ_TAG_PAR    = 2;
localparam IRQ_AXI_RD_ERR = 3;
localparam IRQ_AXI_WR_ERR = 4;
localparam IRQ_PROTO_ERR  = 5;
localparam IRQ_MAINT_DONE = 6;
localparam IRQ_OWN_LOST   = 7;
localparam IRQ_W          = 8;

// ---------------------------------------------------------------------------
// Maintenance command fields
// ---------------------------------------------------------------------------
localparam [1:0] MAINT_ACT_CLEAN = 2'd1;
localparam [1:0] MAINT_ACT_INV   = 2'd2;
localparam [1:0] MAINT_SCOPE_ADDR   = 2'd0;
localparam [1:0] MAINT_SCOPE_SETWAY = 2'd1;
localparam [1:0] MAINT_SCOPE_ALL    = 2'd2;
/* verilator lint_on UNUSEDPARAM */
