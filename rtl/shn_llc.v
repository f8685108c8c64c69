// ============================================================================
// shn_llc.v : Schilthorn LLC top, slices and register block
// ============================================================================

module shn_llc #(
    parameter NUM_SLICES      = 8,
    parameter NUM_SETS        = 512,
    parameter NUM_WAYS        = 16,
    parameter LINE_BYTES      = 64,
    parameter NUM_CLIENTS     = 32,
    parameter NUM_TRACKERS    = 48,
    parameter PADDR_WIDTH     = 48,
    parameter SHARERS_EN      = 1,
    parameter NUM_VBUFS       = 8,
    parameter S_CAPABLE_RESET = 32'hFFFF_FFFF,
    parameter LINE_OWNERS     = 32'h0000_0000,
    parameter REQ_GEN_DEPTH   = 8,
    parameter REQ_WB_DEPTH    = 4,
    parameter RSP_IN_DEPTH    = 8,
    parameter DAT_IN_DEPTH    = 8
) (
    clk,
    rst_n,
    lnk_rdy_o,
    lnk_rdy_i,
    lnk_req_valid,
    lnk_req_flit,
    lnk_req_crd_gen,
    lnk_req_crd_wb,
    lnk_rspi_valid,
    lnk_rspi_flit,
    lnk_rspi_crd,
    lnk_dati_valid,
    lnk_dati_flit,
    lnk_dati_crd,
    lnk_fwd_valid,
    lnk_fwd_flit,
    lnk_fwd_crd,
    lnk_rspo_valid,
    lnk_rspo_flit,
    lnk_rspo_crd,
    lnk_dato_valid,
    lnk_dato_flit,
    lnk_dato_crd,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wuser,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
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
    irq
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"

  localparam NS = NUM_SLICES;
  localparam GRAN_IDX_W = $clog2(GRANULES);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  output wire [NS-1:0] lnk_rdy_o;
  input wire [NS-1:0] lnk_rdy_i;

  input wire [NS-1:0] lnk_req_valid;
  input wire [NS*REQ_W-1:0] lnk_req_flit;
  output wire [NS-1:0] lnk_req_crd_gen;
  output wire [NS-1:0] lnk_req_crd_wb;
  input wire [NS-1:0] lnk_rspi_valid;
  input wire [NS*RSP_W-1:0] lnk_rspi_flit;
  output wire [NS-1:0] lnk_rspi_crd;
  input wire [NS-1:0] lnk_dati_valid;
  input wire [NS*DAT_W-1:0] lnk_dati_flit;
  output wire [NS-1:0] lnk_dati_crd;

  output wire [NS-1:0] lnk_fwd_valid;
  output wire [NS*FWD_W-1:0] lnk_fwd_flit;
  input wire [NS-1:0] lnk_fwd_crd;
  output wire [NS-1:0] lnk_rspo_valid;
  output wire [NS*RSP_W-1:0] lnk_rspo_flit;
  input wire [NS-1:0] lnk_rspo_crd;
  output wire [NS-1:0] lnk_dato_valid;
  output wire [NS*DAT_W-1:0] lnk_dato_flit;
  input wire [NS-1:0] lnk_dato_crd;

  output wire [NS-1:0] axi_awvalid;
  input wire [NS-1:0] axi_awready;
  output wire [NS*AXI_ID_W-1:0] axi_awid;
  output wire [NS*PADDR_WIDTH-1:0] axi_awaddr;
  output wire [NS*8-1:0] axi_awlen;
  output wire [NS*3-1:0] axi_awsize;
  output wire [NS*2-1:0] axi_awburst;
  output wire [NS-1:0] axi_wvalid;
  input wire [NS-1:0] axi_wready;
  output wire [NS*AXI_DATA_W-1:0] axi_wdata;
  output wire [NS*AXI_STRB_W-1:0] axi_wstrb;
  output wire [NS-1:0] axi_wlast;
  output wire [NS*AXI_USER_W-1:0] axi_wuser;
  input wire [NS-1:0] axi_bvalid;
  output wire [NS-1:0] axi_bready;
  input wire [NS*AXI_ID_W-1:0] axi_bid;
  input wire [NS*2-1:0] axi_bresp;
  output wire [NS-1:0] axi_arvalid;
  input wire [NS-1:0] axi_arready;
  output wire [NS*AXI_ID_W-1:0] axi_arid;
  output wire [NS*PADDR_WIDTH-1:0] axi_araddr;
  output wire [NS*8-1:0] axi_arlen;
  output wire [NS*3-1:0] axi_arsize;
  output wire [NS*2-1:0] axi_arburst;
  input wire [NS-1:0] axi_rvalid;
  output wire [NS-1:0] axi_rready;
  input wire [NS*AXI_ID_W-1:0] axi_rid;
  input wire [NS*AXI_DATA_W-1:0] axi_rdata;
  input wire [NS*2-1:0] axi_rresp;
  input wire [NS-1:0] axi_rlast;
  input wire [NS*AXI_USER_W-1:0] axi_ruser;

  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [11:0] apb_paddr;
  input wire [31:0] apb_pwdata;
  input wire [3:0] apb_pstrb;
  input wire [2:0] apb_pprot;
  output wire [31:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;
  output wire irq;

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------
  wire sync_rst_n;

  shn_rst_sync u_rst_sync (
      .clk    (clk),
      .rst_n_i(rst_n),
      .rst_n_o(sync_rst_n)
  );

  // ---------------------------------------------------------------------------
  // Register block links
  // ---------------------------------------------------------------------------
  wire [NUM_CLIENTS-1:0] rg_s_capable;

  wire [NS-1:0] ev_hit;
  wire [NS-1:0] ev_miss;
  wire [NS-1:0] ev_rvk;
  wire [NS-1:0] ev_inv;
  wire [NS-1:0] ev_fwd;
  wire [NS-1:0] ev_rej;
  wire [NS-1:0] init_done;
  wire [NS-1:0] log_ce_valid;
  wire [NS-1:0] log_ue_valid;
  wire [NS*LADDR_W-1:0] log_ecc_laddr;
  wire [NS*GRAN_IDX_W-1:0] log_ecc_granule;
  wire [NS*8-1:0] log_ecc_syndrome;
  wire [NS-1:0] log_tpar_valid;
  wire [NS*SET_W-1:0] log_tpar_set;
  wire [NS*WAY_W-1:0] log_tpar_way;
  wire [NS-1:0] log_axi_valid;
  wire [NS-1:0] log_axi_write;
  wire [NS*2-1:0] log_axi_resp;
  wire [NS*LADDR_W-1:0] log_axi_laddr;
  wire [NS-1:0] log_proto_valid;
  wire [NS*MSG_CLIENT_W-1:0] log_proto_client;
  wire [NS*TRK_W-1:0] log_proto_trk;
  wire [NS-1:0] log_lost_valid;
  wire [NS*SET_W-1:0] log_lost_set;
  wire [NS*WAY_W-1:0] log_lost_way;
  wire [NS-1:0] log_lost_dirty;
  wire [NS*WORDS-1:0] log_lost_words;
  wire [NS*NUM_CLIENTS-1:0] log_lost_owners;
  wire [NS-1:0] log_wbl_valid;
  wire [NS*CLIENT_W-1:0] log_wbl_client;
  wire [NS*TRK_W-1:0] log_wbl_trk;

  // lost-line log back to each slice for the writeback match
  wire [NS-1:0] rg_lost_valid;
  wire [NS*SET_W-1:0] rg_lost_set;
  wire [NS*WORDS-1:0] rg_lost_words;
  wire [NS*NUM_CLIENTS-1:0] rg_lost_owners;

  // maintenance command fan-out and per-slice completion
  wire [NS-1:0] mt_start;
  wire [1:0] mt_action;
  wire [1:0] mt_scope;
  wire [LADDR_W-1:0] mt_laddr;
  wire [SET_W-1:0] mt_set;
  wire [WAY_W-1:0] mt_way;
  wire [NS-1:0] mt_done;
  wire [NS-1:0] mt_err;

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  genvar s;
  generate
    for (s = 0; s < NS; s = s + 1) begin : g_slice
      localparam integer SLICE_NUM = s;

      shn_llc_slice #(
          .NUM_SLICES   (NUM_SLICES),
          .NUM_SETS     (NUM_SETS),
          .NUM_WAYS     (NUM_WAYS),
          .LINE_BYTES   (LINE_BYTES),
          .NUM_CLIENTS  (NUM_CLIENTS),
          .NUM_TRACKERS (NUM_TRACKERS),
          .PADDR_WIDTH  (PADDR_WIDTH),
          .SHARERS_EN   (SHARERS_EN),
          .NUM_VBUFS    (NUM_VBUFS),
          .LINE_OWNERS  (LINE_OWNERS),
          .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
          .REQ_WB_DEPTH (REQ_WB_DEPTH),
          .RSP_IN_DEPTH (RSP_IN_DEPTH),
          .DAT_IN_DEPTH (DAT_IN_DEPTH)
      ) u_slice (
          .clk             (clk),
          .rst_n           (sync_rst_n),
          .slice_id        (SLICE_NUM[MSG_SLICE_W-1:0]),
          .lnk_rdy_o       (lnk_rdy_o[s]),
          .lnk_rdy_i       (lnk_rdy_i[s]),
          .lnk_req_valid   (lnk_req_valid[s]),
          .lnk_req_flit    (lnk_req_flit[s*REQ_W+:REQ_W]),
          .lnk_req_crd_gen (lnk_req_crd_gen[s]),
          .lnk_req_crd_wb  (lnk_req_crd_wb[s]),
          .lnk_rspi_valid  (lnk_rspi_valid[s]),
          .lnk_rspi_flit   (lnk_rspi_flit[s*RSP_W+:RSP_W]),
          .lnk_rspi_crd    (lnk_rspi_crd[s]),
          .lnk_dati_valid  (lnk_dati_valid[s]),
          .lnk_dati_flit   (lnk_dati_flit[s*DAT_W+:DAT_W]),
          .lnk_dati_crd    (lnk_dati_crd[s]),
          .lnk_fwd_valid   (lnk_fwd_valid[s]),
          .lnk_fwd_flit    (lnk_fwd_flit[s*FWD_W+:FWD_W]),
          .lnk_fwd_crd     (lnk_fwd_crd[s]),
          .lnk_rspo_valid  (lnk_rspo_valid[s]),
          .lnk_rspo_flit   (lnk_rspo_flit[s*RSP_W+:RSP_W]),
          .lnk_rspo_crd    (lnk_rspo_crd[s]),
          .lnk_dato_valid  (lnk_dato_valid[s]),
          .lnk_dato_flit   (lnk_dato_flit[s*DAT_W+:DAT_W]),
          .lnk_dato_crd    (lnk_dato_crd[s]),
          .axi_awvalid     (axi_awvalid[s]),
          .axi_awready     (axi_awready[s]),
          .axi_awid        (axi_awid[s*AXI_ID_W+:AXI_ID_W]),
          .axi_awaddr      (axi_awaddr[s*PADDR_WIDTH+:PADDR_WIDTH]),
          .axi_awlen       (axi_awlen[s*8+:8]),
          .axi_awsize      (axi_awsize[s*3+:3]),
          .axi_awburst     (axi_awburst[s*2+:2]),
          .axi_wvalid      (axi_wvalid[s]),
          .axi_wready      (axi_wready[s]),
          .axi_wdata       (axi_wdata[s*AXI_DATA_W+:AXI_DATA_W]),
          .axi_wstrb       (axi_wstrb[s*AXI_STRB_W+:AXI_STRB_W]),
          .axi_wlast       (axi_wlast[s]),
          .axi_wuser       (axi_wuser[s*AXI_USER_W+:AXI_USER_W]),
          .axi_bvalid      (axi_bvalid[s]),
          .axi_bready      (axi_bready[s]),
          .axi_bid         (axi_bid[s*AXI_ID_W+:AXI_ID_W]),
          .axi_bresp       (axi_bresp[s*2+:2]),
          .axi_arvalid     (axi_arvalid[s]),
          .axi_arready     (axi_arready[s]),
          .axi_arid        (axi_arid[s*AXI_ID_W+:AXI_ID_W]),
          .axi_araddr      (axi_araddr[s*PADDR_WIDTH+:PADDR_WIDTH]),
          .axi_arlen       (axi_arlen[s*8+:8]),
          .axi_arsize      (axi_arsize[s*3+:3]),
          .axi_arburst     (axi_arburst[s*2+:2]),
          .axi_rvalid      (axi_rvalid[s]),
          .axi_rready      (axi_rready[s]),
          .axi_rid         (axi_rid[s*AXI_ID_W+:AXI_ID_W]),
          .axi_rdata       (axi_rdata[s*AXI_DATA_W+:AXI_DATA_W]),
          .axi_rresp       (axi_rresp[s*2+:2]),
          .axi_rlast       (axi_rlast[s]),
          .axi_ruser       (axi_ruser[s*AXI_USER_W+:AXI_USER_W]),
          .rg_s_capable    (rg_s_capable),
          .init_done       (init_done[s]),
          .ev_hit          (ev_hit[s]),
          .ev_miss         (ev_miss[s]),
          .ev_rvk          (ev_rvk[s]),
          .ev_inv          (ev_inv[s]),
          .ev_fwd          (ev_fwd[s]),
          .ev_rej          (ev_rej[s]),
          .log_ce_valid    (log_ce_valid[s]),
          .log_ue_valid    (log_ue_valid[s]),
          .log_ecc_laddr   (log_ecc_laddr[s*LADDR_W+:LADDR_W]),
          .log_ecc_granule (log_ecc_granule[s*GRAN_IDX_W+:GRAN_IDX_W]),
          .log_ecc_syndrome(log_ecc_syndrome[s*8+:8]),
          .log_tpar_valid  (log_tpar_valid[s]),
          .log_tpar_set    (log_tpar_set[s*SET_W+:SET_W]),
          .log_tpar_way    (log_tpar_way[s*WAY_W+:WAY_W]),
          .log_axi_valid   (log_axi_valid[s]),
          .log_axi_write   (log_axi_write[s]),
          .log_axi_resp    (log_axi_resp[s*2+:2]),
          .log_axi_laddr   (log_axi_laddr[s*LADDR_W+:LADDR_W]),
          .log_proto_valid (log_proto_valid[s]),
          .log_proto_client(log_proto_client[s*MSG_CLIENT_W+:MSG_CLIENT_W]),
          .log_proto_trk   (log_proto_trk[s*TRK_W+:TRK_W]),
          .log_lost_valid  (log_lost_valid[s]),
          .log_lost_set    (log_lost_set[s*SET_W+:SET_W]),
          .log_lost_way    (log_lost_way[s*WAY_W+:WAY_W]),
          .log_lost_dirty  (log_lost_dirty[s]),
          .log_lost_words  (log_lost_words[s*WORDS+:WORDS]),
          .log_lost_owners (log_lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS]),
          .log_wbl_valid   (log_wbl_valid[s]),
          .log_wbl_client  (log_wbl_client[s*CLIENT_W+:CLIENT_W]),
          .log_wbl_trk     (log_wbl_trk[s*TRK_W+:TRK_W]),
          .rg_lost_valid   (rg_lost_valid[s]),
          .rg_lost_set     (rg_lost_set[s*SET_W+:SET_W]),
          .rg_lost_words   (rg_lost_words[s*WORDS+:WORDS]),
          .rg_lost_owners  (rg_lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS]),
          .mt_start        (mt_start[s]),
          .mt_action       (mt_action),
          .mt_scope        (mt_scope),
          .mt_laddr        (mt_laddr),
          .mt_set          (mt_set),
          .mt_way          (mt_way),
          .mt_done         (mt_done[s]),
          .mt_err          (mt_err[s])
      );
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Shared register block
  // ---------------------------------------------------------------------------
  shn_llc_regs #(
      .NUM_SLICES     (NUM_SLICES),
      .NUM_SETS       (NUM_SETS),
      .NUM_WAYS       (NUM_WAYS),
      .LINE_BYTES     (LINE_BYTES),
      .NUM_CLIENTS    (NUM_CLIENTS),
      .NUM_TRACKERS   (NUM_TRACKERS),
      .PADDR_WIDTH    (PADDR_WIDTH),
      .SHARERS_EN     (SHARERS_EN),
      .NUM_VBUFS      (NUM_VBUFS),
      .S_CAPABLE_RESET(S_CAPABLE_RESET)
  ) u_regs (
      .clk             (clk),
      .rst_n           (sync_rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .rg_s_capable    (rg_s_capable),
      .init_done       (init_done),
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
      .mt_start        (mt_start),
      .mt_action       (mt_action),
      .mt_scope        (mt_scope),
      .mt_laddr        (mt_laddr),
      .mt_set          (mt_set),
      .mt_way          (mt_way),
      .mt_done         (mt_done),
      .mt_err          (mt_err)
  );

endmodule
