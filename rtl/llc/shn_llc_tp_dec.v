// ============================================================================
// shn_llc_tp_dec.v : tag pipeline T3 decision
// ============================================================================

module shn_llc_tp_dec #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    t3_valid,
    t3_pass,
    t3_op,
    t3_wmask,
    t3_laddr,
    t3_src,
    t3_be,
    t3_fwd,
    t3_notown,
    t3_keeps,
    t3_sowner,
    t3_wbmiss,
    t3_fill_err,
    t3_fpois,
    t3_apois,
    t3_mnt,
    t3_minv,
    t3_msw,
    t3_way_perr,
    t3_hit,
    t3_perr,
    dep_any,
    t3_wpt,
    t3_vic_found,
    t3_vic_way,
    t3_hit_way,
    hit_ent,
    hit_shr,
    vic_ent,
    vic_shr,
    oe_room,
    sd_room,
    ms_vb_free,
    lb_rdata,
    lb_amo_rdata,
    lb_amo_rpois,
    wr_en,
    wr_way,
    wr_ent,
    wr_shr,
    plru_touch_en,
    plru_way,
    dk,
    park,
    fill_go,
    dp_cmd_valid,
    dp_cmd_op,
    dp_cmd_way,
    dp_cmd_wmask,
    dp_cmd_be,
    dp_cmd_wdata,
    dp_cmd_own_mask,
    dp_cmd_own_check,
    dp_cmd_wpoison,
    tp_up_next,
    tp_up_after,
    tp_up_rsp_op,
    tp_up_rsp_err,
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
    tp_up_vb_valid,
    tp_up_vb_write,
    tp_up_resolve,
    sd_job_valid,
    sd_job_laddr,
    sd_job_vec,
    oe_resv,
    ms_vb_alloc,
    ev_hit,
    ev_miss
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_data.vh"
  `include "shn_core.vh"

  localparam TE_W = TAG_W + WORDS + LS_W + 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire t3_valid;
  input wire [PASS_W-1:0] t3_pass;
  input wire [2:0] t3_op;
  input wire [WORDS-1:0] t3_wmask;
  input wire [LADDR_W-1:0] t3_laddr;
  input wire [CLIENT_W-1:0] t3_src;
  input wire [LINE_BYTES-1:0] t3_be;
  input wire [WORDS-1:0] t3_fwd;
  input wire [WORDS-1:0] t3_notown;
  input wire t3_keeps;
  input wire [CLIENT_W-1:0] t3_sowner;
  input wire [WORDS-1:0] t3_wbmiss;
  input wire t3_fill_err;
  input wire [GRANULES-1:0] t3_fpois;
  input wire [GRANULES-1:0] t3_apois;
  input wire t3_mnt;
  input wire t3_minv;
  input wire t3_msw;
  input wire t3_way_perr;
  input wire t3_hit;
  input wire t3_perr;
  input wire dep_any;
  input wire t3_wpt;
  input wire t3_vic_found;
  input wire [WAY_W-1:0] t3_vic_way;
  input wire [WAY_W-1:0] t3_hit_way;
  input wire [TE_W-1:0] hit_ent;
  input wire [NUM_CLIENTS-1:0] hit_shr;
  input wire [TE_W-1:0] vic_ent;
  input wire [NUM_CLIENTS-1:0] vic_shr;
  input wire oe_room;
  input wire sd_room;
  input wire ms_vb_free;
  input wire [LINE_W-1:0] lb_rdata;
  input wire [255:0] lb_amo_rdata;
  input wire [3:0] lb_amo_rpois;

  output reg wr_en;
  output wire [WAY_W-1:0] wr_way;
  output reg [TE_W-1:0] wr_ent;
  output reg [NUM_CLIENTS-1:0] wr_shr;
  output wire plru_touch_en;
  output wire [WAY_W-1:0] plru_way;
  output wire [DK_W-1:0] dk;
  output wire park;
  output wire fill_go;
  output reg dp_cmd_valid;
  output reg [1:0] dp_cmd_op;
  output wire [WAY_W-1:0] dp_cmd_way;
  output reg [WORDS-1:0] dp_cmd_wmask;
  output reg [LINE_BYTES-1:0] dp_cmd_be;
  output reg [LINE_W-1:0] dp_cmd_wdata;
  output reg [WORDS-1:0] dp_cmd_own_mask;
  output wire dp_cmd_own_check;
  output reg [GRANULES-1:0] dp_cmd_wpoison;
  output reg [NX_W-1:0] tp_up_next;
  output wire [AF_W-1:0] tp_up_after;
  output reg [3:0] tp_up_rsp_op;
  output reg [3:0] tp_up_rsp_err;
  output wire tp_up_wpt;
  output wire tp_up_retry_vb;
  output wire [RR_W-1:0] tp_up_retry_rsc;
  output reg [WORDS-1:0] tp_up_hold_words;
  output wire tp_up_park_hold;
  output wire tp_up_w_dp;
  output wire tp_up_w_own;
  output wire tp_up_w_inv;
  output wire tp_up_w_fill;
  output wire tp_up_w_vdp;
  output reg tp_up_way_valid;
  output wire [WAY_W-1:0] tp_up_way;
  output wire [WORDS-1:0] tp_up_fwd_words;
  output wire tp_up_vic_act;
  output wire tp_up_vb_valid;
  output wire tp_up_vb_write;
  output wire tp_up_resolve;
  output wire sd_job_valid;
  output wire [LADDR_W-1:0] sd_job_laddr;
  output wire [NUM_CLIENTS-1:0] sd_job_vec;
  output wire oe_resv;
  output wire ms_vb_alloc;
  output wire ev_hit;
  output wire ev_miss;

  `include "shn_gran.vh"

  // ---------------------------------------------------------------------------
  // Request pass
  // ---------------------------------------------------------------------------
  wire req_wr_en;
  wire [TE_W-1:0] req_wr_ent;
  wire [NUM_CLIENTS-1:0] req_wr_shr;
  wire req_dp_cmd_valid;
  wire [1:0] req_dp_cmd_op;
  wire [WORDS-1:0] req_dp_cmd_wmask;
  wire [WORDS-1:0] req_dp_cmd_own_mask;
  wire [NX_W-1:0] req_tp_up_next;
  wire [3:0] req_tp_up_rsp_op;
  wire [3:0] req_tp_up_rsp_err;
  wire [WORDS-1:0] req_tp_up_hold_words;
  wire req_tp_up_way_valid;

  shn_llc_tp_dec_req #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_req (
      .t3_valid        (t3_valid),
      .t3_pass         (t3_pass),
      .t3_op           (t3_op),
      .t3_wmask        (t3_wmask),
      .t3_laddr        (t3_laddr),
      .t3_src          (t3_src),
      .t3_mnt          (t3_mnt),
      .t3_minv         (t3_minv),
      .t3_msw          (t3_msw),
      .t3_way_perr     (t3_way_perr),
      .t3_hit          (t3_hit),
      .t3_perr         (t3_perr),
      .dep_any         (dep_any),
      .t3_wpt          (t3_wpt),
      .t3_vic_found    (t3_vic_found),
      .t3_vic_way      (t3_vic_way),
      .t3_hit_way      (t3_hit_way),
      .hit_ent         (hit_ent),
      .hit_shr         (hit_shr),
      .vic_ent         (vic_ent),
      .vic_shr         (vic_shr),
      .oe_room         (oe_room),
      .sd_room         (sd_room),
      .ms_vb_free      (ms_vb_free),
      .wr_en           (req_wr_en),
      .wr_way          (wr_way),
      .wr_ent          (req_wr_ent),
      .wr_shr          (req_wr_shr),
      .plru_touch_en   (plru_touch_en),
      .plru_way        (plru_way),
      .dk              (dk),
      .park            (park),
      .fill_go         (fill_go),
      .dp_cmd_valid    (req_dp_cmd_valid),
      .dp_cmd_op       (req_dp_cmd_op),
      .dp_cmd_way      (dp_cmd_way),
      .dp_cmd_wmask    (req_dp_cmd_wmask),
      .dp_cmd_own_mask (req_dp_cmd_own_mask),
      .dp_cmd_own_check(dp_cmd_own_check),
      .tp_up_next      (req_tp_up_next),
      .tp_up_after     (tp_up_after),
      .tp_up_rsp_op    (req_tp_up_rsp_op),
      .tp_up_rsp_err   (req_tp_up_rsp_err),
      .tp_up_wpt       (tp_up_wpt),
      .tp_up_retry_vb  (tp_up_retry_vb),
      .tp_up_retry_rsc (tp_up_retry_rsc),
      .tp_up_hold_words(req_tp_up_hold_words),
      .tp_up_park_hold (tp_up_park_hold),
      .tp_up_w_dp      (tp_up_w_dp),
      .tp_up_w_own     (tp_up_w_own),
      .tp_up_w_inv     (tp_up_w_inv),
      .tp_up_w_fill    (tp_up_w_fill),
      .tp_up_w_vdp     (tp_up_w_vdp),
      .tp_up_way_valid (req_tp_up_way_valid),
      .tp_up_way       (tp_up_way),
      .tp_up_fwd_words (tp_up_fwd_words),
      .tp_up_vic_act   (tp_up_vic_act),
      .tp_up_vb_valid  (tp_up_vb_valid),
      .tp_up_vb_write  (tp_up_vb_write),
      .tp_up_resolve   (tp_up_resolve),
      .sd_job_valid    (sd_job_valid),
      .sd_job_laddr    (sd_job_laddr),
      .sd_job_vec      (sd_job_vec),
      .oe_resv         (oe_resv),
      .ms_vb_alloc     (ms_vb_alloc),
      .ev_hit          (ev_hit),
      .ev_miss         (ev_miss)
  );

  // ---------------------------------------------------------------------------
  // Commit and install passes
  // ---------------------------------------------------------------------------
  wire upd_wr_en;
  wire [TE_W-1:0] upd_wr_ent;
  wire [NUM_CLIENTS-1:0] upd_wr_shr;
  wire upd_dp_cmd_valid;
  wire [1:0] upd_dp_cmd_op;
  wire [WORDS-1:0] upd_dp_cmd_wmask;
  wire [LINE_BYTES-1:0] upd_dp_cmd_be;
  wire [GRANULES-1:0] upd_dp_cmd_wpoison;
  wire [WORDS-1:0] upd_dp_cmd_own_mask;
  wire [NX_W-1:0] upd_tp_up_next;
  wire [3:0] upd_tp_up_rsp_op;
  wire [3:0] upd_tp_up_rsp_err;
  wire [WORDS-1:0] upd_tp_up_hold_words;
  wire upd_tp_up_way_valid;

  shn_llc_tp_dec_upd #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_upd (
      .t3_valid        (t3_valid),
      .t3_pass         (t3_pass),
      .t3_op           (t3_op),
      .t3_wmask        (t3_wmask),
      .t3_tag          (t3_laddr[LADDR_W-1:SET_W]),
      .t3_src          (t3_src),
      .t3_be           (t3_be),
      .t3_fwd          (t3_fwd),
      .t3_notown       (t3_notown),
      .t3_keeps        (t3_keeps),
      .t3_sowner       (t3_sowner),
      .t3_wbmiss       (t3_wbmiss),
      .t3_fill_err     (t3_fill_err),
      .t3_fpois        (t3_fpois),
      .t3_apois        (t3_apois),
      .hit_ent         (hit_ent),
      .hit_shr         (hit_shr),
      .wr_en           (upd_wr_en),
      .wr_ent          (upd_wr_ent),
      .wr_shr          (upd_wr_shr),
      .dp_cmd_valid    (upd_dp_cmd_valid),
      .dp_cmd_op       (upd_dp_cmd_op),
      .dp_cmd_wmask    (upd_dp_cmd_wmask),
      .dp_cmd_be       (upd_dp_cmd_be),
      .dp_cmd_wpoison  (upd_dp_cmd_wpoison),
      .dp_cmd_own_mask (upd_dp_cmd_own_mask),
      .tp_up_next      (upd_tp_up_next),
      .tp_up_rsp_op    (upd_tp_up_rsp_op),
      .tp_up_rsp_err   (upd_tp_up_rsp_err),
      .tp_up_hold_words(upd_tp_up_hold_words),
      .tp_up_way_valid (upd_tp_up_way_valid)
  );

  // ---------------------------------------------------------------------------
  // Pass select and data
  // ---------------------------------------------------------------------------
  always @(*) begin
    if (t3_pass == PASS_REQ) begin
      wr_en            = req_wr_en;
      wr_ent           = req_wr_ent;
      wr_shr           = req_wr_shr;
      dp_cmd_valid     = req_dp_cmd_valid;
      dp_cmd_op        = req_dp_cmd_op;
      dp_cmd_wmask     = req_dp_cmd_wmask;
      dp_cmd_be        = t3_be;
      dp_cmd_wpoison   = {GRANULES{1'b0}};
      dp_cmd_own_mask  = req_dp_cmd_own_mask;
      tp_up_next       = req_tp_up_next;
      tp_up_rsp_op     = req_tp_up_rsp_op;
      tp_up_rsp_err    = req_tp_up_rsp_err;
      tp_up_hold_words = req_tp_up_hold_words;
      tp_up_way_valid  = req_tp_up_way_valid;
    end else begin
      wr_en            = upd_wr_en;
      wr_ent           = upd_wr_ent;
      wr_shr           = upd_wr_shr;
      dp_cmd_valid     = upd_dp_cmd_valid;
      dp_cmd_op        = upd_dp_cmd_op;
      dp_cmd_wmask     = upd_dp_cmd_wmask;
      dp_cmd_be        = upd_dp_cmd_be;
      dp_cmd_wpoison   = upd_dp_cmd_wpoison;
      dp_cmd_own_mask  = upd_dp_cmd_own_mask;
      tp_up_next       = upd_tp_up_next;
      tp_up_rsp_op     = upd_tp_up_rsp_op;
      tp_up_rsp_err    = upd_tp_up_rsp_err;
      tp_up_hold_words = upd_tp_up_hold_words;
      tp_up_way_valid  = upd_tp_up_way_valid;
    end
    dp_cmd_wdata = lb_rdata;

    // atomics take their operand chunk and its poison from the operand bank
    if (dp_cmd_op == DOP_AMO) begin
      dp_cmd_wdata   = {CHUNKS{lb_amo_rdata}};
      dp_cmd_wpoison = {CHUNKS{lb_amo_rpois}} & word_gran(dp_cmd_wmask);
    end

    // poisoned payload or owner data stays poisoned in the array
    if (dp_cmd_op == DOP_WRITE) begin
      dp_cmd_wpoison = dp_cmd_wpoison | (t3_apois & word_gran(dp_cmd_wmask & ~dp_cmd_own_mask));
    end
  end

endmodule
