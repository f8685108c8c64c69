// ============================================================================
// shn_llc_regs_log.v : per-slice event counters and error capture
// ============================================================================

module shn_llc_regs_log #(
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
    wr_slice,
    slice_index,
    slice_offset,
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
    log_rdata,
    log_mapped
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

  // write to the slice space, and the addressed slice register
  input wire wr_slice;
  input wire [4:0] slice_index;
  input wire [6:0] slice_offset;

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

  output wire [31:0] log_rdata;
  output reg log_mapped;

  // ---------------------------------------------------------------------------
  // Field layout
  // ---------------------------------------------------------------------------

  localparam INFO_VALID_BIT = 31;
  localparam ECC_GRAN_LSB = 0;
  localparam ECC_SYND_LSB = 8;
  localparam TPAR_SET_LSB = 0;
  localparam TPAR_WAY_LSB = 16;
  localparam AXI_WRITE_BIT = 0;
  localparam AXI_RESP_LSB = 1;
  localparam PROTO_CLIENT_LSB = 0;
  localparam PROTO_TRK_LSB = 8;
  localparam PROTO_LOST_WB_BIT = 16;
  localparam LOST_SET_LSB = 0;
  localparam LOST_WAY_LSB = 16;
  localparam LOST_DIRTY_BIT = 30;

  // per-slice counters, in register order
  localparam NUM_CNT = 10;
  localparam CNT_HIT = 0;
  localparam CNT_MISS = 1;
  localparam CNT_RVK = 2;
  localparam CNT_INV = 3;
  localparam CNT_FWD = 4;
  localparam CNT_REJ = 5;
  localparam CNT_CE = 6;
  localparam CNT_UE = 7;
  localparam CNT_TPAR = 8;
  localparam CNT_LOST = 9;
  localparam [NUM_CNT*7-1:0] CNT_OFFSETS = {
    SREG_LOST_CNT,
    SREG_TPAR_CNT,
    SREG_ECC_UE_CNT,
    SREG_ECC_CE_CNT,
    SREG_CNT_REJ,
    SREG_CNT_FWD,
    SREG_CNT_INV,
    SREG_CNT_RVK,
    SREG_CNT_MISS,
    SREG_CNT_HIT
  };

  // ---------------------------------------------------------------------------
  // Per-slice counters and error logs
  // ---------------------------------------------------------------------------
  // An event in the cycle of a clearing write counts as the first after the
  // clear. An INFO register holds the first event after it was last written,
  // and an event in the cycle of that write is captured.

  wire [NUM_SLICES*32-1:0] slice_rdata;
  wire [NUM_CNT-1:0] cnt_offset_hit;

  genvar s;
  genvar k;
  generate
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : g_slice
      wire wr_this = wr_slice && (slice_index == s);

      // event counters
      wire [NUM_CNT-1:0] cnt_event;

      assign cnt_event[CNT_HIT]  = ev_hit[s];
      assign cnt_event[CNT_MISS] = ev_miss[s];
      assign cnt_event[CNT_RVK]  = ev_rvk[s];
      assign cnt_event[CNT_INV]  = ev_inv[s];
      assign cnt_event[CNT_FWD]  = ev_fwd[s];
      assign cnt_event[CNT_REJ]  = ev_rej[s];
      assign cnt_event[CNT_CE]   = log_ce_valid[s];
      assign cnt_event[CNT_UE]   = log_ue_valid[s];
      assign cnt_event[CNT_TPAR] = log_tpar_valid[s];
      assign cnt_event[CNT_LOST] = log_lost_valid[s];

      // counter read select, OR of the one addressed
      wire [(NUM_CNT+1)*32-1:0] cnt_select;
      assign cnt_select[31:0] = 32'd0;

      for (k = 0; k < NUM_CNT; k = k + 1) begin : g_cnt
        reg  [31:0] count_q;
        wire        clear = wr_this && cnt_offset_hit[k];

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            count_q <= 32'd0;
          end else if (clear) begin
            count_q <= {31'd0, cnt_event[k]};
          end else if (cnt_event[k] && (count_q != 32'hFFFF_FFFF)) begin
            count_q <= count_q + 32'd1;
          end
        end

        assign cnt_select[(k+1)*32+:32] = cnt_select[k*32+:32] | ({32{cnt_offset_hit[k]}} & count_q);
      end

      // first-error capture
      wire rearm_ce = wr_this && (slice_offset == SREG_ECC_CE_INFO);
      wire rearm_ue = wr_this && (slice_offset == SREG_ECC_UE_INFO);
      wire rearm_tpar = wr_this && (slice_offset == SREG_TPAR_INFO);
      wire rearm_axi = wr_this && (slice_offset == SREG_AXI_ERR_INFO);
      wire rearm_proto = wr_this && (slice_offset == SREG_PROTO_INFO);
      wire rearm_lost = wr_this && (slice_offset == SREG_LOST_INFO);

      reg  ce_valid_q;
      reg  ue_valid_q;
      reg  tpar_valid_q;
      reg  axi_valid_q;
      reg  proto_valid_q;
      reg  lost_valid_q;

      wire take_ce = log_ce_valid[s] && (!ce_valid_q || rearm_ce);
      wire take_ue = log_ue_valid[s] && (!ue_valid_q || rearm_ue);
      wire take_tpar = log_tpar_valid[s] && (!tpar_valid_q || rearm_tpar);
      wire take_axi = log_axi_valid[s] && (!axi_valid_q || rearm_axi);
      wire proto_event = log_proto_valid[s] || log_wbl_valid[s];
      wire take_proto = proto_event && (!proto_valid_q || rearm_proto);
      wire take_lost = log_lost_valid[s] && (!lost_valid_q || rearm_lost);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_valid_q    <= 1'b0;
          ue_valid_q    <= 1'b0;
          tpar_valid_q  <= 1'b0;
          axi_valid_q   <= 1'b0;
          proto_valid_q <= 1'b0;
          lost_valid_q  <= 1'b0;
        end else begin
          ce_valid_q    <= take_ce || (ce_valid_q && !rearm_ce);
          ue_valid_q    <= take_ue || (ue_valid_q && !rearm_ue);
          tpar_valid_q  <= take_tpar || (tpar_valid_q && !rearm_tpar);
          axi_valid_q   <= take_axi || (axi_valid_q && !rearm_axi);
          proto_valid_q <= take_proto || (proto_valid_q && !rearm_proto);
          lost_valid_q  <= take_lost || (lost_valid_q && !rearm_lost);
        end
      end

      reg [LADDR_W-1:0] ce_laddr_q;
      reg [GRAN_IDX_W-1:0] ce_granule_q;
      reg [SYND_W-1:0] ce_syndrome_q;
      reg [LADDR_W-1:0] ue_laddr_q;
      reg [GRAN_IDX_W-1:0] ue_granule_q;
      reg [SYND_W-1:0] ue_syndrome_q;
      reg [SET_W-1:0] tpar_set_q;
      reg [WAY_W-1:0] tpar_way_q;
      reg [LADDR_W-1:0] axi_laddr_q;
      reg axi_write_q;
      reg [RESP_W-1:0] axi_resp_q;
      reg [PROTO_CLIENT_W-1:0] proto_client_q;
      reg [TRK_W-1:0] proto_trk_q;
      reg proto_wb_q;
      reg [SET_W-1:0] lost_set_q;
      reg [WAY_W-1:0] lost_way_q;
      reg lost_dirty_q;
      reg [WORDS-1:0] lost_words_q;
      reg [NUM_CLIENTS-1:0] lost_owners_q;
      wire [PROTO_CLIENT_W-1:0] wbl_client = {
        {(PROTO_CLIENT_W - CLIENT_W) {1'b0}}, log_wbl_client[s*CLIENT_W+:CLIENT_W]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ce_laddr_q     <= {LADDR_W{1'b0}};
          ce_granule_q   <= {GRAN_IDX_W{1'b0}};
          ce_syndrome_q  <= {SYND_W{1'b0}};
          ue_laddr_q     <= {LADDR_W{1'b0}};
          ue_granule_q   <= {GRAN_IDX_W{1'b0}};
          ue_syndrome_q  <= {SYND_W{1'b0}};
          tpar_set_q     <= {SET_W{1'b0}};
          tpar_way_q     <= {WAY_W{1'b0}};
          axi_laddr_q    <= {LADDR_W{1'b0}};
          axi_write_q    <= 1'b0;
          axi_resp_q     <= {RESP_W{1'b0}};
          proto_client_q <= {PROTO_CLIENT_W{1'b0}};
          proto_trk_q    <= {TRK_W{1'b0}};
          proto_wb_q     <= 1'b0;
          lost_set_q     <= {SET_W{1'b0}};
          lost_way_q     <= {WAY_W{1'b0}};
          lost_dirty_q   <= 1'b0;
          lost_words_q   <= {WORDS{1'b0}};
          lost_owners_q  <= {NUM_CLIENTS{1'b0}};
        end else begin
          if (take_ce) begin
            ce_laddr_q    <= log_ecc_laddr[s*LADDR_W+:LADDR_W];
            ce_granule_q  <= log_ecc_granule[s*GRAN_IDX_W+:GRAN_IDX_W];
            ce_syndrome_q <= log_ecc_syndrome[s*SYND_W+:SYND_W];
          end
          if (take_ue) begin
            ue_laddr_q    <= log_ecc_laddr[s*LADDR_W+:LADDR_W];
            ue_granule_q  <= log_ecc_granule[s*GRAN_IDX_W+:GRAN_IDX_W];
            ue_syndrome_q <= log_ecc_syndrome[s*SYND_W+:SYND_W];
          end
          if (take_tpar) begin
            tpar_set_q <= log_tpar_set[s*SET_W+:SET_W];
            tpar_way_q <= log_tpar_way[s*WAY_W+:WAY_W];
          end
          if (take_axi) begin
            axi_laddr_q <= log_axi_laddr[s*LADDR_W+:LADDR_W];
            axi_write_q <= log_axi_write[s];
            axi_resp_q  <= log_axi_resp[s*RESP_W+:RESP_W];
          end
          // an unexpected answer wins over a writeback of lost words
          if (take_proto && log_proto_valid[s]) begin
            proto_client_q <= log_proto_client[s*PROTO_CLIENT_W+:PROTO_CLIENT_W];
            proto_trk_q    <= log_proto_trk[s*TRK_W+:TRK_W];
            proto_wb_q     <= 1'b0;
          end else if (take_proto) begin
            proto_client_q <= wbl_client;
            proto_trk_q    <= log_wbl_trk[s*TRK_W+:TRK_W];
            proto_wb_q     <= 1'b1;
          end
          if (take_lost) begin
            lost_set_q    <= log_lost_set[s*SET_W+:SET_W];
            lost_way_q    <= log_lost_way[s*WAY_W+:WAY_W];
            lost_dirty_q  <= log_lost_dirty[s];
            lost_words_q  <= log_lost_words[s*WORDS+:WORDS];
            lost_owners_q <= log_lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS];
          end
        end
      end

      // line byte addresses
      wire [63:0] ce_addr = {{(64 - PADDR_WIDTH) {1'b0}}, ce_laddr_q, {LINE_SHIFT{1'b0}}};
      wire [63:0] ue_addr = {{(64 - PADDR_WIDTH) {1'b0}}, ue_laddr_q, {LINE_SHIFT{1'b0}}};
      wire [63:0] axi_addr = {{(64 - PADDR_WIDTH) {1'b0}}, axi_laddr_q, {LINE_SHIFT{1'b0}}};

      reg  [31:0] rdata;

      always @(*) begin
        rdata = cnt_select[NUM_CNT*32+:32];
        case (slice_offset)
          SREG_ECC_CE_ADDR_LO: rdata = ce_addr[31:0];
          SREG_ECC_CE_ADDR_HI: rdata = ce_addr[63:32];
          SREG_ECC_CE_INFO: begin
            rdata[INFO_VALID_BIT] = ce_valid_q;
            rdata[ECC_GRAN_LSB+:GRAN_IDX_W] = ce_granule_q;
            rdata[ECC_SYND_LSB+:SYND_W] = ce_syndrome_q;
          end
          SREG_ECC_UE_ADDR_LO: rdata = ue_addr[31:0];
          SREG_ECC_UE_ADDR_HI: rdata = ue_addr[63:32];
          SREG_ECC_UE_INFO: begin
            rdata[INFO_VALID_BIT] = ue_valid_q;
            rdata[ECC_GRAN_LSB+:GRAN_IDX_W] = ue_granule_q;
            rdata[ECC_SYND_LSB+:SYND_W] = ue_syndrome_q;
          end
          SREG_TPAR_INFO: begin
            rdata[INFO_VALID_BIT] = tpar_valid_q;
            rdata[TPAR_SET_LSB+:SET_W] = tpar_set_q;
            rdata[TPAR_WAY_LSB+:WAY_W] = tpar_way_q;
          end
          SREG_AXI_ERR_ADDR_LO: rdata = axi_addr[31:0];
          SREG_AXI_ERR_ADDR_HI: rdata = axi_addr[63:32];
          SREG_AXI_ERR_INFO: begin
            rdata[INFO_VALID_BIT] = axi_valid_q;
            rdata[AXI_WRITE_BIT] = axi_write_q;
            rdata[AXI_RESP_LSB+:RESP_W] = axi_resp_q;
          end
          SREG_PROTO_INFO: begin
            rdata[INFO_VALID_BIT] = proto_valid_q;
            rdata[PROTO_CLIENT_LSB+:PROTO_CLIENT_W] = proto_client_q;
            rdata[PROTO_TRK_LSB+:TRK_W] = proto_trk_q;
            rdata[PROTO_LOST_WB_BIT] = proto_wb_q;
          end
          SREG_LOST_INFO: begin
            rdata[INFO_VALID_BIT] = lost_valid_q;
            rdata[LOST_DIRTY_BIT] = lost_dirty_q;
            rdata[LOST_SET_LSB+:SET_W] = lost_set_q;
            rdata[LOST_WAY_LSB+:WAY_W] = lost_way_q;
          end
          SREG_LOST_WORDS: rdata[WORDS-1:0] = lost_words_q;
          SREG_LOST_OWNERS: rdata[NUM_CLIENTS-1:0] = lost_owners_q;
          default: ;
        endcase
      end

      assign slice_rdata[s*32+:32] = rdata;

      assign rg_lost_valid[s] = lost_valid_q;
      assign rg_lost_set[s*SET_W+:SET_W] = lost_set_q;
      assign rg_lost_words[s*WORDS+:WORDS] = lost_words_q;
      assign rg_lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS] = lost_owners_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Read multiplexer
  // ---------------------------------------------------------------------------

  genvar o;
  generate
    for (o = 0; o < NUM_CNT; o = o + 1) begin : g_cnt_offset
      assign cnt_offset_hit[o] = (slice_offset == CNT_OFFSETS[o*7+:7]);
    end
  endgenerate

  assign log_rdata = slice_rdata[slice_index[3:0]*32+:32];

  always @(*) begin
    log_mapped = |cnt_offset_hit;
    case (slice_offset)
      SREG_ECC_CE_ADDR_LO, SREG_ECC_CE_ADDR_HI, SREG_ECC_CE_INFO,
      SREG_ECC_UE_ADDR_LO, SREG_ECC_UE_ADDR_HI, SREG_ECC_UE_INFO,
      SREG_TPAR_INFO, SREG_AXI_ERR_ADDR_LO, SREG_AXI_ERR_ADDR_HI,
      SREG_AXI_ERR_INFO, SREG_PROTO_INFO, SREG_LOST_INFO, SREG_LOST_WORDS,
      SREG_LOST_OWNERS:
      log_mapped = 1'b1;
      default: ;
    endcase
  end

endmodule
