// ============================================================================
// shn_llc_resp.v : response builder for RSP and DAT flits
// ============================================================================

module shn_llc_resp #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    slice_id,
    dp_res_valid,
    dp_res_trk,
    dp_res_kind,
    dp_res_data,
    dp_res_poison,
    tk_res_op,
    tk_res_src,
    tk_res_txn,
    tk_res_wmask,
    tk_res_fwd,
    tk_res_be,
    tp_resv_iss,
    tp_resv_drop,
    rs_dat_room,
    lb_dpw_valid,
    lb_dpw_trk,
    lb_dpw_be,
    lb_dpw_data,
    tk_drsp_valid,
    tk_drsp_ready,
    tk_drsp_trk,
    tk_drsp_op,
    tk_drsp_src,
    tk_drsp_txn,
    tk_drsp_wmask,
    tk_drsp_poison,
    lb_rb_valid,
    lb_rb_gnt,
    lb_rb_trk,
    lb_rdata,
    ms_beat_valid,
    ms_beat_ready,
    ms_beat_trk,
    ms_beat_chunk,
    ms_beat_data,
    ms_beat_poison,
    ms_beat_err,
    ms_beat_last,
    tk_beat_op,
    tk_beat_src,
    tk_beat_txn,
    tk_beat_wmask,
    tk_beat_be,
    tk_beat_ferr,
    lb_bw_valid,
    lb_bw_gnt,
    lb_bw_trk,
    lb_bw_chunk,
    lb_bw_be,
    lb_bw_data,
    bt_valid,
    bt_trk,
    bt_chunk,
    bt_poison,
    bt_err,
    bt_last,
    bt_last_sure,
    tk_rsp_valid,
    tk_rsp_ready,
    tk_rsp_op,
    tk_rsp_err,
    tk_rsp_trk,
    tk_rsp_src,
    tk_rsp_txn,
    tk_rsp_wmask,
    np_rspo_valid,
    np_rspo_ready,
    np_rspo_flit,
    np_dato_valid,
    np_dato_ready,
    np_dato_flit
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam ENT_W = LINE_W + WORDS + 3 + CLIENT_W + 8 + TRK_W + GRANULES;
  localparam CNT_W = $clog2(RS_DAT_DEPTH + 1);
  localparam SUM_W = CNT_W + 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;

  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire [DK_W-1:0] dp_res_kind;
  input wire [LINE_W-1:0] dp_res_data;
  input wire [GRANULES-1:0] dp_res_poison;

  input wire [2:0] tk_res_op;
  input wire [CLIENT_W-1:0] tk_res_src;
  input wire [7:0] tk_res_txn;
  input wire [WORDS-1:0] tk_res_wmask;
  input wire [WORDS-1:0] tk_res_fwd;
  input wire [LINE_BYTES-1:0] tk_res_be;

  input wire tp_resv_iss;
  input wire tp_resv_drop;
  output wire rs_dat_room;

  output wire lb_dpw_valid;
  output wire [TRK_W-1:0] lb_dpw_trk;
  output wire [LINE_BYTES-1:0] lb_dpw_be;
  output wire [LINE_W-1:0] lb_dpw_data;

  input wire tk_drsp_valid;
  output wire tk_drsp_ready;
  input wire [TRK_W-1:0] tk_drsp_trk;
  input wire [2:0] tk_drsp_op;
  input wire [CLIENT_W-1:0] tk_drsp_src;
  input wire [7:0] tk_drsp_txn;
  input wire [WORDS-1:0] tk_drsp_wmask;
  input wire [GRANULES-1:0] tk_drsp_poison;
  output wire lb_rb_valid;
  input wire lb_rb_gnt;
  output wire [TRK_W-1:0] lb_rb_trk;
  input wire [LINE_W-1:0] lb_rdata;

  input wire ms_beat_valid;
  output wire ms_beat_ready;
  input wire [TRK_W-1:0] ms_beat_trk;
  input wire [CHUNK_IDX_W-1:0] ms_beat_chunk;
  input wire [255:0] ms_beat_data;
  input wire [3:0] ms_beat_poison;
  input wire ms_beat_err;
  input wire ms_beat_last;
  input wire [2:0] tk_beat_op;
  input wire [CLIENT_W-1:0] tk_beat_src;
  input wire [7:0] tk_beat_txn;
  input wire [WORDS-1:0] tk_beat_wmask;
  input wire [LINE_BYTES-1:0] tk_beat_be;
  input wire tk_beat_ferr;
  output wire lb_bw_valid;
  input wire lb_bw_gnt;
  output wire [TRK_W-1:0] lb_bw_trk;
  output wire [CHUNK_IDX_W-1:0] lb_bw_chunk;
  output wire [31:0] lb_bw_be;
  output wire [255:0] lb_bw_data;
  output wire bt_valid;
  output wire [TRK_W-1:0] bt_trk;
  output wire [CHUNK_IDX_W-1:0] bt_chunk;
  output wire [3:0] bt_poison;
  output wire bt_err;
  output wire bt_last;
  output wire bt_last_sure;

  input wire tk_rsp_valid;
  output wire tk_rsp_ready;
  input wire [3:0] tk_rsp_op;
  input wire [3:0] tk_rsp_err;
  input wire [TRK_W-1:0] tk_rsp_trk;
  input wire [CLIENT_W-1:0] tk_rsp_src;
  input wire [7:0] tk_rsp_txn;
  input wire [WORDS-1:0] tk_rsp_wmask;
  output wire np_rspo_valid;
  input wire np_rspo_ready;
  output wire [RSP_W-1:0] np_rspo_flit;

  output wire np_dato_valid;
  input wire np_dato_ready;
  output wire [DAT_W-1:0] np_dato_flit;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  `include "shn_gran.vh"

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

  function automatic [31:0] chunk_be;
    input [7:0] wval;
    integer b;
    begin
      for (b = 0; b < 32; b = b + 1) begin
        chunk_be[b] = wval[b/4];
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // RSP flits
  // ---------------------------------------------------------------------------
  assign np_rspo_valid = tk_rsp_valid;
  assign tk_rsp_ready = np_rspo_ready;
  assign np_rspo_flit = {
    tk_rsp_err,
    {{(MSG_WMASK_W - WORDS) {1'b0}}, tk_rsp_wmask},
    {{(MSG_TRK_W - TRK_W) {1'b0}}, tk_rsp_trk},
    tk_rsp_txn,
    slice_id,
    {{(MSG_CLIENT_W - CLIENT_W) {1'b0}}, tk_rsp_src},
    tk_rsp_op
  };

  // ---------------------------------------------------------------------------
  // Data results
  // ---------------------------------------------------------------------------
  wire [2:0] res_op = tk_res_op;
  wire [WORDS-1:0] res_wmask = tk_res_wmask;
  wire [WORDS-1:0] res_fwd = tk_res_fwd;
  wire res_resp = dp_res_valid && (dp_res_kind == DK_RESP);
  wire res_lbuf = dp_res_valid && (dp_res_kind == DK_LBUF);
  wire res_own = dp_res_valid && (dp_res_kind == DK_OWN);

  // ---------------------------------------------------------------------------
  // Line buffer write of a data result
  // ---------------------------------------------------------------------------
  // The write is registered, so the line buffer's grants to fill beats and
  // network flits, which reach tracker issue, do not depend on the data
  // result. The tracker reads the line no earlier than two cycles after the
  // result, one cycle after this write.
  //
  // Forwarded words are cleared to zero ahead of the answers, so a word that
  // no answer carries never returns or stores an older request's data. The
  // array holds owner IDs there, so the zeros are written explicitly. The
  // bytes of a ReqWT payload are kept.
  reg dpw_valid_q;
  reg [TRK_W-1:0] dpw_trk_q;
  reg [LINE_BYTES-1:0] dpw_be_q;
  reg [LINE_W-1:0] dpw_data_q;

  wire [LINE_BYTES-1:0] res_protect = (res_op == REQ_WT) ? tk_res_be : {LINE_BYTES{1'b0}};
  wire [LINE_BYTES-1:0] res_keep = res_lbuf ? word_bytes(res_wmask & ~res_fwd) : {LINE_BYTES{1'b0}};
  wire [LINE_BYTES-1:0] res_zero = word_bytes(res_fwd) & ~res_protect;

  reg [LINE_W-1:0] res_data_kept;
  integer keep_byte;
  always @(*) begin
    for (keep_byte = 0; keep_byte < LINE_BYTES; keep_byte = keep_byte + 1) begin
      res_data_kept[keep_byte*8+:8] = res_keep[keep_byte] ? dp_res_data[keep_byte*8+:8] : 8'd0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dpw_valid_q <= 1'b0;
      dpw_trk_q   <= {TRK_W{1'b0}};
      dpw_be_q    <= {LINE_BYTES{1'b0}};
    end else begin
      dpw_valid_q <= res_lbuf || res_own;
      if (res_lbuf || res_own) begin
        dpw_trk_q <= dp_res_trk;
        dpw_be_q  <= res_keep | res_zero;
      end
    end
  end

  always @(posedge clk) begin
    if (res_lbuf || res_own) begin
      dpw_data_q <= res_data_kept;
    end
  end

  assign lb_dpw_valid = dpw_valid_q;
  assign lb_dpw_trk   = dpw_trk_q;
  assign lb_dpw_be    = dpw_be_q;
  assign lb_dpw_data  = dpw_data_q;

  // ---------------------------------------------------------------------------
  // Line buffer responses
  // ---------------------------------------------------------------------------
  // One line buffer read is in flight at a time. Its data goes into the queue
  // the cycle after the read, or waits in a skid register when a data result
  // takes the queue input in that cycle.
  //
  // A waiting line buffer read keeps the last free entry from issue, so its
  // room check uses registers only. Checking it against the issue of the same
  // cycle put the whole issue pick in front of the line buffer grant.

  reg lbr_pend_q;
  reg [ENT_W-LINE_W-1:0] lbr_info_q;
  reg skid_valid_q;
  reg [ENT_W-1:0] skid_q;

  wire [CNT_W-1:0] count;
  reg [CNT_W-1:0] resv_q;
  wire [SUM_W-1:0] used = {2'b00, count} + {2'b00, resv_q} +
                          {{(SUM_W - 1) {1'b0}}, lbr_pend_q} +
                          {{(SUM_W - 1) {1'b0}}, skid_valid_q};

  wire lbr_wait = tk_drsp_valid && !lbr_pend_q && !skid_valid_q;

  wire room_one = (used < RS_DAT_DEPTH);
  wire room_two = (used < RS_DAT_DEPTH - 1);

  assign rs_dat_room   = lbr_wait ? room_two : room_one;
  assign lb_rb_valid   = lbr_wait && room_one;
  assign lb_rb_trk     = tk_drsp_trk;
  assign tk_drsp_ready = lb_rb_gnt;

  // ---------------------------------------------------------------------------
  // DAT response queue
  // ---------------------------------------------------------------------------
  // Entry: data, words to send, DAT opcode, client, txn, tracker, poison.

  wire [WORDS-1:0] res_words = (res_op == REQ_S) ? {WORDS{1'b1}} : res_wmask;
  wire [ENT_W-1:0] res_ent = {
    dp_res_poison, dp_res_trk, tk_res_txn, tk_res_src, dat_op_of(res_op), res_words, dp_res_data
  };
  wire [ENT_W-1:0] lbr_ent = {lbr_info_q, lb_rdata};

  wire q_push = res_resp || skid_valid_q || lbr_pend_q;
  wire [ENT_W-1:0] q_in = res_resp ? res_ent : (skid_valid_q ? skid_q : lbr_ent);
  wire [ENT_W-1:0] q_head;
  wire q_empty;
  wire q_full;
  wire q_pop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbr_pend_q   <= 1'b0;
      lbr_info_q   <= {(ENT_W - LINE_W) {1'b0}};
      skid_valid_q <= 1'b0;
      skid_q       <= {ENT_W{1'b0}};
      resv_q       <= {CNT_W{1'b0}};
    end else begin
      lbr_pend_q <= lb_rb_gnt;
      if (lb_rb_gnt) begin
        lbr_info_q <= {
          tk_drsp_poison, tk_drsp_trk, tk_drsp_txn, tk_drsp_src, tk_drsp_op, tk_drsp_wmask
        };
      end
      if (lbr_pend_q && res_resp) begin
        skid_valid_q <= 1'b1;
        skid_q       <= lbr_ent;
      end else if (skid_valid_q && !res_resp) begin
        skid_valid_q <= 1'b0;
      end
      resv_q <= resv_q + {{(CNT_W - 1) {1'b0}}, tp_resv_iss}
                       - {{(CNT_W - 1) {1'b0}}, tp_resv_drop}
                       - {{(CNT_W - 1) {1'b0}}, res_resp};
    end
  end

  // ---------------------------------------------------------------------------
  // DAT queue store
  // ---------------------------------------------------------------------------
  // Whole entries are kept in RAM, which maps to macros because the queue is
  // over 4,096 bits at either line size. A push into an empty queue reaches
  // the head without a RAM read, which the unloaded hit latency relies on.

  shn_fifo_ram #(
      .DEPTH(RS_DAT_DEPTH),
      .WIDTH(ENT_W),
      .CNT_W(CNT_W)
  ) u_datq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (q_push),
      .push_data(q_in),
      .pop      (q_pop),
      .pop_data (q_head),
      .full     (q_full),
      .empty    (q_empty),
      .count    (count)
  );

  wire [LINE_W-1:0] h_data = q_head[0+:LINE_W];
  wire [WORDS-1:0] h_words = q_head[LINE_W+:WORDS];
  wire [2:0] h_op = q_head[LINE_W+WORDS+:3];
  wire [CLIENT_W-1:0] h_src = q_head[LINE_W+WORDS+3+:CLIENT_W];
  wire [7:0] h_txn = q_head[LINE_W+WORDS+3+CLIENT_W+:8];
  wire [TRK_W-1:0] h_trk = q_head[LINE_W+WORDS+3+CLIENT_W+8+:TRK_W];
  wire [GRANULES-1:0] h_pois = q_head[LINE_W+WORDS+3+CLIENT_W+8+TRK_W+:GRANULES];

  // chunk walk of the head entry
  reg [CHUNKS-1:0] sent_q;
  reg [CHUNKS-1:0] has;
  integer has_chunk;
  always @(*) begin
    for (has_chunk = 0; has_chunk < CHUNKS; has_chunk = has_chunk + 1) begin
      has[has_chunk] = (h_words[has_chunk*8+:8] != 8'd0);
    end
  end

  wire [CHUNKS-1:0] left = has & ~sent_q;
  wire [CHUNKS-1:0] cur = left & (~left + 1'b1);
  reg [CHUNK_IDX_W-1:0] cur_idx;
  integer cur_chunk;
  always @(*) begin
    cur_idx = {CHUNK_IDX_W{1'b0}};
    for (cur_chunk = 0; cur_chunk < CHUNKS; cur_chunk = cur_chunk + 1) begin
      if (cur[cur_chunk]) begin
        cur_idx = cur_chunk[CHUNK_IDX_W-1:0];
      end
    end
  end
  wire q_last = ((left & ~cur) == {CHUNKS{1'b0}});

  wire [7:0] q_wval = h_words[cur_idx*8+:8];
  wire [DAT_W-1:0] q_flit = {
    h_data[cur_idx*256+:256],
    1'b0,
    h_pois[cur_idx*4+:4],
    q_last,
    chunk_be(q_wval),
    q_wval,
    {{(MSG_CHUNK_W - CHUNK_IDX_W) {1'b0}}, cur_idx},
    {{(MSG_TRK_W - TRK_W) {1'b0}}, h_trk},
    h_txn,
    slice_id,
    {{(MSG_CLIENT_W - CLIENT_W) {1'b0}}, h_src},
    h_op
  };

  // ---------------------------------------------------------------------------
  // Fill beats
  // ---------------------------------------------------------------------------
  // A ReqV miss is answered from the fill beats as they arrive, ahead of the
  // response queue.

  wire [2:0] b_op = tk_beat_op;
  wire [WORDS-1:0] b_wmask = tk_beat_wmask;
  wire [7:0] b_wval = b_wmask[ms_beat_chunk*8+:8];
  wire b_need_flit = (b_op == REQ_V) && (b_wval != 8'd0);
  wire [31:0] b_protect = (b_op == REQ_WT) ? tk_beat_be[ms_beat_chunk*32+:32] : 32'd0;

  reg [CHUNKS-1:0] b_has_above;
  integer above_chunk;
  always @(*) begin
    for (above_chunk = 0; above_chunk < CHUNKS; above_chunk = above_chunk + 1) begin
      b_has_above[above_chunk] = (above_chunk > ms_beat_chunk) &&
          (b_wmask[above_chunk*8+:8] != 8'd0);
    end
  end
  wire b_resp_last = (b_has_above == {CHUNKS{1'b0}});

  // a failed beat fails every later beat of its burst
  wire b_failed = ms_beat_err || tk_beat_ferr;

  // A queue flit that waited for credit keeps the DAT output, so a beat that
  // needs a flit waits behind it instead of replacing it.
  reg  q_wait_q;
  assign lb_bw_valid = ms_beat_valid && (!b_need_flit || (np_dato_ready && !q_wait_q));
  assign lb_bw_trk   = ms_beat_trk;
  assign lb_bw_chunk = ms_beat_chunk;
  assign lb_bw_be    = ~b_protect;
  assign lb_bw_data  = ms_beat_data;

  wire beat_take = lb_bw_gnt;
  wire beat_flit = beat_take && b_need_flit;

  assign ms_beat_ready = beat_take;
  assign bt_valid = beat_take;
  assign bt_trk = ms_beat_trk;
  assign bt_chunk = ms_beat_chunk;
  assign bt_poison = ms_beat_poison;
  assign bt_err = ms_beat_err;
  assign bt_last = ms_beat_last;

  // A last beat that is taken for certain, found from registers only: DAT
  // credit is there, no queue flit waits for it and no data result writes the
  // line buffer. The tracker issues the install pass on it in the same cycle,
  // because the beat grant itself comes too late to feed the issue pick.
  assign bt_last_sure = ms_beat_valid && ms_beat_last && np_dato_ready && !q_wait_q &&
                        !lb_dpw_valid;

  wire [DAT_W-1:0] b_flit = {
    ms_beat_data,
    1'b0,
    ms_beat_poison | {4{b_failed}},
    b_resp_last,
    chunk_be(b_wval),
    b_wval,
    {{(MSG_CHUNK_W - CHUNK_IDX_W) {1'b0}}, ms_beat_chunk},
    {{(MSG_TRK_W - TRK_W) {1'b0}}, ms_beat_trk},
    tk_beat_txn,
    slice_id,
    {{(MSG_CLIENT_W - CLIENT_W) {1'b0}}, tk_beat_src},
    DAT_RSPV
  };

  // ---------------------------------------------------------------------------
  // DAT output
  // ---------------------------------------------------------------------------
  wire q_send = !q_empty && !beat_flit && np_dato_ready;
  assign q_pop = q_send && q_last;

  assign np_dato_valid = beat_flit || !q_empty;
  assign np_dato_flit = beat_flit ? b_flit : q_flit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_wait_q <= 1'b0;
    end else begin
      q_wait_q <= !q_empty && !beat_flit && !np_dato_ready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= {CHUNKS{1'b0}};
    end else if (q_pop) begin
      sent_q <= {CHUNKS{1'b0}};
    end else if (q_send) begin
      sent_q <= sent_q | cur;
    end
  end

  wire unused_full = q_full;

endmodule
