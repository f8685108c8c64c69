// ============================================================================
// shn_llc_regs.v : shared APB registers, maintenance command and interrupt
// ============================================================================

module shn_llc_regs #(
    parameter NUM_SLICES      = 8,
    parameter NUM_SETS        = 512,
    parameter NUM_WAYS        = 16,
    parameter LINE_BYTES      = 64,
    parameter NUM_CLIENTS     = 32,
    parameter NUM_TRACKERS    = 48,
    parameter PADDR_WIDTH     = 48,
    parameter SHARERS_EN      = 1,
    parameter NUM_VBUFS       = 8,
    parameter S_CAPABLE_RESET = 32'hFFFF_FFFF
) (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq,
    rg_s_capable,
    init_done,
    ev_hit,
    ev_miss,
    ev_rvk,
    ev_inv,
    ev_fwd,
    ev_rej,
    log_ce_valid,
    log_ue_valid,
    log_ecc_laddr,
    log_ecc_granule,
    log_ecc_syndrome,
    log_tpar_valid,
    log_tpar_set,
    log_tpar_way,
    log_axi_valid,
    log_axi_write,
    log_axi_resp,
    log_axi_laddr,
    log_proto_valid,
    log_proto_client,
    log_proto_trk,
    log_lost_valid,
    log_lost_set,
    log_lost_way,
    log_lost_dirty,
    log_lost_words,
    log_lost_owners,
    log_wbl_valid,
    log_wbl_client,
    log_wbl_trk,
    rg_lost_valid,
    rg_lost_set,
    rg_lost_words,
    rg_lost_owners,
    mt_start,
    mt_action,
    mt_scope,
    mt_laddr,
    mt_set,
    mt_way,
    mt_done,
    mt_err
);

  `include "shn_cfg.vh"
  `include "shn_regs.vh"
  `include "shn_home.vh"

  localparam GRAN_IDX_W = $clog2(GRANULES);
  localparam SYND_W = 8;
  localparam RESP_W = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [REG_ADDR_W-1:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  // protection attributes are accepted and ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [2:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  output reg irq;
  output wire [NUM_CLIENTS-1:0] rg_s_capable;

  input wire [NUM_SLICES-1:0] init_done;
  input wire [NUM_SLICES-1:0] ev_hit;
  input wire [NUM_SLICES-1:0] ev_miss;
  input wire [NUM_SLICES-1:0] ev_rvk;
  input wire [NUM_SLICES-1:0] ev_inv;
  input wire [NUM_SLICES-1:0] ev_fwd;
  input wire [NUM_SLICES-1:0] ev_rej;

  input wire [NUM_SLICES-1:0] log_ce_valid;
  input wire [NUM_SLICES-1:0] log_ue_valid;
  input wire [NUM_SLICES*LADDR_W-1:0] log_ecc_laddr;
  input wire [NUM_SLICES*GRAN_IDX_W-1:0] log_ecc_granule;
  input wire [NUM_SLICES*SYND_W-1:0] log_ecc_syndrome;
  input wire [NUM_SLICES-1:0] log_tpar_valid;
  input wire [NUM_SLICES*SET_W-1:0] log_tpar_set;
  input wire [NUM_SLICES*WAY_W-1:0] log_tpar_way;
  input wire [NUM_SLICES-1:0] log_axi_valid;
  input wire [NUM_SLICES-1:0] log_axi_write;
  input wire [NUM_SLICES*RESP_W-1:0] log_axi_resp;
  input wire [NUM_SLICES*LADDR_W-1:0] log_axi_laddr;
  input wire [NUM_SLICES-1:0] log_proto_valid;
  input wire [NUM_SLICES*PROTO_CLIENT_W-1:0] log_proto_client;
  input wire [NUM_SLICES*TRK_W-1:0] log_proto_trk;
  input wire [NUM_SLICES-1:0] log_lost_valid;
  input wire [NUM_SLICES*SET_W-1:0] log_lost_set;
  input wire [NUM_SLICES*WAY_W-1:0] log_lost_way;
  input wire [NUM_SLICES-1:0] log_lost_dirty;
  input wire [NUM_SLICES*WORDS-1:0] log_lost_words;
  input wire [NUM_SLICES*NUM_CLIENTS-1:0] log_lost_owners;
  input wire [NUM_SLICES-1:0] log_wbl_valid;
  input wire [NUM_SLICES*CLIENT_W-1:0] log_wbl_client;
  input wire [NUM_SLICES*TRK_W-1:0] log_wbl_trk;

  output wire [NUM_SLICES-1:0] rg_lost_valid;
  output wire [NUM_SLICES*SET_W-1:0] rg_lost_set;
  output wire [NUM_SLICES*WORDS-1:0] rg_lost_words;
  output wire [NUM_SLICES*NUM_CLIENTS-1:0] rg_lost_owners;

  output reg [NUM_SLICES-1:0] mt_start;
  output wire [1:0] mt_action;
  output wire [1:0] mt_scope;
  output wire [LADDR_W-1:0] mt_laddr;
  output wire [SET_W-1:0] mt_set;
  output wire [WAY_W-1:0] mt_way;
  input wire [NUM_SLICES-1:0] mt_done;
  input wire [NUM_SLICES-1:0] mt_err;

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

  localparam CFG_SLICES_LSB = 0;
  localparam CFG_WAYS_LSB = 8;
  localparam CFG_LINE_LSB = 16;
  localparam CFG_CLIENTS_LSB = 24;
  localparam CFG_SET_W_LSB = 0;
  localparam CFG_TRACKERS_LSB = 8;
  localparam CFG_SHARERS_BIT = 16;
  localparam CFG_PADDR_LSB = 24;
  localparam CFG_VBUFS_LSB = 0;

  localparam STATUS_INIT_BIT = 0;
  localparam STATUS_MAINT_BIT = 1;

  localparam [31:0] CFG0_VALUE = (NUM_SLICES << CFG_SLICES_LSB) | (NUM_WAYS << CFG_WAYS_LSB) |
      (LINE_BYTES << CFG_LINE_LSB) | (NUM_CLIENTS << CFG_CLIENTS_LSB);
  localparam [31:0] CFG1_VALUE = (SET_W << CFG_SET_W_LSB) | (NUM_TRACKERS << CFG_TRACKERS_LSB) |
      (SHARERS_EN << CFG_SHARERS_BIT) | (PADDR_WIDTH << CFG_PADDR_LSB);
  localparam [31:0] CFG2_VALUE = NUM_VBUFS << CFG_VBUFS_LSB;

  localparam [31:0] S_CAPABLE_FULL = S_CAPABLE_RESET;
  localparam [NUM_CLIENTS-1:0] S_CAPABLE_INIT = S_CAPABLE_FULL[NUM_CLIENTS-1:0];

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------
  // Read data and the decode error are sampled in every cycle of a transfer
  // and returned from the register in the access phase, so the read path
  // starts from flops. PREADY is held low until every slice has finished its
  // tag walk.

  reg ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= &init_done;
    end
  end

  wire access = apb_psel && apb_penable && ready_q;
  wire wr_en = access && apb_pwrite;

  wire [31:0] wr_bits = {
    {8{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };

  // An unaligned address matches no register.
  wire [REG_ADDR_W-1:0] reg_addr = apb_paddr;
  wire [4:0] slice_block = reg_addr[REG_ADDR_W-1:7];
  wire [6:0] slice_offset = reg_addr[6:0];
  wire [4:0] slice_index = slice_block - 5'd8;
  wire slice_space = (slice_block >= 5'd8) && ({1'b0, slice_index} < NUM_SLICES[5:0]);

  // ---------------------------------------------------------------------------
  // Global registers
  // ---------------------------------------------------------------------------

  reg [NUM_CLIENTS-1:0] s_capable_q;
  reg [IRQ_W-1:0] irq_status_q;
  reg [IRQ_W-1:0] irq_enable_q;
  reg [MAINT_CMD_W-1:0] maint_cmd_q;
  reg [31:0] maint_addr_lo_q;
  reg [ADDR_HI_W-1:0] maint_addr_hi_q;
  reg [MAINT_SETWAY_W-1:0] maint_setway_q;

  wire wr_global = wr_en && (apb_paddr[REG_ADDR_W-1:10] == 2'b00);

  wire [NUM_CLIENTS-1:0] s_capable_bits = wr_bits[NUM_CLIENTS-1:0];

  // ---------------------------------------------------------------------------
  // Maintenance command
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
  wire cmd_go = wr_cmd && apb_pwdata[MAINT_GO_BIT] && apb_pstrb[3];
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

  wire [NUM_SLICES-1:0] maint_pend_next = maint_pend_q & ~mt_done;
  wire maint_finish = maint_busy_q && (maint_pend_next == {NUM_SLICES{1'b0}});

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

  assign mt_action = mt_action_q;
  assign mt_scope  = mt_scope_q;
  assign mt_laddr  = mt_laddr_q;
  assign mt_set    = mt_set_q;
  assign mt_way    = mt_way_q;

  wire [MST_W-1:0] maint_status;
  assign maint_status[MST_BUSY]    = maint_busy_q;
  assign maint_status[MST_DONE]    = maint_done_q;
  assign maint_status[MST_ERROR]   = maint_error_q;
  assign maint_status[MST_REFUSED] = maint_refused_q;
  wire [IRQ_W-1:0] irq_bits = wr_bits[IRQ_W-1:0];

  // interrupt events, any slice
  wire [IRQ_W-1:0] irq_event;
  assign irq_event[IRQ_ECC_CE]     = |log_ce_valid;
  assign irq_event[IRQ_ECC_UE]     = |log_ue_valid;
  assign irq_event[IRQ_TAG_PAR]    = |log_tpar_valid;
  assign irq_event[IRQ_AXI_RD_ERR] = |(log_axi_valid & ~log_axi_write);
  assign irq_event[IRQ_AXI_WR_ERR] = |(log_axi_valid & log_axi_write);
  assign irq_event[IRQ_PROTO_ERR]  = |(log_proto_valid | log_wbl_valid);
  assign irq_event[IRQ_MAINT_DONE] = maint_finish;
  assign irq_event[IRQ_OWN_LOST]   = |log_lost_valid;

  wire [IRQ_W-1:0] irq_clear = (wr_global && (reg_addr == REG_IRQ_STATUS)) ?
      (apb_pwdata[IRQ_W-1:0] & irq_bits) : {IRQ_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_capable_q     <= S_CAPABLE_INIT;
      irq_status_q    <= {IRQ_W{1'b0}};
      irq_enable_q    <= {IRQ_W{1'b0}};
      maint_cmd_q     <= {MAINT_CMD_W{1'b0}};
      maint_addr_lo_q <= 32'd0;
      maint_addr_hi_q <= {ADDR_HI_W{1'b0}};
      maint_setway_q  <= {MAINT_SETWAY_W{1'b0}};
      irq             <= 1'b0;
    end else begin
      if (wr_global && (reg_addr == REG_S_CAPABLE)) begin
        s_capable_q <= (s_capable_q & ~s_capable_bits) |
            (apb_pwdata[NUM_CLIENTS-1:0] & s_capable_bits);
      end
      if (wr_global && (reg_addr == REG_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~irq_bits) | (apb_pwdata[IRQ_W-1:0] & irq_bits);
      end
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

      // a new event wins over a clear in the same cycle
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_event;
      irq          <= |(irq_status_q & irq_enable_q);
    end
  end

  assign rg_s_capable = s_capable_q;

  // ---------------------------------------------------------------------------
  // Per-slice counters and error logs
  // ---------------------------------------------------------------------------

  wire [31:0] log_rdata;
  wire log_mapped;

  shn_llc_regs_log #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_slice        (wr_en && slice_space),
      .slice_index     (slice_index),
      .slice_offset    (slice_offset),
      .ev_hit          (ev_hit),
      .ev_miss         (ev_miss),
      .ev_rvk          (ev_rvk),
      .ev_inv          (ev_inv),
      .ev_fwd          (ev_fwd),
      .ev_rej          (ev_rej),
      .log_ce_valid    (log_ce_valid),
      .log_ue_valid    (log_ue_valid),
      .log_ecc_laddr   (log_ecc_laddr),
      .log_ecc_granule (log_ecc_granule),
      .log_ecc_syndrome(log_ecc_syndrome),
      .log_tpar_valid  (log_tpar_valid),
      .log_tpar_set    (log_tpar_set),
      .log_tpar_way    (log_tpar_way),
      .log_axi_valid   (log_axi_valid),
      .log_axi_write   (log_axi_write),
      .log_axi_resp    (log_axi_resp),
      .log_axi_laddr   (log_axi_laddr),
      .log_proto_valid (log_proto_valid),
      .log_proto_client(log_proto_client),
      .log_proto_trk   (log_proto_trk),
      .log_lost_valid  (log_lost_valid),
      .log_lost_set    (log_lost_set),
      .log_lost_way    (log_lost_way),
      .log_lost_dirty  (log_lost_dirty),
      .log_lost_words  (log_lost_words),
      .log_lost_owners (log_lost_owners),
      .log_wbl_valid   (log_wbl_valid),
      .log_wbl_client  (log_wbl_client),
      .log_wbl_trk     (log_wbl_trk),
      .rg_lost_valid   (rg_lost_valid),
      .rg_lost_set     (rg_lost_set),
      .rg_lost_words   (rg_lost_words),
      .rg_lost_owners  (rg_lost_owners),
      .log_rdata       (log_rdata),
      .log_mapped      (log_mapped)
  );

  // ---------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------

  reg [31:0] rd_value;
  reg        rd_mapped;

  always @(*) begin
    rd_value  = 32'd0;
    rd_mapped = 1'b1;
    if (slice_space) begin
      rd_value  = log_rdata;
      rd_mapped = log_mapped;
    end else begin
      case (reg_addr)
        REG_ID:            rd_value = REG_ID_VALUE;
        REG_VERSION:       rd_value = REG_VERSION_VALUE;
        REG_CFG0:          rd_value = CFG0_VALUE;
        REG_CFG1:          rd_value = CFG1_VALUE;
        REG_CFG2:          rd_value = CFG2_VALUE;
        REG_STATUS: begin
          rd_value[STATUS_INIT_BIT]  = ready_q;
          rd_value[STATUS_MAINT_BIT] = maint_busy_q;
        end
        REG_S_CAPABLE:     rd_value[NUM_CLIENTS-1:0] = s_capable_q;
        REG_IRQ_STATUS:    rd_value[IRQ_W-1:0] = irq_status_q;
        REG_IRQ_ENABLE:    rd_value[IRQ_W-1:0] = irq_enable_q;
        REG_MAINT_CMD:     rd_value[MAINT_CMD_W-1:0] = maint_cmd_q;
        REG_MAINT_ADDR_LO: rd_value = maint_addr_lo_q;
        REG_MAINT_ADDR_HI: rd_value[ADDR_HI_W-1:0] = maint_addr_hi_q;
        REG_MAINT_SETWAY:  rd_value[MAINT_SETWAY_W-1:0] = maint_setway_q;
        REG_MAINT_STATUS:  rd_value[MST_W-1:0] = maint_status;
        default:           rd_mapped = 1'b0;
      endcase
    end
  end

  reg [31:0] rdata_q;
  reg        unmapped_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q    <= 32'd0;
      unmapped_q <= 1'b0;
    end else if (apb_psel) begin
      rdata_q    <= rd_value;
      unmapped_q <= !rd_mapped;
    end
  end

  assign apb_pready  = ready_q;
  assign apb_prdata  = (access && !apb_pwrite && !unmapped_q) ? rdata_q : 32'd0;
  assign apb_pslverr = access && unmapped_q;

endmodule
