// ============================================================================
// shn_llc_trk.v : transaction tracker entries, issue and completion
// ============================================================================

module shn_llc_trk #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter NUM_VBUFS    = 8
) (
    clk,
    rst_n,
    init_done,
    ig_gen_valid,
    ig_gen_ready,
    ig_gen_op,
    ig_gen_wmask,
    ig_gen_laddr,
    ig_gen_src,
    ig_gen_txn,
    ig_gen_amo_op,
    ig_gen_amo_size,
    ig_wb_valid,
    ig_wb_ready,
    ig_wb_wmask,
    ig_wb_laddr,
    ig_wb_src,
    ig_wb_txn,
    dp_room,
    rs_dat_room,
    tp_t1_valid,
    tp_t1_set,
    tk_iss_valid,
    tk_iss_trk,
    tk_iss_pass,
    tk_iss_replay,
    tk_iss_reported,
    tk_iss_op,
    tk_iss_wmask,
    tk_iss_laddr,
    tk_iss_src,
    tk_iss_amo_op,
    tk_iss_amo_size,
    tk_iss_be,
    tk_iss_fwd_words,
    tk_iss_notown,
    tk_iss_keeps,
    tk_iss_sowner,
    tk_iss_wbmiss,
    tk_iss_fill_err,
    tk_iss_fpois,
    tk_iss_way,
    tk_iss_apois,
    tk_iss_mnt,
    tk_iss_minv,
    tk_iss_msw,
    tp_t2_valid,
    tp_t2_trk,
    tp_t2_laddr,
    tp_t2_wmask,
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_wb_line,
    tk_t2_held_ways,
    mn_req_valid,
    mn_req_ready,
    mn_req_inv,
    mn_req_setway,
    mn_req_laddr,
    mn_req_way,
    tk_mnt_done_valid,
    tk_mnt_done_err,
    tp_up_resolve,
    tp_up_laddr,
    ms_vb_alloc_entry,
    ms_wpt_done_valid,
    ms_wpt_done_entry,
    ms_wpt_done_err,
    tk_hold_vec,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_after,
    tp_up_rsp_op,
    tp_up_rsp_err,
    tp_up_dep,
    tp_up_wpt,
    tp_up_retry_vb,
    tp_up_retry_rsc,
    tp_up_hold_words,
    tp_up_park_hold,
    tp_up_w_dp,
    tp_up_w_own,
    tp_up_w_inv,
    tp_up_w_fill,
    tp_up_w_vdp,
    tp_up_way_valid,
    tp_up_way,
    tp_up_fwd_words,
    tp_up_vic_act,
    tp_up_vic_laddr,
    tp_up_vic_owned,
    tp_up_vb_valid,
    tp_up_vb_id,
    tp_up_vb_write,
    tp_up_report,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_poison,
    dp_res_own_match,
    dp_res_ce,
    dp_res_ue,
    dp_res_err_granule,
    dp_res_syndrome,
    oe_sent_valid,
    oe_sent_trk,
    oe_done_valid,
    oe_done_trk,
    oe_done_err,
    oe_done_sown_valid,
    oe_done_sown,
    oe_left_valid,
    oe_left_trk,
    oe_left_words,
    sd_sent_valid,
    sd_sent_trk,
    sd_done_valid,
    sd_done_trk,
    an_rsp_valid,
    an_rsp_trk,
    an_rsp_op,
    an_rsp_wmask,
    an_dat_valid,
    an_dat_trk,
    an_dat_keeps,
    pl_valid,
    pl_trk,
    pl_chunk,
    pl_be,
    pl_last,
    pz_valid,
    pz_trk,
    pz_gran,
    ax_valid,
    ax_trk,
    ax_words,
    bt_valid,
    bt_trk,
    bt_chunk,
    bt_poison,
    bt_err,
    bt_last,
    bt_last_sure,
    ms_wpt_free,
    ms_vb_free,
    ms_wlast_valid,
    oe_room,
    sd_room,
    tk_oe_room,
    tk_sd_room,
    tk_vb_room,
    ms_vb_done_valid,
    ms_vb_done_id,
    ms_vb_done_write,
    tk_vpz_valid,
    tk_vpz_gnt,
    tk_vpz_id,
    tk_vpz_words,
    tk_rsp_valid,
    tk_rsp_ready,
    tk_rsp_op,
    tk_rsp_err,
    tk_rsp_trk,
    tk_rsp_src,
    tk_rsp_txn,
    tk_rsp_wmask,
    tk_drsp_valid,
    tk_drsp_ready,
    tk_drsp_trk,
    tk_drsp_op,
    tk_drsp_src,
    tk_drsp_txn,
    tk_drsp_wmask,
    tk_drsp_poison,
    tk_txn_all,
    tk_res_op,
    tk_res_src,
    tk_res_txn,
    tk_res_laddr,
    tk_res_wmask,
    tk_res_fwd,
    tk_res_be,
    tk_res_vic_laddr,
    tk_res_vic_owned,
    tk_res_vb_id,
    oe_ri_trk,
    tk_ri_op,
    tk_ri_vmode,
    tk_ri_ans_ok,
    tk_ri_fmode,
    tk_ri_vb_id,
    oe_di_trk,
    tk_di_op,
    tk_di_be,
    tk_di_vmode,
    tk_di_ans_ok,
    tk_di_pl_ok,
    tk_di_fmode,
    tk_di_vb_id,
    ms_beat_trk,
    tk_beat_op,
    tk_beat_src,
    tk_beat_txn,
    tk_beat_wmask,
    tk_beat_be,
    tk_beat_ferr,
    log_ce_valid,
    log_ue_valid,
    log_ecc_laddr,
    log_ecc_granule,
    log_ecc_syndrome
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam GRAN_IDX_W = $clog2(GRANULES);
  localparam WPT_W = $clog2(NUM_VBUFS + NUM_TRACKERS);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire init_done;

  input wire ig_gen_valid;
  output wire ig_gen_ready;
  input wire [2:0] ig_gen_op;
  input wire [WORDS-1:0] ig_gen_wmask;
  input wire [LADDR_W-1:0] ig_gen_laddr;
  input wire [CLIENT_W-1:0] ig_gen_src;
  input wire [7:0] ig_gen_txn;
  input wire [2:0] ig_gen_amo_op;
  input wire ig_gen_amo_size;
  input wire ig_wb_valid;
  output wire ig_wb_ready;
  input wire [WORDS-1:0] ig_wb_wmask;
  input wire [LADDR_W-1:0] ig_wb_laddr;
  input wire [CLIENT_W-1:0] ig_wb_src;
  input wire [7:0] ig_wb_txn;

  input wire dp_room;
  input wire rs_dat_room;
  input wire tp_t1_valid;
  input wire [SET_W-1:0] tp_t1_set;

  output wire tk_iss_valid;
  output wire [TRK_W-1:0] tk_iss_trk;
  output wire [PASS_W-1:0] tk_iss_pass;
  output wire tk_iss_replay;
  output wire tk_iss_reported;
  output wire [2:0] tk_iss_op;
  output wire [WORDS-1:0] tk_iss_wmask;
  output wire [LADDR_W-1:0] tk_iss_laddr;
  output wire [CLIENT_W-1:0] tk_iss_src;
  output wire [2:0] tk_iss_amo_op;
  output wire tk_iss_amo_size;
  output wire [LINE_BYTES-1:0] tk_iss_be;
  output wire [WORDS-1:0] tk_iss_fwd_words;
  output wire [WORDS-1:0] tk_iss_notown;
  output wire tk_iss_keeps;
  output wire [CLIENT_W-1:0] tk_iss_sowner;
  output wire [WORDS-1:0] tk_iss_wbmiss;
  output wire tk_iss_fill_err;
  output wire [GRANULES-1:0] tk_iss_fpois;
  output wire [WAY_W-1:0] tk_iss_way;
  output wire [GRANULES-1:0] tk_iss_apois;
  output wire tk_iss_mnt;
  output wire tk_iss_minv;
  output wire tk_iss_msw;

  input wire tp_t2_valid;
  input wire [TRK_W-1:0] tp_t2_trk;
  input wire [LADDR_W-1:0] tp_t2_laddr;
  input wire [WORDS-1:0] tp_t2_wmask;
  output wire [NT-1:0] tk_t2_dep;
  output wire [NT-1:0] tk_t2_dep_line;
  output wire tk_t2_wb_line;
  output wire [NT-1:0] tk_hold_vec;
  output wire [NUM_WAYS-1:0] tk_t2_held_ways;

  input wire mn_req_valid;
  output wire mn_req_ready;
  input wire mn_req_inv;
  input wire mn_req_setway;
  input wire [LADDR_W-1:0] mn_req_laddr;
  input wire [WAY_W-1:0] mn_req_way;
  output wire tk_mnt_done_valid;
  output wire tk_mnt_done_err;
  input wire tp_up_resolve;
  input wire [LADDR_W-1:0] tp_up_laddr;
  input wire [WPT_W-1:0] ms_vb_alloc_entry;
  input wire ms_wpt_done_valid;
  input wire [WPT_W-1:0] ms_wpt_done_entry;
  input wire ms_wpt_done_err;

  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire [AF_W-1:0] tp_up_after;
  input wire [3:0] tp_up_rsp_op;
  input wire [3:0] tp_up_rsp_err;
  input wire [NT-1:0] tp_up_dep;
  input wire tp_up_wpt;
  input wire tp_up_retry_vb;
  input wire [RR_W-1:0] tp_up_retry_rsc;
  input wire [WORDS-1:0] tp_up_hold_words;
  input wire tp_up_park_hold;
  input wire tp_up_w_dp;
  input wire tp_up_w_own;
  input wire tp_up_w_inv;
  input wire tp_up_w_fill;
  input wire tp_up_w_vdp;
  input wire tp_up_way_valid;
  input wire [WAY_W-1:0] tp_up_way;
  input wire [WORDS-1:0] tp_up_fwd_words;
  input wire tp_up_vic_act;
  input wire [LADDR_W-1:0] tp_up_vic_laddr;
  input wire [WORDS-1:0] tp_up_vic_owned;
  input wire tp_up_vb_valid;
  input wire [VB_W-1:0] tp_up_vb_id;
  input wire tp_up_vb_write;
  input wire tp_up_report;

  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [GRANULES-1:0] dp_res_poison;
  input wire [WORDS-1:0] dp_res_own_match;
  input wire dp_res_ce;
  input wire dp_res_ue;
  input wire [GRAN_IDX_W-1:0] dp_res_err_granule;
  input wire [7:0] dp_res_syndrome;

  input wire oe_sent_valid;
  input wire [TRK_W-1:0] oe_sent_trk;
  input wire oe_done_valid;
  input wire [TRK_W-1:0] oe_done_trk;
  input wire oe_done_err;
  input wire oe_done_sown_valid;
  input wire [CLIENT_W-1:0] oe_done_sown;
  input wire oe_left_valid;
  input wire [TRK_W-1:0] oe_left_trk;
  input wire [WORDS-1:0] oe_left_words;
  input wire sd_sent_valid;
  input wire [TRK_W-1:0] sd_sent_trk;
  input wire sd_done_valid;
  input wire [TRK_W-1:0] sd_done_trk;

  input wire an_rsp_valid;
  input wire [TRK_W-1:0] an_rsp_trk;
  input wire [3:0] an_rsp_op;
  input wire [WORDS-1:0] an_rsp_wmask;
  input wire an_dat_valid;
  input wire [TRK_W-1:0] an_dat_trk;
  input wire an_dat_keeps;
  input wire pl_valid;
  input wire [TRK_W-1:0] pl_trk;
  input wire [CHUNK_IDX_W-1:0] pl_chunk;
  input wire [31:0] pl_be;
  input wire pl_last;
  input wire pz_valid;
  input wire [TRK_W-1:0] pz_trk;
  input wire [GRANULES-1:0] pz_gran;
  input wire ax_valid;
  input wire [TRK_W-1:0] ax_trk;
  input wire [WORDS-1:0] ax_words;
  input wire bt_valid;
  input wire [TRK_W-1:0] bt_trk;
  input wire [CHUNK_IDX_W-1:0] bt_chunk;
  input wire [3:0] bt_poison;
  input wire bt_err;
  input wire bt_last;
  input wire bt_last_sure;

  input wire ms_wpt_free;
  input wire ms_vb_free;
  input wire ms_wlast_valid;
  input wire oe_room;
  input wire sd_room;
  output wire tk_oe_room;
  output wire tk_sd_room;
  output wire tk_vb_room;
  output wire ms_vb_done_valid;
  output wire [VB_W-1:0] ms_vb_done_id;
  output wire ms_vb_done_write;
  output wire tk_vpz_valid;
  input wire tk_vpz_gnt;
  output wire [VB_W-1:0] tk_vpz_id;
  output wire [WORDS-1:0] tk_vpz_words;

  output wire tk_rsp_valid;
  input wire tk_rsp_ready;
  output wire [3:0] tk_rsp_op;
  output wire [3:0] tk_rsp_err;
  output wire [TRK_W-1:0] tk_rsp_trk;
  output wire [CLIENT_W-1:0] tk_rsp_src;
  output wire [7:0] tk_rsp_txn;
  output wire [WORDS-1:0] tk_rsp_wmask;

  output wire tk_drsp_valid;
  input wire tk_drsp_ready;
  output wire [TRK_W-1:0] tk_drsp_trk;
  output wire [2:0] tk_drsp_op;
  output wire [CLIENT_W-1:0] tk_drsp_src;
  output wire [7:0] tk_drsp_txn;
  output wire [WORDS-1:0] tk_drsp_wmask;
  output wire [GRANULES-1:0] tk_drsp_poison;

  output wire [NT*8-1:0] tk_txn_all;

  output wire [2:0] tk_res_op;
  output wire [CLIENT_W-1:0] tk_res_src;
  output wire [7:0] tk_res_txn;
  output wire [LADDR_W-1:0] tk_res_laddr;
  output wire [WORDS-1:0] tk_res_wmask;
  output wire [WORDS-1:0] tk_res_fwd;
  output wire [LINE_BYTES-1:0] tk_res_be;
  output wire [LADDR_W-1:0] tk_res_vic_laddr;
  output wire [WORDS-1:0] tk_res_vic_owned;
  output wire [VB_W-1:0] tk_res_vb_id;

  input wire [TRK_W-1:0] oe_ri_trk;
  output wire [2:0] tk_ri_op;
  output wire tk_ri_vmode;
  output wire tk_ri_ans_ok;
  output wire tk_ri_fmode;
  output wire [VB_W-1:0] tk_ri_vb_id;

  input wire [TRK_W-1:0] oe_di_trk;
  output wire [2:0] tk_di_op;
  output wire [LINE_BYTES-1:0] tk_di_be;
  output wire tk_di_vmode;
  output wire tk_di_ans_ok;
  output wire tk_di_pl_ok;
  output wire tk_di_fmode;
  output wire [VB_W-1:0] tk_di_vb_id;

  input wire [TRK_W-1:0] ms_beat_trk;
  output wire [2:0] tk_beat_op;
  output wire [CLIENT_W-1:0] tk_beat_src;
  output wire [7:0] tk_beat_txn;
  output wire [WORDS-1:0] tk_beat_wmask;
  output wire [LINE_BYTES-1:0] tk_beat_be;
  output wire tk_beat_ferr;

  output wire log_ce_valid;
  output wire log_ue_valid;
  output wire [LADDR_W-1:0] log_ecc_laddr;
  output wire [GRAN_IDX_W-1:0] log_ecc_granule;
  output wire [7:0] log_ecc_syndrome;

  // ---------------------------------------------------------------------------
  // Entry buses
  // ---------------------------------------------------------------------------
  wire [NT-1:0] free_vec;
  wire [NT-1:0] valid_vec;
  wire [NT-1:0] notiss_vec;
  wire [NT-1:0] inst_now;
  wire [NT-1:0] inst_base;
  wire [NT-1:0] inst_fill;
  wire [NT-1:0] opv_vec;
  wire [NT-1:0] replay_ok;
  wire [NT-1:0] order_ok;
  wire [NT-1:0] rsp_req;
  wire [NT-1:0] drsp_req;
  wire [NT-1:0] vpz_req;
  wire [NT-1:0] vdone_req;
  wire [NT-1:0] iss_sel;
  wire [NT-1:0] t2_older;
  wire [NT*NT-1:0] older_all;
  wire [NT-1:0] t2_waits;
  wire [NT-1:0] rsp_take;
  wire [NT-1:0] drsp_take;
  wire [NT-1:0] vdone_gnt;
  wire [NT-1:0] vpz_take;

  wire [NT*TS_W-1:0] st_all;
  wire [NT*3-1:0] amo_op_all;
  wire [NT-1:0] amo_size_all;
  wire [NT-1:0] reported_all;
  wire [NT*WORDS-1:0] hold_all;
  wire [NT-1:0] hpark_all;
  wire [NT-1:0] hvic_all;
  wire [NT-1:0] way_valid_all;
  wire [NT*WAY_W-1:0] way_all;
  wire [NT*4-1:0] rsp_op_all;
  wire [NT*4-1:0] rsp_err_all;
  wire [NT*WORDS-1:0] notown_all;
  wire [NT-1:0] keeps_all;
  wire [NT*CLIENT_W-1:0] sown_all;
  wire [NT*WORDS-1:0] wbmiss_all;
  wire [NT-1:0] fill_err_all;
  wire [NT*GRANULES-1:0] fpois_all;
  wire [NT*GRANULES-1:0] dpois_all;
  wire [NT*GRANULES-1:0] apois_all;
  wire [NT*WORDS-1:0] vmiss_all;
  wire [NT-1:0] vb_write_all;
  wire [NT-1:0] mnt_vec;
  wire [NT-1:0] minv_vec;
  wire [NT-1:0] msw_vec;
  wire [NT-1:0] w_b_vec;
  wire [NT-1:0] mdone_take;

  wire [NT*3-1:0] op_all;
  wire [NT*CLIENT_W-1:0] src_all;
  wire [NT*WORDS-1:0] wmask_all;
  wire [NT*LADDR_W-1:0] laddr_all;
  wire [NT*LINE_BYTES-1:0] be_all;
  wire [NT*WORDS-1:0] fwd_all;
  wire [NT*LADDR_W-1:0] vladdr_all;
  wire [NT*WORDS-1:0] vowned_all;
  wire [NT*VB_W-1:0] vb_id_all;
  wire [NT-1:0] vact_all;
  wire [NT-1:0] ans_ok_all;
  wire [NT-1:0] payld_all;
  wire [NT-1:0] fmode_all;
  wire [NT-1:0] main_done;
  wire [NT-1:0] err_owned_all;
  wire [NT-1:0] room_wait;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------
  // The last free entry is kept for ReqWB, so a general request needs two.

  wire [NT-1:0] free_low = free_vec & (~free_vec + 1'b1);
  wire any_free = (free_vec != {NT{1'b0}});
  wire two_free = ((free_vec & ~free_low) != {NT{1'b0}});

  // An entry freed by the issue of a ReqV install pass counts as free in the
  // same cycle, which keeps a miss stream from losing a cycle per line.
  wire frees_now = ((iss_sel & inst_now & opv_vec) != {NT{1'b0}});

  // A maintenance operation is allocated ahead of a general request, under
  // the same two-free rule.
  wire gen_room = init_done && (two_free || (any_free && frees_now)) && !ig_wb_valid;

  assign ig_wb_ready  = init_done && any_free;
  assign mn_req_ready = gen_room;
  assign ig_gen_ready = gen_room && !mn_req_valid;

  wire alloc_wb = ig_wb_valid && ig_wb_ready;
  wire alloc_mnt = mn_req_valid && mn_req_ready;
  wire alloc_gen = ig_gen_valid && ig_gen_ready;
  wire alloc = alloc_wb || alloc_mnt || alloc_gen;

  reg [TRK_W-1:0] alloc_idx;
  integer f;
  always @(*) begin
    alloc_idx = {TRK_W{1'b0}};
    for (f = NT - 1; f >= 0; f = f - 1) begin
      if (free_vec[f]) begin
        alloc_idx = f[TRK_W-1:0];
      end
    end
  end

  reg [2:0] a_op;
  reg [WORDS-1:0] a_wmask;
  reg [LADDR_W-1:0] a_laddr;
  reg [CLIENT_W-1:0] a_src;
  reg [7:0] a_txn;

  always @(*) begin
    if (alloc_wb) begin
      a_op    = REQ_WB;
      a_wmask = ig_wb_wmask;
      a_laddr = ig_wb_laddr;
      a_src   = ig_wb_src;
      a_txn   = ig_wb_txn;
    end else if (alloc_mnt) begin
      a_op    = OP_MAINT;
      a_wmask = {WORDS{1'b1}};
      a_laddr = mn_req_laddr;
      a_src   = {CLIENT_W{1'b0}};
      a_txn   = 8'd0;
    end else begin
      a_op    = ig_gen_op;
      a_wmask = ig_gen_wmask;
      a_laddr = ig_gen_laddr;
      a_src   = ig_gen_src;
      a_txn   = ig_gen_txn;
    end
  end
  wire a_payload = (a_op == REQ_WT) || (a_op == REQ_WTDATA) || (a_op == REQ_WB);

  // same-client order, waits only for the older request's first issue
  reg [NT-1:0] a_cwait;
  integer j;
  always @(*) begin
    for (j = 0; j < NT; j = j + 1) begin
      a_cwait[j] = notiss_vec[j] && !iss_sel[j] && !mnt_vec[j] && !alloc_mnt &&
                   (src_all[j*CLIENT_W+:CLIENT_W] == a_src) &&
                   (laddr_all[j*LADDR_W+:LADDR_W] == a_laddr) &&
                   ((wmask_all[j*WORDS+:WORDS] & a_wmask) != {WORDS{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  shn_llc_trk_ent #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS)
  ) u_ent (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .alloc_payload   (a_payload),
      .alloc_op        (a_op),
      .alloc_wmask     (a_wmask),
      .alloc_laddr     (a_laddr),
      .alloc_src       (a_src),
      .alloc_txn       (a_txn),
      .alloc_amo_op    (alloc_wb ? 3'd0 : ig_gen_amo_op),
      .alloc_amo_size  (alloc_wb ? 1'b0 : ig_gen_amo_size),
      .alloc_cwait     (a_cwait),
      .alloc_mnt       (alloc_mnt),
      .alloc_way       (mn_req_way),
      .iss_sel         (iss_sel),
      .rsp_take        (rsp_take),
      .drsp_take       (drsp_take),
      .vdone_gnt       (vdone_gnt),
      .mnt_vec         (mnt_vec),
      .w_b_vec         (w_b_vec),
      .mdone_take      (mdone_take),
      .room_wait       (room_wait),
      .vmiss_all       (vmiss_all),
      .tp_up_valid     (tp_up_valid),
      .tp_up_trk       (tp_up_trk),
      .tp_up_next      (tp_up_next),
      .tp_up_after     (tp_up_after),
      .tp_up_rsp_op    (tp_up_rsp_op),
      .tp_up_rsp_err   (tp_up_rsp_err),
      .tp_up_dep       (tp_up_dep),
      .tp_up_wpt       (tp_up_wpt),
      .tp_up_retry_way (tp_up_retry_rsc[0]),
      .tp_up_hold_words(tp_up_hold_words),
      .tp_up_park_hold (tp_up_park_hold),
      .tp_up_w_dp      (tp_up_w_dp),
      .tp_up_w_own     (tp_up_w_own),
      .tp_up_w_inv     (tp_up_w_inv),
      .tp_up_w_fill    (tp_up_w_fill),
      .tp_up_w_vdp     (tp_up_w_vdp),
      .tp_up_way_valid (tp_up_way_valid),
      .tp_up_way       (tp_up_way),
      .tp_up_vic_act   (tp_up_vic_act),
      .tp_up_vic_laddr (tp_up_vic_laddr),
      .tp_up_vb_valid  (tp_up_vb_valid),
      .tp_up_vb_id     (tp_up_vb_id),
      .tp_up_vb_write  (tp_up_vb_write),
      .tp_up_report    (tp_up_report),
      .tp_up_resolve   (tp_up_resolve),
      .tp_up_laddr     (tp_up_laddr),
      .dp_res_valid    (dp_res_valid),
      .dp_res_trk      (dp_res_trk),
      .dp_res_kind     (dp_res_kind),
      .dp_res_own_match(dp_res_own_match),
      .oe_sent_valid   (oe_sent_valid),
      .oe_sent_trk     (oe_sent_trk),
      .oe_done_valid   (oe_done_valid),
      .oe_done_trk     (oe_done_trk),
      .oe_done_err     (oe_done_err),
      .sd_sent_valid   (sd_sent_valid),
      .sd_sent_trk     (sd_sent_trk),
      .sd_done_valid   (sd_done_valid),
      .sd_done_trk     (sd_done_trk),
      .an_rsp_valid    (an_rsp_valid),
      .an_rsp_trk      (an_rsp_trk),
      .an_rsp_op       (an_rsp_op),
      .an_dat_valid    (an_dat_valid),
      .an_dat_trk      (an_dat_trk),
      .pl_valid        (pl_valid),
      .pl_trk          (pl_trk),
      .pl_last         (pl_last),
      .bt_valid        (bt_valid),
      .bt_trk          (bt_trk),
      .bt_last         (bt_last),
      .bt_last_sure    (bt_last_sure),
      .ms_wpt_free     (ms_wpt_free),
      .free_vec        (free_vec),
      .valid_vec       (valid_vec),
      .hold_vec        (tk_hold_vec),
      .notiss_vec      (notiss_vec),
      .inst_now        (inst_now),
      .inst_base       (inst_base),
      .inst_fill       (inst_fill),
      .opv_vec         (opv_vec),
      .replay_ok       (replay_ok),
      .order_ok        (order_ok),
      .look_idx        (tp_t2_trk),
      .look_waits      (t2_waits),
      .rsp_req         (rsp_req),
      .drsp_req        (drsp_req),
      .vpz_req         (vpz_req),
      .vdone_req       (vdone_req),
      .main_done       (main_done),
      .st_all          (st_all),
      .op_all          (op_all),
      .wmask_all       (wmask_all),
      .laddr_all       (laddr_all),
      .src_all         (src_all),
      .txn_all         (tk_txn_all),
      .amo_op_all      (amo_op_all),
      .amo_size_all    (amo_size_all),
      .reported_all    (reported_all),
      .hold_all        (hold_all),
      .hpark_all       (hpark_all),
      .hvic_all        (hvic_all),
      .way_valid_all   (way_valid_all),
      .way_all         (way_all),
      .rsp_op_all      (rsp_op_all),
      .rsp_err_all     (rsp_err_all),
      .wbmiss_all      (wbmiss_all),
      .err_owned_all   (err_owned_all),
      .vact_all        (vact_all),
      .vladdr_all      (vladdr_all),
      .vb_id_all       (vb_id_all),
      .vb_write_all    (vb_write_all),
      .ans_ok_all      (ans_ok_all),
      .payld_all       (payld_all)
  );

  // ---------------------------------------------------------------------------
  // Entry words and poison
  // ---------------------------------------------------------------------------
  shn_llc_trk_word #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_word (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc             (alloc),
      .alloc_idx         (alloc_idx),
      .vpz_take          (vpz_take),
      .op_all            (op_all),
      .wmask_all         (wmask_all),
      .vact_all          (vact_all),
      .err_owned_all     (err_owned_all),
      .mnt_vec           (mnt_vec),
      .main_done         (main_done),
      .tp_up_valid       (tp_up_valid),
      .tp_up_trk         (tp_up_trk),
      .tp_up_next        (tp_up_next),
      .tp_up_fwd_words   (tp_up_fwd_words),
      .tp_up_vic_act     (tp_up_vic_act),
      .tp_up_vic_owned   (tp_up_vic_owned),
      .dp_res_valid      (dp_res_valid),
      .dp_res_trk        (dp_res_trk),
      .dp_res_kind       (dp_res_kind),
      .dp_res_poison     (dp_res_poison),
      .oe_done_valid     (oe_done_valid),
      .oe_done_trk       (oe_done_trk),
      .oe_done_sown_valid(oe_done_sown_valid),
      .oe_done_sown      (oe_done_sown),
      .oe_left_valid     (oe_left_valid),
      .oe_left_trk       (oe_left_trk),
      .oe_left_words     (oe_left_words),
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
      .be_all            (be_all),
      .fwd_all           (fwd_all),
      .notown_all        (notown_all),
      .keeps_all         (keeps_all),
      .sown_all          (sown_all),
      .fill_err_all      (fill_err_all),
      .fpois_all         (fpois_all),
      .dpois_all         (dpois_all),
      .apois_all         (apois_all),
      .vowned_all        (vowned_all),
      .vmiss_all         (vmiss_all),
      .fmode_all         (fmode_all)
  );

  // ---------------------------------------------------------------------------
  // Room waiters
  // ---------------------------------------------------------------------------
  shn_llc_trk_room #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_room (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc          (alloc),
      .alloc_idx      (alloc_idx),
      .tp_up_valid    (tp_up_valid),
      .tp_up_trk      (tp_up_trk),
      .tp_up_next     (tp_up_next),
      .tp_up_retry_vb (tp_up_retry_vb),
      .tp_up_retry_own(tp_up_retry_rsc[1]),
      .tp_up_retry_inv(tp_up_retry_rsc[2]),
      .ms_vb_free     (ms_vb_free),
      .ms_vb_freed    (ms_wlast_valid || (ms_vb_done_valid && !ms_vb_done_write)),
      .oe_room        (oe_room),
      .oe_done_valid  (oe_done_valid),
      .sd_room        (sd_room),
      .sd_done_valid  (sd_done_valid),
      .older_all      (older_all),
      .st_all         (st_all),
      .replay_ok      (replay_ok),
      .room_wait      (room_wait),
      .room_open      ({tk_vb_room, tk_sd_room, tk_oe_room})
  );

  // ---------------------------------------------------------------------------
  // Issue selection
  // ---------------------------------------------------------------------------
  shn_llc_trk_iss #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_iss (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (init_done && dp_room),
      .rs_dat_room     (rs_dat_room),
      .tp_t1_valid     (tp_t1_valid),
      .tp_t1_set       (tp_t1_set),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .valid_vec       (valid_vec),
      .inst_base       (inst_base),
      .inst_fill       (inst_fill),
      .fill_last       (bt_last_sure),
      .replay_ok       (replay_ok),
      .order_ok        (order_ok),
      .mnt_vec         (mnt_vec),
      .minv_vec        (minv_vec),
      .msw_vec         (msw_vec),
      .st_all          (st_all),
      .op_all          (op_all),
      .wmask_all       (wmask_all),
      .laddr_all       (laddr_all),
      .src_all         (src_all),
      .amo_op_all      (amo_op_all),
      .amo_size_all    (amo_size_all),
      .be_all          (be_all),
      .reported_all    (reported_all),
      .fwd_all         (fwd_all),
      .notown_all      (notown_all),
      .keeps_all       (keeps_all),
      .sown_all        (sown_all),
      .wbmiss_all      (wbmiss_all),
      .fill_err_all    (fill_err_all),
      .fpois_all       (fpois_all),
      .way_all         (way_all),
      .apois_all       (apois_all),
      .look_idx        (tp_t2_trk),
      .look_older      (t2_older),
      .older_all       (older_all),
      .iss_sel         (iss_sel),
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
      .tk_iss_msw      (tk_iss_msw)
  );

  // ---------------------------------------------------------------------------
  // Maintenance line operations
  // ---------------------------------------------------------------------------
  shn_llc_trk_mnt #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS)
  ) u_mnt (
      .clk              (clk),
      .rst_n            (rst_n),
      .alloc            (alloc),
      .alloc_idx        (alloc_idx),
      .alloc_mnt        (alloc_mnt),
      .alloc_inv        (mn_req_inv),
      .alloc_setway     (mn_req_setway),
      .tp_up_valid      (tp_up_valid),
      .tp_up_trk        (tp_up_trk),
      .tp_up_next       (tp_up_next),
      .tp_up_vb_write   (tp_up_vb_write),
      .tp_up_resolve    (tp_up_resolve),
      .ms_vb_alloc_entry(ms_vb_alloc_entry),
      .ms_wpt_done_valid(ms_wpt_done_valid),
      .ms_wpt_done_entry(ms_wpt_done_entry),
      .ms_wpt_done_err  (ms_wpt_done_err),
      .dp_res_valid     (dp_res_valid),
      .dp_res_trk       (dp_res_trk),
      .dp_res_ue        (dp_res_ue),
      .st_all           (st_all),
      .rsp_op_all       (rsp_op_all),
      .mnt_vec          (mnt_vec),
      .minv_vec         (minv_vec),
      .msw_vec          (msw_vec),
      .w_b_vec          (w_b_vec),
      .mdone_take       (mdone_take),
      .tk_mnt_done_valid(tk_mnt_done_valid),
      .tk_mnt_done_err  (tk_mnt_done_err)
  );

  // ---------------------------------------------------------------------------
  // T2 hold lookup
  // ---------------------------------------------------------------------------
  shn_llc_trk_hold #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_hold (
      .tp_t2_valid    (tp_t2_valid),
      .tp_t2_trk      (tp_t2_trk),
      .tp_t2_laddr    (tp_t2_laddr),
      .tp_t2_wmask    (tp_t2_wmask),
      .t2_older       (t2_older),
      .t2_waits       (t2_waits),
      .laddr_all      (laddr_all),
      .op_all         (op_all),
      .hold_all       (hold_all),
      .hpark_all      (hpark_all),
      .hvic_all       (hvic_all),
      .vladdr_all     (vladdr_all),
      .way_valid_all  (way_valid_all),
      .way_all        (way_all),
      .tk_t2_dep      (tk_t2_dep),
      .tk_t2_dep_line (tk_t2_dep_line),
      .tk_t2_wb_line  (tk_t2_wb_line),
      .tk_t2_held_ways(tk_t2_held_ways)
  );

  // ---------------------------------------------------------------------------
  // Response arbitration
  // ---------------------------------------------------------------------------
  shn_llc_trk_rsp #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS)
  ) u_rsp (
      .clk             (clk),
      .rst_n           (rst_n),
      .rsp_req         (rsp_req),
      .drsp_req        (drsp_req),
      .vdone_req       (vdone_req),
      .vpz_req         (vpz_req),
      .st_all          (st_all),
      .op_all          (op_all),
      .wmask_all       (wmask_all),
      .src_all         (src_all),
      .txn_all         (tk_txn_all),
      .rsp_op_all      (rsp_op_all),
      .rsp_err_all     (rsp_err_all),
      .notown_all      (notown_all),
      .fpois_all       (fpois_all),
      .dpois_all       (dpois_all),
      .apois_all       (apois_all),
      .vmiss_all       (vmiss_all),
      .vb_id_all       (vb_id_all),
      .vb_write_all    (vb_write_all),
      .rsp_take        (rsp_take),
      .drsp_take       (drsp_take),
      .vdone_gnt       (vdone_gnt),
      .vpz_take        (vpz_take),
      .tk_rsp_valid    (tk_rsp_valid),
      .tk_rsp_ready    (tk_rsp_ready),
      .tk_rsp_op       (tk_rsp_op),
      .tk_rsp_err      (tk_rsp_err),
      .tk_rsp_trk      (tk_rsp_trk),
      .tk_rsp_src      (tk_rsp_src),
      .tk_rsp_txn      (tk_rsp_txn),
      .tk_rsp_wmask    (tk_rsp_wmask),
      .tk_drsp_valid   (tk_drsp_valid),
      .tk_drsp_ready   (tk_drsp_ready),
      .tk_drsp_trk     (tk_drsp_trk),
      .tk_drsp_op      (tk_drsp_op),
      .tk_drsp_src     (tk_drsp_src),
      .tk_drsp_txn     (tk_drsp_txn),
      .tk_drsp_wmask   (tk_drsp_wmask),
      .tk_drsp_poison  (tk_drsp_poison),
      .tk_vpz_valid    (tk_vpz_valid),
      .tk_vpz_gnt      (tk_vpz_gnt),
      .tk_vpz_id       (tk_vpz_id),
      .tk_vpz_words    (tk_vpz_words),
      .ms_vb_done_valid(ms_vb_done_valid),
      .ms_vb_done_id   (ms_vb_done_id),
      .ms_vb_done_write(ms_vb_done_write)
  );

  // ---------------------------------------------------------------------------
  // Field read ports
  // ---------------------------------------------------------------------------
  // Each port is a combinational select of the entry registers. Its fields
  // are valid in the cycle that the index is driven.

  // data result
  assign tk_res_op        = op_all[dp_res_trk*3+:3];
  assign tk_res_src       = src_all[dp_res_trk*CLIENT_W+:CLIENT_W];
  assign tk_res_txn       = tk_txn_all[dp_res_trk*8+:8];
  assign tk_res_laddr     = laddr_all[dp_res_trk*LADDR_W+:LADDR_W];
  assign tk_res_wmask     = wmask_all[dp_res_trk*WORDS+:WORDS];
  assign tk_res_fwd       = fwd_all[dp_res_trk*WORDS+:WORDS];
  assign tk_res_be        = be_all[dp_res_trk*LINE_BYTES+:LINE_BYTES];
  assign tk_res_vic_laddr = vladdr_all[dp_res_trk*LADDR_W+:LADDR_W];
  assign tk_res_vic_owned = vowned_all[dp_res_trk*WORDS+:WORDS];
  assign tk_res_vb_id     = vb_id_all[dp_res_trk*VB_W+:VB_W];

  // owner engine RSP answer
  assign tk_ri_op         = op_all[oe_ri_trk*3+:3];
  assign tk_ri_vmode      = vact_all[oe_ri_trk];
  assign tk_ri_ans_ok     = ans_ok_all[oe_ri_trk];
  assign tk_ri_fmode      = fmode_all[oe_ri_trk];
  assign tk_ri_vb_id      = vb_id_all[oe_ri_trk*VB_W+:VB_W];

  // owner engine DAT flit
  assign tk_di_op         = op_all[oe_di_trk*3+:3];
  assign tk_di_be         = be_all[oe_di_trk*LINE_BYTES+:LINE_BYTES];
  assign tk_di_vmode      = vact_all[oe_di_trk];
  assign tk_di_ans_ok     = ans_ok_all[oe_di_trk];
  assign tk_di_pl_ok      = payld_all[oe_di_trk];
  assign tk_di_fmode      = fmode_all[oe_di_trk];
  assign tk_di_vb_id      = vb_id_all[oe_di_trk*VB_W+:VB_W];

  // fill beat
  assign tk_beat_op       = op_all[ms_beat_trk*3+:3];
  assign tk_beat_src      = src_all[ms_beat_trk*CLIENT_W+:CLIENT_W];
  assign tk_beat_txn      = tk_txn_all[ms_beat_trk*8+:8];
  assign tk_beat_wmask    = wmask_all[ms_beat_trk*WORDS+:WORDS];
  assign tk_beat_be       = be_all[ms_beat_trk*LINE_BYTES+:LINE_BYTES];
  assign tk_beat_ferr     = fill_err_all[ms_beat_trk];

  // ---------------------------------------------------------------------------
  // ECC error log
  // ---------------------------------------------------------------------------
  assign log_ce_valid     = dp_res_valid && dp_res_ce;
  assign log_ue_valid     = dp_res_valid && dp_res_ue;
  assign log_ecc_laddr    = (dp_res_kind == DK_VIC) ? tk_res_vic_laddr : tk_res_laddr;
  assign log_ecc_granule  = dp_res_err_granule;
  assign log_ecc_syndrome = dp_res_syndrome;

endmodule
