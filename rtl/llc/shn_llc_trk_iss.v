// ============================================================================
// shn_llc_trk_iss.v : tracker issue selection into T1
// ============================================================================

module shn_llc_trk_iss #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    enable,
    rs_dat_room,
    tp_t1_valid,
    tp_t1_set,
    alloc,
    alloc_idx,
    valid_vec,
    inst_base,
    inst_fill,
    fill_last,
    replay_ok,
    order_ok,
    mnt_vec,
    minv_vec,
    msw_vec,
    st_all,
    op_all,
    wmask_all,
    laddr_all,
    src_all,
    amo_op_all,
    amo_size_all,
    be_all,
    reported_all,
    fwd_all,
    notown_all,
    keeps_all,
    sown_all,
    wbmiss_all,
    fill_err_all,
    fpois_all,
    way_all,
    apois_all,
    look_idx,
    look_older,
    older_all,
    iss_sel,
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
    tk_iss_msw
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire rs_dat_room;
  input wire tp_t1_valid;
  input wire [SET_W-1:0] tp_t1_set;
  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire [NT-1:0] valid_vec;
  input wire [NT-1:0] inst_base;
  input wire [NT-1:0] inst_fill;
  input wire fill_last;
  input wire [NT-1:0] replay_ok;
  input wire [NT-1:0] order_ok;
  input wire [NT-1:0] mnt_vec;
  input wire [NT-1:0] minv_vec;
  input wire [NT-1:0] msw_vec;
  input wire [NT*TS_W-1:0] st_all;
  input wire [NT*3-1:0] op_all;
  input wire [NT*WORDS-1:0] wmask_all;
  input wire [NT*LADDR_W-1:0] laddr_all;
  input wire [NT*CLIENT_W-1:0] src_all;
  input wire [NT*3-1:0] amo_op_all;
  input wire [NT-1:0] amo_size_all;
  input wire [NT*LINE_BYTES-1:0] be_all;
  input wire [NT-1:0] reported_all;
  input wire [NT*WORDS-1:0] fwd_all;
  input wire [NT*WORDS-1:0] notown_all;
  input wire [NT-1:0] keeps_all;
  input wire [NT*CLIENT_W-1:0] sown_all;
  input wire [NT*WORDS-1:0] wbmiss_all;
  input wire [NT-1:0] fill_err_all;
  input wire [NT*GRANULES-1:0] fpois_all;
  input wire [NT*WAY_W-1:0] way_all;
  input wire [NT*GRANULES-1:0] apois_all;
  input wire [TRK_W-1:0] look_idx;
  output wire [NT-1:0] look_older;
  output wire [NT*NT-1:0] older_all;
  output wire [NT-1:0] iss_sel;

  output wire tk_iss_valid;
  output wire [TRK_W-1:0] tk_iss_trk;
  output wire [PASS_W-1:0] tk_iss_pass;
  output wire tk_iss_replay;
  output reg tk_iss_reported;
  output wire [2:0] tk_iss_op;
  output reg [WORDS-1:0] tk_iss_wmask;
  output wire [LADDR_W-1:0] tk_iss_laddr;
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
  output wire tk_iss_mnt;
  output wire tk_iss_minv;
  output wire tk_iss_msw;

  function automatic needs_dat;
    input [2:0] op;
    begin
      needs_dat = (op == REQ_V) || (op == REQ_S) || (op == REQ_ODATA) || (op == REQ_WTDATA);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Candidates
  // ---------------------------------------------------------------------------
  // A request never follows one of its own set that issued in the previous
  // cycle.

  wire [NT-1:0] inst_now = inst_base | (inst_fill & {NT{fill_last}});
  reg [NT-1:0] set_ok;
  reg [NT-1:0] commit_ok;
  reg [NT-1:0] park_ok;
  reg [NT-1:0] order_new;
  reg [NT-1:0] dat_need;
  reg [TS_W-1:0] cand_st;
  integer c;

  always @(*) begin
    for (c = 0; c < NT; c = c + 1) begin
      cand_st = st_all[c*TS_W+:TS_W];
      set_ok[c] = !tp_t1_valid || (laddr_all[c*LADDR_W+:SET_W] != tp_t1_set);
      commit_ok[c] = (cand_st == TS_COMMIT) || inst_base[c];
      park_ok[c] = (cand_st == TS_PARK) && replay_ok[c];
      order_new[c] = (cand_st == TS_NEW) && order_ok[c];
      dat_need[c] = needs_dat(op_all[c*3+:3]);
    end
  end

  // ---------------------------------------------------------------------------
  // Masked candidates per late input case
  // ---------------------------------------------------------------------------
  // The DAT queue room (rs_dat_room) and the last fill beat (fill_last) arrive
  // late from the response unit. Every vector below is built for the four
  // cases of the two and selected just ahead of the age pick, to keep the held
  // OR and the class OR out of series behind them. Case bit 0 is the room and
  // bit 1 the fill beat.
  //
  // Row w of went_q names the trackers that issued while tracker w was ready
  // and not issued. Those trackers are held back until w issues or stops
  // being ready, so no wait sees two passes of one tracker. The tracker whose
  // wait began first is never held, so the pick never stalls on this.
  // Maintenance passes go only when no other pass can, except that after
  // MAINT_STARVE cycles of waiting one goes ahead of every other class,
  // held or not.

  localparam CASES = 4;

  reg [NT*NT-1:0] went_q;
  reg [MAINT_STARVE_W-1:0] starve_q;
  wire mnt_force = (starve_q == MAINT_STARVE[MAINT_STARVE_W-1:0]);

  wire [CASES*NT-1:0] waiter_case;
  wire [CASES*NT-1:0] any_case;
  wire [CASES*NT-1:0] pass_case;
  wire [CASES*NT-1:0] replay_case;
  wire [CASES*NT-1:0] new_case;

  genvar case_gen;
  genvar col_gen;
  genvar row_gen;
  generate
    for (case_gen = 0; case_gen < CASES; case_gen = case_gen + 1) begin : g_case
      wire [NT-1:0] room_ok = (case_gen % 2 == 1) ? {NT{1'b1}} : ~dat_need;
      wire [NT-1:0] ready_pass = commit_ok | ((case_gen / 2 == 1) ? inst_fill : {NT{1'b0}});
      wire [NT-1:0] ready_replay = park_ok & room_ok;
      wire [NT-1:0] ready_new = order_new & room_ok;
      wire [NT-1:0] waiter_one = valid_vec & ~mnt_vec & (ready_pass | ready_replay | ready_new);
      wire [NT*NT-1:0] went_col;
      wire [NT-1:0] held_case;

      for (col_gen = 0; col_gen < NT; col_gen = col_gen + 1) begin : g_held
        for (row_gen = 0; row_gen < NT; row_gen = row_gen + 1) begin : g_row
          assign went_col[col_gen*NT+row_gen] = went_q[row_gen*NT+col_gen] && waiter_one[row_gen];
        end
        assign held_case[col_gen] = |went_col[col_gen*NT+:NT];
      end

      wire [NT-1:0] pass_all = ready_pass & set_ok;
      wire [NT-1:0] replay_all = ready_replay & set_ok;
      wire [NT-1:0] new_all = ready_new & set_ok;
      wire [NT-1:0] any_all = pass_all | replay_all | new_all;
      wire other_wait = ((any_all & ~mnt_vec & ~held_case) != {NT{1'b0}});
      wire [NT-1:0] cand_mask = mnt_force ? mnt_vec :
                                (other_wait ? ~mnt_vec & ~held_case : ~held_case);

      assign waiter_case[case_gen*NT+:NT] = waiter_one;
      assign any_case[case_gen*NT+:NT]    = any_all;
      assign pass_case[case_gen*NT+:NT]   = pass_all & cand_mask;
      assign replay_case[case_gen*NT+:NT] = replay_all & cand_mask;
      assign new_case[case_gen*NT+:NT]    = new_all & cand_mask;
    end
  endgenerate

  // case select
  wire [1:0] late = {fill_last, rs_dat_room};
  wire [NT-1:0] waiter = waiter_case[late*NT+:NT];
  wire [NT-1:0] cand_any = any_case[late*NT+:NT];
  wire [NT-1:0] cand_pass = pass_case[late*NT+:NT];
  wire [NT-1:0] cand_replay = replay_case[late*NT+:NT];
  wire [NT-1:0] cand_new = new_case[late*NT+:NT];
  wire mnt_wait = ((cand_any & mnt_vec) != {NT{1'b0}});

  // wait rows
  integer w;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      went_q <= {(NT * NT) {1'b0}};
    end else begin
      for (w = 0; w < NT; w = w + 1) begin
        if (waiter[w] && !iss_sel[w]) begin
          went_q[w*NT+:NT] <= went_q[w*NT+:NT] | iss_sel;
        end else begin
          went_q[w*NT+:NT] <= {NT{1'b0}};
        end
      end
    end
  end

  // starvation count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starve_q <= {MAINT_STARVE_W{1'b0}};
    end else if (!enable || !mnt_wait || ((iss_sel & mnt_vec) != {NT{1'b0}})) begin
      starve_q <= {MAINT_STARVE_W{1'b0}};
    end else if (!mnt_force) begin
      starve_q <= starve_q + {{(MAINT_STARVE_W - 1) {1'b0}}, 1'b1};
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
      .enable     (enable),
      .cand_pass  (cand_pass),
      .cand_replay(cand_replay),
      .cand_new   (cand_new),
      .iss_sel    (iss_sel),
      .look_idx   (look_idx),
      .look_older (look_older),
      .older_all  (older_all)
  );

  // ---------------------------------------------------------------------------
  // Issue head
  // ---------------------------------------------------------------------------
  // The pass kind, opcode and line address leave in the issue cycle, because
  // the response reservation and the RAM read addresses need them then.
  assign tk_iss_valid = (iss_sel != {NT{1'b0}});

  // The pick is one-hot, so every head bit is the OR of its column under the
  // pick, built as a tree. An OR accumulated entry by entry chains all the
  // entries in series behind the age order.
  localparam HEAD_W = TRK_W + 3 + LADDR_W + 3;

  reg [HEAD_W-1:0] head_ent;
  reg [HEAD_W*NT-1:0] head_col;
  integer k;
  integer hb;

  always @(*) begin
    for (k = 0; k < NT; k = k + 1) begin
      head_ent = {
        inst_now[k],
        st_all[k*TS_W+:TS_W] == TS_COMMIT,
        st_all[k*TS_W+:TS_W] == TS_PARK,
        laddr_all[k*LADDR_W+:LADDR_W],
        op_all[k*3+:3],
        k[TRK_W-1:0]
      };
      for (hb = 0; hb < HEAD_W; hb = hb + 1) begin
        head_col[hb*NT+k] = iss_sel[k] && head_ent[hb];
      end
    end
  end

  wire [HEAD_W-1:0] head;
  genvar head_gen;
  generate
    for (head_gen = 0; head_gen < HEAD_W; head_gen = head_gen + 1) begin : g_head
      assign head[head_gen] = |head_col[head_gen*NT+:NT];
    end
  endgenerate

  wire head_install;
  wire head_commit;

  assign {head_install, head_commit, tk_iss_replay, tk_iss_laddr, tk_iss_op, tk_iss_trk} = head;
  assign tk_iss_pass = head_commit ? PASS_COMMIT : (head_install ? PASS_INSTALL : PASS_REQ);

  // ---------------------------------------------------------------------------
  // Issue body
  // ---------------------------------------------------------------------------
  // The other fields follow in the next cycle (T1), read through the
  // registered pick, so the wide field mux is not behind the age order. An
  // entry keeps them until then: a ReqV install pass frees its entry as it
  // issues, but a new request can be written into it no earlier than the end
  // of T1, and the last fill beat of an install pass has been written by then.
  reg [NT-1:0] sel_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= {NT{1'b0}};
    end else begin
      sel_q <= iss_sel;
    end
  end

  integer b;
  always @(*) begin
    tk_iss_reported  = 1'b0;
    tk_iss_wmask     = {WORDS{1'b0}};
    tk_iss_src       = {CLIENT_W{1'b0}};
    tk_iss_amo_op    = 3'd0;
    tk_iss_amo_size  = 1'b0;
    tk_iss_be        = {LINE_BYTES{1'b0}};
    tk_iss_fwd_words = {WORDS{1'b0}};
    tk_iss_notown    = {WORDS{1'b0}};
    tk_iss_keeps     = 1'b0;
    tk_iss_sowner    = {CLIENT_W{1'b0}};
    tk_iss_wbmiss    = {WORDS{1'b0}};
    tk_iss_fill_err  = 1'b0;
    tk_iss_fpois     = {GRANULES{1'b0}};
    tk_iss_way       = {WAY_W{1'b0}};
    tk_iss_apois     = {GRANULES{1'b0}};
    for (b = 0; b < NT; b = b + 1) begin
      if (sel_q[b]) begin
        tk_iss_reported  = tk_iss_reported || reported_all[b];
        tk_iss_wmask     = tk_iss_wmask | wmask_all[b*WORDS+:WORDS];
        tk_iss_src       = tk_iss_src | src_all[b*CLIENT_W+:CLIENT_W];
        tk_iss_amo_op    = tk_iss_amo_op | amo_op_all[b*3+:3];
        tk_iss_amo_size  = tk_iss_amo_size || amo_size_all[b];
        tk_iss_be        = tk_iss_be | be_all[b*LINE_BYTES+:LINE_BYTES];
        tk_iss_fwd_words = tk_iss_fwd_words | fwd_all[b*WORDS+:WORDS];
        tk_iss_notown    = tk_iss_notown | notown_all[b*WORDS+:WORDS];
        tk_iss_keeps     = tk_iss_keeps || keeps_all[b];
        tk_iss_sowner    = tk_iss_sowner | sown_all[b*CLIENT_W+:CLIENT_W];
        tk_iss_wbmiss    = tk_iss_wbmiss | wbmiss_all[b*WORDS+:WORDS];
        tk_iss_fill_err  = tk_iss_fill_err || fill_err_all[b];
        tk_iss_fpois     = tk_iss_fpois | fpois_all[b*GRANULES+:GRANULES];
        tk_iss_way       = tk_iss_way | way_all[b*WAY_W+:WAY_W];
        tk_iss_apois     = tk_iss_apois | apois_all[b*GRANULES+:GRANULES];
      end
    end
  end

  // maintenance fields, in T1 with the other body fields
  assign tk_iss_mnt  = ((sel_q & mnt_vec) != {NT{1'b0}});
  assign tk_iss_minv = ((sel_q & minv_vec) != {NT{1'b0}});
  assign tk_iss_msw  = ((sel_q & msw_vec) != {NT{1'b0}});

endmodule
