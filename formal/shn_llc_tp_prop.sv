// ============================================================================
// shn_llc_tp_prop.sv : tag pipeline line state and ownership proof
// ============================================================================

module shn_llc_tp_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12,
    parameter NUM_VBUFS    = 2,
    parameter SHARERS_EN   = 1
) (
    clk,
    rst_n,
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
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_wb_line,
    tk_hold_vec,
    tk_t2_held_ways,
    ms_wpt_hit,
    lb_rdata,
    lb_amo_rdata,
    lb_amo_rpois,
    sd_room,
    oe_room,
    ms_vb_free,
    ms_vb_free_id,
    tk_txn_all,
    mark,
    wb_release
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_data.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam DP_TAG_W = TRK_W + DK_W;
  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TE_OWN_LSB = TAG_W;
  localparam TE_ST_LSB = TAG_W + WORDS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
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
  input wire [NT-1:0] tk_t2_dep;
  input wire [NT-1:0] tk_t2_dep_line;
  input wire tk_t2_wb_line;
  input wire [NT-1:0] tk_hold_vec;
  input wire [NUM_WAYS-1:0] tk_t2_held_ways;
  input wire ms_wpt_hit;
  input wire [LINE_W-1:0] lb_rdata;
  input wire [255:0] lb_amo_rdata;
  input wire [3:0] lb_amo_rpois;
  input wire sd_room;
  input wire oe_room;
  input wire ms_vb_free;
  input wire [VB_W-1:0] ms_vb_free_id;
  input wire [NT*8-1:0] tk_txn_all;
  input wire mark;
  input wire wb_release;

  // ---------------------------------------------------------------------------
  // Tag pipeline and sharer RAM
  // ---------------------------------------------------------------------------

  wire                   init_done;
  wire                   tp_t1_valid;
  wire [      SET_W-1:0] tp_t1_set;
  wire                   tp_t2_valid;
  wire [      TRK_W-1:0] tp_t2_trk;
  wire [    LADDR_W-1:0] tp_t2_laddr;
  wire [      WORDS-1:0] tp_t2_wmask;
  wire [    LADDR_W-1:0] ms_wpt_laddr;
  wire                   lb_ra_valid;
  wire [      TRK_W-1:0] lb_ra_trk;
  wire                   sd_rd_en;
  wire [      SET_W-1:0] sd_rd_set;
  wire                   sd_wr_en;
  wire [      SET_W-1:0] sd_wr_set;
  wire [  SHR_ROW_W-1:0] sd_wr_row;
  wire                   sd_job_valid;
  wire [      TRK_W-1:0] sd_job_trk;
  wire [    LADDR_W-1:0] sd_job_laddr;
  wire [NUM_CLIENTS-1:0] sd_job_vec;
  wire                   oe_resv;
  wire                   ms_vb_alloc;
  wire [    LADDR_W-1:0] ms_vb_alloc_laddr;
  wire                   ms_fill_valid;
  wire [      TRK_W-1:0] ms_fill_trk;
  wire [    LADDR_W-1:0] ms_fill_laddr;
  wire                   dp_cmd_valid;
  wire [            1:0] dp_cmd_op;
  wire [      SET_W-1:0] dp_cmd_set;
  wire [      WAY_W-1:0] dp_cmd_way;
  wire [      WORDS-1:0] dp_cmd_wmask;
  wire [ LINE_BYTES-1:0] dp_cmd_be;
  wire [     LINE_W-1:0] dp_cmd_wdata;
  wire [      WORDS-1:0] dp_cmd_own_mask;
  wire [   CLIENT_W-1:0] dp_cmd_owner;
  wire                   dp_cmd_own_check;
  wire [            2:0] dp_cmd_amo_op;
  wire                   dp_cmd_amo_size;
  wire [   GRANULES-1:0] dp_cmd_wpoison;
  wire [   DP_TAG_W-1:0] dp_cmd_tag;
  wire                   tp_up_valid;
  wire [      TRK_W-1:0] tp_up_trk;
  wire [       NX_W-1:0] tp_up_next;
  wire [       AF_W-1:0] tp_up_after;
  wire [            3:0] tp_up_rsp_op;
  wire [            3:0] tp_up_rsp_err;
  wire [         NT-1:0] tp_up_dep;
  wire                   tp_up_wpt;
  wire                   tp_up_retry_vb;
  wire [       RR_W-1:0] tp_up_retry_rsc;
  wire [      WORDS-1:0] tp_up_hold_words;
  wire                   tp_up_park_hold;
  wire                   tp_up_w_dp;
  wire                   tp_up_w_own;
  wire                   tp_up_w_inv;
  wire                   tp_up_w_fill;
  wire                   tp_up_w_vdp;
  wire                   tp_up_way_valid;
  wire [      WAY_W-1:0] tp_up_way;
  wire [      WORDS-1:0] tp_up_fwd_words;
  wire                   tp_up_vic_act;
  wire [    LADDR_W-1:0] tp_up_vic_laddr;
  wire [      WORDS-1:0] tp_up_vic_owned;
  wire                   tp_up_vb_valid;
  wire [       VB_W-1:0] tp_up_vb_id;
  wire                   tp_up_vb_write;
  wire                   tp_up_report;
  wire                   tp_up_resolve;
  wire [    LADDR_W-1:0] tp_up_laddr;
  wire                   tp_resv_iss;
  wire                   tp_resv_drop;
  wire                   cm_valid_t3;
  wire [      TRK_W-1:0] cm_trk_t3;
  wire [   CLIENT_W-1:0] cm_src_t3;
  wire [            7:0] cm_txn_t3;
  wire [            2:0] cm_op_t3;
  wire [    LADDR_W-1:0] cm_laddr_t3;
  wire [      WORDS-1:0] cm_wmask_t3;
  wire                   ev_hit;
  wire                   ev_miss;
  wire                   log_tpar_valid;
  wire [      SET_W-1:0] log_tpar_set;
  wire [      WAY_W-1:0] log_tpar_way;
  wire [  SHR_ROW_W-1:0] sd_rd_row;

  // ---------------------------------------------------------------------------
  // Reset and issue
  // ---------------------------------------------------------------------------
  // Passes are issued only after the tag walk, and never to the set of the
  // pass issued in the cycle before (S3, proved on the issue logic). A line
  // operation carries OP_MAINT and the whole line, and only a line operation
  // looks up by set and way. Other fields of a pass are free.

  wire                   t1_valid = u_dut.t1_valid;
  wire [      TRK_W-1:0] t1_trk = u_dut.t1_trk;
  wire [     PASS_W-1:0] t1_pass = u_dut.t1_pass;
  wire [            2:0] t1_op = u_dut.t1_op;
  reg                    started_q = 1'b0;
  reg                    iss_last_q;
  reg  [      SET_W-1:0] iss_set_q;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iss_last_q <= 1'b0;
      iss_set_q  <= {SET_W{1'b0}};
    end else begin
      iss_last_q <= tk_iss_valid;
      iss_set_q  <= tk_iss_laddr[SET_W-1:0];
    end
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
    assume (!tk_iss_valid || init_done);
    assume (!tk_iss_valid || !iss_last_q || tk_iss_laddr[SET_W-1:0] != iss_set_q);
    assume (tk_iss_pass != 2'd3);
    if (t1_valid) begin
      assume (tk_iss_mnt == (t1_op == OP_MAINT));
      assume (!tk_iss_mnt || tk_iss_wmask == {WORDS{1'b1}});
      assume (!tk_iss_msw || tk_iss_mnt);
    end
  end

  // ---------------------------------------------------------------------------
  // Followed ReqWB
  // ---------------------------------------------------------------------------
  // One ReqWB pass that clears owned words, picked by mark, is followed
  // until its commit pass has passed T3 or its hold is released. A tracker
  // has one pass in flight, the followed tracker issues only its commit
  // pass, and that pass carries the line and way of its first pass and
  // restores only words that pass cleared. No other ReqWB takes a commit
  // pass. While the hold is live, the T2 lookup of every other pass counts
  // it, as the hold lookup proof shows, and T3 sees it in tk_hold_vec. No
  // ReqS or line operation of another tracker commits on the held line,
  // because either would have held the whole line before the ReqWB pass.

  reg wb_live_q;
  reg wb_done_q;
  reg wb_cpend_q;
  reg [TRK_W-1:0] wb_trk_q;
  reg [LADDR_W-1:0] wb_laddr_q;
  reg [WORDS-1:0] wb_words_q;
  reg [WAY_W-1:0] wb_way_q;

  wire t3_valid = u_dut.u_t3.t3_valid;
  wire [TRK_W-1:0] t3_trk = u_dut.u_t3.t3_trk;
  wire wb_take = tp_up_valid && (u_dut.u_t3.t3_pass == PASS_REQ) && (u_dut.u_t3.t3_op == REQ_WB) &&
                 (tp_up_next == NX_WAIT) && !tp_up_park_hold && (tp_up_hold_words != {WORDS{1'b0}});
  wire iss_wb_trk = tk_iss_valid && (tk_iss_trk == wb_trk_q);
  wire wb_rel = wb_live_q && wb_release && !wb_cpend_q && !iss_wb_trk;
  wire wb_live = wb_live_q && !wb_rel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_live_q  <= 1'b0;
      wb_done_q  <= 1'b0;
      wb_cpend_q <= 1'b0;
    end else if (!wb_live_q) begin
      if (!wb_done_q && wb_take && mark) begin
        wb_live_q <= 1'b1;
        wb_done_q <= 1'b1;
      end
    end else if (wb_rel || (t3_valid && t3_trk == wb_trk_q)) begin
      wb_live_q  <= 1'b0;
      wb_cpend_q <= 1'b0;
    end else if (iss_wb_trk) begin
      wb_cpend_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!wb_live_q && wb_take) begin
      wb_trk_q   <= t3_trk;
      wb_laddr_q <= u_dut.u_t3.t3_laddr;
      wb_words_q <= tp_up_hold_words;
      wb_way_q   <= tp_up_way;
    end
  end

  reg [NT-1:0] busy_q;
  integer y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {NT{1'b0}};
    end else begin
      for (y = 0; y < NT; y = y + 1) begin
        if (tk_iss_valid && tk_iss_trk == y) begin
          busy_q[y] <= 1'b1;
        end else if (t3_valid && t3_trk == y) begin
          busy_q[y] <= 1'b0;
        end
      end
    end
  end

  wire t1_wb_trk = t1_valid && (t1_trk == wb_trk_q);

  always @(*) begin
    assume (!tk_iss_valid || !busy_q[tk_iss_trk]);
    if (tk_iss_valid && tk_iss_pass == PASS_COMMIT && tk_iss_op == REQ_WB) begin
      assume (wb_live_q && iss_wb_trk && !wb_cpend_q);
    end
    if (wb_live_q && iss_wb_trk) begin
      assume (!wb_cpend_q && tk_iss_pass == PASS_COMMIT && tk_iss_op == REQ_WB);
      assume (tk_iss_laddr == wb_laddr_q);
    end
    if (wb_live_q && t1_wb_trk) begin
      assume (!tk_iss_msw);
      assume (tk_iss_way == wb_way_q);
      assume ((tk_iss_wbmiss & ~wb_words_q) == {WORDS{1'b0}});
    end
    if (wb_live_q && t3_valid && t3_trk != wb_trk_q && u_dut.u_t3.t3_pass != PASS_REQ &&
        u_dut.u_t3.t3_laddr[SET_W-1:0] == wb_laddr_q[SET_W-1:0]) begin
      if (u_dut.u_t3.t3_laddr == wb_laddr_q) begin
        assume (u_dut.u_t3.t3_op != REQ_S && u_dut.u_t3.t3_op != OP_MAINT);
      end
    end
    if (wb_live) begin
      assume (tk_hold_vec[wb_trk_q]);
      if (tp_t2_valid && tp_t2_trk != wb_trk_q &&
          tp_t2_laddr[SET_W-1:0] == wb_laddr_q[SET_W-1:0]) begin
        assume (tk_t2_held_ways[wb_way_q]);
        if (tp_t2_laddr == wb_laddr_q) begin
          assume (tk_t2_dep_line[wb_trk_q] && tk_t2_wb_line);
          assume ((tp_t2_wmask & wb_words_q) == {WORDS{1'b0}} || tk_t2_dep[wb_trk_q]);
        end
      end
    end
  end

  // A commit or install pass finds its line where the pass that took its
  // hold left it, which free passes would not keep: an install pass the
  // fill-pending way of its miss, a commit pass its held line.
  wire [TE_W-1:0] t3_ent = u_dut.u_t3.hit_ent;
  wire t3_tag_ok = t3_ent[TAG_W-1:0] == u_dut.u_t3.t3_laddr[LADDR_W-1:SET_W];
  wire [LS_W-1:0] t3_ent_st = t3_ent[TE_ST_LSB+:LS_W];

  always @(*) begin
    if (u_dut.u_t3.t3_valid && u_dut.u_t3.t3_pass == PASS_INSTALL) begin
      assume (t3_tag_ok && t3_ent_st == LS_FILL);
    end
    if (u_dut.u_t3.t3_valid && u_dut.u_t3.t3_pass == PASS_COMMIT) begin
      assume (t3_tag_ok && t3_ent_st != LS_I && t3_ent_st != LS_FILL);
    end
  end

  // The sharer read is presented in the issue cycle and made in the next,
  // as in the sharer directory. Its write lands at once here, which is what
  // the directory's bypass shows at its ports.
  reg             shr_re_q;
  reg [SET_W-1:0] shr_rset_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shr_re_q   <= 1'b0;
      shr_rset_q <= {SET_W{1'b0}};
    end else begin
      shr_re_q   <= sd_rd_en;
      shr_rset_q <= sd_rd_set;
    end
  end

  shn_ram_1r1w #(
      .DEPTH  (NUM_SETS),
      .WIDTH  (SHR_ROW_W),
      .WMASK_W(1)
  ) u_shr_ram (
      .clk  (clk),
      .re   (shr_re_q),
      .raddr(shr_rset_q),
      .rdata(sd_rd_row),
      .we   (sd_wr_en),
      .waddr(sd_wr_set),
      .wdata(sd_wr_row),
      .wmask(1'b1)
  );

  shn_llc_tp #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_VBUFS   (NUM_VBUFS),
      .SHARERS_EN  (SHARERS_EN)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .sd_rd_row(sd_rd_row),
      .tk_iss_valid(tk_iss_valid),
      .tk_iss_trk(tk_iss_trk),
      .tk_iss_pass(tk_iss_pass),
      .tk_iss_replay(tk_iss_replay),
      .tk_iss_reported(tk_iss_reported),
      .tk_iss_op(tk_iss_op),
      .tk_iss_wmask(tk_iss_wmask),
      .tk_iss_laddr(tk_iss_laddr),
      .tk_iss_src(tk_iss_src),
      .tk_iss_amo_op(tk_iss_amo_op),
      .tk_iss_amo_size(tk_iss_amo_size),
      .tk_iss_be(tk_iss_be),
      .tk_iss_fwd_words(tk_iss_fwd_words),
      .tk_iss_notown(tk_iss_notown),
      .tk_iss_keeps(tk_iss_keeps),
      .tk_iss_sowner(tk_iss_sowner),
      .tk_iss_wbmiss(tk_iss_wbmiss),
      .tk_iss_fill_err(tk_iss_fill_err),
      .tk_iss_fpois(tk_iss_fpois),
      .tk_iss_way(tk_iss_way),
      .tk_iss_apois(tk_iss_apois),
      .tk_iss_mnt(tk_iss_mnt),
      .tk_iss_minv(tk_iss_minv),
      .tk_iss_msw(tk_iss_msw),
      .tk_t2_dep(tk_t2_dep),
      .tk_t2_dep_line(tk_t2_dep_line),
      .tk_t2_wb_line(tk_t2_wb_line),
      .tk_hold_vec(tk_hold_vec),
      .tk_t2_held_ways(tk_t2_held_ways),
      .ms_wpt_hit(ms_wpt_hit),
      .lb_rdata(lb_rdata),
      .lb_amo_rdata(lb_amo_rdata),
      .lb_amo_rpois(lb_amo_rpois),
      .sd_room(sd_room),
      .oe_room(oe_room),
      .ms_vb_free(ms_vb_free),
      .ms_vb_free_id(ms_vb_free_id),
      .tk_txn_all(tk_txn_all),
      .init_done(init_done),
      .tp_t1_valid(tp_t1_valid),
      .tp_t1_set(tp_t1_set),
      .tp_t2_valid(tp_t2_valid),
      .tp_t2_trk(tp_t2_trk),
      .tp_t2_laddr(tp_t2_laddr),
      .tp_t2_wmask(tp_t2_wmask),
      .ms_wpt_laddr(ms_wpt_laddr),
      .lb_ra_valid(lb_ra_valid),
      .lb_ra_trk(lb_ra_trk),
      .sd_rd_en(sd_rd_en),
      .sd_rd_set(sd_rd_set),
      .sd_wr_en(sd_wr_en),
      .sd_wr_set(sd_wr_set),
      .sd_wr_row(sd_wr_row),
      .sd_job_valid(sd_job_valid),
      .sd_job_trk(sd_job_trk),
      .sd_job_laddr(sd_job_laddr),
      .sd_job_vec(sd_job_vec),
      .oe_resv(oe_resv),
      .ms_vb_alloc(ms_vb_alloc),
      .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
      .ms_fill_valid(ms_fill_valid),
      .ms_fill_trk(ms_fill_trk),
      .ms_fill_laddr(ms_fill_laddr),
      .dp_cmd_valid(dp_cmd_valid),
      .dp_cmd_op(dp_cmd_op),
      .dp_cmd_set(dp_cmd_set),
      .dp_cmd_way(dp_cmd_way),
      .dp_cmd_wmask(dp_cmd_wmask),
      .dp_cmd_be(dp_cmd_be),
      .dp_cmd_wdata(dp_cmd_wdata),
      .dp_cmd_own_mask(dp_cmd_own_mask),
      .dp_cmd_owner(dp_cmd_owner),
      .dp_cmd_own_check(dp_cmd_own_check),
      .dp_cmd_amo_op(dp_cmd_amo_op),
      .dp_cmd_amo_size(dp_cmd_amo_size),
      .dp_cmd_wpoison(dp_cmd_wpoison),
      .dp_cmd_tag(dp_cmd_tag),
      .tp_up_valid(tp_up_valid),
      .tp_up_trk(tp_up_trk),
      .tp_up_next(tp_up_next),
      .tp_up_after(tp_up_after),
      .tp_up_rsp_op(tp_up_rsp_op),
      .tp_up_rsp_err(tp_up_rsp_err),
      .tp_up_dep(tp_up_dep),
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
      .tp_up_vic_laddr(tp_up_vic_laddr),
      .tp_up_vic_owned(tp_up_vic_owned),
      .tp_up_vb_valid(tp_up_vb_valid),
      .tp_up_vb_id(tp_up_vb_id),
      .tp_up_vb_write(tp_up_vb_write),
      .tp_up_report(tp_up_report),
      .tp_up_resolve(tp_up_resolve),
      .tp_up_laddr(tp_up_laddr),
      .tp_resv_iss(tp_resv_iss),
      .tp_resv_drop(tp_resv_drop),
      .cm_valid_t3(cm_valid_t3),
      .cm_trk_t3(cm_trk_t3),
      .cm_src_t3(cm_src_t3),
      .cm_txn_t3(cm_txn_t3),
      .cm_op_t3(cm_op_t3),
      .cm_laddr_t3(cm_laddr_t3),
      .cm_wmask_t3(cm_wmask_t3),
      .ev_hit(ev_hit),
      .ev_miss(ev_miss),
      .log_tpar_valid(log_tpar_valid),
      .log_tpar_set(log_tpar_set),
      .log_tpar_way(log_tpar_way)
  );

  // ---------------------------------------------------------------------------
  // Written line state
  // ---------------------------------------------------------------------------
  // Checked on every tag and sharer row that T3 writes after the walk.

  wire    [NUM_WAYS*TE_W-1:0] tag_wrow = u_dut.u_t3.n_tag_row;
  reg                         own_shr_bad;
  reg                         s_shr_bad;
  integer                     w;

  always @(*) begin
    own_shr_bad = 1'b0;
    s_shr_bad   = 1'b0;
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      if ((tag_wrow[w*TE_W+TE_ST_LSB+:LS_W] != LS_I) &&
          (tag_wrow[w*TE_W+TE_OWN_LSB+:WORDS] != {WORDS{1'b0}}) &&
          (sd_wr_row[w*NUM_CLIENTS+:NUM_CLIENTS] != {NUM_CLIENTS{1'b0}})) begin
        own_shr_bad = 1'b1;
      end
      if ((tag_wrow[w*TE_W+TE_ST_LSB+:LS_W] == LS_S) !=
          (sd_wr_row[w*NUM_CLIENTS+:NUM_CLIENTS] != {NUM_CLIENTS{1'b0}})) begin
        s_shr_bad = 1'b1;
      end
    end
  end

  wire row_write = u_dut.tag_we && init_done;

  // ---------------------------------------------------------------------------
  // T3 decision
  // ---------------------------------------------------------------------------

  wire t3_req = u_dut.u_t3.t3_valid && (u_dut.u_t3.t3_pass == PASS_REQ);
  wire t3_blocked = t3_req && u_dut.u_t3.dep_any && !u_dut.u_t3.t3_perr;
  wire [WORDS-1:0] t3_owned = u_dut.u_t3.t3_hit ? u_dut.u_t3.hit_owned : {WORDS{1'b0}};

  wire [WORDS-1:0] wb_cleared = (wb_live && t3_trk != wb_trk_q && u_dut.u_t3.t3_laddr == wb_laddr_q) ?
                                wb_words_q : {WORDS{1'b0}};

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_own_xor_shr :
  assert property (@(posedge clk) !rst_n || !row_write || !own_shr_bad);

  a_s_iff_sharers :
  assert property (@(posedge clk) !rst_n || !row_write || !s_shr_bad);

  a_dep_no_act :
  assert property (@(posedge clk) !rst_n || !t3_blocked ||
      (!u_dut.u_t3.wr_en && !dp_cmd_valid && (tp_up_park_hold || tp_up_hold_words == {WORDS{1'b0}})));

  a_owner_kept :
  assert property (@(posedge clk) !rst_n || !t3_req || !dp_cmd_valid ||
      (dp_cmd_own_mask & t3_owned) == {WORDS{1'b0}});

  a_wb_kept :
  assert property (@(posedge clk) !rst_n || !t3_req || !dp_cmd_valid ||
      (dp_cmd_own_mask & wb_cleared) == {WORDS{1'b0}});

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------

  reg     s_written;
  integer c;

  always @(*) begin
    s_written = 1'b0;
    for (c = 0; c < NUM_WAYS; c = c + 1) begin
      if (tag_wrow[c*TE_W+TE_ST_LSB+:LS_W] == LS_S) s_written = 1'b1;
    end
  end

  c_hit_owned :
  cover property (@(posedge clk) rst_n && t3_req && t3_owned != {WORDS{1'b0}});

  c_blocked :
  cover property (@(posedge clk) rst_n && t3_blocked && u_dut.u_t3.t3_hit);

  c_s_written :
  cover property (@(posedge clk) rst_n && row_write && s_written);

  c_wb_restore :
  cover property (@(posedge clk) rst_n && t3_valid && (u_dut.u_t3.t3_pass == PASS_COMMIT) &&
      (u_dut.u_t3.t3_op == REQ_WB) && (u_dut.u_t3.t3_wbmiss != {WORDS{1'b0}}) && row_write);

  c_wb_parks_reqs :
  cover property (@(posedge clk) rst_n && wb_live && t3_blocked && (u_dut.u_t3.t3_op == REQ_S) &&
      (u_dut.u_t3.t3_laddr == wb_laddr_q));

endmodule
