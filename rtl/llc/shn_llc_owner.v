// ============================================================================
// shn_llc_owner.v : owner engine, forwards, revocations and answers
// ============================================================================

module shn_llc_owner #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_OWNERS  = 32'hFFFF_FFFF
) (
    clk,
    rst_n,
    slice_id,
    rg_s_capable,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_poison,
    dp_res_vote,
    tk_res_op,
    tk_res_src,
    tk_res_laddr,
    tk_res_wmask,
    tk_res_fwd,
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
    oe_resv,
    oe_room,
    sd_fwd_valid,
    sd_fwd_ready,
    sd_fwd_flit,
    np_fwdo_valid,
    np_fwdo_ready,
    np_fwdo_flit,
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
    np_rspi_valid,
    np_rspi_flit,
    np_rspi_pop,
    np_dati_valid,
    np_dati_flit,
    np_dati_pop,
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
    lb_nw_valid,
    lb_nw_gnt,
    lb_nw_trk,
    lb_nw_chunk,
    lb_nw_be,
    lb_nw_amo,
    lb_nw_data,
    lb_nw_poison,
    tk_vpz_valid,
    tk_vpz_gnt,
    tk_vpz_id,
    tk_vpz_words,
    ms_vbw_valid,
    ms_vbw_id,
    ms_vbw_wmask,
    ms_vbw_res,
    ms_vbw_dat,
    ms_vbw_zero,
    ms_vbw_poison,
    ev_fwd,
    ev_rvk,
    log_proto_valid,
    log_proto_client,
    log_proto_trk
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"
  `include "shn_state.vh"

  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam VOTE_W = WORDS * OWNID_W;
  localparam JOB_W = TRK_W + 1 + WORDS + VOTE_W + 3 + CLIENT_W + LADDR_W + WORDS + CLIENT_W + 1;
  localparam [OWNID_W:0] CLIENT_END = NUM_CLIENTS[OWNID_W:0];
  localparam RESV_W = $clog2(OE_DEPTH + 1) + 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;
  input wire [NUM_CLIENTS-1:0] rg_s_capable;

  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [GRANULES-1:0] dp_res_poison;
  input wire [VOTE_W-1:0] dp_res_vote;

  input wire [2:0] tk_res_op;
  input wire [CLIENT_W-1:0] tk_res_src;
  input wire [LADDR_W-1:0] tk_res_laddr;
  input wire [WORDS-1:0] tk_res_wmask;
  input wire [WORDS-1:0] tk_res_fwd;
  input wire [LADDR_W-1:0] tk_res_vic_laddr;
  input wire [WORDS-1:0] tk_res_vic_owned;
  input wire [VB_W-1:0] tk_res_vb_id;

  output wire [TRK_W-1:0] oe_ri_trk;
  input wire [2:0] tk_ri_op;
  input wire tk_ri_vmode;
  input wire tk_ri_ans_ok;
  input wire tk_ri_fmode;
  input wire [VB_W-1:0] tk_ri_vb_id;

  output wire [TRK_W-1:0] oe_di_trk;
  input wire [2:0] tk_di_op;
  input wire [LINE_BYTES-1:0] tk_di_be;
  input wire tk_di_vmode;
  input wire tk_di_ans_ok;
  input wire tk_di_pl_ok;
  input wire tk_di_fmode;
  input wire [VB_W-1:0] tk_di_vb_id;

  input wire oe_resv;
  output wire oe_room;

  input wire sd_fwd_valid;
  output wire sd_fwd_ready;
  input wire [FWD_W-1:0] sd_fwd_flit;
  output wire np_fwdo_valid;
  input wire np_fwdo_ready;
  output wire [FWD_W-1:0] np_fwdo_flit;

  output wire oe_sent_valid;
  output wire [TRK_W-1:0] oe_sent_trk;
  output wire oe_done_valid;
  output wire [TRK_W-1:0] oe_done_trk;
  output wire oe_done_err;
  output wire oe_done_sown_valid;
  output wire [CLIENT_W-1:0] oe_done_sown;
  output wire oe_left_valid;
  output wire [TRK_W-1:0] oe_left_trk;
  output wire [WORDS-1:0] oe_left_words;

  input wire np_rspi_valid;
  // answers carry only opcode, client, tracker and word mask
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RSP_W-1:0] np_rspi_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire np_rspi_pop;
  input wire np_dati_valid;
  input wire [DAT_W-1:0] np_dati_flit;
  output wire np_dati_pop;

  output wire an_rsp_valid;
  output wire [TRK_W-1:0] an_rsp_trk;
  output wire [3:0] an_rsp_op;
  output wire [WORDS-1:0] an_rsp_wmask;
  output wire an_dat_valid;
  output wire [TRK_W-1:0] an_dat_trk;
  output wire an_dat_keeps;
  output wire pl_valid;
  output wire [TRK_W-1:0] pl_trk;
  output wire [CHUNK_IDX_W-1:0] pl_chunk;
  output wire [31:0] pl_be;
  output wire pl_last;
  output wire pz_valid;
  output wire [TRK_W-1:0] pz_trk;
  output wire [GRANULES-1:0] pz_gran;
  output wire ax_valid;
  output wire [TRK_W-1:0] ax_trk;
  output wire [WORDS-1:0] ax_words;

  output wire lb_nw_valid;
  input wire lb_nw_gnt;
  output wire [TRK_W-1:0] lb_nw_trk;
  output wire [CHUNK_IDX_W-1:0] lb_nw_chunk;
  output wire [31:0] lb_nw_be;
  output wire lb_nw_amo;
  output wire [255:0] lb_nw_data;
  output wire [3:0] lb_nw_poison;

  input wire tk_vpz_valid;
  output wire tk_vpz_gnt;
  input wire [VB_W-1:0] tk_vpz_id;
  input wire [WORDS-1:0] tk_vpz_words;
  output reg ms_vbw_valid;
  output reg [VB_W-1:0] ms_vbw_id;
  output reg [WORDS-1:0] ms_vbw_wmask;
  output reg ms_vbw_res;
  output reg ms_vbw_dat;
  output reg [WORDS-1:0] ms_vbw_zero;
  output reg [GRANULES-1:0] ms_vbw_poison;

  output wire ev_fwd;
  output wire ev_rvk;
  output wire log_proto_valid;
  output wire [MSG_CLIENT_W-1:0] log_proto_client;
  output wire [TRK_W-1:0] log_proto_trk;

  `include "shn_gran.vh"

  // voted IDs of NUM_CLIENTS or more name no client
  function automatic [WORDS-1:0] void_words;
    input [VOTE_W-1:0] vote;
    integer v;
    begin
      for (v = 0; v < WORDS; v = v + 1) begin
        void_words[v] = ({1'b0, vote[v*OWNID_W+:OWNID_W]} >= CLIENT_END);
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Job capture from data results
  // ---------------------------------------------------------------------------
  wire res_vic = (dp_res_kind == DK_VIC);
  wire res_own = (dp_res_kind == DK_LBUF) || (dp_res_kind == DK_OWN);
  wire [WORDS-1:0] res_words = res_vic ? tk_res_vic_owned : tk_res_fwd;
  wire [2:0] res_op = tk_res_op;
  wire [CLIENT_W-1:0] res_src = tk_res_src;
  wire [LADDR_W-1:0] res_laddr = res_vic ? tk_res_vic_laddr : tk_res_laddr;
  wire push = dp_res_valid && (res_vic || res_own) && (res_words != {WORDS{1'b0}});

  // Fields decided when the job is taken
  // The request's word mask (fixed while its tracker is live), the owner of
  // the job's first word, and whether a ReqS job may be forwarded as ReqS,
  // that is it takes the whole line from one owner, are stored with the job
  // so that none of them is worked out between the head read and the pop.
  reg [CLIENT_W-1:0] res_lead;
  reg res_single;
  reg [WORDS-1:0] res_void;
  integer p;
  always @(*) begin
    res_void = void_words(dp_res_vote);
    res_lead = {CLIENT_W{1'b0}};
    for (p = WORDS - 1; p >= 0; p = p - 1) begin
      if (res_words[p]) begin
        res_lead = dp_res_vote[p*OWNID_W+:CLIENT_W];
      end
    end
    res_single = 1'b1;
    for (p = 0; p < WORDS; p = p + 1) begin
      if (res_words[p] && (res_void[p] || (dp_res_vote[p*OWNID_W+:CLIENT_W] != res_lead))) begin
        res_single = 1'b0;
      end
    end
  end

  wire res_s_job = !res_vic && (res_op == REQ_S) && (res_words == {WORDS{1'b1}}) && res_single;

  wire [JOB_W-1:0] job_in = {
    res_s_job,
    res_lead,
    tk_res_wmask,
    res_laddr,
    res_src,
    res_op,
    dp_res_vote,
    res_words,
    res_vic,
    dp_res_trk
  };
  wire [JOB_W-1:0] head;
  wire empty;
  wire full;
  wire [$clog2(OE_DEPTH+1)-1:0] count;
  wire pop;

  shn_fifo #(
      .DEPTH(OE_DEPTH),
      .WIDTH(JOB_W)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(job_in),
      .pop      (pop),
      .pop_data (head),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  // reservations taken at T3 become jobs when the data result returns
  reg [RESV_W-1:0] resv_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= {RESV_W{1'b0}};
    end else begin
      resv_q <= resv_q + {{(RESV_W - 1) {1'b0}}, oe_resv} - {{(RESV_W - 1) {1'b0}}, push};
    end
  end

  assign oe_room = ({{(RESV_W - $clog2(OE_DEPTH + 1)) {1'b0}}, count} + resv_q) < OE_DEPTH;

  // ---------------------------------------------------------------------------
  // Forwarding, one owner per cycle
  // ---------------------------------------------------------------------------
  wire [TRK_W-1:0] h_trk = head[0+:TRK_W];
  wire h_vic = head[TRK_W];
  wire [WORDS-1:0] h_words = head[TRK_W+1+:WORDS];
  wire [VOTE_W-1:0] h_vote = head[TRK_W+1+WORDS+:VOTE_W];
  wire [2:0] h_op = head[TRK_W+1+WORDS+VOTE_W+:3];
  wire [CLIENT_W-1:0] h_src = head[TRK_W+1+WORDS+VOTE_W+3+:CLIENT_W];
  wire [LADDR_W-1:0] h_laddr = head[TRK_W+1+WORDS+VOTE_W+3+CLIENT_W+:LADDR_W];
  localparam H_WMASK_LSB = TRK_W + 1 + WORDS + VOTE_W + 3 + CLIENT_W + LADDR_W;
  wire [WORDS-1:0] h_wmask = head[H_WMASK_LSB+:WORDS];
  wire [CLIENT_W-1:0] lead_owner = head[H_WMASK_LSB+WORDS+:CLIENT_W];
  wire h_s_job = head[H_WMASK_LSB+WORDS+CLIENT_W];
  wire [WORDS-1:0] h_void = void_words(h_vote);

  reg [WORDS*CLIENT_W-1:0] h_owner;
  integer o;
  always @(*) begin
    for (o = 0; o < WORDS; o = o + 1) begin
      h_owner[o*CLIENT_W+:CLIENT_W] = h_vote[o*OWNID_W+:CLIENT_W];
    end
  end

  reg [WORDS-1:0] sent_q;
  wire [WORDS-1:0] remain = h_words & ~sent_q;
  wire [WORDS-1:0] first = remain & (~remain + 1'b1);

  reg [CLIENT_W-1:0] cur_owner;
  reg [OWNID_W-1:0] cur_vote;
  reg cur_void;
  reg [WORDS-1:0] grp;
  reg [WORDS-1:0] is_src;
  integer w;

  always @(*) begin
    cur_owner = {CLIENT_W{1'b0}};
    cur_vote  = {OWNID_W{1'b0}};
    cur_void  = 1'b0;
    for (w = WORDS - 1; w >= 0; w = w - 1) begin
      if (first[w]) begin
        cur_owner = h_owner[w*CLIENT_W+:CLIENT_W];
        cur_vote  = h_vote[w*OWNID_W+:OWNID_W];
        cur_void  = h_void[w];
      end
    end
    for (w = 0; w < WORDS; w = w + 1) begin
      grp[w] = remain[w] && (cur_void ? h_void[w] : (h_vote[w*OWNID_W+:OWNID_W] == cur_vote));
      is_src[w] = h_words[w] && h_wmask[w] && !h_void[w] &&
                  (h_owner[w*CLIENT_W+:CLIENT_W] == h_src);
    end
  end

  // S-capable bit of the head job
  // It is sampled in the job's first cycle and held until the pop, so that a
  // flit waiting for a FWD credit keeps its opcode when S_CAPABLE is written.
  reg  s_cap_valid_q;
  reg  s_cap_q;
  wire h_s_capable = s_cap_valid_q ? s_cap_q : rg_s_capable[lead_owner];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_cap_valid_q <= 1'b0;
      s_cap_q       <= 1'b0;
    end else if (pop) begin
      s_cap_valid_q <= 1'b0;
    end else if (!empty) begin
      s_cap_valid_q <= 1'b1;
      s_cap_q       <= h_s_capable;
    end
  end

  // A request naming a word that its own sender owns is refused before any
  // forward leaves.
  wire h_err = !empty && !h_vic && (h_op != OP_MAINT) && (sent_q == {WORDS{1'b0}}) &&
      (is_src != {WORDS{1'b0}});
  wire h_s_fwd = h_s_job && h_s_capable;

  // Line-granular owners
  // A write or ReqO that finds a fully owned line brings every owned word
  // here. A line-granular owner then gives up all of them, with RvkO unless
  // the request names them all, because a partial take would force its
  // translation unit into a writeback. A line-granular owner none of whose
  // words is named keeps them. Other owners give up only the named words, and
  // the rest of their group is left with them.
  localparam [31:0] LINE_OWNERS_FULL = LINE_OWNERS;
  wire [NUM_CLIENTS-1:0] line_owner = LINE_OWNERS_FULL[NUM_CLIENTS-1:0];
  wire take_fixed = h_vic || (h_op == REQ_S) || (h_op == OP_MAINT);
  wire take_all = take_fixed ||
      (!cur_void && line_owner[cur_owner] && ((grp & h_wmask) != {WORDS{1'b0}}));
  wire [WORDS-1:0] step = h_s_fwd ? remain : grp;
  wire [WORDS-1:0] fwd_mask = take_all ? step : (step & h_wmask);
  wire take_more = (fwd_mask & ~h_wmask) != {WORDS{1'b0}};

  // Nothing to send for this step
  // A live step is never empty, and a line-granular group is taken whole only
  // when it holds a named word, so the test needs neither take_all nor the
  // owner lookup. This keeps them off the pop path into the tracker.
  wire fwd_none = !take_fixed && ((step & h_wmask) == {WORDS{1'b0}});

  reg [2:0] fop;
  always @(*) begin
    if (h_vic) begin
      fop = FWD_RVKO;
    end else begin
      case (h_op)
        REQ_V:     fop = FWD_REQV;
        REQ_S:     fop = h_s_fwd ? FWD_REQS : FWD_RVKO;
        REQ_O:     fop = take_more ? FWD_RVKO : FWD_REQO;
        REQ_ODATA: fop = take_more ? FWD_RVKO : FWD_REQODATA;
        default:   fop = FWD_RVKO;
      endcase
    end
  end

  // Words whose voted owner names no client
  // Nothing is sent for them. They are counted as sent and answered NotOwner
  // in one cycle, which holds the RSP input for that cycle.
  wire h_live = !empty && !h_err && (remain != {WORDS{1'b0}});
  wire h_skip = h_live && fwd_none;
  wire void_go = h_live && cur_void && !fwd_none;
  wire oe_fwd_valid = h_live && !cur_void && !fwd_none;
  wire oe_fwd_ready;
  wire send = oe_fwd_valid && oe_fwd_ready;
  wire advance = send || h_skip || void_go;
  wire last_step = advance && ((remain & ~step) == {WORDS{1'b0}});

  assign pop = !empty && (h_err || (remain == {WORDS{1'b0}}) || last_step);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= {WORDS{1'b0}};
    end else if (pop) begin
      sent_q <= {WORDS{1'b0}};
    end else if (advance) begin
      sent_q <= sent_q | step;
    end
  end

  assign oe_left_valid = advance && ((step & ~fwd_mask) != {WORDS{1'b0}});
  assign oe_left_trk   = h_trk;
  assign oe_left_words = step & ~fwd_mask;

  wire [FWD_W-1:0] oe_flit = {
    {{(MSG_TRK_W - TRK_W) {1'b0}}, h_trk},
    {{(MSG_WMASK_W - WORDS) {1'b0}}, fwd_mask},
    {{(MSG_LADDR_W - LADDR_W) {1'b0}}, h_laddr},
    slice_id,
    {{(MSG_CLIENT_W - CLIENT_W) {1'b0}}, cur_owner},
    fop
  };

  assign oe_sent_valid      = send || void_go;
  assign oe_sent_trk        = h_trk;
  assign oe_done_valid      = pop;
  assign oe_done_trk        = h_trk;
  assign oe_done_err        = h_err;
  assign oe_done_sown_valid = pop && h_s_fwd && !h_err;
  assign oe_done_sown       = lead_owner;
  assign ev_fwd             = send && (fop != FWD_RVKO);
  assign ev_rvk             = send && (fop == FWD_RVKO);

  // ---------------------------------------------------------------------------
  // FWD output, forwards and Inv alternate
  // ---------------------------------------------------------------------------
  // A flit left waiting for a FWD credit stays chosen until it is taken.
  reg  inv_first_q;
  reg  wait_q;
  reg  wait_inv_q;
  wire pick_inv = wait_q ? wait_inv_q : (sd_fwd_valid && (inv_first_q || !oe_fwd_valid));

  assign np_fwdo_valid = oe_fwd_valid || sd_fwd_valid;
  assign np_fwdo_flit  = pick_inv ? sd_fwd_flit : oe_flit;
  assign sd_fwd_ready  = np_fwdo_ready && pick_inv;
  assign oe_fwd_ready  = np_fwdo_ready && !pick_inv;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inv_first_q <= 1'b0;
    end else if (np_fwdo_valid && np_fwdo_ready) begin
      inv_first_q <= !pick_inv;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= 1'b0;
      wait_inv_q <= 1'b0;
    end else begin
      wait_q     <= np_fwdo_valid && !np_fwdo_ready;
      wait_inv_q <= pick_inv;
    end
  end

  // ---------------------------------------------------------------------------
  // RSP answers
  // ---------------------------------------------------------------------------
  // An answer of the wrong kind is mapped onto an expected one. While a
  // tracker waits for Inv answers any answer counts as InvAck, and an InvAck
  // or a FwdAck to a forward counts as FwdAck. A maintenance revocation
  // poisons the words that no answer carries, so there it counts as NotOwner.
  // Answers for a tracker that waits for none are dropped.

  wire [3:0] ri_op = np_rspi_flit[RSP_OP_LSB+:RSP_OP_W];
  wire [TRK_W-1:0] ri_trk = np_rspi_flit[RSP_TRK_LSB+:TRK_W];
  wire [WORDS-1:0] ri_wmask = np_rspi_flit[RSP_WMASK_LSB+:WORDS];
  wire [CLIENT_W-1:0] ri_client = np_rspi_flit[RSP_CLIENT_LSB+:CLIENT_W];

  assign oe_ri_trk = ri_trk;
  wire ri_vic = tk_ri_vmode;
  wire ri_ok = tk_ri_ans_ok;
  wire ri_fmode = tk_ri_fmode;
  wire ri_mnt = (tk_ri_op == OP_MAINT);
  wire ri_answer = (ri_op == RSP_FWDACK) || (ri_op == RSP_INVACK) || (ri_op == RSP_NOTOWNER);

  reg [3:0] ri_kind;
  always @(*) begin
    if (!ri_fmode) begin
      ri_kind = RSP_INVACK;
    end else if ((ri_op == RSP_NOTOWNER) || ri_mnt) begin
      ri_kind = RSP_NOTOWNER;
    end else begin
      ri_kind = RSP_FWDACK;
    end
  end

  wire ri_take = ri_ok && ri_answer;
  wire ri_notowner = ri_take && (ri_kind == RSP_NOTOWNER);

  // victim buffer writes: data result first, then poison for NotOwner, then
  // owner data
  // The data result fills the owned words too, with their owner IDs, so an
  // owned word that no answer carries is still whole when the line is written.
  // It poisons and zeroes the owned words whose vote names no client,
  // because their internal NotOwner has no victim buffer write of its own.
  wire [WORDS-1:0] res_vic_owned = tk_res_vic_owned;
  wire [WORDS-1:0] res_vic_void_words = res_vic_owned & void_words(dp_res_vote);
  wire [GRANULES-1:0] res_vic_void = word_gran(res_vic_void_words);
  wire [GRANULES-1:0] res_vic_poison = (dp_res_poison & word_gran(~res_vic_owned)) | res_vic_void;
  wire vbw_res = dp_res_valid && res_vic;
  wire vbw_rsp = np_rspi_valid && ri_notowner && ri_vic && !vbw_res && !void_go;

  assign np_rspi_pop  = np_rspi_valid && !void_go && (!(ri_notowner && ri_vic) || !vbw_res);
  assign an_rsp_valid = void_go || (np_rspi_pop && ri_take);
  assign an_rsp_trk   = void_go ? h_trk : ri_trk;
  assign an_rsp_op    = void_go ? RSP_NOTOWNER : ri_kind;
  assign an_rsp_wmask = void_go ? fwd_mask : ri_wmask;

  // ---------------------------------------------------------------------------
  // DAT answers and payloads
  // ---------------------------------------------------------------------------
  wire [2:0] di_op = np_dati_flit[DAT_OP_LSB+:DAT_OP_W];
  wire [CLIENT_W-1:0] di_client = np_dati_flit[DAT_CLIENT_LSB+:CLIENT_W];
  wire [TRK_W-1:0] di_trk = np_dati_flit[DAT_TRK_LSB+:TRK_W];
  wire [CHUNK_IDX_W-1:0] di_chunk = np_dati_flit[DAT_CHUNK_LSB+:CHUNK_IDX_W];
  wire [7:0] di_wval = np_dati_flit[DAT_WVAL_LSB+:8];
  wire [31:0] di_be = np_dati_flit[DAT_BE_LSB+:32];
  wire di_last = np_dati_flit[DAT_LAST_LSB];
  wire [3:0] di_poison = np_dati_flit[DAT_POISON_LSB+:4];
  wire di_keeps = np_dati_flit[DAT_KEEPS_LSB];
  wire [255:0] di_data = np_dati_flit[DAT_DATA_LSB+:256];

  assign oe_di_trk = di_trk;

  wire di_payload = (di_op == DAT_PAYLOAD);
  wire di_fwddata = (di_op == DAT_FWDDATA);
  wire di_ok = di_payload ? tk_di_pl_ok : (di_fwddata && tk_di_ans_ok);
  // A ReqO tracker gets FwdData only from a line-granular owner's RvkO, whose
  // unnamed words go back to the array.
  wire di_data_used = di_ok && (di_payload || tk_di_fmode);
  wire di_vic = tk_di_vmode && !di_payload;
  wire di_amo = di_payload && (tk_di_op == REQ_WTDATA);
  // Only a ReqWT payload shares the line buffer with owner data. An atomic
  // operand sits in its own bank, so owner data fills every byte of its words.
  wire di_wt = (tk_di_op == REQ_WT);
  wire [31:0] di_protect = di_wt ? tk_di_be[di_chunk*32+:32] : 32'd0;

  reg [31:0] di_word_be;
  integer b;
  always @(*) begin
    for (b = 0; b < 32; b = b + 1) begin
      di_word_be[b] = di_wval[b/4];
    end
  end

  // An RSP answer and the last FwdData flit for one tracker in one cycle could
  // take its count below zero, so the FwdData flit waits a cycle and is then
  // dropped if the tracker no longer expects an answer.
  wire di_clash = di_fwddata && np_rspi_pop && ri_take && (ri_trk == di_trk);
  wire di_go = np_dati_valid && !di_clash;

  wire vbw_dat = di_go && di_data_used && di_vic && !vbw_res && !vbw_rsp;
  assign tk_vpz_gnt   = tk_vpz_valid && !vbw_res && !vbw_rsp && !vbw_dat;

  assign lb_nw_valid  = di_go && di_data_used && !di_vic;
  assign lb_nw_trk    = di_trk;
  assign lb_nw_chunk  = di_chunk;
  assign lb_nw_be     = di_payload ? di_be : (di_word_be & ~di_protect);
  assign lb_nw_amo    = di_amo;
  assign lb_nw_data   = di_data;
  assign lb_nw_poison = di_poison;

  assign np_dati_pop  = di_go && (!di_data_used || (di_vic ? vbw_dat : lb_nw_gnt));

  assign pl_valid     = np_dati_pop && di_payload && di_ok;
  assign pl_trk       = di_trk;
  assign pl_chunk     = di_chunk;
  assign pl_be        = di_be;
  assign pl_last      = di_last;
  assign an_dat_valid = np_dati_pop && di_fwddata && di_ok && di_last;
  assign an_dat_trk   = di_trk;
  assign an_dat_keeps = di_keeps;

  // protocol log: NotOwner to a forward or RvkO, dropped flits, and the
  // voted ID for words that name no client
  wire ri_odd = np_rspi_pop && (!ri_take || (ri_fmode && (ri_op == RSP_NOTOWNER)));
  wire di_odd = np_dati_pop && !di_ok;
  reg [MSG_CLIENT_W-1:0] odd_client;
  always @(*) begin
    odd_client = {MSG_CLIENT_W{1'b0}};
    if (void_go) begin
      odd_client[OWNID_W-1:0] = cur_vote;
    end else if (ri_odd) begin
      odd_client[CLIENT_W-1:0] = ri_client;
    end else begin
      odd_client[CLIENT_W-1:0] = di_client;
    end
  end

  assign log_proto_valid  = ri_odd || di_odd || void_go;
  assign log_proto_client = odd_client;
  assign log_proto_trk    = void_go ? h_trk : ri_odd ? ri_trk : di_trk;

  // victim buffer write port
  wire [WORDS-1:0] di_line_words = {{(WORDS - 8) {1'b0}}, di_wval} << (di_chunk * 8);
  wire [GRANULES-1:0] di_line_pois = {{(GRANULES - 4) {1'b0}}, di_poison} << (di_chunk * 4);

  // words carried by owner data
  assign ax_valid = np_dati_pop && di_fwddata && di_ok;
  assign ax_trk   = di_trk;
  assign ax_words = di_line_words;

  // poison of flits that land in the line buffer, the operand's apart
  assign pz_valid = np_dati_pop && di_data_used && !di_vic && !di_amo && (di_poison != 4'd0);
  assign pz_trk   = di_trk;
  assign pz_gran  = di_line_pois;

  // The slice applies ms_vbw_res and ms_vbw_dat to the data result and to
  // lb_nw_data. With neither set the row is written with zeros, and the
  // words of ms_vbw_zero are written with zeros in any case.
  always @(*) begin
    ms_vbw_valid  = 1'b0;
    ms_vbw_id     = tk_res_vb_id;
    ms_vbw_wmask  = {WORDS{1'b1}};
    ms_vbw_res    = 1'b1;
    ms_vbw_dat    = 1'b0;
    ms_vbw_zero   = {WORDS{1'b0}};
    ms_vbw_poison = res_vic_poison;
    if (vbw_res) begin
      ms_vbw_valid = 1'b1;
      ms_vbw_zero  = res_vic_void_words;
    end else if (vbw_rsp) begin
      ms_vbw_valid  = 1'b1;
      ms_vbw_id     = tk_ri_vb_id;
      ms_vbw_wmask  = ri_wmask;
      ms_vbw_res    = 1'b0;
      ms_vbw_poison = word_gran(ri_wmask);
    end else if (vbw_dat) begin
      ms_vbw_valid  = 1'b1;
      ms_vbw_id     = tk_di_vb_id;
      ms_vbw_wmask  = di_line_words;
      ms_vbw_res    = 1'b0;
      ms_vbw_dat    = 1'b1;
      ms_vbw_poison = di_line_pois;
    end else if (tk_vpz_valid) begin
      ms_vbw_valid  = 1'b1;
      ms_vbw_id     = tk_vpz_id;
      ms_vbw_wmask  = tk_vpz_words;
      ms_vbw_res    = 1'b0;
      ms_vbw_poison = word_gran(tk_vpz_words);
    end
  end

  wire unused_full = full;

endmodule
