// ============================================================================
// shn_llc_tp.v : tag pipeline, issue to T3
// ============================================================================

module shn_llc_tp #(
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
    tp_t1_valid,
    tp_t1_set,
    tp_t2_valid,
    tp_t2_trk,
    tp_t2_laddr,
    tp_t2_wmask,
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_wb_line,
    tk_t2_held_ways,
    tk_hold_vec,
    ms_wpt_laddr,
    ms_wpt_hit,
    lb_ra_valid,
    lb_ra_trk,
    lb_rdata,
    lb_amo_rdata,
    lb_amo_rpois,
    sd_rd_en,
    sd_rd_set,
    sd_rd_row,
    sd_wr_en,
    sd_wr_set,
    sd_wr_row,
    sd_job_valid,
    sd_job_trk,
    sd_job_laddr,
    sd_job_vec,
    sd_room,
    oe_resv,
    oe_room,
    ms_vb_free,
    ms_vb_free_id,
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
    tp_resv_iss,
    tp_resv_drop,
    cm_valid_t3,
    cm_trk_t3,
    cm_src_t3,
    cm_txn_t3,
    cm_op_t3,
    cm_laddr_t3,
    cm_wmask_t3,
    tk_txn_all,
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
  `include "shn_tp_bundle.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam DP_TAG_W = TRK_W + DK_W;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;

  // tag entry fields
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TAG_ROW_W = NUM_WAYS * TE_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  output wire init_done;

  input wire tk_iss_valid;
  input wire [TRK_W-1:0] tk_iss_trk;
  input wire [PASS_W-1:0] tk_iss_pass;
  input wire tk_iss_replay;
  input wire tk_iss_reported;
  input wire [2:0] tk_iss_op;
  input wire [WORDS-1:0] tk_iss_wmask;
  input wire [LADDR_W-1:0] tk_iss_laddr;
  input wire [CLIENT_W-1:0] tk_iss_src;
  input wire [2:0] tk_iss_amo_op;
  input wire tk_iss_amo_size;
  input wire [LINE_BYTES-1:0] tk_iss_be;
  input wire [WORDS-1:0] tk_iss_fwd_words;
  input wire [WORDS-1:0] tk_iss_notown;
  input wire tk_iss_keeps;
  input wire [CLIENT_W-1:0] tk_iss_sowner;
  input wire [WORDS-1:0] tk_iss_wbmiss;
  input wire tk_iss_fill_err;
  input wire [GRANULES-1:0] tk_iss_fpois;
  input wire [WAY_W-1:0] tk_iss_way;
  input wire [GRANULES-1:0] tk_iss_apois;
  input wire tk_iss_mnt;
  input wire tk_iss_minv;
  input wire tk_iss_msw;

  output wire tp_t1_valid;
  output wire [SET_W-1:0] tp_t1_set;
  output wire tp_t2_valid;
  output wire [TRK_W-1:0] tp_t2_trk;
  output wire [LADDR_W-1:0] tp_t2_laddr;
  output wire [WORDS-1:0] tp_t2_wmask;
  input wire [NT-1:0] tk_t2_dep;
  input wire [NT-1:0] tk_t2_dep_line;
  input wire tk_t2_wb_line;
  input wire [NT-1:0] tk_hold_vec;
  input wire [NUM_WAYS-1:0] tk_t2_held_ways;
  output wire [LADDR_W-1:0] ms_wpt_laddr;
  input wire ms_wpt_hit;

  output wire lb_ra_valid;
  output wire [TRK_W-1:0] lb_ra_trk;
  input wire [LINE_W-1:0] lb_rdata;
  input wire [255:0] lb_amo_rdata;
  input wire [3:0] lb_amo_rpois;

  output wire sd_rd_en;
  output wire [SET_W-1:0] sd_rd_set;
  input wire [SHR_ROW_W-1:0] sd_rd_row;
  output wire sd_wr_en;
  output wire [SET_W-1:0] sd_wr_set;
  output wire [SHR_ROW_W-1:0] sd_wr_row;
  output wire sd_job_valid;
  output wire [TRK_W-1:0] sd_job_trk;
  output wire [LADDR_W-1:0] sd_job_laddr;
  output wire [NUM_CLIENTS-1:0] sd_job_vec;
  input wire sd_room;
  output wire oe_resv;
  input wire oe_room;

  input wire ms_vb_free;
  input wire [VB_W-1:0] ms_vb_free_id;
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
  output wire tp_up_report;
  output wire tp_up_resolve;
  output wire [LADDR_W-1:0] tp_up_laddr;

  output wire tp_resv_iss;
  output wire tp_resv_drop;

  output wire cm_valid_t3;
  output wire [TRK_W-1:0] cm_trk_t3;
  output wire [CLIENT_W-1:0] cm_src_t3;
  output wire [7:0] cm_txn_t3;
  output wire [2:0] cm_op_t3;
  output wire [LADDR_W-1:0] cm_laddr_t3;
  output wire [WORDS-1:0] cm_wmask_t3;
  input wire [NT*8-1:0] tk_txn_all;

  output wire ev_hit;
  output wire ev_miss;
  output wire log_tpar_valid;
  output wire [SET_W-1:0] log_tpar_set;
  output wire [WAY_W-1:0] log_tpar_way;
  output wire log_lost_valid;
  output wire [WORDS-1:0] log_lost_owned;
  output wire log_lost_dirty;

  // ---------------------------------------------------------------------------
  // Issue to T3
  // ---------------------------------------------------------------------------
  wire t1_valid;
  wire [TRK_W-1:0] t1_trk;
  wire [PASS_W-1:0] t1_pass;
  wire [2:0] t1_op;
  wire [SET_W-1:0] t1_set;
  wire t2_valid;
  wire [TRK_W-1:0] t2_trk;
  wire [PASS_W-1:0] t2_pass;
  wire [2:0] t2_op;
  wire [LADDR_W-1:0] t2_laddr;
  wire [WORDS-1:0] t2_wmask;
  wire t3_valid;
  wire [RB_W-1:0] t3_rb;

  shn_llc_tp_stage #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_stage (
      .clk             (clk),
      .rst_n           (rst_n),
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
      .t1_valid        (t1_valid),
      .t1_trk          (t1_trk),
      .t1_pass         (t1_pass),
      .t1_op           (t1_op),
      .t1_set          (t1_set),
      .t2_valid        (t2_valid),
      .t2_trk          (t2_trk),
      .t2_pass         (t2_pass),
      .t2_op           (t2_op),
      .t2_laddr        (t2_laddr),
      .t2_wmask        (t2_wmask),
      .t3_valid        (t3_valid),
      .t3_rb           (t3_rb)
  );

  wire needs_dat_iss = (tk_iss_pass == PASS_REQ) &&
                       ((tk_iss_op == REQ_V) || (tk_iss_op == REQ_S) ||
                        (tk_iss_op == REQ_ODATA) || (tk_iss_op == REQ_WTDATA));
  assign tp_resv_iss = tk_iss_valid && needs_dat_iss;

  // ---------------------------------------------------------------------------
  // T1: RAM reads and tag walk
  // ---------------------------------------------------------------------------
  assign tp_t1_valid = t1_valid;
  assign tp_t1_set   = t1_set;

  // The sharer directory registers its own read, so it is given the set in
  // the issue cycle.
  wire [SET_W-1:0] iss_set = tk_iss_laddr[SET_W-1:0];

  assign sd_rd_en  = tk_iss_valid;
  assign sd_rd_set = iss_set;

  wire t3_write;
  wire tag_we;
  wire [SET_W-1:0] wset_t3;
  wire [TAG_ROW_W-1:0] tag_rrow;
  wire [PLRU_W-1:0] plru_rrow;

  wire b1_valid;
  wire [SET_W-1:0] b1_set;
  wire [TAG_ROW_W-1:0] b1_tag;
  wire [PLRU_W-1:0] b1_plru;
  wire [SHR_ROW_W-1:0] b1_shr;

  shn_llc_tp_tags #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_tags (
      .clk         (clk),
      .rst_n       (rst_n),
      .tk_iss_valid(tk_iss_valid),
      .iss_set     (iss_set),
      .t1_valid    (t1_valid),
      .t3_set      (t3_rb[RB_LADDR+:SET_W]),
      .t3_write    (t3_write),
      .b1_tag      (b1_tag),
      .b1_plru     (b1_plru),
      .init_done   (init_done),
      .tag_we      (tag_we),
      .wset_t3     (wset_t3),
      .tag_rrow    (tag_rrow),
      .plru_rrow   (plru_rrow)
  );

  // ---------------------------------------------------------------------------
  // Line buffer read
  // ---------------------------------------------------------------------------
  // Payload and commit data are read in T2 and used in T3. The line buffer
  // registers the read, so it is presented in T1.
  wire t1_payload = (t1_op == REQ_WT) || (t1_op == REQ_WTDATA) || (t1_op == REQ_WB);
  assign lb_ra_valid = t1_valid && ((t1_pass != PASS_REQ) || t1_payload);
  assign lb_ra_trk   = t1_trk;

  // ---------------------------------------------------------------------------
  // T2
  // ---------------------------------------------------------------------------
  wire t3_hit;
  wire [WAY_W-1:0] t3_match_way;
  wire t3_perr;
  wire [WAY_W-1:0] t3_perr_way;
  wire [WAY_W-1:0] t3_vic_way;
  wire t3_vic_found;
  wire [NT-1:0] t3_dep_word;
  wire [NT-1:0] t3_dep_line;
  wire t3_wb_line;
  wire t3_wpt;
  wire [TAG_ROW_W-1:0] t3_tag_row;
  wire [PLRU_W-1:0] t3_plru_row;
  wire [SHR_ROW_W-1:0] t3_shr_row;

  shn_llc_tp_t2 #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_t2 (
      .clk            (clk),
      .rst_n          (rst_n),
      .t2_valid       (t2_valid),
      .t2_trk         (t2_trk),
      .t2_pass        (t2_pass),
      .t2_op          (t2_op),
      .t2_laddr       (t2_laddr),
      .t2_wmask       (t2_wmask),
      .tag_rrow       (tag_rrow),
      .plru_rrow      (plru_rrow),
      .shr_rrow       (sd_rd_row),
      .b1_valid       (b1_valid),
      .b1_set         (b1_set),
      .b1_tag         (b1_tag),
      .b1_plru        (b1_plru),
      .b1_shr         (b1_shr),
      .tp_t2_valid    (tp_t2_valid),
      .tp_t2_trk      (tp_t2_trk),
      .tp_t2_laddr    (tp_t2_laddr),
      .tp_t2_wmask    (tp_t2_wmask),
      .tk_t2_dep      (tk_t2_dep),
      .tk_t2_dep_line (tk_t2_dep_line),
      .tk_t2_wb_line  (tk_t2_wb_line),
      .tk_t2_held_ways(tk_t2_held_ways),
      .ms_wpt_laddr   (ms_wpt_laddr),
      .ms_wpt_hit     (ms_wpt_hit),
      .t3_hit_q       (t3_hit),
      .t3_match_way_q (t3_match_way),
      .t3_perr_q      (t3_perr),
      .t3_perr_way_q  (t3_perr_way),
      .t3_vic_way_q   (t3_vic_way),
      .t3_vic_found_q (t3_vic_found),
      .t3_dep_q       (t3_dep_word),
      .t3_dep_line_q  (t3_dep_line),
      .t3_wb_line_q   (t3_wb_line),
      .t3_wpt_q       (t3_wpt),
      .t3_tag_row_q   (t3_tag_row),
      .t3_plru_row_q  (t3_plru_row),
      .t3_shr_row_q   (t3_shr_row)
  );

  // ---------------------------------------------------------------------------
  // T3
  // ---------------------------------------------------------------------------
  wire [SHR_ROW_W-1:0] n_shr_row;

  shn_llc_tp_t3 #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS),
      .SHARERS_EN  (SHARERS_EN)
  ) u_t3 (
      .clk              (clk),
      .rst_n            (rst_n),
      .init_done        (init_done),
      .t3_valid         (t3_valid),
      .t3_trk           (t3_rb[RB_TRK+:TRK_W]),
      .t3_pass          (t3_rb[RB_PASS+:PASS_W]),
      .t3_reported      (t3_rb[RB_REPORTED]),
      .t3_op            (t3_rb[RB_OP+:3]),
      .t3_wmask         (t3_rb[RB_WMASK+:WORDS]),
      .t3_laddr         (t3_rb[RB_LADDR+:LADDR_W]),
      .t3_src           (t3_rb[RB_SRC+:CLIENT_W]),
      .t3_amo_op        (t3_rb[RB_AMO_OP+:3]),
      .t3_amo_size      (t3_rb[RB_AMO_SIZE]),
      .t3_be            (t3_rb[RB_BE+:LINE_BYTES]),
      .t3_fwd           (t3_rb[RB_FWD+:WORDS]),
      .t3_notown        (t3_rb[RB_NOTOWN+:WORDS]),
      .t3_keeps         (t3_rb[RB_KEEPS]),
      .t3_sowner        (t3_rb[RB_SOWNER+:CLIENT_W]),
      .t3_wbmiss        (t3_rb[RB_WBMISS+:WORDS]),
      .t3_fill_err      (t3_rb[RB_FILL_ERR]),
      .t3_fpois         (t3_rb[RB_FPOIS+:GRANULES]),
      .t3_entry_way     (t3_rb[RB_WAY+:WAY_W]),
      .t3_apois         (t3_rb[RB_APOIS+:GRANULES]),
      .t3_mnt           (t3_rb[RB_MNT]),
      .t3_minv          (t3_rb[RB_MINV]),
      .t3_msw           (t3_rb[RB_MSW]),
      .t3_hit           (t3_hit),
      .t3_match_way     (t3_match_way),
      .t3_perr          (t3_perr),
      .t3_perr_way      (t3_perr_way),
      .t3_vic_way       (t3_vic_way),
      .t3_vic_found     (t3_vic_found),
      .t3_dep_word      (t3_dep_word),
      .t3_dep_line      (t3_dep_line),
      .t3_wb_line       (t3_wb_line),
      .t3_wpt           (t3_wpt),
      .t3_tag_row       (t3_tag_row),
      .t3_plru_row      (t3_plru_row),
      .t3_shr_row       (t3_shr_row),
      .tk_hold_vec      (tk_hold_vec),
      .oe_room          (oe_room),
      .sd_room          (sd_room),
      .ms_vb_free       (ms_vb_free),
      .ms_vb_free_id    (ms_vb_free_id),
      .lb_rdata         (lb_rdata),
      .lb_amo_rdata     (lb_amo_rdata),
      .lb_amo_rpois     (lb_amo_rpois),
      .tk_txn_all       (tk_txn_all),
      .t3_write         (t3_write),
      .n_shr_row        (n_shr_row),
      .b1_valid_q       (b1_valid),
      .b1_set_q         (b1_set),
      .b1_tag_q         (b1_tag),
      .b1_plru_q        (b1_plru),
      .b1_shr_q         (b1_shr),
      .sd_job_valid     (sd_job_valid),
      .sd_job_trk       (sd_job_trk),
      .sd_job_laddr     (sd_job_laddr),
      .sd_job_vec       (sd_job_vec),
      .oe_resv          (oe_resv),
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
      .tp_resv_drop     (tp_resv_drop),
      .cm_valid_t3      (cm_valid_t3),
      .cm_trk_t3        (cm_trk_t3),
      .cm_src_t3        (cm_src_t3),
      .cm_txn_t3        (cm_txn_t3),
      .cm_op_t3         (cm_op_t3),
      .cm_laddr_t3      (cm_laddr_t3),
      .cm_wmask_t3      (cm_wmask_t3),
      .ev_hit           (ev_hit),
      .ev_miss          (ev_miss),
      .log_tpar_valid   (log_tpar_valid),
      .log_tpar_set     (log_tpar_set),
      .log_tpar_way     (log_tpar_way),
      .log_lost_valid   (log_lost_valid),
      .log_lost_owned   (log_lost_owned),
      .log_lost_dirty   (log_lost_dirty)
  );

  // ---------------------------------------------------------------------------
  // Sharer writes
  // ---------------------------------------------------------------------------
  assign sd_wr_en  = tag_we;
  assign sd_wr_set = wset_t3;
  assign sd_wr_row = init_done ? n_shr_row : {SHR_ROW_W{1'b0}};

endmodule
