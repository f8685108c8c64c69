// ============================================================================
// shn_llc_slice.v : one LLC slice, home for its share of lines
// ============================================================================

module shn_llc_slice #(
    parameter NUM_SLICES    = 8,
    parameter NUM_SETS      = 512,
    parameter NUM_WAYS      = 16,
    parameter LINE_BYTES    = 64,
    parameter NUM_CLIENTS   = 32,
    parameter NUM_TRACKERS  = 48,
    parameter PADDR_WIDTH   = 48,
    parameter SHARERS_EN    = 1,
    parameter NUM_VBUFS     = 8,
    parameter LINE_OWNERS   = 32'hFFFF_FFFF,
    parameter REQ_GEN_DEPTH = 8,
    parameter REQ_WB_DEPTH  = 4,
    parameter RSP_IN_DEPTH  = 8,
    parameter DAT_IN_DEPTH  = 8
) (
    clk,
    rst_n,
    slice_id,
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

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"
  `include "shn_state.vh"

  localparam NT = NUM_TRACKERS;
  localparam MAINT_INFLIGHT = (NUM_TRACKERS < 16) ? 2 : 4;
  localparam WPT_W = $clog2(NUM_VBUFS + NUM_TRACKERS);
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam DP_TAG_W = TRK_W + DK_W;
  localparam GRAN_IDX_W = $clog2(GRANULES);
  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;

  output wire lnk_rdy_o;
  input wire lnk_rdy_i;
  input wire lnk_req_valid;
  input wire [REQ_W-1:0] lnk_req_flit;
  output wire lnk_req_crd_gen;
  output wire lnk_req_crd_wb;
  input wire lnk_rspi_valid;
  input wire [RSP_W-1:0] lnk_rspi_flit;
  output wire lnk_rspi_crd;
  input wire lnk_dati_valid;
  input wire [DAT_W-1:0] lnk_dati_flit;
  output wire lnk_dati_crd;
  output wire lnk_fwd_valid;
  output wire [FWD_W-1:0] lnk_fwd_flit;
  input wire lnk_fwd_crd;
  output wire lnk_rspo_valid;
  output wire [RSP_W-1:0] lnk_rspo_flit;
  input wire lnk_rspo_crd;
  output wire lnk_dato_valid;
  output wire [DAT_W-1:0] lnk_dato_flit;
  input wire lnk_dato_crd;

  output wire axi_awvalid;
  input wire axi_awready;
  output wire [AXI_ID_W-1:0] axi_awid;
  output wire [PADDR_WIDTH-1:0] axi_awaddr;
  output wire [7:0] axi_awlen;
  output wire [2:0] axi_awsize;
  output wire [1:0] axi_awburst;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [AXI_DATA_W-1:0] axi_wdata;
  output wire [AXI_STRB_W-1:0] axi_wstrb;
  output wire axi_wlast;
  output wire [AXI_USER_W-1:0] axi_wuser;
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [AXI_ID_W-1:0] axi_bid;
  input wire [1:0] axi_bresp;
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [AXI_ID_W-1:0] axi_arid;
  output wire [PADDR_WIDTH-1:0] axi_araddr;
  output wire [7:0] axi_arlen;
  output wire [2:0] axi_arsize;
  output wire [1:0] axi_arburst;
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [AXI_ID_W-1:0] axi_rid;
  input wire [AXI_DATA_W-1:0] axi_rdata;
  input wire [1:0] axi_rresp;
  input wire axi_rlast;
  input wire [AXI_USER_W-1:0] axi_ruser;

  input wire [NUM_CLIENTS-1:0] rg_s_capable;
  output wire init_done;
  output wire ev_hit;
  output wire ev_miss;
  output wire ev_rvk;
  output wire ev_inv;
  output wire ev_fwd;
  output wire ev_rej;
  output wire log_ce_valid;
  output wire log_ue_valid;
  output wire [LADDR_W-1:0] log_ecc_laddr;
  output wire [GRAN_IDX_W-1:0] log_ecc_granule;
  output wire [7:0] log_ecc_syndrome;
  output wire log_tpar_valid;
  output wire [SET_W-1:0] log_tpar_set;
  output wire [WAY_W-1:0] log_tpar_way;
  output wire log_axi_valid;
  output wire log_axi_write;
  output wire [1:0] log_axi_resp;
  output wire [LADDR_W-1:0] log_axi_laddr;
  output wire log_proto_valid;
  output wire [MSG_CLIENT_W-1:0] log_proto_client;
  output wire [TRK_W-1:0] log_proto_trk;
  output wire log_lost_valid;
  output wire [SET_W-1:0] log_lost_set;
  output wire [WAY_W-1:0] log_lost_way;
  output wire log_lost_dirty;
  output wire [WORDS-1:0] log_lost_words;
  output wire [NUM_CLIENTS-1:0] log_lost_owners;
  output wire log_wbl_valid;
  output wire [CLIENT_W-1:0] log_wbl_client;
  output wire [TRK_W-1:0] log_wbl_trk;
  input wire rg_lost_valid;
  input wire [SET_W-1:0] rg_lost_set;
  input wire [WORDS-1:0] rg_lost_words;
  input wire [NUM_CLIENTS-1:0] rg_lost_owners;

  input wire mt_start;
  input wire [1:0] mt_action;
  input wire [1:0] mt_scope;
  input wire [LADDR_W-1:0] mt_laddr;
  input wire [SET_W-1:0] mt_set;
  input wire [WAY_W-1:0] mt_way;
  output wire mt_done;
  output wire mt_err;

  // ---------------------------------------------------------------------------
  // Netport and ingress links
  // ---------------------------------------------------------------------------
  // the tracker waits for init_done, which the link-up level follows
  /* verilator lint_off UNUSEDSIGNAL */
  wire np_link_up;
  /* verilator lint_on UNUSEDSIGNAL */
  wire np_reqg_valid;
  wire [REQ_W-1:0] np_reqg_flit;
  wire np_reqg_pop;
  wire np_reqw_valid;
  wire [REQ_W-1:0] np_reqw_flit;
  wire np_reqw_pop;
  wire np_rspi_valid;
  wire [RSP_W-1:0] np_rspi_flit;
  wire np_rspi_pop;
  wire np_dati_valid;
  wire [DAT_W-1:0] np_dati_flit;
  wire np_dati_pop;
  wire np_fwdo_valid;
  wire np_fwdo_ready;
  wire [FWD_W-1:0] np_fwdo_flit;
  wire np_rspo_valid;
  wire np_rspo_ready;
  wire [RSP_W-1:0] np_rspo_flit;
  wire np_erro_valid;
  wire np_erro_ready;
  wire [RSP_W-1:0] np_erro_flit;
  wire np_dato_valid;
  wire np_dato_ready;
  wire [DAT_W-1:0] np_dato_flit;

  wire ig_gen_valid;
  wire ig_gen_ready;
  wire [2:0] ig_gen_op;
  // granularity is checked against the mask by the ingress and not needed later
  /* verilator lint_off UNUSEDSIGNAL */
  wire ig_gen_gran;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORDS-1:0] ig_gen_wmask;
  wire [LADDR_W-1:0] ig_gen_laddr;
  wire [CLIENT_W-1:0] ig_gen_src;
  wire [7:0] ig_gen_txn;
  wire [2:0] ig_gen_amo_op;
  wire ig_gen_amo_size;
  wire ig_wb_valid;
  wire ig_wb_ready;
  wire [WORDS-1:0] ig_wb_wmask;
  wire [LADDR_W-1:0] ig_wb_laddr;
  wire [CLIENT_W-1:0] ig_wb_src;
  wire [7:0] ig_wb_txn;

  // ---------------------------------------------------------------------------
  // Tracker and tag pipeline links
  // ---------------------------------------------------------------------------
  wire tk_iss_valid;
  wire [TRK_W-1:0] tk_iss_trk;
  wire [PASS_W-1:0] tk_iss_pass;
  wire tk_iss_replay;
  wire tk_iss_reported;
  wire [2:0] tk_iss_op;
  wire [WORDS-1:0] tk_iss_wmask;
  wire [LADDR_W-1:0] tk_iss_laddr;
  wire [CLIENT_W-1:0] tk_iss_src;
  wire [2:0] tk_iss_amo_op;
  wire tk_iss_amo_size;
  wire [LINE_BYTES-1:0] tk_iss_be;
  wire [WORDS-1:0] tk_iss_fwd_words;
  wire [WORDS-1:0] tk_iss_notown;
  wire tk_iss_keeps;
  wire [CLIENT_W-1:0] tk_iss_sowner;
  wire [WORDS-1:0] tk_iss_wbmiss;
  wire tk_iss_fill_err;
  wire [GRANULES-1:0] tk_iss_fpois;
  wire [WAY_W-1:0] tk_iss_way;
  wire [GRANULES-1:0] tk_iss_apois;
  wire tp_t1_valid;
  wire [SET_W-1:0] tp_t1_set;
  wire tp_t2_valid;
  wire [TRK_W-1:0] tp_t2_trk;
  wire [LADDR_W-1:0] tp_t2_laddr;
  wire [WORDS-1:0] tp_t2_wmask;
  wire [NT-1:0] tk_t2_dep;
  wire [NT-1:0] tk_t2_dep_line;
  wire tk_t2_wb_line;
  wire [NUM_WAYS-1:0] tk_t2_held_ways;
  wire [NT-1:0] tk_hold_vec;

  wire tp_up_valid;
  wire [TRK_W-1:0] tp_up_trk;
  wire [NX_W-1:0] tp_up_next;
  wire [AF_W-1:0] tp_up_after;
  wire [3:0] tp_up_rsp_op;
  wire [3:0] tp_up_rsp_err;
  wire [NT-1:0] tp_up_dep;
  wire tp_up_wpt;
  wire tp_up_retry_vb;
  wire [RR_W-1:0] tp_up_retry_rsc;
  wire [WORDS-1:0] tp_up_hold_words;
  wire tp_up_park_hold;
  wire tp_up_w_dp;
  wire tp_up_w_own;
  wire tp_up_w_inv;
  wire tp_up_w_fill;
  wire tp_up_w_vdp;
  wire tp_up_way_valid;
  wire [WAY_W-1:0] tp_up_way;
  wire [WORDS-1:0] tp_up_fwd_words;
  wire tp_up_vic_act;
  wire [LADDR_W-1:0] tp_up_vic_laddr;
  wire [WORDS-1:0] tp_up_vic_owned;
  wire tp_up_vb_valid;
  wire [VB_W-1:0] tp_up_vb_id;
  wire tp_up_vb_write;
  wire tp_up_report;
  wire tp_resv_iss;
  wire tp_resv_drop;
  wire rs_dat_room;

  // Inside the slice only the lost-writeback match loads the commit report.
  // Testbench monitors and bound checkers read it through hierarchy.
  /* verilator lint_off UNUSEDSIGNAL */
  wire cm_valid_t3;
  wire [TRK_W-1:0] cm_trk_t3;
  wire [CLIENT_W-1:0] cm_src_t3;
  wire [7:0] cm_txn_t3;
  wire [2:0] cm_op_t3;
  wire [LADDR_W-1:0] cm_laddr_t3;
  wire [WORDS-1:0] cm_wmask_t3;
  /* verilator lint_on UNUSEDSIGNAL */

  // tracker field reads
  wire [NT*8-1:0] tk_txn_all;
  wire [2:0] tk_res_op;
  wire [CLIENT_W-1:0] tk_res_src;
  wire [7:0] tk_res_txn;
  wire [LADDR_W-1:0] tk_res_laddr;
  wire [WORDS-1:0] tk_res_wmask;
  wire [WORDS-1:0] tk_res_fwd;
  wire [LINE_BYTES-1:0] tk_res_be;
  wire [LADDR_W-1:0] tk_res_vic_laddr;
  wire [WORDS-1:0] tk_res_vic_owned;
  wire [VB_W-1:0] tk_res_vb_id;
  wire [TRK_W-1:0] oe_ri_trk;
  wire [2:0] tk_ri_op;
  wire tk_ri_vmode;
  wire tk_ri_ans_ok;
  wire tk_ri_fmode;
  wire [VB_W-1:0] tk_ri_vb_id;
  wire [TRK_W-1:0] oe_di_trk;
  wire [2:0] tk_di_op;
  wire [LINE_BYTES-1:0] tk_di_be;
  wire tk_di_vmode;
  wire tk_di_ans_ok;
  wire tk_di_pl_ok;
  wire tk_di_fmode;
  wire [VB_W-1:0] tk_di_vb_id;
  wire [2:0] tk_beat_op;
  wire [CLIENT_W-1:0] tk_beat_src;
  wire [7:0] tk_beat_txn;
  wire [WORDS-1:0] tk_beat_wmask;
  wire [LINE_BYTES-1:0] tk_beat_be;
  wire tk_beat_ferr;

  // responses
  wire tk_rsp_valid;
  wire tk_rsp_ready;
  wire [3:0] tk_rsp_op;
  wire [3:0] tk_rsp_err;
  wire [TRK_W-1:0] tk_rsp_trk;
  wire [CLIENT_W-1:0] tk_rsp_src;
  wire [7:0] tk_rsp_txn;
  wire [WORDS-1:0] tk_rsp_wmask;
  wire tk_drsp_valid;
  wire tk_drsp_ready;
  wire [TRK_W-1:0] tk_drsp_trk;
  wire [2:0] tk_drsp_op;
  wire [CLIENT_W-1:0] tk_drsp_src;
  wire [7:0] tk_drsp_txn;
  wire [WORDS-1:0] tk_drsp_wmask;
  wire [GRANULES-1:0] tk_drsp_poison;

  // ---------------------------------------------------------------------------
  // Sharer directory and owner engine links
  // ---------------------------------------------------------------------------
  wire sd_rd_en;
  wire [SET_W-1:0] sd_rd_set;
  wire [SHR_ROW_W-1:0] sd_rd_row;
  wire sd_wr_en;
  wire [SET_W-1:0] sd_wr_set;
  wire [SHR_ROW_W-1:0] sd_wr_row;
  wire sd_job_valid;
  wire [TRK_W-1:0] sd_job_trk;
  wire [LADDR_W-1:0] sd_job_laddr;
  wire [NUM_CLIENTS-1:0] sd_job_vec;
  wire sd_room;
  wire sd_fwd_valid;
  wire sd_fwd_ready;
  wire [FWD_W-1:0] sd_fwd_flit;
  wire sd_sent_valid;
  wire [TRK_W-1:0] sd_sent_trk;
  wire sd_done_valid;
  wire [TRK_W-1:0] sd_done_trk;

  wire oe_resv;
  wire oe_room;
  wire tk_oe_room;
  wire tk_sd_room;
  wire tk_vb_room;
  wire oe_sent_valid;
  wire [TRK_W-1:0] oe_sent_trk;
  wire oe_done_valid;
  wire [TRK_W-1:0] oe_done_trk;
  wire oe_done_err;
  wire oe_done_sown_valid;
  wire [CLIENT_W-1:0] oe_done_sown;
  wire oe_left_valid;
  wire [TRK_W-1:0] oe_left_trk;
  wire [WORDS-1:0] oe_left_words;

  wire an_rsp_valid;
  wire [TRK_W-1:0] an_rsp_trk;
  wire [3:0] an_rsp_op;
  wire [WORDS-1:0] an_rsp_wmask;
  wire an_dat_valid;
  wire [TRK_W-1:0] an_dat_trk;
  wire an_dat_keeps;
  wire pl_valid;
  wire [TRK_W-1:0] pl_trk;
  wire [CHUNK_IDX_W-1:0] pl_chunk;
  wire [31:0] pl_be;
  wire pl_last;
  wire pz_valid;
  wire [TRK_W-1:0] pz_trk;
  wire [GRANULES-1:0] pz_gran;
  wire ax_valid;
  wire [TRK_W-1:0] ax_trk;
  wire [WORDS-1:0] ax_words;
  wire bt_valid;
  wire [TRK_W-1:0] bt_trk;
  wire [CHUNK_IDX_W-1:0] bt_chunk;
  wire [3:0] bt_poison;
  wire bt_err;
  wire bt_last;
  wire bt_last_sure;

  // ---------------------------------------------------------------------------
  // Line buffer links
  // ---------------------------------------------------------------------------
  wire lb_dpw_valid;
  wire [TRK_W-1:0] lb_dpw_trk;
  wire [LINE_BYTES-1:0] lb_dpw_be;
  wire [LINE_W-1:0] lb_dpw_data;
  wire lb_bw_valid;
  wire lb_bw_gnt;
  wire [TRK_W-1:0] lb_bw_trk;
  wire [CHUNK_IDX_W-1:0] lb_bw_chunk;
  wire [31:0] lb_bw_be;
  wire [255:0] lb_bw_data;
  wire lb_nw_valid;
  wire lb_nw_gnt;
  wire [TRK_W-1:0] lb_nw_trk;
  wire [CHUNK_IDX_W-1:0] lb_nw_chunk;
  wire [31:0] lb_nw_be;
  wire lb_nw_amo;
  wire [255:0] lb_nw_data;
  wire [3:0] lb_nw_poison;
  wire lb_ra_valid;
  wire [TRK_W-1:0] lb_ra_trk;
  wire lb_rb_valid;
  wire lb_rb_gnt;
  wire [TRK_W-1:0] lb_rb_trk;
  wire [LINE_W-1:0] lb_rdata;
  wire [255:0] lb_amo_rdata;
  wire [3:0] lb_amo_rpois;

  // ---------------------------------------------------------------------------
  // Data unit and miss unit links
  // ---------------------------------------------------------------------------
  wire dp_cmd_valid;
  wire [1:0] dp_cmd_op;
  wire [SET_W-1:0] dp_cmd_set;
  wire [WAY_W-1:0] dp_cmd_way;
  wire [WORDS-1:0] dp_cmd_wmask;
  wire [LINE_BYTES-1:0] dp_cmd_be;
  wire [LINE_W-1:0] dp_cmd_wdata;
  wire [WORDS-1:0] dp_cmd_own_mask;
  wire [CLIENT_W-1:0] dp_cmd_owner;
  wire dp_cmd_own_check;
  wire [2:0] dp_cmd_amo_op;
  wire dp_cmd_amo_size;
  wire [GRANULES-1:0] dp_cmd_wpoison;
  wire [DP_TAG_W-1:0] dp_cmd_tag;
  wire dp_room;
  wire dp_res_valid;
  wire [DP_TAG_W-1:0] dp_res_tag;
  wire [LINE_W-1:0] dp_res_data;
  wire [GRANULES-1:0] dp_res_poison;
  wire [WORDS*OWNID_W-1:0] dp_res_vote;
  wire [WORDS-1:0] dp_res_own_match;
  wire dp_res_ce;
  wire dp_res_ue;
  wire [GRAN_IDX_W-1:0] dp_res_err_granule;
  wire [7:0] dp_res_syndrome;
  wire [TRK_W-1:0] dp_res_trk = dp_res_tag[TRK_W-1:0];
  wire [DK_W-1:0] dp_res_kind = dp_res_tag[TRK_W+:DK_W];

  wire ms_fill_valid;
  wire [TRK_W-1:0] ms_fill_trk;
  wire [LADDR_W-1:0] ms_fill_laddr;
  wire ms_beat_valid;
  wire ms_beat_ready;
  wire [TRK_W-1:0] ms_beat_trk;
  wire [CHUNK_IDX_W-1:0] ms_beat_chunk;
  wire [255:0] ms_beat_data;
  wire [3:0] ms_beat_poison;
  wire ms_beat_err;
  wire ms_beat_last;
  wire ms_vb_free;
  wire [VB_W-1:0] ms_vb_free_id;
  wire ms_vb_alloc;
  wire [LADDR_W-1:0] ms_vb_alloc_laddr;
  wire ms_vbw_valid;
  wire [VB_W-1:0] ms_vbw_id;
  wire [WORDS-1:0] ms_vbw_wmask;
  wire ms_vbw_res;
  wire ms_vbw_dat;
  wire [WORDS-1:0] ms_vbw_zero;
  wire [LINE_W-1:0] ms_vbw_keep;
  wire [LINE_W-1:0] ms_vbw_data;
  wire [GRANULES-1:0] ms_vbw_poison;
  wire ms_vb_done_valid;
  wire [VB_W-1:0] ms_vb_done_id;
  wire ms_vb_done_write;
  wire tk_vpz_valid;
  wire tk_vpz_gnt;
  wire [VB_W-1:0] tk_vpz_id;
  wire [WORDS-1:0] tk_vpz_words;
  wire [LADDR_W-1:0] ms_wpt_laddr;
  wire ms_wpt_hit;
  wire ms_wpt_free;
  wire ms_rerr_valid;
  wire [LADDR_W-1:0] ms_rerr_laddr;
  wire [1:0] ms_rerr_resp;
  wire ms_werr_valid;
  wire [LADDR_W-1:0] ms_werr_laddr;
  wire [1:0] ms_werr_resp;
  wire [WPT_W-1:0] ms_vb_alloc_entry;
  wire ms_wpt_done_valid;
  wire [WPT_W-1:0] ms_wpt_done_entry;
  wire ms_wpt_done_err;

  // maintenance operations
  wire mn_req_valid;
  wire mn_req_ready;
  wire mn_req_inv;
  wire mn_req_setway;
  wire [LADDR_W-1:0] mn_req_laddr;
  wire [WAY_W-1:0] mn_req_way;
  wire tk_mnt_done_valid;
  wire tk_mnt_done_err;
  wire tp_up_resolve;
  wire [LADDR_W-1:0] tp_up_laddr;
  wire tk_iss_mnt;
  wire tk_iss_minv;
  wire tk_iss_msw;
  wire tp_lost_valid;
  wire [WORDS-1:0] tp_lost_owned;
  wire tp_lost_dirty;

  // ---------------------------------------------------------------------------
  // Network port
  // ---------------------------------------------------------------------------
  shn_llc_netport #(
      .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
      .REQ_WB_DEPTH (REQ_WB_DEPTH),
      .RSP_IN_DEPTH (RSP_IN_DEPTH),
      .DAT_IN_DEPTH (DAT_IN_DEPTH)
  ) u_netport (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (lnk_rdy_i),
      .np_link_up     (np_link_up),
      .lnk_req_valid  (lnk_req_valid),
      .lnk_req_flit   (lnk_req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (lnk_rspi_valid),
      .lnk_rspi_flit  (lnk_rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (lnk_dati_valid),
      .lnk_dati_flit  (lnk_dati_flit),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (lnk_fwd_crd),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (lnk_rspo_crd),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (lnk_dato_crd),
      .np_reqg_valid  (np_reqg_valid),
      .np_reqg_flit   (np_reqg_flit),
      .np_reqg_pop    (np_reqg_pop),
      .np_reqw_valid  (np_reqw_valid),
      .np_reqw_flit   (np_reqw_flit),
      .np_reqw_pop    (np_reqw_pop),
      .np_rspi_valid  (np_rspi_valid),
      .np_rspi_flit   (np_rspi_flit),
      .np_rspi_pop    (np_rspi_pop),
      .np_dati_valid  (np_dati_valid),
      .np_dati_flit   (np_dati_flit),
      .np_dati_pop    (np_dati_pop),
      .np_fwdo_valid  (np_fwdo_valid),
      .np_fwdo_ready  (np_fwdo_ready),
      .np_fwdo_flit   (np_fwdo_flit),
      .np_rspo_valid  (np_rspo_valid),
      .np_rspo_ready  (np_rspo_ready),
      .np_rspo_flit   (np_rspo_flit),
      .np_erro_valid  (np_erro_valid),
      .np_erro_ready  (np_erro_ready),
      .np_erro_flit   (np_erro_flit),
      .np_dato_valid  (np_dato_valid),
      .np_dato_ready  (np_dato_ready),
      .np_dato_flit   (np_dato_flit)
  );

  // ---------------------------------------------------------------------------
  // Ingress
  // ---------------------------------------------------------------------------
  shn_llc_ingress #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .SHARERS_EN  (SHARERS_EN)
  ) u_ingress (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (slice_id),
      .np_reqg_valid  (np_reqg_valid),
      .np_reqg_flit   (np_reqg_flit),
      .np_reqg_pop    (np_reqg_pop),
      .np_reqw_valid  (np_reqw_valid),
      .np_reqw_flit   (np_reqw_flit),
      .np_reqw_pop    (np_reqw_pop),
      .ig_gen_valid   (ig_gen_valid),
      .ig_gen_ready   (ig_gen_ready),
      .ig_gen_op      (ig_gen_op),
      .ig_gen_gran    (ig_gen_gran),
      .ig_gen_wmask   (ig_gen_wmask),
      .ig_gen_laddr   (ig_gen_laddr),
      .ig_gen_src     (ig_gen_src),
      .ig_gen_txn     (ig_gen_txn),
      .ig_gen_amo_op  (ig_gen_amo_op),
      .ig_gen_amo_size(ig_gen_amo_size),
      .ig_wb_valid    (ig_wb_valid),
      .ig_wb_ready    (ig_wb_ready),
      .ig_wb_wmask    (ig_wb_wmask),
      .ig_wb_laddr    (ig_wb_laddr),
      .ig_wb_src      (ig_wb_src),
      .ig_wb_txn      (ig_wb_txn),
      .np_erro_valid  (np_erro_valid),
      .np_erro_ready  (np_erro_ready),
      .np_erro_flit   (np_erro_flit),
      .ig_rej_pulse   (ev_rej)
  );

  // ---------------------------------------------------------------------------
  // Maintenance sequencer
  // ---------------------------------------------------------------------------
  shn_llc_maint #(
      .NUM_SETS      (NUM_SETS),
      .NUM_WAYS      (NUM_WAYS),
      .LINE_BYTES    (LINE_BYTES),
      .NUM_CLIENTS   (NUM_CLIENTS),
      .NUM_TRACKERS  (NUM_TRACKERS),
      .PADDR_WIDTH   (PADDR_WIDTH),
      .MAINT_INFLIGHT(MAINT_INFLIGHT)
  ) u_maint (
      .clk              (clk),
      .rst_n            (rst_n),
      .mt_start         (mt_start),
      .mt_action        (mt_action),
      .mt_scope         (mt_scope),
      .mt_laddr         (mt_laddr),
      .mt_set           (mt_set),
      .mt_way           (mt_way),
      .mt_done          (mt_done),
      .mt_err           (mt_err),
      .mn_req_valid     (mn_req_valid),
      .mn_req_ready     (mn_req_ready),
      .mn_req_inv       (mn_req_inv),
      .mn_req_setway    (mn_req_setway),
      .mn_req_laddr     (mn_req_laddr),
      .mn_req_way       (mn_req_way),
      .tk_mnt_done_valid(tk_mnt_done_valid),
      .tk_mnt_done_err  (tk_mnt_done_err),
      .tp_lost_valid    (tp_lost_valid),
      .tp_lost_set      (dp_cmd_set),
      .tp_lost_way      (dp_cmd_way),
      .tp_lost_owned    (tp_lost_owned),
      .tp_lost_dirty    (tp_lost_dirty),
      .dp_res_valid     (dp_res_valid),
      .dp_res_kind      (dp_res_kind),
      .dp_res_vote      (dp_res_vote),
      .cm_valid_t3      (cm_valid_t3),
      .cm_trk_t3        (cm_trk_t3),
      .cm_src_t3        (cm_src_t3),
      .cm_op_t3         (cm_op_t3),
      .cm_set_t3        (cm_laddr_t3[SET_W-1:0]),
      .cm_wmask_t3      (cm_wmask_t3),
      .tp_up_next       (tp_up_next),
      .rg_lost_valid    (rg_lost_valid),
      .rg_lost_set      (rg_lost_set),
      .rg_lost_words    (rg_lost_words),
      .rg_lost_owners   (rg_lost_owners),
      .log_lost_valid   (log_lost_valid),
      .log_lost_set     (log_lost_set),
      .log_lost_way     (log_lost_way),
      .log_lost_dirty   (log_lost_dirty),
      .log_lost_words   (log_lost_words),
      .log_lost_owners  (log_lost_owners),
      .log_wbl_valid    (log_wbl_valid),
      .log_wbl_client   (log_wbl_client),
      .log_wbl_trk      (log_wbl_trk)
  );

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------
  shn_llc_trk #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS)
  ) u_trk (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .ig_gen_valid    (ig_gen_valid),
      .ig_gen_ready    (ig_gen_ready),
      .ig_gen_op       (ig_gen_op),
      .ig_gen_wmask    (ig_gen_wmask),
      .ig_gen_laddr    (ig_gen_laddr),
      .ig_gen_src      (ig_gen_src),
      .ig_gen_txn      (ig_gen_txn),
      .ig_gen_amo_op   (ig_gen_amo_op),
      .ig_gen_amo_size (ig_gen_amo_size),
      .ig_wb_valid     (ig_wb_valid),
      .ig_wb_ready     (ig_wb_ready),
      .ig_wb_wmask     (ig_wb_wmask),
      .ig_wb_laddr     (ig_wb_laddr),
      .ig_wb_src       (ig_wb_src),
      .ig_wb_txn       (ig_wb_txn),
      .dp_room         (dp_room),
      .rs_dat_room     (rs_dat_room),
      .tp_t1_valid     (tp_t1_valid),
      .tp_t1_set       (tp_t1_set),
      .tk_iss_valid    (tk_iss_valid),
      .tk_iss_trk      (tk_iss_trk),
      .tk_iss_pass     (tk_iss_pass),
      .tk_iss_replay   (tk_iss_replay),
      .tk_iss_reported (tk_iss_reported),
      .tk_iss_op       (tk_iss_op),
      .tk_iss_wmask    (tk_iss_wmask),
      .tk_iss_laddr    (tk_iss_laddr),
      .tk_iss_src      (tk_iss_src),
      .tk_iss_amo_op   (tk_iss_amo_op),
      .tk_iss_amo_size (tk_iss_amo_size),
      .tk_iss_be       (tk_iss_be),
      .tk_iss_fwd_words(tk_iss_fwd_words),
      .tk_iss_notown   (tk_iss_notown),
      .tk_iss_keeps    (tk_iss_keeps),
      .tk_iss_sowner   (tk_iss_sowner),
      .tk_iss_wbmiss   (tk_iss_wbmiss),
      .tk_iss_fill_err (tk_iss_fill_err),
      .tk_iss_fpois    (tk_iss_fpois),
      .tk_iss_way      (tk_iss_way),
      .tk_iss_apois    (tk_iss_apois),
      .tk_iss_mnt      (tk_iss_mnt),
      .tk_iss_minv     (tk_iss_minv),
      .tk_iss_msw      (tk_iss_msw),
      .tp_t2_valid     (tp_t2_valid),
      .tp_t2_trk       (tp_t2_trk),
      .tp_t2_laddr     (tp_t2_laddr),
      .tp_t2_wmask     (tp_t2_wmask),
      .tk_t2_dep       (tk_t2_dep),
      .tk_t2_dep_line  (tk_t2_dep_line),
      .tk_t2_wb_line   (tk_t2_wb_line),
      .tk_t2_held_ways (tk_t2_held_ways),

      .mn_req_valid      (mn_req_valid),
      .mn_req_ready      (mn_req_ready),
      .mn_req_inv        (mn_req_inv),
      .mn_req_setway     (mn_req_setway),
      .mn_req_laddr      (mn_req_laddr),
      .mn_req_way        (mn_req_way),
      .tk_mnt_done_valid (tk_mnt_done_valid),
      .tk_mnt_done_err   (tk_mnt_done_err),
      .tp_up_resolve     (tp_up_resolve),
      .tp_up_laddr       (tp_up_laddr),
      .ms_vb_alloc_entry (ms_vb_alloc_entry),
      .ms_wpt_done_valid (ms_wpt_done_valid),
      .ms_wpt_done_entry (ms_wpt_done_entry),
      .ms_wpt_done_err   (ms_wpt_done_err),
      .tk_hold_vec       (tk_hold_vec),
      .tp_up_valid       (tp_up_valid),
      .tp_up_trk         (tp_up_trk),
      .tp_up_next        (tp_up_next),
      .tp_up_after       (tp_up_after),
      .tp_up_rsp_op      (tp_up_rsp_op),
      .tp_up_rsp_err     (tp_up_rsp_err),
      .tp_up_dep         (tp_up_dep),
      .tp_up_wpt         (tp_up_wpt),
      .tp_up_retry_vb    (tp_up_retry_vb),
      .tp_up_retry_rsc   (tp_up_retry_rsc),
      .tp_up_hold_words  (tp_up_hold_words),
      .tp_up_park_hold   (tp_up_park_hold),
      .tp_up_w_dp        (tp_up_w_dp),
      .tp_up_w_own       (tp_up_w_own),
      .tp_up_w_inv       (tp_up_w_inv),
      .tp_up_w_fill      (tp_up_w_fill),
      .tp_up_w_vdp       (tp_up_w_vdp),
      .tp_up_way_valid   (tp_up_way_valid),
      .tp_up_way         (tp_up_way),
      .tp_up_fwd_words   (tp_up_fwd_words),
      .tp_up_vic_act     (tp_up_vic_act),
      .tp_up_vic_laddr   (tp_up_vic_laddr),
      .tp_up_vic_owned   (tp_up_vic_owned),
      .tp_up_vb_valid    (tp_up_vb_valid),
      .tp_up_vb_id       (tp_up_vb_id),
      .tp_up_vb_write    (tp_up_vb_write),
      .tp_up_report      (tp_up_report),
      .dp_res_valid      (dp_res_valid),
      .dp_res_trk        (dp_res_trk),
      .dp_res_kind       (dp_res_kind),
      .dp_res_poison     (dp_res_poison),
      .dp_res_own_match  (dp_res_own_match),
      .dp_res_ce         (dp_res_ce),
      .dp_res_ue         (dp_res_ue),
      .dp_res_err_granule(dp_res_err_granule),
      .dp_res_syndrome   (dp_res_syndrome),
      .oe_sent_valid     (oe_sent_valid),
      .oe_sent_trk       (oe_sent_trk),
      .oe_done_valid     (oe_done_valid),
      .oe_done_trk       (oe_done_trk),
      .oe_done_err       (oe_done_err),
      .oe_done_sown_valid(oe_done_sown_valid),
      .oe_done_sown      (oe_done_sown),
      .oe_left_valid     (oe_left_valid),
      .oe_left_trk       (oe_left_trk),
      .oe_left_words     (oe_left_words),
      .sd_sent_valid     (sd_sent_valid),
      .sd_sent_trk       (sd_sent_trk),
      .sd_done_valid     (sd_done_valid),
      .sd_done_trk       (sd_done_trk),
      .an_rsp_valid      (an_rsp_valid),
      .an_rsp_trk        (an_rsp_trk),
      .an_rsp_op         (an_rsp_op),
      .an_rsp_wmask      (an_rsp_wmask),
      .an_dat_valid      (an_dat_valid),
      .an_dat_trk        (an_dat_trk),
      .an_dat_keeps      (an_dat_keeps),
      .pl_valid          (pl_valid),
      .pl_trk            (pl_trk),
      .pl_chunk          (pl_chunk),
      .pl_be             (pl_be),
      .pl_last           (pl_last),
      .pz_valid          (pz_valid),
      .pz_trk            (pz_trk),
      .pz_gran           (pz_gran),
      .ax_valid          (ax_valid),
      .ax_trk            (ax_trk),
      .ax_words          (ax_words),
      .bt_valid          (bt_valid),
      .bt_trk            (bt_trk),
      .bt_chunk          (bt_chunk),
      .bt_poison         (bt_poison),
      .bt_err            (bt_err),
      .bt_last           (bt_last),
      .bt_last_sure      (bt_last_sure),
      .ms_wpt_free       (ms_wpt_free),
      .ms_vb_free        (ms_vb_free),
      .ms_wlast_valid    (axi_wvalid && axi_wready && axi_wlast),
      .oe_room           (oe_room),
      .sd_room           (sd_room),
      .tk_oe_room        (tk_oe_room),
      .tk_sd_room        (tk_sd_room),
      .tk_vb_room        (tk_vb_room),
      .ms_vb_done_valid  (ms_vb_done_valid),
      .ms_vb_done_id     (ms_vb_done_id),
      .ms_vb_done_write  (ms_vb_done_write),
      .tk_vpz_valid      (tk_vpz_valid),
      .tk_vpz_gnt        (tk_vpz_gnt),
      .tk_vpz_id         (tk_vpz_id),
      .tk_vpz_words      (tk_vpz_words),
      .tk_rsp_valid      (tk_rsp_valid),
      .tk_rsp_ready      (tk_rsp_ready),
      .tk_rsp_op         (tk_rsp_op),
      .tk_rsp_err        (tk_rsp_err),
      .tk_rsp_trk        (tk_rsp_trk),
      .tk_rsp_src        (tk_rsp_src),
      .tk_rsp_txn        (tk_rsp_txn),
      .tk_rsp_wmask      (tk_rsp_wmask),
      .tk_drsp_valid     (tk_drsp_valid),
      .tk_drsp_ready     (tk_drsp_ready),
      .tk_drsp_trk       (tk_drsp_trk),
      .tk_drsp_op        (tk_drsp_op),
      .tk_drsp_src       (tk_drsp_src),
      .tk_drsp_txn       (tk_drsp_txn),
      .tk_drsp_wmask     (tk_drsp_wmask),
      .tk_drsp_poison    (tk_drsp_poison),
      .tk_txn_all        (tk_txn_all),
      .tk_res_op         (tk_res_op),
      .tk_res_src        (tk_res_src),
      .tk_res_txn        (tk_res_txn),
      .tk_res_laddr      (tk_res_laddr),
      .tk_res_wmask      (tk_res_wmask),
      .tk_res_fwd        (tk_res_fwd),
      .tk_res_be         (tk_res_be),
      .tk_res_vic_laddr  (tk_res_vic_laddr),
      .tk_res_vic_owned  (tk_res_vic_owned),
      .tk_res_vb_id      (tk_res_vb_id),
      .oe_ri_trk         (oe_ri_trk),
      .tk_ri_op          (tk_ri_op),
      .tk_ri_vmode       (tk_ri_vmode),
      .tk_ri_ans_ok      (tk_ri_ans_ok),
      .tk_ri_fmode       (tk_ri_fmode),
      .tk_ri_vb_id       (tk_ri_vb_id),
      .oe_di_trk         (oe_di_trk),
      .tk_di_op          (tk_di_op),
      .tk_di_be          (tk_di_be),
      .tk_di_vmode       (tk_di_vmode),
      .tk_di_ans_ok      (tk_di_ans_ok),
      .tk_di_pl_ok       (tk_di_pl_ok),
      .tk_di_fmode       (tk_di_fmode),
      .tk_di_vb_id       (tk_di_vb_id),
      .ms_beat_trk       (ms_beat_trk),
      .tk_beat_op        (tk_beat_op),
      .tk_beat_src       (tk_beat_src),
      .tk_beat_txn       (tk_beat_txn),
      .tk_beat_wmask     (tk_beat_wmask),
      .tk_beat_be        (tk_beat_be),
      .tk_beat_ferr      (tk_beat_ferr),
      .log_ce_valid      (log_ce_valid),
      .log_ue_valid      (log_ue_valid),
      .log_ecc_laddr     (log_ecc_laddr),
      .log_ecc_granule   (log_ecc_granule),
      .log_ecc_syndrome  (log_ecc_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Tag pipeline
  // ---------------------------------------------------------------------------
  shn_llc_tp #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS),
      .SHARERS_EN  (SHARERS_EN)
  ) u_tp (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done       (init_done),
      .tk_iss_valid    (tk_iss_valid),
      .tk_iss_trk      (tk_iss_trk),
      .tk_iss_pass     (tk_iss_pass),
      .tk_iss_replay   (tk_iss_replay),
      .tk_iss_reported (tk_iss_reported),
      .tk_iss_op       (tk_iss_op),
      .tk_iss_wmask    (tk_iss_wmask),
      .tk_iss_laddr    (tk_iss_laddr),
      .tk_iss_src      (tk_iss_src),
      .tk_iss_amo_op   (tk_iss_amo_op),
      .tk_iss_amo_size (tk_iss_amo_size),
      .tk_iss_be       (tk_iss_be),
      .tk_iss_fwd_words(tk_iss_fwd_words),
      .tk_iss_notown   (tk_iss_notown),
      .tk_iss_keeps    (tk_iss_keeps),
      .tk_iss_sowner   (tk_iss_sowner),
      .tk_iss_wbmiss   (tk_iss_wbmiss),
      .tk_iss_fill_err (tk_iss_fill_err),
      .tk_iss_fpois    (tk_iss_fpois),
      .tk_iss_way      (tk_iss_way),
      .tk_iss_apois    (tk_iss_apois),
      .tk_iss_mnt      (tk_iss_mnt),
      .tk_iss_minv     (tk_iss_minv),
      .tk_iss_msw      (tk_iss_msw),
      .tp_t1_valid     (tp_t1_valid),
      .tp_t1_set       (tp_t1_set),
      .tp_t2_valid     (tp_t2_valid),
      .tp_t2_trk       (tp_t2_trk),
      .tp_t2_laddr     (tp_t2_laddr),
      .tp_t2_wmask     (tp_t2_wmask),
      .tk_t2_dep       (tk_t2_dep),
      .tk_t2_dep_line  (tk_t2_dep_line),
      .tk_t2_wb_line   (tk_t2_wb_line),
      .tk_t2_held_ways (tk_t2_held_ways),

      .tk_hold_vec      (tk_hold_vec),
      .ms_wpt_laddr     (ms_wpt_laddr),
      .ms_wpt_hit       (ms_wpt_hit),
      .lb_ra_valid      (lb_ra_valid),
      .lb_ra_trk        (lb_ra_trk),
      .lb_rdata         (lb_rdata),
      .lb_amo_rdata     (lb_amo_rdata),
      .lb_amo_rpois     (lb_amo_rpois),
      .sd_rd_en         (sd_rd_en),
      .sd_rd_set        (sd_rd_set),
      .sd_rd_row        (sd_rd_row),
      .sd_wr_en         (sd_wr_en),
      .sd_wr_set        (sd_wr_set),
      .sd_wr_row        (sd_wr_row),
      .sd_job_valid     (sd_job_valid),
      .sd_job_trk       (sd_job_trk),
      .sd_job_laddr     (sd_job_laddr),
      .sd_job_vec       (sd_job_vec),
      .sd_room          (tk_sd_room),
      .oe_resv          (oe_resv),
      .oe_room          (tk_oe_room),
      .ms_vb_free       (tk_vb_room),
      .ms_vb_free_id    (ms_vb_free_id),
      .ms_vb_alloc      (ms_vb_alloc),
      .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
      .ms_fill_valid    (ms_fill_valid),
      .ms_fill_trk      (ms_fill_trk),
      .ms_fill_laddr    (ms_fill_laddr),
      .dp_cmd_valid     (dp_cmd_valid),
      .dp_cmd_op        (dp_cmd_op),
      .dp_cmd_set       (dp_cmd_set),
      .dp_cmd_way       (dp_cmd_way),
      .dp_cmd_wmask     (dp_cmd_wmask),
      .dp_cmd_be        (dp_cmd_be),
      .dp_cmd_wdata     (dp_cmd_wdata),
      .dp_cmd_own_mask  (dp_cmd_own_mask),
      .dp_cmd_owner     (dp_cmd_owner),
      .dp_cmd_own_check (dp_cmd_own_check),
      .dp_cmd_amo_op    (dp_cmd_amo_op),
      .dp_cmd_amo_size  (dp_cmd_amo_size),
      .dp_cmd_wpoison   (dp_cmd_wpoison),
      .dp_cmd_tag       (dp_cmd_tag),
      .tp_up_valid      (tp_up_valid),
      .tp_up_trk        (tp_up_trk),
      .tp_up_next       (tp_up_next),
      .tp_up_after      (tp_up_after),
      .tp_up_rsp_op     (tp_up_rsp_op),
      .tp_up_rsp_err    (tp_up_rsp_err),
      .tp_up_dep        (tp_up_dep),
      .tp_up_wpt        (tp_up_wpt),
      .tp_up_retry_vb   (tp_up_retry_vb),
      .tp_up_retry_rsc  (tp_up_retry_rsc),
      .tp_up_hold_words (tp_up_hold_words),
      .tp_up_park_hold  (tp_up_park_hold),
      .tp_up_w_dp       (tp_up_w_dp),
      .tp_up_w_own      (tp_up_w_own),
      .tp_up_w_inv      (tp_up_w_inv),
      .tp_up_w_fill     (tp_up_w_fill),
      .tp_up_w_vdp      (tp_up_w_vdp),
      .tp_up_way_valid  (tp_up_way_valid),
      .tp_up_way        (tp_up_way),
      .tp_up_fwd_words  (tp_up_fwd_words),
      .tp_up_vic_act    (tp_up_vic_act),
      .tp_up_vic_laddr  (tp_up_vic_laddr),
      .tp_up_vic_owned  (tp_up_vic_owned),
      .tp_up_vb_valid   (tp_up_vb_valid),
      .tp_up_vb_id      (tp_up_vb_id),
      .tp_up_vb_write   (tp_up_vb_write),
      .tp_up_report     (tp_up_report),
      .tp_up_resolve    (tp_up_resolve),
      .tp_up_laddr      (tp_up_laddr),
      .tp_resv_iss      (tp_resv_iss),
      .tp_resv_drop     (tp_resv_drop),
      .cm_valid_t3      (cm_valid_t3),
      .cm_trk_t3        (cm_trk_t3),
      .cm_src_t3        (cm_src_t3),
      .cm_txn_t3        (cm_txn_t3),
      .cm_op_t3         (cm_op_t3),
      .cm_laddr_t3      (cm_laddr_t3),
      .cm_wmask_t3      (cm_wmask_t3),
      .tk_txn_all       (tk_txn_all),
      .ev_hit           (ev_hit),
      .ev_miss          (ev_miss),
      .log_tpar_valid   (log_tpar_valid),
      .log_tpar_set     (log_tpar_set),
      .log_tpar_way     (log_tpar_way),
      .log_lost_valid   (tp_lost_valid),
      .log_lost_owned   (tp_lost_owned),
      .log_lost_dirty   (tp_lost_dirty)
  );

  // ---------------------------------------------------------------------------
  // Sharer directory
  // ---------------------------------------------------------------------------
  shn_llc_shr #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .SHARERS_EN  (SHARERS_EN)
  ) u_shr (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id     (slice_id),
      .sd_rd_en     (sd_rd_en),
      .sd_rd_set    (sd_rd_set),
      .sd_rd_row    (sd_rd_row),
      .sd_wr_en     (sd_wr_en),
      .sd_wr_set    (sd_wr_set),
      .sd_wr_row    (sd_wr_row),
      .sd_job_valid (sd_job_valid),
      .sd_job_trk   (sd_job_trk),
      .sd_job_laddr (sd_job_laddr),
      .sd_job_vec   (sd_job_vec),
      .sd_room      (sd_room),
      .sd_fwd_valid (sd_fwd_valid),
      .sd_fwd_ready (sd_fwd_ready),
      .sd_fwd_flit  (sd_fwd_flit),
      .sd_sent_valid(sd_sent_valid),
      .sd_sent_trk  (sd_sent_trk),
      .sd_done_valid(sd_done_valid),
      .sd_done_trk  (sd_done_trk),
      .ev_inv       (ev_inv)
  );

  // ---------------------------------------------------------------------------
  // Owner engine
  // ---------------------------------------------------------------------------
  shn_llc_owner #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_OWNERS (LINE_OWNERS)
  ) u_owner (
      .clk               (clk),
      .rst_n             (rst_n),
      .slice_id          (slice_id),
      .rg_s_capable      (rg_s_capable),
      .dp_res_valid      (dp_res_valid),
      .dp_res_trk        (dp_res_trk),
      .dp_res_kind       (dp_res_kind),
      .dp_res_poison     (dp_res_poison),
      .dp_res_vote       (dp_res_vote),
      .tk_res_op         (tk_res_op),
      .tk_res_src        (tk_res_src),
      .tk_res_laddr      (tk_res_laddr),
      .tk_res_wmask      (tk_res_wmask),
      .tk_res_fwd        (tk_res_fwd),
      .tk_res_vic_laddr  (tk_res_vic_laddr),
      .tk_res_vic_owned  (tk_res_vic_owned),
      .tk_res_vb_id      (tk_res_vb_id),
      .oe_ri_trk         (oe_ri_trk),
      .tk_ri_op          (tk_ri_op),
      .tk_ri_vmode       (tk_ri_vmode),
      .tk_ri_ans_ok      (tk_ri_ans_ok),
      .tk_ri_fmode       (tk_ri_fmode),
      .tk_ri_vb_id       (tk_ri_vb_id),
      .oe_di_trk         (oe_di_trk),
      .tk_di_op          (tk_di_op),
      .tk_di_be          (tk_di_be),
      .tk_di_vmode       (tk_di_vmode),
      .tk_di_ans_ok      (tk_di_ans_ok),
      .tk_di_pl_ok       (tk_di_pl_ok),
      .tk_di_fmode       (tk_di_fmode),
      .tk_di_vb_id       (tk_di_vb_id),
      .oe_resv           (oe_resv),
      .oe_room           (oe_room),
      .sd_fwd_valid      (sd_fwd_valid),
      .sd_fwd_ready      (sd_fwd_ready),
      .sd_fwd_flit       (sd_fwd_flit),
      .np_fwdo_valid     (np_fwdo_valid),
      .np_fwdo_ready     (np_fwdo_ready),
      .np_fwdo_flit      (np_fwdo_flit),
      .oe_sent_valid     (oe_sent_valid),
      .oe_sent_trk       (oe_sent_trk),
      .oe_done_valid     (oe_done_valid),
      .oe_done_trk       (oe_done_trk),
      .oe_done_err       (oe_done_err),
      .oe_done_sown_valid(oe_done_sown_valid),
      .oe_done_sown      (oe_done_sown),
      .oe_left_valid     (oe_left_valid),
      .oe_left_trk       (oe_left_trk),
      .oe_left_words     (oe_left_words),
      .np_rspi_valid     (np_rspi_valid),
      .np_rspi_flit      (np_rspi_flit),
      .np_rspi_pop       (np_rspi_pop),
      .np_dati_valid     (np_dati_valid),
      .np_dati_flit      (np_dati_flit),
      .np_dati_pop       (np_dati_pop),
      .an_rsp_valid      (an_rsp_valid),
      .an_rsp_trk        (an_rsp_trk),
      .an_rsp_op         (an_rsp_op),
      .an_rsp_wmask      (an_rsp_wmask),
      .an_dat_valid      (an_dat_valid),
      .an_dat_trk        (an_dat_trk),
      .an_dat_keeps      (an_dat_keeps),
      .pl_valid          (pl_valid),
      .pl_trk            (pl_trk),
      .pl_chunk          (pl_chunk),
      .pl_be             (pl_be),
      .pl_last           (pl_last),
      .pz_valid          (pz_valid),
      .pz_trk            (pz_trk),
      .pz_gran           (pz_gran),
      .ax_valid          (ax_valid),
      .ax_trk            (ax_trk),
      .ax_words          (ax_words),
      .lb_nw_valid       (lb_nw_valid),
      .lb_nw_gnt         (lb_nw_gnt),
      .lb_nw_trk         (lb_nw_trk),
      .lb_nw_chunk       (lb_nw_chunk),
      .lb_nw_be          (lb_nw_be),
      .lb_nw_amo         (lb_nw_amo),
      .lb_nw_data        (lb_nw_data),
      .lb_nw_poison      (lb_nw_poison),
      .tk_vpz_valid      (tk_vpz_valid),
      .tk_vpz_gnt        (tk_vpz_gnt),
      .tk_vpz_id         (tk_vpz_id),
      .tk_vpz_words      (tk_vpz_words),
      .ms_vbw_valid      (ms_vbw_valid),
      .ms_vbw_id         (ms_vbw_id),
      .ms_vbw_wmask      (ms_vbw_wmask),
      .ms_vbw_res        (ms_vbw_res),
      .ms_vbw_dat        (ms_vbw_dat),
      .ms_vbw_zero       (ms_vbw_zero),
      .ms_vbw_poison     (ms_vbw_poison),
      .ev_fwd            (ev_fwd),
      .ev_rvk            (ev_rvk),
      .log_proto_valid   (log_proto_valid),
      .log_proto_client  (log_proto_client),
      .log_proto_trk     (log_proto_trk)
  );

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------
  shn_llc_lbuf #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .LINE_BYTES  (LINE_BYTES)
  ) u_lbuf (
      .clk         (clk),
      .rst_n       (rst_n),
      .lb_dpw_valid(lb_dpw_valid),
      .lb_dpw_trk  (lb_dpw_trk),
      .lb_dpw_be   (lb_dpw_be),
      .lb_dpw_data (lb_dpw_data),
      .lb_bw_valid (lb_bw_valid),
      .lb_bw_gnt   (lb_bw_gnt),
      .lb_bw_trk   (lb_bw_trk),
      .lb_bw_chunk (lb_bw_chunk),
      .lb_bw_be    (lb_bw_be),
      .lb_bw_data  (lb_bw_data),
      .lb_nw_valid (lb_nw_valid),
      .lb_nw_gnt   (lb_nw_gnt),
      .lb_nw_trk   (lb_nw_trk),
      .lb_nw_chunk (lb_nw_chunk),
      .lb_nw_be    (lb_nw_be),
      .lb_nw_amo   (lb_nw_amo),
      .lb_nw_data  (lb_nw_data),
      .lb_nw_poison(lb_nw_poison),
      .lb_ra_valid (lb_ra_valid),
      .lb_ra_trk   (lb_ra_trk),
      .lb_rb_valid (lb_rb_valid),
      .lb_rb_gnt   (lb_rb_gnt),
      .lb_rb_trk   (lb_rb_trk),
      .lb_rdata    (lb_rdata),
      .lb_amo_rdata(lb_amo_rdata),
      .lb_amo_rpois(lb_amo_rpois)
  );

  // ---------------------------------------------------------------------------
  // Response builder
  // ---------------------------------------------------------------------------
  shn_llc_resp #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_resp (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id      (slice_id),
      .dp_res_valid  (dp_res_valid),
      .dp_res_trk    (dp_res_trk),
      .dp_res_kind   (dp_res_kind),
      .dp_res_data   (dp_res_data),
      .dp_res_poison (dp_res_poison),
      .tk_res_op     (tk_res_op),
      .tk_res_src    (tk_res_src),
      .tk_res_txn    (tk_res_txn),
      .tk_res_wmask  (tk_res_wmask),
      .tk_res_fwd    (tk_res_fwd),
      .tk_res_be     (tk_res_be),
      .tp_resv_iss   (tp_resv_iss),
      .tp_resv_drop  (tp_resv_drop),
      .rs_dat_room   (rs_dat_room),
      .lb_dpw_valid  (lb_dpw_valid),
      .lb_dpw_trk    (lb_dpw_trk),
      .lb_dpw_be     (lb_dpw_be),
      .lb_dpw_data   (lb_dpw_data),
      .tk_drsp_valid (tk_drsp_valid),
      .tk_drsp_ready (tk_drsp_ready),
      .tk_drsp_trk   (tk_drsp_trk),
      .tk_drsp_op    (tk_drsp_op),
      .tk_drsp_src   (tk_drsp_src),
      .tk_drsp_txn   (tk_drsp_txn),
      .tk_drsp_wmask (tk_drsp_wmask),
      .tk_drsp_poison(tk_drsp_poison),
      .lb_rb_valid   (lb_rb_valid),
      .lb_rb_gnt     (lb_rb_gnt),
      .lb_rb_trk     (lb_rb_trk),
      .lb_rdata      (lb_rdata),
      .ms_beat_valid (ms_beat_valid),
      .ms_beat_ready (ms_beat_ready),
      .ms_beat_trk   (ms_beat_trk),
      .ms_beat_chunk (ms_beat_chunk),
      .ms_beat_data  (ms_beat_data),
      .ms_beat_poison(ms_beat_poison),
      .ms_beat_err   (ms_beat_err),
      .ms_beat_last  (ms_beat_last),
      .tk_beat_op    (tk_beat_op),
      .tk_beat_src   (tk_beat_src),
      .tk_beat_txn   (tk_beat_txn),
      .tk_beat_wmask (tk_beat_wmask),
      .tk_beat_be    (tk_beat_be),
      .tk_beat_ferr  (tk_beat_ferr),
      .lb_bw_valid   (lb_bw_valid),
      .lb_bw_gnt     (lb_bw_gnt),
      .lb_bw_trk     (lb_bw_trk),
      .lb_bw_chunk   (lb_bw_chunk),
      .lb_bw_be      (lb_bw_be),
      .lb_bw_data    (lb_bw_data),
      .bt_valid      (bt_valid),
      .bt_trk        (bt_trk),
      .bt_chunk      (bt_chunk),
      .bt_poison     (bt_poison),
      .bt_err        (bt_err),
      .bt_last       (bt_last),
      .bt_last_sure  (bt_last_sure),
      .tk_rsp_valid  (tk_rsp_valid),
      .tk_rsp_ready  (tk_rsp_ready),
      .tk_rsp_op     (tk_rsp_op),
      .tk_rsp_err    (tk_rsp_err),
      .tk_rsp_trk    (tk_rsp_trk),
      .tk_rsp_src    (tk_rsp_src),
      .tk_rsp_txn    (tk_rsp_txn),
      .tk_rsp_wmask  (tk_rsp_wmask),
      .np_rspo_valid (np_rspo_valid),
      .np_rspo_ready (np_rspo_ready),
      .np_rspo_flit  (np_rspo_flit),
      .np_dato_valid (np_dato_valid),
      .np_dato_ready (np_dato_ready),
      .np_dato_flit  (np_dato_flit)
  );

  // ---------------------------------------------------------------------------
  // Data array and merge unit
  // ---------------------------------------------------------------------------
  shn_llc_data #(
      .NUM_SETS   (NUM_SETS),
      .NUM_WAYS   (NUM_WAYS),
      .LINE_BYTES (LINE_BYTES),
      .NUM_CLIENTS(NUM_CLIENTS),
      .DP_TAG_W   (DP_TAG_W)
  ) u_data (
      .clk               (clk),
      .rst_n             (rst_n),
      .dp_cmd_valid      (dp_cmd_valid),
      .dp_cmd_op         (dp_cmd_op),
      .dp_cmd_set        (dp_cmd_set),
      .dp_cmd_way        (dp_cmd_way),
      .dp_cmd_wmask      (dp_cmd_wmask),
      .dp_cmd_be         (dp_cmd_be),
      .dp_cmd_wdata      (dp_cmd_wdata),
      .dp_cmd_own_mask   (dp_cmd_own_mask),
      .dp_cmd_owner      (dp_cmd_owner),
      .dp_cmd_own_check  (dp_cmd_own_check),
      .dp_cmd_amo_op     (dp_cmd_amo_op),
      .dp_cmd_amo_size   (dp_cmd_amo_size),
      .dp_cmd_wpoison    (dp_cmd_wpoison),
      .dp_cmd_tag        (dp_cmd_tag),
      .dp_room           (dp_room),
      .dp_res_valid      (dp_res_valid),
      .dp_res_tag        (dp_res_tag),
      .dp_res_data       (dp_res_data),
      .dp_res_poison     (dp_res_poison),
      .dp_res_vote       (dp_res_vote),
      .dp_res_own_match  (dp_res_own_match),
      .dp_res_ce         (dp_res_ce),
      .dp_res_ue         (dp_res_ue),
      .dp_res_err_granule(dp_res_err_granule),
      .dp_res_syndrome   (dp_res_syndrome)
  );

  // ---------------------------------------------------------------------------
  // Miss and victim unit
  // ---------------------------------------------------------------------------
  shn_llc_miss #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_BYTES  (LINE_BYTES),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_SETS    (NUM_SETS)
  ) u_miss (
      .clk              (clk),
      .rst_n            (rst_n),
      .ms_fill_valid    (ms_fill_valid),
      .ms_fill_trk      (ms_fill_trk),
      .ms_fill_laddr    (ms_fill_laddr),
      .ms_beat_valid    (ms_beat_valid),
      .ms_beat_ready    (ms_beat_ready),
      .ms_beat_trk      (ms_beat_trk),
      .ms_beat_chunk    (ms_beat_chunk),
      .ms_beat_data     (ms_beat_data),
      .ms_beat_poison   (ms_beat_poison),
      .ms_beat_err      (ms_beat_err),
      .ms_beat_last     (ms_beat_last),
      .ms_vb_free       (ms_vb_free),
      .ms_vb_free_id    (ms_vb_free_id),
      .ms_vb_alloc      (ms_vb_alloc),
      .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
      .ms_vb_alloc_entry(ms_vb_alloc_entry),
      .ms_vbw_valid     (ms_vbw_valid),
      .ms_vbw_id        (ms_vbw_id),
      .ms_vbw_wmask     (ms_vbw_wmask),
      .ms_vbw_data      (ms_vbw_data),
      .ms_vbw_poison    (ms_vbw_poison),
      .ms_vb_done_valid (ms_vb_done_valid),
      .ms_vb_done_id    (ms_vb_done_id),
      .ms_vb_done_write (ms_vb_done_write),
      .ms_wpt_laddr     (ms_wpt_laddr),
      .ms_wpt_hit       (ms_wpt_hit),
      .ms_wpt_free      (ms_wpt_free),
      .ms_wpt_done_valid(ms_wpt_done_valid),
      .ms_wpt_done_entry(ms_wpt_done_entry),
      .ms_wpt_done_err  (ms_wpt_done_err),
      .ms_rerr_valid    (ms_rerr_valid),
      .ms_rerr_laddr    (ms_rerr_laddr),
      .ms_rerr_resp     (ms_rerr_resp),
      .ms_werr_valid    (ms_werr_valid),
      .ms_werr_laddr    (ms_werr_laddr),
      .ms_werr_resp     (ms_werr_resp),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_wuser        (axi_wuser),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_ruser        (axi_ruser)
  );

  // ---------------------------------------------------------------------------
  // Victim buffer write data
  // ---------------------------------------------------------------------------
  genvar vbw_word;
  generate
    for (vbw_word = 0; vbw_word < WORDS; vbw_word = vbw_word + 1) begin : g_vbw_keep
      assign ms_vbw_keep[vbw_word*32+:32] = {32{!ms_vbw_zero[vbw_word]}};
    end
  endgenerate

  assign ms_vbw_data = ms_vbw_keep &
                       (ms_vbw_res ? dp_res_data : ms_vbw_dat ? {CHUNKS{lb_nw_data}} : {LINE_W{1'b0}});

  // ---------------------------------------------------------------------------
  // AXI error log
  // ---------------------------------------------------------------------------
  // A read and a write error in the same cycle log only the read.
  assign log_axi_valid = ms_rerr_valid || ms_werr_valid;
  assign log_axi_write = !ms_rerr_valid;
  assign log_axi_resp = ms_rerr_valid ? ms_rerr_resp : ms_werr_resp;
  assign log_axi_laddr = ms_rerr_valid ? ms_rerr_laddr : ms_werr_laddr;

endmodule
