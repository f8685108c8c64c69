// ============================================================================
// shn_llc_trk_ent.v : tracker entry state and update
// ============================================================================

module shn_llc_trk_ent #(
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
    alloc,
    alloc_idx,
    alloc_payload,
    alloc_op,
    alloc_wmask,
    alloc_laddr,
    alloc_src,
    alloc_txn,
    alloc_amo_op,
    alloc_amo_size,
    alloc_cwait,
    alloc_mnt,
    alloc_way,
    iss_sel,
    rsp_take,
    drsp_take,
    vdone_gnt,
    mnt_vec,
    w_b_vec,
    mdone_take,
    room_wait,
    vmiss_all,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_after,
    tp_up_rsp_op,
    tp_up_rsp_err,
    tp_up_dep,
    tp_up_wpt,
    tp_up_retry_way,
    tp_up_hold_words,
    tp_up_park_hold,
    tp_up_w_dp,
    tp_up_w_own,
    tp_up_w_inv,
    tp_up_w_fill,
    tp_up_w_vdp,
    tp_up_way_valid,
    tp_up_way,
    tp_up_vic_act,
    tp_up_vic_laddr,
    tp_up_vb_valid,
    tp_up_vb_id,
    tp_up_vb_write,
    tp_up_report,
    tp_up_resolve,
    tp_up_laddr,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_own_match,
    oe_sent_valid,
    oe_sent_trk,
    oe_done_valid,
    oe_done_trk,
    oe_done_err,
    sd_sent_valid,
    sd_sent_trk,
    sd_done_valid,
    sd_done_trk,
    an_rsp_valid,
    an_rsp_trk,
    an_rsp_op,
    an_dat_valid,
    an_dat_trk,
    pl_valid,
    pl_trk,
    pl_last,
    bt_valid,
    bt_trk,
    bt_last,
    bt_last_sure,
    ms_wpt_free,
    free_vec,
    valid_vec,
    hold_vec,
    notiss_vec,
    inst_now,
    inst_base,
    inst_fill,
    opv_vec,
    replay_ok,
    order_ok,
    look_idx,
    look_waits,
    rsp_req,
    drsp_req,
    vpz_req,
    vdone_req,
    main_done,
    st_all,
    op_all,
    wmask_all,
    laddr_all,
    src_all,
    txn_all,
    amo_op_all,
    amo_size_all,
    reported_all,
    hold_all,
    hpark_all,
    hvic_all,
    way_valid_all,
    way_all,
    rsp_op_all,
    rsp_err_all,
    wbmiss_all,
    err_owned_all,
    vact_all,
    vladdr_all,
    vb_id_all,
    vb_write_all,
    ans_ok_all,
    payld_all
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam CNT_W = 7;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire alloc_payload;
  input wire alloc_mnt;
  input wire [WAY_W-1:0] alloc_way;
  input wire [2:0] alloc_op;
  input wire [WORDS-1:0] alloc_wmask;
  input wire [LADDR_W-1:0] alloc_laddr;
  input wire [CLIENT_W-1:0] alloc_src;
  input wire [7:0] alloc_txn;
  input wire [2:0] alloc_amo_op;
  input wire alloc_amo_size;
  input wire [NT-1:0] alloc_cwait;
  input wire [NT-1:0] iss_sel;
  input wire [NT-1:0] rsp_take;
  input wire [NT-1:0] drsp_take;
  input wire [NT-1:0] vdone_gnt;
  input wire [NT-1:0] mnt_vec;
  input wire [NT-1:0] w_b_vec;
  input wire [NT-1:0] mdone_take;
  input wire [NT-1:0] room_wait;
  input wire [NT*WORDS-1:0] vmiss_all;

  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire [AF_W-1:0] tp_up_after;
  input wire [3:0] tp_up_rsp_op;
  input wire [3:0] tp_up_rsp_err;
  input wire [NT-1:0] tp_up_dep;
  input wire tp_up_wpt;
  input wire tp_up_retry_way;
  input wire [WORDS-1:0] tp_up_hold_words;
  input wire tp_up_park_hold;
  input wire tp_up_w_dp;
  input wire tp_up_w_own;
  input wire tp_up_w_inv;
  input wire tp_up_w_fill;
  input wire tp_up_w_vdp;
  input wire tp_up_way_valid;
  input wire [WAY_W-1:0] tp_up_way;
  input wire tp_up_vic_act;
  input wire [LADDR_W-1:0] tp_up_vic_laddr;
  input wire tp_up_vb_valid;
  input wire [VB_W-1:0] tp_up_vb_id;
  input wire tp_up_vb_write;
  input wire tp_up_report;
  input wire tp_up_resolve;
  input wire [LADDR_W-1:0] tp_up_laddr;

  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [WORDS-1:0] dp_res_own_match;

  input wire oe_sent_valid;
  input wire [TRK_W-1:0] oe_sent_trk;
  input wire oe_done_valid;
  input wire [TRK_W-1:0] oe_done_trk;
  input wire oe_done_err;
  input wire sd_sent_valid;
  input wire [TRK_W-1:0] sd_sent_trk;
  input wire sd_done_valid;
  input wire [TRK_W-1:0] sd_done_trk;

  input wire an_rsp_valid;
  input wire [TRK_W-1:0] an_rsp_trk;
  input wire [3:0] an_rsp_op;
  input wire an_dat_valid;
  input wire [TRK_W-1:0] an_dat_trk;
  input wire pl_valid;
  input wire [TRK_W-1:0] pl_trk;
  input wire pl_last;
  input wire bt_valid;
  input wire [TRK_W-1:0] bt_trk;
  input wire bt_last;
  input wire bt_last_sure;
  input wire ms_wpt_free;

  output reg [NT-1:0] free_vec;
  output reg [NT-1:0] valid_vec;
  output reg [NT-1:0] hold_vec;
  output reg [NT-1:0] notiss_vec;
  output reg [NT-1:0] inst_now;
  output reg [NT-1:0] inst_base;
  output reg [NT-1:0] inst_fill;
  output reg [NT-1:0] opv_vec;
  output reg [NT-1:0] replay_ok;
  output reg [NT-1:0] order_ok;
  input wire [TRK_W-1:0] look_idx;
  output reg [NT-1:0] look_waits;
  output reg [NT-1:0] rsp_req;
  output reg [NT-1:0] drsp_req;
  output reg [NT-1:0] vpz_req;
  output reg [NT-1:0] vdone_req;
  output reg [NT-1:0] main_done;

  output wire [NT*TS_W-1:0] st_all;
  output wire [NT*3-1:0] op_all;
  output wire [NT*WORDS-1:0] wmask_all;
  output wire [NT*LADDR_W-1:0] laddr_all;
  output wire [NT*CLIENT_W-1:0] src_all;
  output wire [NT*8-1:0] txn_all;
  output wire [NT*3-1:0] amo_op_all;
  output wire [NT-1:0] amo_size_all;
  output wire [NT-1:0] reported_all;
  output wire [NT*WORDS-1:0] hold_all;
  output wire [NT-1:0] hpark_all;
  output wire [NT-1:0] hvic_all;
  output wire [NT-1:0] way_valid_all;
  output wire [NT*WAY_W-1:0] way_all;
  output wire [NT*4-1:0] rsp_op_all;
  output wire [NT*4-1:0] rsp_err_all;
  output wire [NT*WORDS-1:0] wbmiss_all;
  output wire [NT-1:0] err_owned_all;
  output wire [NT-1:0] vact_all;
  output wire [NT*LADDR_W-1:0] vladdr_all;
  output wire [NT*VB_W-1:0] vb_id_all;
  output wire [NT-1:0] vb_write_all;
  output wire [NT-1:0] ans_ok_all;
  output wire [NT-1:0] payld_all;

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
  reg [NT-1:0] cwait_q[0:NT-1];
  reg reported_q[0:NT-1];

  // holds and parking
  reg [WORDS-1:0] hold_q[0:NT-1];
  reg [NT-1:0] khold_q;
  reg hpark_q[0:NT-1];
  reg hvic_q[0:NT-1];
  reg way_valid_q[0:NT-1];
  reg [WAY_W-1:0] way_q[0:NT-1];
  reg [NT-1:0] dep_q[0:NT-1];
  reg wpt_wait_q[0:NT-1];
  reg retry_way_q[0:NT-1];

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
  reg err_owned_q[0:NT-1];
  reg [WORDS-1:0] wbmiss_q[0:NT-1];

  // victim
  reg vact_q[0:NT-1];
  reg [LADDR_W-1:0] vladdr_q[0:NT-1];
  reg vb_valid_q[0:NT-1];
  reg vb_write_q[0:NT-1];
  reg [VB_W-1:0] vb_id_q[0:NT-1];

  // ---------------------------------------------------------------------------
  // Entry status vectors
  // ---------------------------------------------------------------------------
  reg [NT-1:0] vic_done;
  reg [NT-1:0] vmiss_any;
  reg [NT-1:0] done_base;
  integer s;

  always @(*) begin
    for (s = 0; s < NT; s = s + 1) begin
      free_vec[s] = (st_q[s] == TS_FREE);
      valid_vec[s] = (st_q[s] != TS_FREE);
      hold_vec[s] = (hold_q[s] != {WORDS{1'b0}}) || hvic_q[s];
      notiss_vec[s] = (st_q[s] == TS_PULL) || (st_q[s] == TS_PAYLD) || (st_q[s] == TS_NEW);
      rsp_req[s] = ((st_q[s] == TS_PULL) || (st_q[s] == TS_RSP)) && !mnt_vec[s];
      drsp_req[s] = (st_q[s] == TS_DRSP);
      vic_done[s] = vact_q[s] && !w_vdp_q[s] && !w_own_q[s] && !w_inv_q[s] &&
                    (cnt_q[s] == {CNT_W{1'b0}});
      vmiss_any[s] = (vmiss_all[s*WORDS+:WORDS] != {WORDS{1'b0}});
      vpz_req[s] = vic_done[s] && vb_valid_q[s] && vmiss_any[s];
      vdone_req[s] = vic_done[s] && vb_valid_q[s] && !vmiss_any[s];
      done_base[s] = (st_q[s] == TS_WAIT) && !vact_q[s] && !w_dp_q[s] && !w_own_q[s] &&
                     !w_inv_q[s] && !w_b_vec[s] && (cnt_q[s] == {CNT_W{1'b0}});
      main_done[s] = done_base[s] && (!w_fill_q[s] || (bt_last_sure && (bt_trk == s[TRK_W-1:0])));
      opv_vec[s] = (op_q[s] == REQ_V);
      inst_base[s] = (st_q[s] == TS_INSTALL) ||
                     (done_base[s] && !w_fill_q[s] && (after_q[s] == AF_INSTALL) && !err_owned_q[s]);
      inst_fill[s] = done_base[s] && w_fill_q[s] && (bt_trk == s[TRK_W-1:0]) &&
                     (after_q[s] == AF_INSTALL) && !err_owned_q[s];
      inst_now[s] = inst_base[s] || (inst_fill[s] && bt_last_sure);
      order_ok[s] = (cwait_q[s] == {NT{1'b0}});
      look_waits[s] = dep_q[s][look_idx];
    end
  end

  // Replay readiness reads the hold of every entry. It has its own block, because
  // in the loop above it read entries not yet updated, and the simulated
  // result then depended on process order.
  integer r;

  always @(*) begin
    for (r = 0; r < NT; r = r + 1) begin
      replay_ok[r] = ((dep_q[r] & hold_vec) == {NT{1'b0}}) && !wpt_wait_q[r] &&
                     !retry_way_q[r] && !room_wait[r];
    end
  end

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
  wire rsc_event = any_release || oe_done_valid || sd_done_valid;

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      khold_q <= {NT{1'b0}};
      for (i = 0; i < NT; i = i + 1) begin
        st_q[i]        <= TS_FREE;
        op_q[i]        <= 3'd0;
        wmask_q[i]     <= {WORDS{1'b0}};
        laddr_q[i]     <= {LADDR_W{1'b0}};
        src_q[i]       <= {CLIENT_W{1'b0}};
        txn_q[i]       <= 8'd0;
        amo_op_q[i]    <= 3'd0;
        amo_size_q[i]  <= 1'b0;
        cwait_q[i]     <= {NT{1'b0}};
        reported_q[i]  <= 1'b0;
        hold_q[i]      <= {WORDS{1'b0}};
        hpark_q[i]     <= 1'b0;
        hvic_q[i]      <= 1'b0;
        way_valid_q[i] <= 1'b0;
        way_q[i]       <= {WAY_W{1'b0}};
        dep_q[i]       <= {NT{1'b0}};
        wpt_wait_q[i]  <= 1'b0;
        retry_way_q[i] <= 1'b0;
        after_q[i]     <= AF_RSP;
        rsp_op_q[i]    <= 4'd0;
        rsp_err_q[i]   <= ERR_NONE;
        w_dp_q[i]      <= 1'b0;
        w_own_q[i]     <= 1'b0;
        w_inv_q[i]     <= 1'b0;
        w_fill_q[i]    <= 1'b0;
        w_vdp_q[i]     <= 1'b0;
        cnt_q[i]       <= {CNT_W{1'b0}};
        err_owned_q[i] <= 1'b0;
        wbmiss_q[i]    <= {WORDS{1'b0}};
        vb_write_q[i]  <= 1'b0;
        vact_q[i]      <= 1'b0;
        vladdr_q[i]    <= {LADDR_W{1'b0}};
        vb_valid_q[i]  <= 1'b0;
        vb_id_q[i]     <= {VB_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NT; i = i + 1) begin

        // dependency and order vectors
        dep_q[i]   <= dep_q[i] & hold_vec;
        cwait_q[i] <= cwait_q[i] & ~iss_sel;
        if (ms_wpt_free) begin
          wpt_wait_q[i] <= 1'b0;
        end
        if (rsc_event) begin
          retry_way_q[i] <= 1'b0;
        end

        // answer count
        cnt_q[i] <= cnt_q[i] + {{(CNT_W - 1) {1'b0}}, (oe_sent_valid && (oe_sent_trk == i[TRK_W-1:0]))}
                             + {{(CNT_W - 1) {1'b0}}, (sd_sent_valid && (sd_sent_trk == i[TRK_W-1:0]))}
                             - {{(CNT_W - 1) {1'b0}}, (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0]))}
                             - {{(CNT_W - 1) {1'b0}}, (an_dat_valid && (an_dat_trk == i[TRK_W-1:0]))};

        if (an_rsp_valid && (an_rsp_trk == i[TRK_W-1:0]) && (an_rsp_op == RSP_NOTOWNER)) begin
          if ((after_q[i] == AF_DRSP) && !vact_q[i]) begin
            after_q[i] <= AF_COMMIT;
          end
        end

        // owner engine and Inv fan-out
        if (oe_done_valid && (oe_done_trk == i[TRK_W-1:0])) begin
          w_own_q[i] <= 1'b0;
          if (oe_done_err) begin
            err_owned_q[i] <= 1'b1;
          end
        end
        if (sd_done_valid && (sd_done_trk == i[TRK_W-1:0])) begin
          w_inv_q[i] <= 1'b0;
        end

        // data results
        if (dp_res_valid && (dp_res_trk == i[TRK_W-1:0])) begin
          case (dp_res_kind)
            DK_LBUF, DK_OWN, DK_LOST: w_dp_q[i] <= 1'b0;
            DK_WB: begin
              // only a stale ReqWB needs the commit pass
              w_dp_q[i]   <= 1'b0;
              wbmiss_q[i] <= hold_q[i] & ~dp_res_own_match;
              if ((hold_q[i] & ~dp_res_own_match) != {WORDS{1'b0}}) begin
                after_q[i] <= AF_COMMIT;
              end
            end
            DK_VIC: w_vdp_q[i] <= 1'b0;
            DK_RESP: st_q[i] <= TS_FREE;
            default: ;
          endcase
        end

        // fill beats
        if (bt_valid && (bt_trk == i[TRK_W-1:0])) begin
          if (bt_last) begin
            w_fill_q[i] <= 1'b0;
          end
        end

        // payload flits
        if (pl_valid && (pl_trk == i[TRK_W-1:0])) begin
          if (pl_last) begin
            st_q[i] <= TS_NEW;
          end
        end

        // victim done
        // The victim hold is kept until the miss completes, because the
        // victim write can still wait for AXI and a line operation on the
        // victim must not be done before it.
        if (vic_done[i] && (!vb_valid_q[i] || vdone_gnt[i])) begin
          vact_q[i]     <= 1'b0;
          vb_valid_q[i] <= 1'b0;
        end

        // waits complete
        if (main_done[i]) begin
          if (err_owned_q[i]) begin
            st_q[i]        <= TS_RSP;
            rsp_op_q[i]    <= RSP_ERR;
            rsp_err_q[i]   <= ERR_OWNED;
            hold_q[i]      <= {WORDS{1'b0}};
            hvic_q[i]      <= 1'b0;
            way_valid_q[i] <= 1'b0;
          end else begin
            case (after_q[i])
              AF_RSP: begin
                st_q[i]        <= TS_RSP;
                hold_q[i]      <= {WORDS{1'b0}};
                hvic_q[i]      <= 1'b0;
                way_valid_q[i] <= 1'b0;
              end
              AF_DRSP: begin
                st_q[i]        <= TS_DRSP;
                hold_q[i]      <= {WORDS{1'b0}};
                hvic_q[i]      <= 1'b0;
                way_valid_q[i] <= 1'b0;
              end
              AF_COMMIT: st_q[i] <= TS_COMMIT;
              default:   st_q[i] <= TS_INSTALL;
            endcase
          end
        end

        // response handshakes
        if (rsp_take[i]) begin
          st_q[i] <= (st_q[i] == TS_PULL) ? TS_PAYLD : TS_FREE;
        end
        if (drsp_take[i] || mdone_take[i]) begin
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
            hvic_q[i]      <= 1'b0;
            way_valid_q[i] <= 1'b0;
          end else begin
            st_q[i] <= TS_PIPE;
          end
        end

        // T3 outcome
        if (tp_up_valid && (tp_up_trk == i[TRK_W-1:0])) begin
          rsp_op_q[i]  <= tp_up_rsp_op;
          rsp_err_q[i] <= tp_up_rsp_err;
          hvic_q[i]    <= (tp_up_next == NX_WAIT) && tp_up_vic_act;
          if (tp_up_report) begin
            reported_q[i] <= 1'b1;
          end
          // A request that parks from a commit or install pass keeps its
          // hold (an atomic, or a clean after its revocation). A later park
          // for a resource keeps that hold a full one, so older parked
          // requests still wait behind it.
          if (tp_up_next == NX_PARK) begin
            khold_q[i] <= khold_q[i] || (!tp_up_park_hold && !tp_up_resolve);
          end else begin
            khold_q[i] <= 1'b0;
          end
          case (tp_up_next)
            NX_PARK: begin
              st_q[i]  <= TS_PARK;
              dep_q[i] <= tp_up_resolve ? {NT{1'b0}} : (tp_up_dep & hold_vec);
              if (tp_up_resolve) begin
                laddr_q[i] <= tp_up_laddr;
              end
              // An event between the T2 lookup and this park already
              // answers the wait, so it is not taken.
              wpt_wait_q[i]  <= tp_up_wpt && !ms_wpt_free && !wpt_free_q;
              retry_way_q[i] <= tp_up_retry_way && !rsc_event;
              hold_q[i]      <= tp_up_hold_words;
              hpark_q[i]     <= tp_up_park_hold && !khold_q[i];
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
              if (tp_up_vic_act) begin
                vact_q[i]     <= 1'b1;
                vladdr_q[i]   <= tp_up_vic_laddr;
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
              st_q[i]        <= mnt_vec[i] ? TS_RSP : TS_FREE;
              hold_q[i]      <= {WORDS{1'b0}};
              way_valid_q[i] <= 1'b0;
            end
          endcase
        end
      end

      // allocation
      if (alloc) begin
        st_q[alloc_idx]        <= alloc_payload ? TS_PULL : TS_NEW;
        op_q[alloc_idx]        <= alloc_op;
        wmask_q[alloc_idx]     <= alloc_wmask;
        laddr_q[alloc_idx]     <= alloc_laddr;
        src_q[alloc_idx]       <= alloc_src;
        txn_q[alloc_idx]       <= alloc_txn;
        amo_op_q[alloc_idx]    <= alloc_amo_op;
        amo_size_q[alloc_idx]  <= alloc_amo_size;
        cwait_q[alloc_idx]     <= alloc_cwait;
        reported_q[alloc_idx]  <= 1'b0;
        hold_q[alloc_idx]      <= {WORDS{1'b0}};
        hpark_q[alloc_idx]     <= 1'b0;
        khold_q[alloc_idx]     <= 1'b0;
        hvic_q[alloc_idx]      <= 1'b0;
        way_valid_q[alloc_idx] <= 1'b0;
        dep_q[alloc_idx]       <= {NT{1'b0}};
        wpt_wait_q[alloc_idx]  <= 1'b0;
        retry_way_q[alloc_idx] <= 1'b0;
        w_dp_q[alloc_idx]      <= 1'b0;
        w_own_q[alloc_idx]     <= 1'b0;
        w_inv_q[alloc_idx]     <= 1'b0;
        w_fill_q[alloc_idx]    <= 1'b0;
        w_vdp_q[alloc_idx]     <= 1'b0;
        cnt_q[alloc_idx]       <= {CNT_W{1'b0}};
        err_owned_q[alloc_idx] <= 1'b0;
        wbmiss_q[alloc_idx]    <= {WORDS{1'b0}};
        vact_q[alloc_idx]      <= 1'b0;
        vb_valid_q[alloc_idx]  <= 1'b0;
        if (alloc_mnt) begin
          way_q[alloc_idx] <= alloc_way;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Field views
  // ---------------------------------------------------------------------------
  genvar e;
  generate
    for (e = 0; e < NT; e = e + 1) begin : g_view
      assign st_all[e*TS_W+:TS_W] = st_q[e];
      assign op_all[e*3+:3] = op_q[e];
      assign wmask_all[e*WORDS+:WORDS] = wmask_q[e];
      assign laddr_all[e*LADDR_W+:LADDR_W] = laddr_q[e];
      assign src_all[e*CLIENT_W+:CLIENT_W] = src_q[e];
      assign txn_all[e*8+:8] = txn_q[e];
      assign amo_op_all[e*3+:3] = amo_op_q[e];
      assign amo_size_all[e] = amo_size_q[e];
      assign reported_all[e] = reported_q[e];
      assign hold_all[e*WORDS+:WORDS] = hold_q[e];
      assign hpark_all[e] = hpark_q[e];
      assign hvic_all[e] = hvic_q[e];
      assign way_valid_all[e] = way_valid_q[e];
      assign way_all[e*WAY_W+:WAY_W] = way_q[e];
      assign rsp_op_all[e*4+:4] = rsp_op_q[e];
      assign rsp_err_all[e*4+:4] = rsp_err_q[e];
      assign wbmiss_all[e*WORDS+:WORDS] = wbmiss_q[e];
      assign vact_all[e] = vact_q[e];
      assign vladdr_all[e*LADDR_W+:LADDR_W] = vladdr_q[e];
      assign vb_id_all[e*VB_W+:VB_W] = vb_id_q[e];
      assign vb_write_all[e] = vb_write_q[e];
      assign ans_ok_all[e] = (cnt_q[e] != {CNT_W{1'b0}});
      assign payld_all[e] = (st_q[e] == TS_PAYLD);
      assign err_owned_all[e] = err_owned_q[e];
    end
  endgenerate

endmodule
