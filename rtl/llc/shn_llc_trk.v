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
    tp_t2_valid,
    tp_t2_trk,
    tp_t2_laddr,
    tp_t2_wmask,
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_held_ways,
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
    ms_wpt_free,
    ms_vb_free,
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
    tk_op_all,
    tk_src_all,
    tk_txn_all,
    tk_wmask_all,
    tk_laddr_all,
    tk_be_all,
    tk_fwd_all,
    tk_vic_laddr_all,
    tk_vic_owned_all,
    tk_vb_id_all,
    tk_vmode_all,
    tk_ans_ok_all,
    tk_pl_ok_all,
    tk_fmode_all,
    tk_ferr_all,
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
  localparam CNT_W = 7;
  localparam GRAN_IDX_W = $clog2(GRANULES);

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
  output reg [TRK_W-1:0] tk_iss_trk;
  output reg [PASS_W-1:0] tk_iss_pass;
  output reg tk_iss_replay;
  output reg tk_iss_reported;
  output reg [2:0] tk_iss_op;
  output reg [WORDS-1:0] tk_iss_wmask;
  output reg [LADDR_W-1:0] tk_iss_laddr;
  output reg [CLIENT_W-1:0] tk_iss_src;
  output reg [2:0] tk_iss_amo_op;
  output reg tk_iss_amo_size;
  output reg [LINE_BYTES-1:0] tk_iss_be;
  output reg [WORDS-1:0] tk_iss_fwd_words;
  output reg [WORDS-1:0] tk_iss_notown;
  output reg tk_iss_keeps;
  output reg [CLIENT_W-1:0] tk_iss_sowner;
  output reg [WORDS-1:0] tk_iss_wbmiss;
  output reg tk_iss_fill_err;
  output reg [GRANULES-1:0] tk_iss_fpois;
  output reg [WAY_W-1:0] tk_iss_way;
  output reg [GRANULES-1:0] tk_iss_apois;

  input wire tp_t2_valid;
  input wire [TRK_W-1:0] tp_t2_trk;
  input wire [LADDR_W-1:0] tp_t2_laddr;
  input wire [WORDS-1:0] tp_t2_wmask;
  output reg [NT-1:0] tk_t2_dep;
  output reg [NT-1:0] tk_t2_dep_line;
  output wire [NT-1:0] tk_hold_vec;
  output reg [NUM_WAYS-1:0] tk_t2_held_ways;

  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire [AF_W-1:0] tp_up_after;
  input wire [3:0] tp_up_rsp_op;
  input wire [3:0] tp_up_rsp_err;
  input wire [NT-1:0] tp_up_dep;
  input wire tp_up_wpt;
  input wire tp_up_retry_vb;
  input wire tp_up_retry_rsc;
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

  input wire ms_wpt_free;
  input wire ms_vb_free;
  output wire ms_vb_done_valid;
  output wire [VB_W-1:0] ms_vb_done_id;
  output wire ms_vb_done_write;
  output wire tk_vpz_valid;
  input wire tk_vpz_gnt;
  output wire [VB_W-1:0] tk_vpz_id;
  output wire [WORDS-1:0] tk_vpz_words;

  output wire tk_rsp_valid;
  input wire tk_rsp_ready;
  output reg [3:0] tk_rsp_op;
  output reg [3:0] tk_rsp_err;
  output wire [TRK_W-1:0] tk_rsp_trk;
  output reg [CLIENT_W-1:0] tk_rsp_src;
  output reg [7:0] tk_rsp_txn;
  output reg [WORDS-1:0] tk_rsp_wmask;

  output wire tk_drsp_valid;
  input wire tk_drsp_ready;
  output wire [TRK_W-1:0] tk_drsp_trk;
  output reg [2:0] tk_drsp_op;
  output reg [CLIENT_W-1:0] tk_drsp_src;
  output reg [7:0] tk_drsp_txn;
  output reg [WORDS-1:0] tk_drsp_wmask;
  output reg [GRANULES-1:0] tk_drsp_poison;

  output wire [NT*3-1:0] tk_op_all;
  output wire [NT*CLIENT_W-1:0] tk_src_all;
  output wire [NT*8-1:0] tk_txn_all;
  output wire [NT*WORDS-1:0] tk_wmask_all;
  output wire [NT*LADDR_W-1:0] tk_laddr_all;
  output wire [NT*LINE_BYTES-1:0] tk_be_all;
  output wire [NT*WORDS-1:0] tk_fwd_all;
  output wire [NT*LADDR_W-1:0] tk_vic_laddr_all;
  output wire [NT*WORDS-1:0] tk_vic_owned_all;
  output wire [NT*VB_W-1:0] tk_vb_id_all;
  output wire [NT-1:0] tk_vmode_all;
  output wire [NT-1:0] tk_ans_ok_all;
  output wire [NT-1:0] tk_pl_ok_all;
  output wire [NT-1:0] tk_fmode_all;
  output wire [NT-1:0] tk_ferr_all;

  output wire log_ce_valid;
  output wire log_ue_valid;
  output wire [LADDR_W-1:0] log_ecc_laddr;
  output wire [GRAN_IDX_W-1:0] log_ecc_granule;
  output wire [7:0] log_ecc_syndrome;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  reg [TS_W-1:0] st_q[0:NT-1];
  reg [2:0] op_q[0:NT-1];
  reg [WORDS-1:0] wmask_q[0:NT-1];
  reg [LADDR_W-1:0] laddr_q[0:NT-1];
  reg [CLIENT_W-1:0] src_q[0:NT-1];
  reg [7:0] txn_q[0:NT-1];
  reg [2:0] amo_op_q[0:NT-1];
  reg amo_size_q[0:NT-1];
  reg [LINE_BYTES-1:0] be_q[0:NT-1];
  reg [NT-1:0] cwait_q[0:NT-1];
  reg reported_q[0:NT-1];

  // holds and parking
  reg [WORDS-1:0] hold_q[0:NT-1];
  reg hpark_q[0:NT-1];
  reg hvic_q[0:NT-1];
  reg way_valid_q[0:NT-1];
  reg [WAY_W-1:0] way_q[0:NT-1];
  reg [NT-1:0] dep_q[0:NT-1];
  reg wpt_wait_q[0:NT-1];
  reg retry_vb_q[0:NT-1];
  reg retry_rsc_q[0:NT-1];

  // waiting and answers
  reg [AF_W-1:0] after_q[0:NT-1];
  reg [3:0] rsp_op_q[0:NT-1];
  reg [3:0] rsp_err_q[0:NT-1];
  reg w_dp_q[0:NT-1];
  reg w_own_q[0:NT-1];
  reg w_inv_q[0:NT-1];
  reg w_fill_q[0:NT-1];
  reg w_vdp_q[0:NT-1];
  reg [CNT_W-1:0] cnt_q[0:NT-1];
  reg [WORDS-1:0] fwd_q[0:NT-1];
  reg [WORDS-1:0] notown_q[0:NT-1];
  reg [WORDS-1:0] rx_q[0:NT-1];
  reg keeps_q[0:NT-1];
  reg sown_valid_q[0:NT-1];
  reg [CLIENT_W-1:0] sown_q[0:NT-1];
  reg err_owned_q[0:NT-1];
  reg [WORDS-1:0] wbmiss_q[0:NT-1];
  reg fill_err_q[0:NT-1];
  reg [GRANULES-1:0] fpois_q[0:NT-1];
  reg [GRANULES-1:0] dpois_q[0:NT-1];
  reg [GRANULES-1:0] apois_q[0:NT-1];

  // victim
  reg vact_q[0:NT-1];
  reg [LADDR_W-1:0] vladdr_q[0:NT-1];
  reg [WORDS-1:0] vowned_q[0:NT-1];
  reg vb_valid_q[0:NT-1];
  reg vb_write_q[0:NT-1];
  reg [VB_W-1:0] vb_id_q[0:NT-1];

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [GRANULES-1:0] word_gran;
    input [WORDS-1:0] words;
    integer g;
    begin
      for (g = 0; g < GRANULES; g = g + 1) begin
        word_gran[g] = words[2*g] | words[2*g+1];
      end
    end
  endfunction

  function automatic [2:0] dat_op_of;
    input [2:0] op;
    begin
      case (op)
        REQ_S:      dat_op_of = DAT_RSPS;
        REQ_ODATA:  dat_op_of = DAT_RSPODATA;
        REQ_WTDATA: dat_op_of = DAT_RSPWTDATA;
        default:    dat_op_of = DAT_RSPV;
      endcase
    end
  endfunction

  function automatic needs_dat;
    input [2:0] op;
    begin
      needs_dat = (op == REQ_V) || (op == REQ_S) || (op == REQ_ODATA) || (op == REQ_WTDATA);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Entry status vectors
  // ---------------------------------------------------------------------------
  reg [NT-1:0] free_vec;
  reg [NT-1:0] valid_vec;
  reg [NT-1:0] hold_vec;
  reg [NT-1:0] notiss_vec;
  reg [NT-1:0] cand_pass;
  reg [NT-1:0] cand_replay;
  reg [NT-1:0] cand_new;
  reg [NT-1:0] rsp_req;
  reg [NT-1:0] drsp_req;
  reg [NT-1:0] vdone_req;
  reg [NT-1:0] vpz_req;
  reg [WORDS-1:0] vmiss[0:NT-1];
  reg [NT-1:0] vic_done;
  reg [NT-1:0] main_done;
  wire [NT-1:0] iss_sel;
  wire [NT-1:0] t2_older;
  reg [NT-1:0] inst_now;
  reg [NT-1:0] opv_vec;
  reg [WORDS-1:0] fwd_miss[0:NT-1];
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < NT; i = i + 1) begin
      free_vec[i] = (st_q[i] == TS_FREE);
      valid_vec[i] = (st_q[i] != TS_FREE);
      hold_vec[i] = (hold_q[i] != {WORDS{1'b0}}) || hvic_q[i];
      notiss_vec[i] = (st_q[i] == TS_PULL) || (st_q[i] == TS_PAYLD) || (st_q[i] == TS_NEW);
      rsp_req[i] = (st_q[i] == TS_PULL) || (st_q[i] == TS_RSP);
      drsp_req[i] = (st_q[i] == TS_DRSP);
      vic_done[i] = vact_q[i] && !w_vdp_q[i] && !w_own_q[i] && !w_inv_q[i] &&
                    (cnt_q[i] == {CNT_W{1'b0}});
      vmiss[i] = vowned_q[i] & ~rx_q[i];
      vpz_req[i] = vic_done[i] && vb_valid_q[i] && (vmiss[i] != {WORDS{1'b0}});
      vdone_req[i] = vic_done[i] && vb_valid_q[i] && (vmiss[i] == {WORDS{1'b0}});
      main_done[i] = (st_q[i] == TS_WAIT) && !vact_q[i] && !w_dp_q[i] && !w_own_q[i] &&
                     !w_inv_q[i] && (cnt_q[i] == {CNT_W{1'b0}}) &&
                     (!w_fill_q[i] || (bt_valid && bt_last && (bt_trk == i[TRK_W-1:0])));
      opv_vec[i] = (op_q[i] == REQ_V);
      fwd_miss[i] = vact_q[i] ? {WORDS{1'b0}} : (fwd_q[i] & ~rx_q[i] & ~notown_q[i]);
      inst_now[i] = (st_q[i] == TS_INSTALL) ||
                    (main_done[i] && (after_q[i] == AF_INSTALL) && !err_owned_q[i]);
    end
  end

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

  assign ig_wb_ready  = init_done && any_free;
  assign ig_gen_ready = init_done && (two_free || (any_free && frees_now)) && !ig_wb_valid;

  wire alloc_wb = ig_wb_valid && ig_wb_ready;
  wire alloc_gen = ig_gen_valid && ig_gen_ready;
  wire alloc = alloc_wb || alloc_gen;

  reg [TRK_W-1:0] alloc_idx;
  always @(*) begin
    alloc_idx = {TRK_W{1'b0}};
    for (i = NT - 1; i >= 0; i = i - 1) begin
      if (free_vec[i]) begin
        alloc_idx = i[TRK_W-1:0];
      end
    end
  end

  wire [2:0] a_op = alloc_wb ? REQ_WB : ig_gen_op;
  wire [WORDS-1:0] a_wmask = alloc_wb ? ig_wb_wmask : ig_gen_wmask;
  wire [LADDR_W-1:0] a_laddr = alloc_wb ? ig_wb_laddr : ig_gen_laddr;
  wire [CLIENT_W-1:0] a_src = alloc_wb ? ig_wb_src : ig_gen_src;
  wire [7:0] a_txn = alloc_wb ? ig_wb_txn : ig_gen_txn;
  wire a_payload = (a_op == REQ_WT) || (a_op == REQ_WTDATA) || (a_op == REQ_WB);

  // same-client order, waits only for the older request's first issue
  reg [NT-1:0] a_cwait;
  always @(*) begin
    for (j = 0; j < NT; j = j + 1) begin
      a_cwait[j] = notiss_vec[j] && !iss_sel[j] && (src_q[j] == a_src) &&
                   (laddr_q[j] == a_laddr) && ((wmask_q[j] & a_wmask) != {WORDS{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Issue selection
  // ---------------------------------------------------------------------------
  // A request never follows one of its own set that issued in the previous
  // cycle.

  reg [NT-1:0] set_ok;

  always @(*) begin
    for (i = 0; i < NT; i = i + 1) begin
      set_ok[i] = !tp_t1_valid || (laddr_q[i][SET_W-1:0] != tp_t1_set);
      cand_pass[i] = ((st_q[i] == TS_COMMIT) || inst_now[i]) && set_ok[i];
      cand_replay[i] = (st_q[i] == TS_PARK) && ((dep_q[i] & hold_vec) == {NT{1'b0}}) &&
                       !wpt_wait_q[i] && !retry_vb_q[i] && !retry_rsc_q[i] && set_ok[i] &&
                       (rs_dat_room || !needs_dat(op_q[i]));
      cand_new[i] = (st_q[i] == TS_NEW) && (cwait_q[i] == {NT{1'b0}}) && set_ok[i] &&
                    (rs_dat_room || !needs_dat(op_q[i]));
    end
  end

  shn_llc_trk_age #(
      .NUM_TRACKERS(NUM_TRACKERS)
  ) u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .alloc_idx  (alloc_idx),
      .valid_vec  (valid_vec),
      .enable     (init_done && dp_room),
      .cand_pass  (cand_pass),
      .cand_replay(cand_replay),
      .cand_new   (cand_new),
      .iss_sel    (iss_sel),
      .look_idx   (tp_t2_trk),
      .look_older (t2_older)
  );

  assign tk_iss_valid = (iss_sel != {NT{1'b0}});

  always @(*) begin
    tk_iss_trk = {TRK_W{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      if (iss_sel[i]) begin
        tk_iss_trk = tk_iss_trk | i[TRK_W-1:0];
      end
    end
  end

  always @(*) begin
    if (st_q[tk_iss_trk] == TS_COMMIT) begin
      tk_iss_pass = PASS_COMMIT;
    end else if (inst_now[tk_iss_trk]) begin
      tk_iss_pass = PASS_INSTALL;
    end else begin
      tk_iss_pass = PASS_REQ;
    end
    tk_iss_replay    = (st_q[tk_iss_trk] == TS_PARK);
    tk_iss_reported  = reported_q[tk_iss_trk];
    tk_iss_op        = op_q[tk_iss_trk];
    tk_iss_wmask     = wmask_q[tk_iss_trk];
    tk_iss_laddr     = laddr_q[tk_iss_trk];
    tk_iss_src       = src_q[tk_iss_trk];
    tk_iss_amo_op    = amo_op_q[tk_iss_trk];
    tk_iss_amo_size  = amo_size_q[tk_iss_trk];
    tk_iss_be        = be_q[tk_iss_trk];
    tk_iss_fwd_words = fwd_q[tk_iss_trk];
    tk_iss_notown    = notown_q[tk_iss_trk];
    tk_iss_keeps     = keeps_q[tk_iss_trk] && sown_valid_q[tk_iss_trk];
    tk_iss_sowner    = sown_q[tk_iss_trk];
    tk_iss_wbmiss    = wbmiss_q[tk_iss_trk];
    tk_iss_fill_err  = fill_err_q[tk_iss_trk];
    tk_iss_fpois     = fpois_q[tk_iss_trk];
    // the last fill beat may land in the cycle its install pass issues
    if (bt_valid && (bt_trk == tk_iss_trk)) begin
      tk_iss_fill_err = tk_iss_fill_err || bt_err;
      tk_iss_fpois[bt_chunk*4+:4] = tk_iss_fpois[bt_chunk*4+:4] | bt_poison | {4{bt_err}};
    end
    tk_iss_way   = way_q[tk_iss_trk];
    tk_iss_apois = apois_q[tk_iss_trk];
  end

  // ---------------------------------------------------------------------------
  // T2 hold lookup
  // ---------------------------------------------------------------------------
  // Park holds count only for older parked requests. Counting a younger one
  // lets two parked requests wait for each other when a replay finds a
  // smaller footprint than the one it parked with.

  always @(*) begin
    tk_t2_dep = {NT{1'b0}};
    tk_t2_dep_line = {NT{1'b0}};
    tk_t2_held_ways = {NUM_WAYS{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      if (tp_t2_valid && (i[TRK_W-1:0] != tp_t2_trk)) begin
        if ((laddr_q[i] == tp_t2_laddr) && (hold_q[i] != {WORDS{1'b0}}) &&
            (!hpark_q[i] || t2_older[i])) begin
          tk_t2_dep_line[i] = 1'b1;
          if ((hold_q[i] & tp_t2_wmask) != {WORDS{1'b0}}) begin
            tk_t2_dep[i] = 1'b1;
          end
        end
        if (hvic_q[i] && (vladdr_q[i] == tp_t2_laddr)) begin
          tk_t2_dep[i] = 1'b1;
          tk_t2_dep_line[i] = 1'b1;
        end
        if (way_valid_q[i] && (laddr_q[i][SET_W-1:0] == tp_t2_laddr[SET_W-1:0])) begin
          tk_t2_held_ways[way_q[i]] = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response arbitration
  // ---------------------------------------------------------------------------
  wire [NT-1:0] rsp_gnt;
  wire [TRK_W-1:0] rsp_idx;
  wire [NT-1:0] drsp_gnt;
  wire [TRK_W-1:0] drsp_idx;
  wire [NT-1:0] vdone_gnt;
  wire [TRK_W-1:0] vdone_idx;

  shn_rr_arb #(
      .N(NT)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_req),
      .advance(tk_rsp_ready),
      .gnt    (rsp_gnt),
      .gnt_idx(rsp_idx)
  );

  shn_rr_arb #(
      .N(NT)
  ) u_drsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drsp_req),
      .advance(tk_drsp_ready),
      .gnt    (drsp_gnt),
      .gnt_idx(drsp_idx)
  );

  shn_rr_arb #(
      .N(NT)
  ) u_vdone_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (vdone_req),
      .advance(1'b1),
      .gnt    (vdone_gnt),
      .gnt_idx(vdone_idx)
  );

  assign tk_rsp_valid = (rsp_req != {NT{1'b0}});
  assign tk_rsp_trk   = rsp_idx;
  wire rsp_fire = tk_rsp_valid && tk_rsp_ready;

  always @(*) begin
    tk_rsp_src   = src_q[rsp_idx];
    tk_rsp_txn   = txn_q[rsp_idx];
    tk_rsp_wmask = wmask_q[rsp_idx];
    if (st_q[rsp_idx] == TS_PULL) begin
      tk_rsp_op  = RSP_PULL;
      tk_rsp_err = ERR_NONE;
    end else begin
      tk_rsp_op  = rsp_op_q[rsp_idx];
      tk_rsp_err = rsp_err_q[rsp_idx];
    end
  end

  assign tk_drsp_valid = (drsp_req != {NT{1'b0}});
  assign tk_drsp_trk   = drsp_idx;
  wire drsp_fire = tk_drsp_valid && tk_drsp_ready;

  always @(*) begin
    tk_drsp_op = dat_op_of(op_q[drsp_idx]);
    tk_drsp_src = src_q[drsp_idx];
    tk_drsp_txn = txn_q[drsp_idx];
    tk_drsp_wmask = (op_q[drsp_idx] == REQ_S) ? {WORDS{1'b1}} : wmask_q[drsp_idx];
    tk_drsp_poison = fpois_q[drsp_idx] | dpois_q[drsp_idx] | apois_q[drsp_idx] |
        word_gran(notown_q[drsp_idx]);
  end

  // Owned victim words that no answer carried are written poisoned into the
  // victim buffer before it is released.
  wire [NT-1:0] vpz_pick = vpz_req & (~vpz_req + 1'b1);
  reg [TRK_W-1:0] vpz_idx;
  always @(*) begin
    vpz_idx = {TRK_W{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      if (vpz_pick[i]) begin
        vpz_idx = vpz_idx | i[TRK_W-1:0];
      end
    end
  end

  assign tk_vpz_valid = (vpz_req != {NT{1'b0}});
  assign tk_vpz_id    = vb_id_q[vpz_idx];
  assign tk_vpz_words = vmiss[vpz_idx];

  assign ms_vb_done_valid = (vdone_req != {NT{1'b0}});
  assign ms_vb_done_id    = vb_id_q[vdone_idx];
  assign ms_vb_done_write = vb_write_q[vdone_idx];

  // ---------------------------------------------------------------------------
  // Resource events for parked requests
  // ---------------------------------------------------------------------------
  reg [NT-1:0] hold_vec_q;
  reg wpt_free_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_vec_q <= {NT{1'b0}};
      wpt_free_q <= 1'b0;
    end else begin
      hold_vec_q <= hold_vec;
      wpt_free_q <= ms_wpt_free;
    end
  end

  wire any_release = ((hold_vec_q & ~hold_vec) != {NT{1'b0}});

  assign tk_hold_vec = hold_vec;
  wire rsc_event = any_release || oe_done_valid || sd_done_valid;

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NT; i = i + 1) begin
        st_q[i]         <= TS_FREE;
        op_q[i]         <= 3'd0;
        wmask_q[i]      <= {WORDS{1'b0}};
        laddr_q[i]      <= {LADDR_W{1'b0}};
        src_q[i]        <= {CLIENT_W{1'b0}};
        txn_q[i]        <= 8'd0;
        amo_op_q[i]     <= 3'd0;
        amo_size_q[i]   <= 1'b0;
        be_q[i]         <= {LINE_BYTES{1'b0}};
        cwait_q[i]      <= {NT{1'b0}};
        reported_q[i]   <= 1'b0;
        hold_q[i]       <= {WORDS{1'b0}};
        hpark_q[i]      <= 1'b0;
        hvic_q[i]       <= 1'b0;
        way_valid_q[i]  <= 1'b0;
        way_q[i]        <= {WAY_W{1'b0}};
        dep_q[i]        <= {NT{1'b0}};
        wpt_wait_q[i]   <= 1'b0;
        retry_vb_q[i]   <= 1'b0;
        retry_rsc_q[i]  <= 1'b0;
        after_q[i]      <= AF_RSP;
        rsp_op_q[i]     <= 4'd0;
        rsp_err_q[i]    <= ERR_NONE;
        w_dp_q[i]       <= 1'b0;
        w_own_q[i]      <= 1'b0;
        w_inv_q[i]      <= 1'b0;
        w_fill_q[i]     <= 1'b0;
        w_vdp_q[i]      <= 1'b0;
        cnt_q[i]        <= {CNT_W{1'b0}};
        fwd_q[i]        <= {WORDS{1'b0}};
        notown_q[i]     <= {WORDS{1'b0}};
        rx_q[i]         <= {WORDS{1'b0}};
        keeps_q[i]      <= 1'b0;
        sown_valid_q[i] <= 1'b0;
        sown_q[i]       <= {CLIENT_W{1'b0}};
        err_owned_q[i]  <= 1'b0;
        wbmiss_q[i]     <= {WORDS{1'b0}};
        fill_err_q[i]   <= 1'b0;
        fpois_q[i]      <= {GRANULES{1'b0}};
        dpois_q[i]      <= {GRANULES{1'b0}};
        apois_q[i]      <= {GRANULES{1'b0}};
        vb_write_q[i]   <= 1'b0;
        vact_q[i]       <= 1'b0;
        vladdr_q[i]     <= {LADDR_W{1'b0}};
        vowned_q[i]     <= {WORDS{1'b0}};
        vb_valid_q[i]   <= 1'b0;
        vb_id_q[i]      <= {VB_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NT; i = i + 1) begin

        // dependency and order vectors
        dep_q[i]   <= dep_q[i] & hold_vec;
        cwait_q[i] <= cwait_q[i] & ~iss_sel;
        if (ms_wpt_free) begin
          wpt_wait_q[i] <= 1'b0;
        end
        if (ms_vb_free) begin
          retry_vb_q[i] <= 1'b0;
        end
        if (rsc_event) begin
          retry_rsc_q[i] <= 1'b0;
        end

        // answer count
        cnt_q[i] <= cnt_q[i] + {{(CNT_W - 1) {1'b0}}, (oe_sent_valid && (oe_sent_trk == i[TRK_W-1:0]))}
                             + {{(CNT_W - 1) {1'b0}}, (sd_sent_valid && (sd_sent_trk == i[TRK_W-1:0]))}
                             - {{(CNT_W - 1) {1'b0}}, (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0]))}
                             - {{(CNT_W - 1) {1'b0}}, (an_dat_valid && (an_dat_trk == i[TRK_W-1:0]))};

        if (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0]) && (an_rsp_op == RSP_NOTOWNER)) begin
          notown_q[i] <= notown_q[i] | an_rsp_wmask;
          if ((after_q[i] == AF_DRSP) && !vact_q[i]) begin
            after_q[i] <= AF_COMMIT;
          end
        end
        if (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0])) begin
          rx_q[i] <= rx_q[i] | an_rsp_wmask | ((ax_valid && (ax_trk == i[TRK_W-1:0])) ?
                                               ax_words : {WORDS{1'b0}});
        end else if (ax_valid && (ax_trk == i[TRK_W-1:0])) begin
          rx_q[i] <= rx_q[i] | ax_words;
        end else if (tk_vpz_gnt && vpz_pick[i]) begin
          rx_q[i] <= rx_q[i] | vmiss[i];
        end
        if (an_dat_valid && (an_dat_trk == i[TRK_W-1:0]) && an_dat_keeps) begin
          keeps_q[i] <= 1'b1;
        end

        // owner engine and Inv fan-out
        if (oe_done_valid && (oe_done_trk == i[TRK_W-1:0])) begin
          w_own_q[i] <= 1'b0;
          if (oe_done_err) begin
            err_owned_q[i] <= 1'b1;
          end
          if (oe_done_sown_valid) begin
            sown_valid_q[i] <= 1'b1;
            sown_q[i]       <= oe_done_sown;
          end
        end
        if (sd_done_valid && (sd_done_trk == i[TRK_W-1:0])) begin
          w_inv_q[i] <= 1'b0;
        end

        // data results
        if (dp_res_valid && (dp_res_trk == i[TRK_W-1:0])) begin
          case (dp_res_kind)
            DK_LBUF: begin
              w_dp_q[i]  <= 1'b0;
              dpois_q[i] <= dpois_q[i] | (dp_res_poison & word_gran(wmask_q[i] & ~fwd_q[i]));
            end
            DK_OWN:  w_dp_q[i] <= 1'b0;
            DK_WB: begin
              w_dp_q[i]   <= 1'b0;
              wbmiss_q[i] <= hold_q[i] & ~dp_res_own_match;
              if ((hold_q[i] & ~dp_res_own_match) != {WORDS{1'b0}}) begin
                after_q[i] <= AF_COMMIT;
              end
            end
            DK_VIC:  w_vdp_q[i] <= 1'b0;
            DK_RESP: st_q[i] <= TS_FREE;
            default: ;
          endcase
        end

        // poisoned payload and owner data
        if (pz_valid && (pz_trk == i[TRK_W-1:0])) begin
          apois_q[i] <= apois_q[i] | pz_gran;
        end

        // fill beats
        if (bt_valid && (bt_trk == i[TRK_W-1:0])) begin
          fpois_q[i][bt_chunk*4+:4] <= fpois_q[i][bt_chunk*4+:4] | bt_poison | {4{bt_err}};
          if (bt_err) begin
            fill_err_q[i] <= 1'b1;
          end
          if (bt_last) begin
            w_fill_q[i] <= 1'b0;
          end
        end

        // payload flits
        if (pl_valid && (pl_trk == i[TRK_W-1:0])) begin
          be_q[i][pl_chunk*32+:32] <= be_q[i][pl_chunk*32+:32] | pl_be;
          if (pl_last) begin
            st_q[i] <= TS_NEW;
          end
        end

        // victim done
        if (vic_done[i] && (!vb_valid_q[i] || vdone_gnt[i])) begin
          vact_q[i]     <= 1'b0;
          hvic_q[i]     <= 1'b0;
          vb_valid_q[i] <= 1'b0;
        end

        // waits complete
        // A forwarded word that no answer carried is taken as given up
        // without data, as for NotOwner.
        if (main_done[i] && !err_owned_q[i] && (fwd_miss[i] != {WORDS{1'b0}})) begin
          notown_q[i] <= notown_q[i] | fwd_miss[i];
        end
        if (main_done[i]) begin
          if (err_owned_q[i]) begin
            st_q[i]        <= TS_RSP;
            rsp_op_q[i]    <= RSP_ERR;
            rsp_err_q[i]   <= ERR_OWNED;
            hold_q[i]      <= {WORDS{1'b0}};
            way_valid_q[i] <= 1'b0;
          end else begin
            case (after_q[i])
              AF_RSP: begin
                st_q[i]        <= TS_RSP;
                hold_q[i]      <= {WORDS{1'b0}};
                way_valid_q[i] <= 1'b0;
              end
              AF_DRSP: begin
                if (fwd_miss[i] != {WORDS{1'b0}}) begin
                  st_q[i] <= TS_COMMIT;
                end else begin
                  st_q[i]        <= TS_DRSP;
                  hold_q[i]      <= {WORDS{1'b0}};
                  way_valid_q[i] <= 1'b0;
                end
              end
              AF_COMMIT: st_q[i] <= TS_COMMIT;
              default:   st_q[i] <= TS_INSTALL;
            endcase
          end
        end

        // response handshakes
        if (rsp_fire && rsp_gnt[i]) begin
          st_q[i] <= (st_q[i] == TS_PULL) ? TS_PAYLD : TS_FREE;
        end
        if (drsp_fire && drsp_gnt[i]) begin
          st_q[i] <= TS_FREE;
        end

        // issue
        // A ReqV miss was answered from its fill beats, so its install pass
        // carries all it needs and the entry is freed as the pass issues.
        // Passes of the set that follow see the install through S3 and B1.
        if (iss_sel[i]) begin
          if (inst_now[i] && (op_q[i] == REQ_V)) begin
            st_q[i]        <= TS_FREE;
            hold_q[i]      <= {WORDS{1'b0}};
            way_valid_q[i] <= 1'b0;
          end else begin
            st_q[i] <= TS_PIPE;
          end
        end

        // T3 outcome
        if (tp_up_valid && (tp_up_trk == i[TRK_W-1:0])) begin
          rsp_op_q[i]  <= tp_up_rsp_op;
          rsp_err_q[i] <= tp_up_rsp_err;
          if (tp_up_report) begin
            reported_q[i] <= 1'b1;
          end
          case (tp_up_next)
            NX_PARK: begin
              st_q[i]        <= TS_PARK;
              dep_q[i]       <= tp_up_dep & hold_vec;
              // An event between the T2 lookup and this park already
              // answers the wait, so it is not taken.
              wpt_wait_q[i]  <= tp_up_wpt && !ms_wpt_free && !wpt_free_q;
              retry_vb_q[i]  <= tp_up_retry_vb && !ms_vb_free;
              retry_rsc_q[i] <= tp_up_retry_rsc && !rsc_event;
              hold_q[i]      <= tp_up_hold_words;
              hpark_q[i]     <= tp_up_park_hold;
            end
            NX_WAIT: begin
              st_q[i]        <= TS_WAIT;
              after_q[i]     <= tp_up_after;
              hold_q[i]      <= tp_up_hold_words;
              hpark_q[i]     <= 1'b0;
              w_dp_q[i]      <= tp_up_w_dp;
              w_own_q[i]     <= tp_up_w_own;
              w_inv_q[i]     <= tp_up_w_inv;
              w_fill_q[i]    <= tp_up_w_fill;
              w_vdp_q[i]     <= tp_up_w_vdp;
              way_valid_q[i] <= tp_up_way_valid;
              way_q[i]       <= tp_up_way;
              fwd_q[i]       <= tp_up_fwd_words;
              notown_q[i]    <= {WORDS{1'b0}};
              rx_q[i]        <= {WORDS{1'b0}};
              if (tp_up_vic_act) begin
                vact_q[i]     <= 1'b1;
                hvic_q[i]     <= 1'b1;
                vladdr_q[i]   <= tp_up_vic_laddr;
                vowned_q[i]   <= tp_up_vic_owned;
                vb_valid_q[i] <= tp_up_vb_valid;
                vb_write_q[i] <= tp_up_vb_write;
                vb_id_q[i]    <= tp_up_vb_id;
              end
            end
            NX_RSP: begin
              st_q[i]        <= TS_RSP;
              hold_q[i]      <= {WORDS{1'b0}};
              way_valid_q[i] <= 1'b0;
            end
            NX_DRSP: begin
              st_q[i]        <= TS_DRSP;
              hold_q[i]      <= {WORDS{1'b0}};
              way_valid_q[i] <= 1'b0;
            end
            NX_DPRSP: begin
              st_q[i]        <= TS_DPRSP;
              hold_q[i]      <= {WORDS{1'b0}};
              way_valid_q[i] <= 1'b0;
            end
            default: begin
              st_q[i]        <= TS_FREE;
              hold_q[i]      <= {WORDS{1'b0}};
              way_valid_q[i] <= 1'b0;
            end
          endcase
        end
      end

      // allocation
      if (alloc) begin
        st_q[alloc_idx]         <= a_payload ? TS_PULL : TS_NEW;
        op_q[alloc_idx]         <= a_op;
        wmask_q[alloc_idx]      <= a_wmask;
        laddr_q[alloc_idx]      <= a_laddr;
        src_q[alloc_idx]        <= a_src;
        txn_q[alloc_idx]        <= a_txn;
        amo_op_q[alloc_idx]     <= alloc_wb ? 3'd0 : ig_gen_amo_op;
        amo_size_q[alloc_idx]   <= alloc_wb ? 1'b0 : ig_gen_amo_size;
        be_q[alloc_idx]         <= {LINE_BYTES{1'b0}};
        cwait_q[alloc_idx]      <= a_cwait;
        reported_q[alloc_idx]   <= 1'b0;
        hold_q[alloc_idx]       <= {WORDS{1'b0}};
        hpark_q[alloc_idx]      <= 1'b0;
        hvic_q[alloc_idx]       <= 1'b0;
        way_valid_q[alloc_idx]  <= 1'b0;
        dep_q[alloc_idx]        <= {NT{1'b0}};
        wpt_wait_q[alloc_idx]   <= 1'b0;
        retry_vb_q[alloc_idx]   <= 1'b0;
        retry_rsc_q[alloc_idx]  <= 1'b0;
        w_dp_q[alloc_idx]       <= 1'b0;
        w_own_q[alloc_idx]      <= 1'b0;
        w_inv_q[alloc_idx]      <= 1'b0;
        w_fill_q[alloc_idx]     <= 1'b0;
        w_vdp_q[alloc_idx]      <= 1'b0;
        cnt_q[alloc_idx]        <= {CNT_W{1'b0}};
        fwd_q[alloc_idx]        <= {WORDS{1'b0}};
        notown_q[alloc_idx]     <= {WORDS{1'b0}};
        rx_q[alloc_idx]         <= {WORDS{1'b0}};
        keeps_q[alloc_idx]      <= 1'b0;
        sown_valid_q[alloc_idx] <= 1'b0;
        err_owned_q[alloc_idx]  <= 1'b0;
        wbmiss_q[alloc_idx]     <= {WORDS{1'b0}};
        fill_err_q[alloc_idx]   <= 1'b0;
        fpois_q[alloc_idx]      <= {GRANULES{1'b0}};
        dpois_q[alloc_idx]      <= {GRANULES{1'b0}};
        apois_q[alloc_idx]      <= {GRANULES{1'b0}};
        vact_q[alloc_idx]       <= 1'b0;
        vb_valid_q[alloc_idx]   <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Field views for the other units
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NT; e = e + 1) begin : g_view
      assign tk_op_all[e*3+:3] = op_q[e];
      assign tk_src_all[e*CLIENT_W+:CLIENT_W] = src_q[e];
      assign tk_txn_all[e*8+:8] = txn_q[e];
      assign tk_wmask_all[e*WORDS+:WORDS] = wmask_q[e];
      assign tk_laddr_all[e*LADDR_W+:LADDR_W] = laddr_q[e];
      assign tk_be_all[e*LINE_BYTES+:LINE_BYTES] = be_q[e];
      assign tk_fwd_all[e*WORDS+:WORDS] = fwd_q[e];
      assign tk_vic_laddr_all[e*LADDR_W+:LADDR_W] = vladdr_q[e];
      assign tk_vic_owned_all[e*WORDS+:WORDS] = vowned_q[e];
      assign tk_vb_id_all[e*VB_W+:VB_W] = vb_id_q[e];
      assign tk_vmode_all[e] = vact_q[e];
      assign tk_ans_ok_all[e] = (cnt_q[e] != {CNT_W{1'b0}});
      assign tk_pl_ok_all[e] = (st_q[e] == TS_PAYLD);
      assign tk_fmode_all[e] = vact_q[e] ? (vowned_q[e] != {WORDS{1'b0}}) :
                                           (fwd_q[e] != {WORDS{1'b0}});
      assign tk_ferr_all[e] = fill_err_q[e];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // ECC error log
  // ---------------------------------------------------------------------------
  assign log_ce_valid     = dp_res_valid && dp_res_ce;
  assign log_ue_valid     = dp_res_valid && dp_res_ue;
  assign log_ecc_laddr    = (dp_res_kind == DK_VIC) ? vladdr_q[dp_res_trk] : laddr_q[dp_res_trk];
  assign log_ecc_granule  = dp_res_err_granule;
  assign log_ecc_syndrome = dp_res_syndrome;

endmodule
