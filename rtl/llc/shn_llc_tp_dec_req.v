// ============================================================================
// shn_llc_tp_dec_req.v : T3 decision of the request pass
// ============================================================================

module shn_llc_tp_dec_req #(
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
    dp_cmd_own_mask,
    dp_cmd_own_check,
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

  localparam TE_OWN_LSB = TAG_W;
  localparam TE_ST_LSB = TAG_W + WORDS;
  localparam TE_DIRTY = TAG_W + WORDS + LS_W;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire t3_valid;
  input wire [PASS_W-1:0] t3_pass;
  input wire [2:0] t3_op;
  input wire [WORDS-1:0] t3_wmask;
  input wire [LADDR_W-1:0] t3_laddr;
  input wire [CLIENT_W-1:0] t3_src;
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

  output reg wr_en;
  output reg [WAY_W-1:0] wr_way;
  output reg [TE_W-1:0] wr_ent;
  output reg [NUM_CLIENTS-1:0] wr_shr;
  output reg plru_touch_en;
  output reg [WAY_W-1:0] plru_way;
  output reg [DK_W-1:0] dk;
  output reg park;
  output reg fill_go;
  output reg dp_cmd_valid;
  output reg [1:0] dp_cmd_op;
  output reg [WAY_W-1:0] dp_cmd_way;
  output reg [WORDS-1:0] dp_cmd_wmask;
  output reg [WORDS-1:0] dp_cmd_own_mask;
  output reg dp_cmd_own_check;
  output reg [NX_W-1:0] tp_up_next;
  output reg [AF_W-1:0] tp_up_after;
  output reg [3:0] tp_up_rsp_op;
  output reg [3:0] tp_up_rsp_err;
  output reg tp_up_wpt;
  output reg tp_up_retry_vb;
  output reg [RR_W-1:0] tp_up_retry_rsc;
  output reg [WORDS-1:0] tp_up_hold_words;
  output reg tp_up_park_hold;
  output reg tp_up_w_dp;
  output reg tp_up_w_own;
  output reg tp_up_w_inv;
  output reg tp_up_w_fill;
  output reg tp_up_w_vdp;
  output reg tp_up_way_valid;
  output reg [WAY_W-1:0] tp_up_way;
  output reg [WORDS-1:0] tp_up_fwd_words;
  output reg tp_up_vic_act;
  output reg tp_up_vb_valid;
  output reg tp_up_vb_write;
  output reg tp_up_resolve;
  output reg sd_job_valid;
  output reg [LADDR_W-1:0] sd_job_laddr;
  output reg [NUM_CLIENTS-1:0] sd_job_vec;
  output reg oe_resv;
  output reg ms_vb_alloc;
  output reg ev_hit;
  output reg ev_miss;

  `include "shn_entry.vh"

  // ---------------------------------------------------------------------------
  // Line and victim views
  // ---------------------------------------------------------------------------
  wire [SET_W-1:0] t3_set = t3_laddr[SET_W-1:0];
  wire [TAG_W-1:0] t3_tag = t3_laddr[LADDR_W-1:SET_W];
  wire [NUM_CLIENTS-1:0] t3_src_bit = {{(NUM_CLIENTS - 1) {1'b0}}, 1'b1} << t3_src;

  wire [LS_W-1:0] hit_state = hit_ent[TE_ST_LSB+:LS_W];
  wire [WORDS-1:0] hit_owned = hit_ent[TE_OWN_LSB+:WORDS];
  wire hit_dirty = hit_ent[TE_DIRTY];

  wire [LS_W-1:0] vic_state = vic_ent[TE_ST_LSB+:LS_W];
  wire [WORDS-1:0] vic_owned = vic_ent[TE_OWN_LSB+:WORDS];
  wire vic_dirty = vic_ent[TE_DIRTY];
  wire [TAG_W-1:0] vic_tag = vic_ent[TAG_W-1:0];

  wire [WORDS-1:0] own_named = hit_owned & t3_wmask;

  // A line-granular owner holds every word of a line or none, so only a fully
  // owned line can hold words beyond the named ones that a take must include.
  // The owner engine narrows the set to what each owner gives up.
  wire line_full = (hit_owned == {WORDS{1'b1}});
  wire [WORDS-1:0] take_hold = line_full ? {WORDS{1'b1}} : t3_wmask;
  wire [WORDS-1:0] take_words = line_full ? hit_owned : own_named;
  wire [NUM_CLIENTS-1:0] shr_other = hit_shr & ~t3_src_bit;

  // Every valid victim takes a victim buffer. Only a dirty or owned one is
  // read and written back; a clean one is dropped once its sharers are gone.
  wire vic_valid = (vic_state != LS_I);
  wire vic_need_vb = vic_valid;
  wire vic_need_read = vic_valid && (vic_dirty || (vic_owned != {WORDS{1'b0}}));
  wire vic_need_own = vic_valid && (vic_owned != {WORDS{1'b0}});
  // A line is in S exactly when its sharer vector is not empty, so the state
  // alone decides the back-invalidation and the sharer row mux only feeds the
  // job vector.
  wire vic_need_inv = (vic_state == LS_S);

  // maintenance: what the line needs
  wire mnt_need_own = (hit_owned != {WORDS{1'b0}});
  wire mnt_need_read = hit_dirty || mnt_need_own;
  wire mnt_need_inv = (hit_shr != {NUM_CLIENTS{1'b0}});

  reg [LS_W-1:0] n_state;
  reg [WORDS-1:0] n_owned;
  reg [NUM_CLIENTS-1:0] n_shr;
  reg n_dirty;

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  task automatic do_park;
    input wpt;
    input retry_vb;
    input [RR_W-1:0] retry_rsc;
    begin
      park             = 1'b1;
      tp_up_next       = NX_PARK;
      tp_up_wpt        = wpt;
      tp_up_retry_vb   = retry_vb;
      tp_up_retry_rsc  = retry_rsc;
      tp_up_hold_words = (t3_op == REQ_S) ? {WORDS{1'b1}} : t3_wmask;
      tp_up_park_hold  = 1'b1;
    end
  endtask

  // Forward to the owners of the named words, or revoke them, and wait for
  // their answers.
  task automatic do_forward;
    input [DK_W-1:0] kind;
    input [AF_W-1:0] after;
    input [WORDS-1:0] hold_words;
    input [WORDS-1:0] fwd_words;
    begin
      if (!oe_room) begin
        do_park(1'b0, 1'b0, RR_OWN);
      end else begin
        dp_cmd_valid     = 1'b1;
        dk               = kind;
        oe_resv          = 1'b1;
        tp_up_next       = NX_WAIT;
        tp_up_after      = after;
        tp_up_w_dp       = 1'b1;
        tp_up_w_own      = 1'b1;
        tp_up_hold_words = hold_words;
        tp_up_fwd_words  = fwd_words;
      end
    end
  endtask

  // Invalidate the other sharers of a written line. The whole line stays held
  // until every Inv ack has arrived.
  task automatic do_invalidate;
    input with_data;
    begin
      if (shr_other != {NUM_CLIENTS{1'b0}}) begin
        sd_job_valid     = 1'b1;
        tp_up_next       = NX_WAIT;
        tp_up_w_inv      = 1'b1;
        tp_up_hold_words = {WORDS{1'b1}};
        if (with_data) begin
          dk          = DK_LBUF;
          tp_up_w_dp  = 1'b1;
          tp_up_after = AF_DRSP;
        end
      end else if (with_data) begin
        dk         = DK_RESP;
        tp_up_next = NX_DPRSP;
      end
    end
  endtask

  task automatic hit_write;
    begin
      wr_en  = 1'b1;
      wr_way = t3_hit_way;
      wr_ent = make_entry(t3_tag, n_state, n_owned, n_dirty);
      wr_shr = n_shr;
    end
  endtask

  // A set-and-way operation first turns into an address operation on the
  // line it finds, then acts like a whole-line request on that address.
  task automatic maint_pass;
    begin
      if (t3_msw) begin
        // An invalidate drops a way whose own entry fails parity, which is
        // the way software clears a set that refuses every request.
        if (t3_way_perr) begin
          tp_up_rsp_op  = RSP_ERR;
          tp_up_rsp_err = ERR_TAG_PAR;
          if (t3_minv) begin
            wr_en  = 1'b1;
            wr_ent = {TE_W{1'b0}};
            wr_shr = {NUM_CLIENTS{1'b0}};
            // The dropped words and dirty data cannot be revoked without the
            // address, so read the owner IDs for the log and wait for them.
            if (mnt_need_read) begin
              dp_cmd_valid = 1'b1;
              dp_cmd_wmask = {WORDS{1'b1}};
              dk           = DK_LOST;
              tp_up_next   = NX_WAIT;
              tp_up_w_dp   = 1'b1;
            end
          end
        end else if (hit_state != LS_I) begin
          tp_up_resolve = 1'b1;
          tp_up_next    = NX_PARK;
        end else if (t3_perr) begin
          tp_up_rsp_op  = RSP_ERR;
          tp_up_rsp_err = ERR_TAG_PAR;
        end
      end else if (dep_any || (t3_hit && (hit_state == LS_FILL))) begin
        do_park(1'b0, 1'b0, RR_NONE);
      end else if (t3_wpt) begin
        // A line whose write still waits for its B parks, present or not,
        // so memory holds the line when the command is done.
        do_park(1'b1, 1'b0, RR_NONE);
      end else if (!t3_hit) begin
        tp_up_next = NX_RSP;
      end else if (!t3_minv && mnt_need_own) begin
        // clean of an owned line: revoke into the array first, then replay
        do_forward(DK_OWN, AF_COMMIT, {WORDS{1'b1}}, hit_owned);
        if (oe_room) begin
          tp_up_way_valid = 1'b1;
        end
      end else if (!t3_minv && !hit_dirty) begin
        tp_up_next = NX_RSP;
      end else if (mnt_need_read && !ms_vb_free) begin
        do_park(1'b0, 1'b1, RR_NONE);
      end else if ((mnt_need_inv && t3_minv && !sd_room) || (mnt_need_own && !oe_room)) begin
        do_park(1'b0, 1'b0, (mnt_need_inv && t3_minv && !sd_room) ? RR_INV : RR_OWN);
      end else begin
        // the line goes to a victim buffer as for an eviction
        wr_en  = 1'b1;
        wr_way = t3_hit_way;
        if (t3_minv) begin
          wr_ent = {TE_W{1'b0}};
          wr_shr = {NUM_CLIENTS{1'b0}};
        end else begin
          wr_ent = make_entry(t3_tag, hit_state, hit_owned, 1'b0);
        end
        dp_cmd_valid   = mnt_need_read;
        dp_cmd_wmask   = {WORDS{1'b1}};
        dk             = DK_VIC;
        ms_vb_alloc    = mnt_need_read;
        oe_resv        = mnt_need_own;
        sd_job_valid   = t3_minv && mnt_need_inv;
        sd_job_vec     = hit_shr;
        tp_up_w_vdp    = mnt_need_read;
        tp_up_w_own    = mnt_need_own;
        tp_up_w_inv    = t3_minv && mnt_need_inv;
        tp_up_vb_valid = mnt_need_read;
        tp_up_vb_write = mnt_need_read;
        if (mnt_need_read || mnt_need_own || (t3_minv && mnt_need_inv)) begin
          tp_up_next       = NX_WAIT;
          tp_up_hold_words = {WORDS{1'b1}};
          tp_up_way_valid  = 1'b1;
          tp_up_vic_act    = 1'b1;
        end else begin
          tp_up_next = NX_RSP;
        end
      end
    end
  endtask

  always @(*) begin
    wr_en            = 1'b0;
    wr_way           = t3_hit_way;
    wr_ent           = hit_ent;
    wr_shr           = hit_shr;
    plru_touch_en    = 1'b0;
    plru_way         = t3_hit_way;
    dk               = DK_NONE;
    park             = 1'b0;
    fill_go          = 1'b0;
    n_state          = hit_state;
    n_owned          = hit_owned;
    n_shr            = hit_shr;
    n_dirty          = hit_dirty;

    dp_cmd_valid     = 1'b0;
    dp_cmd_op        = DOP_READ;
    dp_cmd_way       = t3_hit_way;
    dp_cmd_wmask     = t3_wmask;
    dp_cmd_own_mask  = {WORDS{1'b0}};
    dp_cmd_own_check = 1'b0;

    tp_up_next       = NX_RSP;
    tp_up_after      = AF_RSP;
    tp_up_rsp_op     = RSP_RSPO;
    tp_up_rsp_err    = ERR_NONE;
    tp_up_wpt        = 1'b0;
    tp_up_retry_vb   = 1'b0;
    tp_up_retry_rsc  = RR_NONE;
    tp_up_hold_words = {WORDS{1'b0}};
    tp_up_park_hold  = 1'b0;
    tp_up_w_dp       = 1'b0;
    tp_up_w_own      = 1'b0;
    tp_up_w_inv      = 1'b0;
    tp_up_w_fill     = 1'b0;
    tp_up_w_vdp      = 1'b0;
    tp_up_way_valid  = 1'b0;
    tp_up_way        = t3_hit_way;
    tp_up_fwd_words  = {WORDS{1'b0}};
    tp_up_vic_act    = 1'b0;
    tp_up_vb_valid   = 1'b0;
    tp_up_vb_write   = 1'b0;
    tp_up_resolve    = 1'b0;

    sd_job_valid     = 1'b0;
    sd_job_laddr     = t3_laddr;
    sd_job_vec       = shr_other;
    oe_resv          = 1'b0;
    ms_vb_alloc      = 1'b0;
    ev_hit           = 1'b0;
    ev_miss          = 1'b0;

    // commit and install passes are decided in shn_llc_tp_dec_upd
    if (t3_pass == PASS_REQ) begin
      if (t3_mnt && t3_msw) begin
        maint_pass;
      end else if (t3_perr) begin
        tp_up_next    = NX_RSP;
        tp_up_rsp_op  = RSP_ERR;
        tp_up_rsp_err = ERR_TAG_PAR;
      end else if (t3_mnt) begin
        maint_pass;
      end else if (dep_any) begin
        do_park(1'b0, 1'b0, RR_NONE);
      end else if (t3_hit && (hit_state == LS_FILL)) begin
        // The fill's install pass is already on its way and its tracker
        // may be gone, so replay without waiting for an event.
        do_park(1'b0, 1'b0, RR_NONE);
      end else if (t3_hit) begin
        case (t3_op)
          REQ_V: begin
            if (own_named == {WORDS{1'b0}}) begin
              dp_cmd_valid = 1'b1;
              dk = DK_RESP;
              tp_up_next = NX_DPRSP;
            end else begin
              do_forward(DK_LBUF, AF_DRSP, t3_wmask, own_named);
            end
          end

          REQ_S: begin
            dp_cmd_wmask = {WORDS{1'b1}};
            if (hit_owned == {WORDS{1'b0}}) begin
              n_shr   = hit_shr | t3_src_bit;
              n_state = LS_S;
              hit_write;
              dp_cmd_valid = 1'b1;
              dk = DK_RESP;
              tp_up_next = NX_DPRSP;
            end else begin
              do_forward(DK_LBUF, AF_COMMIT, {WORDS{1'b1}}, hit_owned);
            end
          end

          REQ_WT, REQ_WTDATA: begin
            if (own_named != {WORDS{1'b0}}) begin
              do_forward(DK_OWN, AF_COMMIT, take_hold, take_words);
              dp_cmd_wmask = t3_wmask | take_words;
            end else if ((shr_other != {NUM_CLIENTS{1'b0}}) && !sd_room) begin
              do_park(1'b0, 1'b0, RR_INV);
            end else begin
              n_shr   = {NUM_CLIENTS{1'b0}};
              n_state = line_state(hit_owned, n_shr);
              n_dirty = 1'b1;
              hit_write;
              dp_cmd_valid = 1'b1;
              if (t3_op == REQ_WT) begin
                dp_cmd_op    = DOP_WRITE;
                tp_up_rsp_op = RSP_RSPWT;
              end else begin
                dp_cmd_op = DOP_AMO;
              end
              do_invalidate(t3_op == REQ_WTDATA);
            end
          end

          REQ_O, REQ_ODATA: begin
            if (own_named != {WORDS{1'b0}}) begin
              do_forward((t3_op == REQ_O) ? DK_OWN : DK_LBUF, AF_COMMIT, take_hold, take_words);
              dp_cmd_wmask = t3_wmask | take_words;
            end else if ((shr_other != {NUM_CLIENTS{1'b0}}) && !sd_room) begin
              do_park(1'b0, 1'b0, RR_INV);
            end else begin
              n_owned = hit_owned | t3_wmask;
              n_shr   = {NUM_CLIENTS{1'b0}};
              n_state = LS_O;
              hit_write;
              dp_cmd_valid    = 1'b1;
              dp_cmd_op       = DOP_WRITE;
              dp_cmd_own_mask = t3_wmask;
              tp_up_rsp_op    = RSP_RSPO;
              do_invalidate(t3_op == REQ_ODATA);
            end
          end

          default: begin
            // ReqWB: named owned words are cleared now and held until the
            // data unit reports which of them the sender still owned. Dirty
            // is set here so that an ordinary ReqWB needs no commit pass. A
            // stale ReqWB whose words another client owns leaves the line
            // dirty without a write, which costs one spare memory write.
            tp_up_rsp_op = RSP_RSPWB;
            if (own_named != {WORDS{1'b0}}) begin
              n_owned = hit_owned & ~own_named;
              n_state = line_state(n_owned, hit_shr);
              n_dirty = 1'b1;
              hit_write;
              dp_cmd_valid     = 1'b1;
              dp_cmd_op        = DOP_WRITE;
              dp_cmd_wmask     = own_named;
              dp_cmd_own_check = 1'b1;
              dk               = DK_WB;
              tp_up_next       = NX_WAIT;
              tp_up_w_dp       = 1'b1;
              tp_up_hold_words = own_named;
            end
          end
        endcase
        if (!park) begin
          plru_touch_en = 1'b1;
          ev_hit = 1'b1;
          if (tp_up_next == NX_WAIT) begin
            tp_up_way_valid = 1'b1;
          end
        end
      end else if (t3_op == REQ_WB) begin
        tp_up_rsp_op = RSP_RSPWB;
        ev_miss      = 1'b1;
      end else if (t3_wpt) begin
        do_park(1'b1, 1'b0, RR_NONE);
      end else if (!t3_vic_found) begin
        do_park(1'b0, 1'b0, RR_WAY);
      end else if (vic_need_vb && !ms_vb_free) begin
        do_park(1'b0, 1'b1, RR_NONE);
      end else if ((vic_need_inv && !sd_room) || (vic_need_own && !oe_room)) begin
        do_park(1'b0, 1'b0, (vic_need_inv && !sd_room) ? RR_INV : RR_OWN);
      end else begin
        // miss: the victim way takes the new tag in the fill state now
        wr_en            = 1'b1;
        wr_way           = t3_vic_way;
        wr_ent           = make_entry(t3_tag, LS_FILL, {WORDS{1'b0}}, 1'b0);
        wr_shr           = {NUM_CLIENTS{1'b0}};
        plru_touch_en    = 1'b1;
        plru_way         = t3_vic_way;
        fill_go          = 1'b1;
        ev_miss          = 1'b1;
        dp_cmd_valid     = vic_need_read;
        dp_cmd_way       = t3_vic_way;
        dp_cmd_wmask     = {WORDS{1'b1}};
        dk               = DK_VIC;
        ms_vb_alloc      = vic_need_vb;
        oe_resv          = vic_need_own;
        sd_job_valid     = vic_need_inv;
        sd_job_laddr     = {vic_tag, t3_set};
        sd_job_vec       = vic_shr;
        tp_up_next       = NX_WAIT;
        tp_up_after      = AF_INSTALL;
        tp_up_w_fill     = 1'b1;
        tp_up_w_vdp      = vic_need_read;
        tp_up_w_own      = vic_need_own;
        tp_up_w_inv      = vic_need_inv;
        tp_up_hold_words = {WORDS{1'b1}};
        tp_up_way_valid  = 1'b1;
        tp_up_way        = t3_vic_way;
        tp_up_vic_act    = vic_valid;
        tp_up_vb_valid   = vic_need_vb;
        tp_up_vb_write   = vic_need_read;
      end
    end

    if (!t3_valid) begin
      wr_en         = 1'b0;
      plru_touch_en = 1'b0;
      dp_cmd_valid  = 1'b0;
      sd_job_valid  = 1'b0;
      oe_resv       = 1'b0;
      ms_vb_alloc   = 1'b0;
      fill_go       = 1'b0;
      ev_hit        = 1'b0;
      ev_miss       = 1'b0;
    end
  end

endmodule
