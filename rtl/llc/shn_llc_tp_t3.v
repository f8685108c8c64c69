// ============================================================================
// shn_llc_tp_t3.v : tag pipeline T3 decision, write-back and reports
// ============================================================================

module shn_llc_tp_t3 #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter NUM_VBUFS    = 8,
    parameter SHARERS_EN   = 1
) (
    clk,
    rst_n,
    init_done,
    t3_valid,
    t3_trk,
    t3_pass,
    t3_reported,
    t3_op,
    t3_wmask,
    t3_laddr,
    t3_src,
    t3_amo_op,
    t3_amo_size,
    t3_be,
    t3_fwd,
    t3_notown,
    t3_keeps,
    t3_sowner,
    t3_wbmiss,
    t3_fill_err,
    t3_fpois,
    t3_entry_way,
    t3_apois,
    t3_mnt,
    t3_minv,
    t3_msw,
    t3_hit,
    t3_match_way,
    t3_perr,
    t3_perr_way,
    t3_vic_way,
    t3_vic_found,
    t3_dep_word,
    t3_dep_line,
    t3_wb_line,
    t3_wpt,
    t3_tag_row,
    t3_plru_row,
    t3_shr_row,
    tk_hold_vec,
    oe_room,
    sd_room,
    ms_vb_free,
    ms_vb_free_id,
    lb_rdata,
    lb_amo_rdata,
    lb_amo_rpois,
    tk_txn_all,
    t3_write,
    n_shr_row,
    b1_valid_q,
    b1_set_q,
    b1_tag_q,
    b1_plru_q,
    b1_shr_q,
    sd_job_valid,
    sd_job_trk,
    sd_job_laddr,
    sd_job_vec,
    oe_resv,
    ms_vb_alloc,
    ms_vb_alloc_laddr,
    ms_fill_valid,
    ms_fill_trk,
    ms_fill_laddr,
    dp_cmd_valid,
    dp_cmd_op,
    dp_cmd_set,
    dp_cmd_way,
    dp_cmd_wmask,
    dp_cmd_be,
    dp_cmd_wdata,
    dp_cmd_own_mask,
    dp_cmd_owner,
    dp_cmd_own_check,
    dp_cmd_amo_op,
    dp_cmd_amo_size,
    dp_cmd_wpoison,
    dp_cmd_tag,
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
    tp_up_resolve,
    tp_up_laddr,
    tp_resv_drop,
    cm_valid_t3,
    cm_trk_t3,
    cm_src_t3,
    cm_txn_t3,
    cm_op_t3,
    cm_laddr_t3,
    cm_wmask_t3,
    ev_hit,
    ev_miss,
    log_tpar_valid,
    log_tpar_set,
    log_tpar_way,
    log_lost_valid,
    log_lost_owned,
    log_lost_dirty
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_data.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam DP_TAG_W = TRK_W + DK_W;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;
  localparam TE_OWN_LSB = TAG_W;
  localparam TE_DIRTY = TAG_W + WORDS + LS_W;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TAG_ROW_W = NUM_WAYS * TE_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire t3_valid;
  input wire [TRK_W-1:0] t3_trk;
  input wire [PASS_W-1:0] t3_pass;
  input wire t3_reported;
  input wire [2:0] t3_op;
  input wire [WORDS-1:0] t3_wmask;
  input wire [LADDR_W-1:0] t3_laddr;
  input wire [CLIENT_W-1:0] t3_src;
  input wire [2:0] t3_amo_op;
  input wire t3_amo_size;
  input wire [LINE_BYTES-1:0] t3_be;
  input wire [WORDS-1:0] t3_fwd;
  input wire [WORDS-1:0] t3_notown;
  input wire t3_keeps;
  input wire [CLIENT_W-1:0] t3_sowner;
  input wire [WORDS-1:0] t3_wbmiss;
  input wire t3_fill_err;
  input wire [GRANULES-1:0] t3_fpois;
  input wire [WAY_W-1:0] t3_entry_way;
  input wire [GRANULES-1:0] t3_apois;
  input wire t3_mnt;
  input wire t3_minv;
  input wire t3_msw;
  input wire t3_hit;
  input wire [WAY_W-1:0] t3_match_way;
  input wire t3_perr;
  input wire [WAY_W-1:0] t3_perr_way;
  input wire [WAY_W-1:0] t3_vic_way;
  input wire t3_vic_found;
  input wire [NT-1:0] t3_dep_word;
  input wire [NT-1:0] t3_dep_line;
  input wire t3_wb_line;
  input wire t3_wpt;
  input wire [TAG_ROW_W-1:0] t3_tag_row;
  input wire [PLRU_W-1:0] t3_plru_row;
  input wire [SHR_ROW_W-1:0] t3_shr_row;
  input wire [NT-1:0] tk_hold_vec;
  input wire oe_room;
  input wire sd_room;
  input wire ms_vb_free;
  input wire [VB_W-1:0] ms_vb_free_id;
  input wire [LINE_W-1:0] lb_rdata;
  input wire [255:0] lb_amo_rdata;
  input wire [3:0] lb_amo_rpois;
  input wire [NT*8-1:0] tk_txn_all;

  output wire t3_write;
  output reg [SHR_ROW_W-1:0] n_shr_row;
  output reg b1_valid_q;
  output reg [SET_W-1:0] b1_set_q;
  output reg [TAG_ROW_W-1:0] b1_tag_q;
  output reg [PLRU_W-1:0] b1_plru_q;
  output reg [SHR_ROW_W-1:0] b1_shr_q;
  output wire sd_job_valid;
  output wire [TRK_W-1:0] sd_job_trk;
  output wire [LADDR_W-1:0] sd_job_laddr;
  output wire [NUM_CLIENTS-1:0] sd_job_vec;
  output wire oe_resv;
  output wire ms_vb_alloc;
  output wire [LADDR_W-1:0] ms_vb_alloc_laddr;
  output wire ms_fill_valid;
  output wire [TRK_W-1:0] ms_fill_trk;
  output wire [LADDR_W-1:0] ms_fill_laddr;
  output wire dp_cmd_valid;
  output wire [1:0] dp_cmd_op;
  output wire [SET_W-1:0] dp_cmd_set;
  output wire [WAY_W-1:0] dp_cmd_way;
  output wire [WORDS-1:0] dp_cmd_wmask;
  output wire [LINE_BYTES-1:0] dp_cmd_be;
  output wire [LINE_W-1:0] dp_cmd_wdata;
  output wire [WORDS-1:0] dp_cmd_own_mask;
  output wire [CLIENT_W-1:0] dp_cmd_owner;
  output wire dp_cmd_own_check;
  output wire [2:0] dp_cmd_amo_op;
  output wire dp_cmd_amo_size;
  output wire [GRANULES-1:0] dp_cmd_wpoison;
  output wire [DP_TAG_W-1:0] dp_cmd_tag;
  output wire tp_up_valid;
  output wire [TRK_W-1:0] tp_up_trk;
  output wire [NX_W-1:0] tp_up_next;
  output wire [AF_W-1:0] tp_up_after;
  output wire [3:0] tp_up_rsp_op;
  output wire [3:0] tp_up_rsp_err;
  output wire [NT-1:0] tp_up_dep;
  output wire tp_up_wpt;
  output wire tp_up_retry_vb;
  output wire [RR_W-1:0] tp_up_retry_rsc;
  output wire [WORDS-1:0] tp_up_hold_words;
  output wire tp_up_park_hold;
  output wire tp_up_w_dp;
  output wire tp_up_w_own;
  output wire tp_up_w_inv;
  output wire tp_up_w_fill;
  output wire tp_up_w_vdp;
  output wire tp_up_way_valid;
  output wire [WAY_W-1:0] tp_up_way;
  output wire [WORDS-1:0] tp_up_fwd_words;
  output wire tp_up_vic_act;
  output wire [LADDR_W-1:0] tp_up_vic_laddr;
  output wire [WORDS-1:0] tp_up_vic_owned;
  output wire tp_up_vb_valid;
  output wire [VB_W-1:0] tp_up_vb_id;
  output wire tp_up_vb_write;
  output reg tp_up_report;
  output wire tp_up_resolve;
  output wire [LADDR_W-1:0] tp_up_laddr;
  output reg tp_resv_drop;
  output wire cm_valid_t3;
  output wire [TRK_W-1:0] cm_trk_t3;
  output wire [CLIENT_W-1:0] cm_src_t3;
  output wire [7:0] cm_txn_t3;
  output wire [2:0] cm_op_t3;
  output wire [LADDR_W-1:0] cm_laddr_t3;
  output wire [WORDS-1:0] cm_wmask_t3;
  output wire ev_hit;
  output wire ev_miss;
  output wire log_tpar_valid;
  output wire [SET_W-1:0] log_tpar_set;
  output wire [WAY_W-1:0] log_tpar_way;
  output wire log_lost_valid;
  output wire [WORDS-1:0] log_lost_owned;
  output wire log_lost_dirty;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic [PLRU_W-1:0] plru_touch;
    input [PLRU_W-1:0] bits;
    input [WAY_W-1:0] way;
    integer lvl;
    integer node;
    reg high;
    begin
      plru_touch = bits;
      node = 0;
      for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
        high = way[WAY_W-1-lvl];
        plru_touch[node] = !high;
        node = 2 * node + (high ? 2 : 1);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Line and victim entries
  // ---------------------------------------------------------------------------
  wire [SET_W-1:0] t3_set = t3_laddr[SET_W-1:0];
  wire [NUM_CLIENTS-1:0] t3_src_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << t3_src;
  // a set-and-way operation reads the way it names
  wire [WAY_W-1:0] t3_hit_way = ((t3_pass == PASS_REQ) && !t3_msw) ? t3_match_way : t3_entry_way;

  wire [TE_W-1:0] hit_ent = t3_tag_row[t3_hit_way*TE_W+:TE_W];
  wire [WORDS-1:0] hit_owned = hit_ent[TE_OWN_LSB+:WORDS];
  wire [NUM_CLIENTS-1:0] hit_shr = t3_shr_row[t3_hit_way*NUM_CLIENTS+:NUM_CLIENTS];

  wire [TE_W-1:0] vic_ent = t3_tag_row[t3_vic_way*TE_W+:TE_W];
  wire [WORDS-1:0] vic_owned = vic_ent[TE_OWN_LSB+:WORDS];
  wire [TAG_W-1:0] vic_tag = vic_ent[TAG_W-1:0];
  wire [NUM_CLIENTS-1:0] vic_shr = t3_shr_row[t3_vic_way*NUM_CLIENTS+:NUM_CLIENTS];

  wire [WORDS-1:0] own_named = hit_owned & t3_wmask;
  wire [NUM_CLIENTS-1:0] shr_other = hit_shr & ~t3_src_bit;
  // A request that acts on the whole line also parks on a hold of any other
  // word of it: a miss, a write or ReqO that must invalidate sharers, or a
  // write or ReqO that takes owned words of a fully owned line. A ReqWB in
  // flight clears its owned bits before its commit restores those owned
  // elsewhere, so a line with one is taken as fully owned until it is done.
  wire line_take = ((hit_owned == {WORDS{1'b1}}) || t3_wb_line) &&
                   (own_named != {WORDS{1'b0}}) && (t3_op != REQ_V) && (t3_op != REQ_S) &&
                   (t3_op != REQ_WB);
  wire line_act = !t3_hit || line_take ||
                  ((shr_other != {NUM_CLIENTS{1'b0}}) && (own_named == {WORDS{1'b0}}) &&
                   (t3_op != REQ_V) && (t3_op != REQ_S) && (t3_op != REQ_WB));
  // A hold released since T2 no longer counts, so a request whose vector is
  // now empty acts in this pass instead of parking on a free tracker.
  wire [NT-1:0] t3_dep = (line_act ? t3_dep_line : t3_dep_word) & tk_hold_vec;
  wire dep_any = (t3_dep != {NT{1'b0}});

  // ---------------------------------------------------------------------------
  // T3: decision
  // ---------------------------------------------------------------------------
  wire wr_en;
  wire [WAY_W-1:0] wr_way;
  wire [TE_W-1:0] wr_ent;
  wire [NUM_CLIENTS-1:0] wr_shr;
  wire plru_touch_en;
  wire [WAY_W-1:0] plru_way;
  wire [DK_W-1:0] dk;
  wire park;
  wire fill_go;

  wire dec_ev_hit;
  wire dec_ev_miss;

  shn_llc_tp_dec #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_dec (
      .t3_valid(t3_valid),
      .t3_pass(t3_pass),
      .t3_op(t3_op),
      .t3_wmask(t3_wmask),
      .t3_laddr(t3_laddr),
      .t3_src(t3_src),
      .t3_be(t3_be),
      .t3_fwd(t3_fwd),
      .t3_notown(t3_notown),
      .t3_keeps(t3_keeps),
      .t3_sowner(t3_sowner),
      .t3_wbmiss(t3_wbmiss),
      .t3_fill_err(t3_fill_err),
      .t3_fpois(t3_fpois),
      .t3_apois(t3_apois),
      .t3_mnt(t3_mnt),
      .t3_minv(t3_minv),
      .t3_msw(t3_msw),
      .t3_way_perr(^hit_ent),
      .t3_hit(t3_hit),
      .t3_perr(t3_perr),
      .dep_any(dep_any),
      .t3_wpt(t3_wpt),
      .t3_vic_found(t3_vic_found),
      .t3_vic_way(t3_vic_way),
      .t3_hit_way(t3_hit_way),
      .hit_ent(hit_ent),
      .hit_shr(hit_shr),
      .vic_ent(vic_ent),
      .vic_shr(vic_shr),
      .oe_room(oe_room),
      .sd_room(sd_room),
      .ms_vb_free(ms_vb_free),
      .lb_rdata(lb_rdata),
      .lb_amo_rdata(lb_amo_rdata),
      .lb_amo_rpois(lb_amo_rpois),
      .wr_en(wr_en),
      .wr_way(wr_way),
      .wr_ent(wr_ent),
      .wr_shr(wr_shr),
      .plru_touch_en(plru_touch_en),
      .plru_way(plru_way),
      .dk(dk),
      .park(park),
      .fill_go(fill_go),
      .dp_cmd_valid(dp_cmd_valid),
      .dp_cmd_op(dp_cmd_op),
      .dp_cmd_way(dp_cmd_way),
      .dp_cmd_wmask(dp_cmd_wmask),
      .dp_cmd_be(dp_cmd_be),
      .dp_cmd_wdata(dp_cmd_wdata),
      .dp_cmd_own_mask(dp_cmd_own_mask),
      .dp_cmd_own_check(dp_cmd_own_check),
      .dp_cmd_wpoison(dp_cmd_wpoison),
      .tp_up_next(tp_up_next),
      .tp_up_after(tp_up_after),
      .tp_up_rsp_op(tp_up_rsp_op),
      .tp_up_rsp_err(tp_up_rsp_err),
      .tp_up_wpt(tp_up_wpt),
      .tp_up_retry_vb(tp_up_retry_vb),
      .tp_up_retry_rsc(tp_up_retry_rsc),
      .tp_up_hold_words(tp_up_hold_words),
      .tp_up_park_hold(tp_up_park_hold),
      .tp_up_w_dp(tp_up_w_dp),
      .tp_up_w_own(tp_up_w_own),
      .tp_up_w_inv(tp_up_w_inv),
      .tp_up_w_fill(tp_up_w_fill),
      .tp_up_w_vdp(tp_up_w_vdp),
      .tp_up_way_valid(tp_up_way_valid),
      .tp_up_way(tp_up_way),
      .tp_up_fwd_words(tp_up_fwd_words),
      .tp_up_vic_act(tp_up_vic_act),
      .tp_up_vb_valid(tp_up_vb_valid),
      .tp_up_vb_write(tp_up_vb_write),
      .tp_up_resolve(tp_up_resolve),
      .sd_job_valid(sd_job_valid),
      .sd_job_laddr(sd_job_laddr),
      .sd_job_vec(sd_job_vec),
      .oe_resv(oe_resv),
      .ms_vb_alloc(ms_vb_alloc),
      .ev_hit(dec_ev_hit),
      .ev_miss(dec_ev_miss)
  );

  wire t3_needs_dat = (t3_pass == PASS_REQ) &&
                      ((t3_op == REQ_V) || (t3_op == REQ_S) ||
                       (t3_op == REQ_ODATA) || (t3_op == REQ_WTDATA));
  always @(*) begin
    tp_resv_drop = t3_valid && t3_needs_dat && !(dp_cmd_valid && (dk == DK_RESP));
  end

  // ---------------------------------------------------------------------------
  // T3: outputs
  // ---------------------------------------------------------------------------
  reg [TAG_ROW_W-1:0] n_tag_row;
  reg [PLRU_W-1:0] n_plru_row;

  always @(*) begin
    n_tag_row  = t3_tag_row;
    n_shr_row  = t3_shr_row;
    n_plru_row = t3_plru_row;
    if (wr_en) begin
      n_tag_row[wr_way*TE_W+:TE_W] = wr_ent;
      n_shr_row[wr_way*NUM_CLIENTS+:NUM_CLIENTS] = (SHARERS_EN != 0) ? wr_shr : {NUM_CLIENTS{1'b0}};
    end
    if (plru_touch_en) begin
      n_plru_row = plru_touch(t3_plru_row, plru_way);
    end
  end

  assign t3_write = wr_en || plru_touch_en;

  // B1 bypass row

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
      b1_set_q   <= {SET_W{1'b0}};
      b1_tag_q   <= {TAG_ROW_W{1'b0}};
      b1_plru_q  <= {PLRU_W{1'b0}};
      b1_shr_q   <= {SHR_ROW_W{1'b0}};
    end else begin
      b1_valid_q <= init_done && t3_write;
      if (t3_write) begin
        b1_set_q  <= t3_set;
        b1_tag_q  <= n_tag_row;
        b1_plru_q <= n_plru_row;
        b1_shr_q  <= n_shr_row;
      end
    end
  end

  // data command
  assign dp_cmd_set        = t3_set;
  assign dp_cmd_owner      = t3_src;
  assign dp_cmd_amo_op     = t3_amo_op;
  assign dp_cmd_amo_size   = t3_amo_size;
  assign dp_cmd_tag        = {dk, t3_trk};

  // tracker update
  // the install pass of a ReqV miss belongs to a tracker already freed
  assign tp_up_valid       = t3_valid && !((t3_pass == PASS_INSTALL) && (t3_op == REQ_V));
  assign tp_up_trk         = t3_trk;
  assign tp_up_dep         = t3_dep;
  assign tp_up_vb_id       = ms_vb_free_id;
  assign sd_job_trk        = t3_trk;

  // A maintenance operation evicts its own line, and a set-and-way lookup
  // hands back the address of the line it found.
  assign tp_up_vic_laddr   = t3_mnt ? t3_laddr : {vic_tag, t3_set};
  assign tp_up_vic_owned   = t3_mnt ? hit_owned : vic_owned;
  assign ms_vb_alloc_laddr = t3_mnt ? t3_laddr : {vic_tag, t3_set};
  assign tp_up_laddr       = {hit_ent[TAG_W-1:0], t3_set};

  always @(*) begin
    tp_up_report = t3_valid && (t3_pass == PASS_REQ) && !park && !t3_perr && !t3_reported &&
                   !t3_mnt;
  end

  // The miss unit registers the read address, so AR leaves the cycle after
  // T3.
  assign ms_fill_valid  = fill_go;
  assign ms_fill_trk    = t3_trk;
  assign ms_fill_laddr  = t3_laddr;

  // ---------------------------------------------------------------------------
  // Commit report
  // ---------------------------------------------------------------------------
  assign cm_valid_t3    = tp_up_report;

  // A request already reported (an atomic replayed after its commit or install
  // pass) is not counted again, so hits and misses add up to the reports.
  assign ev_hit         = dec_ev_hit && !t3_reported;
  assign ev_miss        = dec_ev_miss && !t3_reported;
  assign cm_trk_t3      = t3_trk;
  assign cm_src_t3      = t3_src;
  assign cm_txn_t3      = tk_txn_all[t3_trk*8+:8];
  assign cm_op_t3       = t3_op;
  assign cm_laddr_t3    = t3_laddr;
  assign cm_wmask_t3    = t3_wmask;

  // ---------------------------------------------------------------------------
  // Tag parity log
  // ---------------------------------------------------------------------------
  assign log_tpar_valid = t3_valid && (t3_pass == PASS_REQ) && t3_perr;
  assign log_tpar_set   = t3_set;
  assign log_tpar_way   = t3_perr_way;

  // ---------------------------------------------------------------------------
  // Dropped way log
  // ---------------------------------------------------------------------------
  // set and way travel on the data command of the same pass
  assign log_lost_valid = dp_cmd_valid && (dk == DK_LOST);
  assign log_lost_owned = hit_owned;
  assign log_lost_dirty = hit_ent[TE_DIRTY];

endmodule
