// ============================================================================
// shn_llc_regs_maint.v : maintenance command registers and slice start
// ============================================================================

module shn_llc_regs_maint #(
    parameter NUM_SLICES   = 8,
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    wr_global,
    reg_addr,
    wr_bits,
    apb_pwdata,
    mt_start,
    mt_action,
    mt_scope,
    mt_laddr,
    mt_set,
    mt_way,
    mt_done,
    mt_err,
    maint_busy,
    maint_finish,
    maint_rdata,
    maint_mapped
);

  `include "shn_cfg.vh"
  `include "shn_regs.vh"
  `include "shn_home.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  input wire wr_global;
  input wire [REG_ADDR_W-1:0] reg_addr;
  input wire [31:0] wr_bits;
  input wire [31:0] apb_pwdata;

  output reg [NUM_SLICES-1:0] mt_start;
  output wire [1:0] mt_action;
  output wire [1:0] mt_scope;
  output wire [LADDR_W-1:0] mt_laddr;
  output wire [SET_W-1:0] mt_set;
  output wire [WAY_W-1:0] mt_way;
  input wire [NUM_SLICES-1:0] mt_done;
  input wire [NUM_SLICES-1:0] mt_err;

  output wire maint_busy;
  output wire maint_finish;
  output reg [31:0] maint_rdata;
  output reg maint_mapped;

  // ---------------------------------------------------------------------------
  // Field layout
  // ---------------------------------------------------------------------------

  localparam MAINT_CMD_W = 4;
  localparam MAINT_GO_BIT = 31;
  localparam MAINT_SETWAY_W = 20;
  localparam MAINT_WAY_LSB = 16;
  localparam MAINT_ACT_LSB = 0;
  localparam MAINT_SCOPE_LSB = 2;
  localparam MST_BUSY = 0;
  localparam MST_DONE = 1;
  localparam MST_ERROR = 2;
  localparam MST_REFUSED = 3;
  localparam MST_W = 4;
  localparam ADDR_HI_W = PADDR_WIDTH - 32;

  // ---------------------------------------------------------------------------
  // Command fields
  // ---------------------------------------------------------------------------

  reg [MAINT_CMD_W-1:0] maint_cmd_q;
  reg [31:0] maint_addr_lo_q;
  reg [ADDR_HI_W-1:0] maint_addr_hi_q;
  reg [MAINT_SETWAY_W-1:0] maint_setway_q;

  // ---------------------------------------------------------------------------
  // Command decode
  // ---------------------------------------------------------------------------
  // A go write is taken only while idle and with defined fields. Any other
  // write to MAINT_CMD while busy is dropped, so the fields keep the running
  // command.

  reg [NUM_SLICES-1:0] maint_pend_q;
  reg maint_busy_q;
  reg maint_done_q;
  reg maint_error_q;
  reg maint_refused_q;
  reg [1:0] mt_action_q;
  reg [1:0] mt_scope_q;
  reg [LADDR_W-1:0] mt_laddr_q;
  reg [SET_W-1:0] mt_set_q;
  reg [WAY_W-1:0] mt_way_q;

  wire wr_cmd = wr_global && (reg_addr == REG_MAINT_CMD);
  wire [MAINT_CMD_W-1:0] cmd_next = (maint_cmd_q & ~wr_bits[MAINT_CMD_W-1:0]) |
      (apb_pwdata[MAINT_CMD_W-1:0] & wr_bits[MAINT_CMD_W-1:0]);
  wire [1:0] cmd_action = cmd_next[MAINT_ACT_LSB+:2];
  wire [1:0] cmd_scope = cmd_next[MAINT_SCOPE_LSB+:2];
  wire cmd_go = wr_cmd && apb_pwdata[MAINT_GO_BIT] && wr_bits[MAINT_GO_BIT];
  wire cmd_legal = ((cmd_action == MAINT_ACT_CLEAN) || (cmd_action == MAINT_ACT_INV)) &&
      ((cmd_scope == MAINT_SCOPE_ADDR) || (cmd_scope == MAINT_SCOPE_SETWAY) ||
       (cmd_scope == MAINT_SCOPE_ALL));
  wire cmd_accept = cmd_go && !maint_busy_q && cmd_legal;
  wire cmd_refuse = cmd_go && !cmd_accept;

  // home slice of the address, for an address command
  wire [LADDR_W-1:0] cmd_laddr = {maint_addr_hi_q, maint_addr_lo_q[31:LINE_SHIFT]};
  wire [45:0] cmd_laddr_wide = {{(46 - LADDR_W) {1'b0}}, cmd_laddr};
  wire [3:0] cmd_home = shn_home_slice(cmd_laddr_wide);

  reg [NUM_SLICES-1:0] cmd_slices;
  always @(*) begin : slice_select
    integer i;
    for (i = 0; i < NUM_SLICES; i = i + 1) begin
      cmd_slices[i] = (cmd_scope != MAINT_SCOPE_ADDR) || (cmd_home == i[3:0]);
    end
  end

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------

  wire [NUM_SLICES-1:0] maint_pend_next = maint_pend_q & ~mt_done;
  assign maint_finish = maint_busy_q && (maint_pend_next == {NUM_SLICES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_pend_q    <= {NUM_SLICES{1'b0}};
      maint_busy_q    <= 1'b0;
      maint_done_q    <= 1'b0;
      maint_error_q   <= 1'b0;
      maint_refused_q <= 1'b0;
      mt_start        <= {NUM_SLICES{1'b0}};
      mt_action_q     <= 2'd0;
      mt_scope_q      <= 2'd0;
      mt_laddr_q      <= {LADDR_W{1'b0}};
      mt_set_q        <= {SET_W{1'b0}};
      mt_way_q        <= {WAY_W{1'b0}};
    end else begin
      mt_start <= cmd_accept ? cmd_slices : {NUM_SLICES{1'b0}};
      if (cmd_accept) begin
        maint_pend_q    <= cmd_slices;
        maint_busy_q    <= 1'b1;
        maint_done_q    <= 1'b0;
        maint_error_q   <= 1'b0;
        maint_refused_q <= 1'b0;
        mt_action_q     <= cmd_action;
        mt_scope_q      <= cmd_scope;
        mt_laddr_q      <= cmd_laddr;
        mt_set_q        <= maint_setway_q[SET_W-1:0];
        mt_way_q        <= maint_setway_q[MAINT_WAY_LSB+:WAY_W];
      end else begin
        maint_pend_q <= maint_pend_next;
        maint_error_q <= maint_error_q || (maint_busy_q && ((mt_done & mt_err) != {NUM_SLICES{1'b0}}));
        if (maint_finish) begin
          maint_busy_q <= 1'b0;
          maint_done_q <= 1'b1;
        end
        if (cmd_refuse) begin
          maint_refused_q <= 1'b1;
        end
      end
    end
  end

  assign mt_action  = mt_action_q;
  assign mt_scope   = mt_scope_q;
  assign mt_laddr   = mt_laddr_q;
  assign mt_set     = mt_set_q;
  assign mt_way     = mt_way_q;
  assign maint_busy = maint_busy_q;

  wire [MST_W-1:0] maint_status;
  assign maint_status[MST_BUSY]    = maint_busy_q;
  assign maint_status[MST_DONE]    = maint_done_q;
  assign maint_status[MST_ERROR]   = maint_error_q;
  assign maint_status[MST_REFUSED] = maint_refused_q;

  // ---------------------------------------------------------------------------
  // Field writes
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_cmd_q     <= {MAINT_CMD_W{1'b0}};
      maint_addr_lo_q <= 32'd0;
      maint_addr_hi_q <= {ADDR_HI_W{1'b0}};
      maint_setway_q  <= {MAINT_SETWAY_W{1'b0}};
    end else begin
      if (wr_cmd && !maint_busy_q && (!cmd_go || cmd_accept)) begin
        maint_cmd_q <= cmd_next;
      end
      if (wr_global && (reg_addr == REG_MAINT_ADDR_LO)) begin
        maint_addr_lo_q <= (maint_addr_lo_q & ~wr_bits) | (apb_pwdata & wr_bits);
      end
      if (wr_global && (reg_addr == REG_MAINT_ADDR_HI)) begin
        maint_addr_hi_q <= (maint_addr_hi_q & ~wr_bits[ADDR_HI_W-1:0]) |
            (apb_pwdata[ADDR_HI_W-1:0] & wr_bits[ADDR_HI_W-1:0]);
      end
      if (wr_global && (reg_addr == REG_MAINT_SETWAY)) begin
        maint_setway_q <= (maint_setway_q & ~wr_bits[MAINT_SETWAY_W-1:0]) |
            (apb_pwdata[MAINT_SETWAY_W-1:0] & wr_bits[MAINT_SETWAY_W-1:0]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------

  always @(*) begin
    maint_rdata  = 32'd0;
    maint_mapped = 1'b1;
    case (reg_addr)
      REG_MAINT_CMD:     maint_rdata[MAINT_CMD_W-1:0] = maint_cmd_q;
      REG_MAINT_ADDR_LO: maint_rdata = maint_addr_lo_q;
      REG_MAINT_ADDR_HI: maint_rdata[ADDR_HI_W-1:0] = maint_addr_hi_q;
      REG_MAINT_SETWAY:  maint_rdata[MAINT_SETWAY_W-1:0] = maint_setway_q;
      REG_MAINT_STATUS:  maint_rdata[MST_W-1:0] = maint_status;
      default:           maint_mapped = 1'b0;
    endcase
  end

endmodule
