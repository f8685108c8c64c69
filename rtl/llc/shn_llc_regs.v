// ============================================================================
// shn_llc_regs.v : shared APB registers, interrupt and read multiplexer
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

  output wire [NUM_SLICES-1:0] mt_start;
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

  wire wr_global = wr_en && (apb_paddr[REG_ADDR_W-1:10] == 2'b00);

  wire [NUM_CLIENTS-1:0] s_capable_bits = wr_bits[NUM_CLIENTS-1:0];

  // ---------------------------------------------------------------------------
  // Maintenance command
  // ---------------------------------------------------------------------------

  wire maint_busy;
  wire maint_finish;
  wire [31:0] maint_rdata;
  wire maint_mapped;

  shn_llc_regs_maint #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_global   (wr_global),
      .reg_addr    (reg_addr),
      .wr_bits     (wr_bits),
      .apb_pwdata  (apb_pwdata),
      .mt_start    (mt_start),
      .mt_action   (mt_action),
      .mt_scope    (mt_scope),
      .mt_laddr    (mt_laddr),
      .mt_set      (mt_set),
      .mt_way      (mt_way),
      .mt_done     (mt_done),
      .mt_err      (mt_err),
      .maint_busy  (maint_busy),
      .maint_finish(maint_finish),
      .maint_rdata (maint_rdata),
      .maint_mapped(maint_mapped)
  );

  // ---------------------------------------------------------------------------
  // Register writes and interrupt
  // ---------------------------------------------------------------------------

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
      s_capable_q  <= S_CAPABLE_INIT;
      irq_status_q <= {IRQ_W{1'b0}};
      irq_enable_q <= {IRQ_W{1'b0}};
      irq          <= 1'b0;
    end else begin
      if (wr_global && (reg_addr == REG_S_CAPABLE)) begin
        s_capable_q <= (s_capable_q & ~s_capable_bits) |
            (apb_pwdata[NUM_CLIENTS-1:0] & s_capable_bits);
      end
      if (wr_global && (reg_addr == REG_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~irq_bits) | (apb_pwdata[IRQ_W-1:0] & irq_bits);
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
        REG_ID:         rd_value = REG_ID_VALUE;
        REG_VERSION:    rd_value = REG_VERSION_VALUE;
        REG_CFG0:       rd_value = CFG0_VALUE;
        REG_CFG1:       rd_value = CFG1_VALUE;
        REG_CFG2:       rd_value = CFG2_VALUE;
        REG_STATUS: begin
          rd_value[STATUS_INIT_BIT]  = &init_done;
          rd_value[STATUS_MAINT_BIT] = maint_busy;
        end
        REG_S_CAPABLE:  rd_value[NUM_CLIENTS-1:0] = s_capable_q;
        REG_IRQ_STATUS: rd_value[IRQ_W-1:0] = irq_status_q;
        REG_IRQ_ENABLE: rd_value[IRQ_W-1:0] = irq_enable_q;
        default: begin
          rd_value  = maint_rdata;
          rd_mapped = maint_mapped;
        end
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
