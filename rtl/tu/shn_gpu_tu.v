// ============================================================================
// shn_gpu_tu.v : GPU L1 translation unit
// ============================================================================

module shn_gpu_tu #(
    parameter CLIENT_ID     = 0,
    parameter NUM_SLICES    = 8,
    parameter LINE_BYTES    = 64,
    parameter PADDR_WIDTH   = 48,
    parameter MISS_ENTRIES  = 8,
    parameter LOAD_ENTRIES  = 16,
    parameter WRITE_ENTRIES = 8,
    parameter L1_ID_W       = 8,
    parameter FWD_DEPTH     = 2,
    parameter RSP_DEPTH     = 8,
    parameter DAT_DEPTH     = 8
) (
    clk,
    rst_n,
    l1_acc_valid,
    l1_acc_ready,
    l1_acc_op,
    l1_acc_laddr,
    l1_acc_wmask,
    l1_acc_be,
    l1_acc_data,
    l1_acc_amo_op,
    l1_acc_amo_size,
    l1_acc_id,
    l1_rsp_valid,
    l1_rsp_id,
    l1_rsp_op,
    l1_rsp_data,
    l1_rsp_wmask,
    l1_rsp_install,
    l1_rsp_err,
    l1_rsp_poison,
    l1_inv_valid,
    l1_inv_ready,
    gtu_proto_err,
    gtu_quiesce,
    gtu_quiet,
    lnk_rdy_o,
    lnk_rdy_i,
    lnk_req_valid,
    lnk_req_flit,
    lnk_req_crd_gen,
    lnk_req_crd_wb,
    lnk_rspo_valid,
    lnk_rspo_flit,
    lnk_rspo_crd,
    lnk_dato_valid,
    lnk_dato_flit,
    lnk_dato_crd,
    lnk_fwd_valid,
    lnk_fwd_flit,
    lnk_fwd_crd,
    lnk_rspi_valid,
    lnk_rspi_flit,
    lnk_rspi_crd,
    lnk_dati_valid,
    lnk_dati_flit,
    lnk_dati_crd
);

  `include "shn_msg.vh"
  `include "shn_home.vh"
  `include "shn_tu.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  // L1 accesses
  input wire l1_acc_valid;
  output wire l1_acc_ready;
  input wire [GTU_OP_W-1:0] l1_acc_op;
  input wire [TU_LADDR_W-1:0] l1_acc_laddr;
  input wire [TU_WORDS-1:0] l1_acc_wmask;
  input wire [LINE_BYTES-1:0] l1_acc_be;
  input wire [TU_LINE_W-1:0] l1_acc_data;
  input wire [MSG_AMO_OP_W-1:0] l1_acc_amo_op;
  input wire l1_acc_amo_size;
  input wire [L1_ID_W-1:0] l1_acc_id;

  // L1 responses
  output reg l1_rsp_valid;
  output reg [L1_ID_W-1:0] l1_rsp_id;
  output reg [GTU_OP_W-1:0] l1_rsp_op;
  output wire [TU_LINE_W-1:0] l1_rsp_data;
  output reg [TU_WORDS-1:0] l1_rsp_wmask;
  output reg l1_rsp_install;
  output reg l1_rsp_err;
  output reg l1_rsp_poison;

  // invalidate-all command
  output reg l1_inv_valid;
  input wire l1_inv_ready;

  output reg gtu_proto_err;

  // quiesce before a reset of the unit alone
  input wire gtu_quiesce;
  output wire gtu_quiet;

  // client link
  output wire lnk_rdy_o;
  input wire lnk_rdy_i;
  output wire lnk_req_valid;
  output wire [REQ_W-1:0] lnk_req_flit;
  input wire lnk_req_crd_gen;
  input wire lnk_req_crd_wb;
  output reg lnk_rspo_valid;
  output reg [RSP_W-1:0] lnk_rspo_flit;
  input wire lnk_rspo_crd;
  output reg lnk_dato_valid;
  output reg [DAT_W-1:0] lnk_dato_flit;
  input wire lnk_dato_crd;
  input wire lnk_fwd_valid;
  input wire [FWD_W-1:0] lnk_fwd_flit;
  output wire lnk_fwd_crd;
  input wire lnk_rspi_valid;
  input wire [RSP_W-1:0] lnk_rspi_flit;
  output wire lnk_rspi_crd;
  input wire lnk_dati_valid;
  input wire [DAT_W-1:0] lnk_dati_flit;
  output wire lnk_dati_crd;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam MISS_W = (MISS_ENTRIES > 1) ? $clog2(MISS_ENTRIES) : 1;
  localparam LOAD_W = (LOAD_ENTRIES > 1) ? $clog2(LOAD_ENTRIES) : 1;
  localparam WR_W = (WRITE_ENTRIES > 1) ? $clog2(WRITE_ENTRIES) : 1;

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];
  localparam integer MISS_NUM = MISS_ENTRIES;
  localparam integer WR_NUM = WRITE_ENTRIES;
  localparam [TU_TXN_IDX_W-1:0] MISS_IDX = MISS_NUM[TU_TXN_IDX_W-1:0];
  localparam [TU_TXN_IDX_W-1:0] WR_IDX = WR_NUM[TU_TXN_IDX_W-1:0];

  localparam [1:0] FN_NONE = 2'd0;
  localparam [1:0] FN_WAIT = 2'd1;
  localparam [1:0] FN_INV = 2'd2;
  localparam [1:0] FN_RSP = 2'd3;

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  wire gtu_up;
  wire gtu_idle;
  wire gtu_drained;
  wire stop_new;
  wire send_gen;
  wire send_rsp;
  wire send_dat;
  wire [2:0] tx_nonzero;
  wire [FWD_W-1:0] fwd_head;
  wire fwd_empty;
  wire fwd_pop;
  wire [RSP_W-1:0] rspi_head;
  wire rspi_empty;
  wire rspi_pop;
  wire [DAT_W-1:0] dati_head;
  wire dati_empty;
  wire dati_pop;

  // the unit never sends ReqWB
  wire crd_wb_unused = lnk_req_crd_wb;

  shn_tu_link #(
      .NUM_TX   (3),
      .FWD_DEPTH(FWD_DEPTH),
      .RSP_DEPTH(RSP_DEPTH),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (gtu_quiesce),
      .idle          (gtu_idle),
      .drained       (gtu_drained),
      .stop_new      (stop_new),
      .quiet         (gtu_quiet),
      .lnk_rdy_o     (lnk_rdy_o),
      .lnk_rdy_i     (lnk_rdy_i),
      .link_up       (gtu_up),
      .tx_crd_in     ({lnk_dato_crd, lnk_rspo_crd, lnk_req_crd_gen}),
      .tx_take       ({send_dat, send_rsp, send_gen}),
      .tx_nonzero    (tx_nonzero),
      .lnk_fwd_valid (lnk_fwd_valid),
      .lnk_fwd_flit  (lnk_fwd_flit),
      .lnk_fwd_crd   (lnk_fwd_crd),
      .lnk_rspi_valid(lnk_rspi_valid),
      .lnk_rspi_flit (lnk_rspi_flit),
      .lnk_rspi_crd  (lnk_rspi_crd),
      .lnk_dati_valid(lnk_dati_valid),
      .lnk_dati_flit (lnk_dati_flit),
      .lnk_dati_crd  (lnk_dati_crd),
      .fwd_head      (fwd_head),
      .fwd_empty     (fwd_empty),
      .fwd_pop       (fwd_pop),
      .fwd_outside   (5'd0),
      .rspi_head     (rspi_head),
      .rspi_empty    (rspi_empty),
      .rspi_pop      (rspi_pop),
      .dati_head     (dati_head),
      .dati_empty    (dati_empty),
      .dati_pop      (dati_pop)
  );

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // A miss entry is one ReqV in flight. A marked miss neither installs nor
  // takes new loads. Waiters are the loads served by a miss. A write entry is
  // one ReqWT or ReqWT+data, kept until its acknowledgement.

  reg [MISS_ENTRIES-1:0] ms_valid_q;
  reg [MISS_ENTRIES-1:0] ms_marked_q;
  reg [MISS_ENTRIES-1:0] ms_acq_q;
  reg [MISS_ENTRIES-1:0] ms_done_q;
  reg [MISS_ENTRIES-1:0] ms_err_q;
  reg [MISS_ENTRIES-1:0] ms_poison_q;
  reg [TU_LADDR_W-1:0] ms_laddr_q[0:MISS_ENTRIES-1];
  reg [TU_WORDS-1:0] ms_mask_q[0:MISS_ENTRIES-1];

  reg [LOAD_ENTRIES-1:0] wt_valid_q;
  reg [MISS_W-1:0] wt_miss_q[0:LOAD_ENTRIES-1];
  reg [L1_ID_W-1:0] wt_id_q[0:LOAD_ENTRIES-1];

  reg [WRITE_ENTRIES-1:0] wr_valid_q;
  reg [WRITE_ENTRIES-1:0] wr_atomic_q;
  reg [TU_LADDR_W-1:0] wr_laddr_q[0:WRITE_ENTRIES-1];
  reg [TU_WORDS-1:0] wr_mask_q[0:WRITE_ENTRIES-1];
  reg [MSG_AMO_OP_W-1:0] wr_amo_op_q[0:WRITE_ENTRIES-1];
  reg [WRITE_ENTRIES-1:0] wr_amo_size_q;
  reg [L1_ID_W-1:0] wr_id_q[0:WRITE_ENTRIES-1];

  // ---------------------------------------------------------------------------
  // Access acceptance
  // ---------------------------------------------------------------------------
  // ACQUIRE and RELEASE are fences: nothing behind them is taken until they
  // complete. A load merges into an unmarked miss that covers its words.

  reg [1:0] fn_state_q;
  reg fn_acq_q;
  reg fn_has_miss_q;
  reg [MISS_W-1:0] fn_miss_q;
  reg [L1_ID_W-1:0] fn_id_q;

  wire acc_load = (l1_acc_op == GTU_OP_LOAD);
  wire acc_write = (l1_acc_op == GTU_OP_STORE) || (l1_acc_op == GTU_OP_ATOMIC);
  wire acc_acq = (l1_acc_op == GTU_OP_ACQUIRE);
  wire acc_rel = (l1_acc_op == GTU_OP_RELEASE);
  wire acc_acq_load = acc_acq && (l1_acc_wmask != {TU_WORDS{1'b0}});

  reg merge_hit;
  reg [MISS_W-1:0] merge_idx;
  reg [MISS_ENTRIES-1:0] line_hit;
  reg miss_free_any;
  reg [MISS_W-1:0] miss_free_idx;
  reg wt_free_any;
  reg [LOAD_W-1:0] wt_free_idx;
  reg wr_free_any;
  reg [WR_W-1:0] wr_free_idx;
  integer a;

  always @(*) begin
    merge_hit = 1'b0;
    merge_idx = {MISS_W{1'b0}};
    miss_free_any = 1'b0;
    miss_free_idx = {MISS_W{1'b0}};
    for (a = MISS_ENTRIES - 1; a >= 0; a = a - 1) begin
      line_hit[a] = ms_valid_q[a] && (ms_laddr_q[a] == l1_acc_laddr);
      if (line_hit[a] && !ms_marked_q[a] && !ms_done_q[a] && ((l1_acc_wmask & ~ms_mask_q[a]) == {TU_WORDS{1'b0}})) begin
        merge_hit = 1'b1;
        merge_idx = a[MISS_W-1:0];
      end
      if (!ms_valid_q[a]) begin
        miss_free_any = 1'b1;
        miss_free_idx = a[MISS_W-1:0];
      end
    end
    wt_free_any = 1'b0;
    wt_free_idx = {LOAD_W{1'b0}};
    for (a = LOAD_ENTRIES - 1; a >= 0; a = a - 1) begin
      if (!wt_valid_q[a]) begin
        wt_free_any = 1'b1;
        wt_free_idx = a[LOAD_W-1:0];
      end
    end
    wr_free_any = 1'b0;
    wr_free_idx = {WR_W{1'b0}};
    for (a = WRITE_ENTRIES - 1; a >= 0; a = a - 1) begin
      if (!wr_valid_q[a]) begin
        wr_free_any = 1'b1;
        wr_free_idx = a[WR_W-1:0];
      end
    end
  end

  wire acc_room = acc_load ? (wt_free_any && (merge_hit || miss_free_any)) :
                  acc_write ? wr_free_any :
                  acc_acq ? (!acc_acq_load || miss_free_any) : acc_rel;

  assign l1_acc_ready = gtu_up && (fn_state_q == FN_NONE) && acc_room && !stop_new;

  wire acc_take = l1_acc_valid && l1_acc_ready;
  wire wt_alloc = acc_take && acc_load;
  wire ms_alloc = acc_take && ((acc_load && !merge_hit) || acc_acq_load);
  wire wr_alloc = acc_take && acc_write;
  wire [MISS_W-1:0] wt_miss_idx = merge_hit ? merge_idx : miss_free_idx;

  // ---------------------------------------------------------------------------
  // REQ send
  // ---------------------------------------------------------------------------

  wire [MISS_W-1:0] reqq_miss;
  wire [WR_W-1:0] reqq_wr;

  shn_gpu_tu_req #(
      .CLIENT_ID    (CLIENT_ID),
      .LINE_BYTES   (LINE_BYTES),
      .PADDR_WIDTH  (PADDR_WIDTH),
      .MISS_ENTRIES (MISS_ENTRIES),
      .WRITE_ENTRIES(WRITE_ENTRIES)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (gtu_up),
      .crd_ok       (tx_nonzero[0]),
      .push_miss    (ms_alloc),
      .push_miss_idx(miss_free_idx),
      .push_wr      (wr_alloc),
      .push_wr_idx  (wr_free_idx),
      .reqq_miss    (reqq_miss),
      .ms_mask      (ms_mask_q[reqq_miss]),
      .ms_laddr     (ms_laddr_q[reqq_miss]),
      .reqq_wr      (reqq_wr),
      .wr_atomic    (wr_atomic_q[reqq_wr]),
      .wr_mask      (wr_mask_q[reqq_wr]),
      .wr_laddr     (wr_laddr_q[reqq_wr]),
      .wr_amo_op    (wr_amo_op_q[reqq_wr]),
      .wr_amo_size  (wr_amo_size_q[reqq_wr]),
      .send_gen     (send_gen),
      .lnk_req_valid(lnk_req_valid),
      .lnk_req_flit (lnk_req_flit)
  );

  // ---------------------------------------------------------------------------
  // Messages from the home
  // ---------------------------------------------------------------------------

  wire [RSP_OP_W-1:0] rsp_op = rspi_head[RSP_OP_LSB+:RSP_OP_W];
  wire [MSG_CLIENT_W-1:0] rsp_client = rspi_head[RSP_CLIENT_LSB+:MSG_CLIENT_W];
  wire [MSG_TXN_W-1:0] rsp_txn = rspi_head[RSP_TXN_LSB+:MSG_TXN_W];
  wire [MSG_TRK_W-1:0] rsp_trk = rspi_head[RSP_TRK_LSB+:MSG_TRK_W];
  wire [MSG_SLICE_W-1:0] rsp_slice = rspi_head[RSP_SLICE_LSB+:MSG_SLICE_W];
  wire [MSG_WMASK_W+MSG_ERR_W-1:0] rsp_fields_unused = rspi_head[RSP_WMASK_LSB+:MSG_WMASK_W+MSG_ERR_W];
  wire [TU_TXN_IDX_W-1:0] rsp_idx = rsp_txn[TU_TXN_IDX_W-1:0];
  wire [MISS_W-1:0] rsp_miss = rsp_idx[MISS_W-1:0];
  wire [WR_W-1:0] rsp_wr = rsp_idx[WR_W-1:0];
  wire rsp_miss_ok = !rsp_txn[TU_TXN_POOL] && (rsp_idx < MISS_IDX) && ms_valid_q[rsp_miss] && !ms_done_q[rsp_miss];
  wire rsp_wr_ok = rsp_txn[TU_TXN_POOL] && (rsp_idx < WR_IDX) && wr_valid_q[rsp_wr];
  wire rsp_misrouted = (rsp_client != CLIENT) || ((rsp_op == RSP_PULL) && (rsp_slice != shn_home_slice(
      tu_laddr_ext(wr_laddr_q[rsp_wr])
  )));

  // a misrouted or unexpected flit is dropped
  wire rsp_is_pull = (rsp_op == RSP_PULL) && rsp_wr_ok && !rsp_misrouted;
  wire rsp_is_wtdone = (rsp_op == RSP_RSPWT) && rsp_wr_ok && !wr_atomic_q[rsp_wr] && !rsp_misrouted;
  wire rsp_is_wr_err = (rsp_op == RSP_ERR) && rsp_wr_ok && !rsp_misrouted;
  wire rsp_is_miss_err = (rsp_op == RSP_ERR) && rsp_miss_ok && !rsp_misrouted;
  wire rsp_wants_l1 = rsp_is_wtdone || rsp_is_wr_err;
  wire rsp_unexpected = !rsp_is_pull && !rsp_wants_l1 && !rsp_is_miss_err;

  wire [DAT_OP_W-1:0] dat_op = dati_head[DAT_OP_LSB+:DAT_OP_W];
  wire [MSG_TXN_W-1:0] dat_txn = dati_head[DAT_TXN_LSB+:MSG_TXN_W];
  wire [TU_TXN_IDX_W-1:0] dat_idx = dat_txn[TU_TXN_IDX_W-1:0];
  wire [MISS_W-1:0] dat_miss = dat_idx[MISS_W-1:0];
  wire [WR_W-1:0] dat_wr = dat_idx[WR_W-1:0];
  wire [MSG_CHUNK_W-1:0] dat_chunk_full = dati_head[DAT_CHUNK_LSB+:MSG_CHUNK_W];
  wire [TU_CHUNK_IDX_W-1:0] dat_chunk = dat_chunk_full[TU_CHUNK_IDX_W-1:0];
  wire dat_last = dati_head[DAT_LAST_LSB];
  wire dat_poison = (dati_head[DAT_POISON_LSB+:MSG_CGRAN] != {MSG_CGRAN{1'b0}});
  wire [MSG_CDATA_W-1:0] dat_data = dati_head[DAT_DATA_LSB+:MSG_CDATA_W];
  wire [TU_WORDS-1:0] dat_req_mask = dat_txn[TU_TXN_POOL] ? wr_mask_q[dat_wr] : ms_mask_q[dat_miss];

  // the chunk must fit the line and hold a word of the request
  reg dat_chunk_named;
  integer k;

  always @(*) begin
    dat_chunk_named = 1'b0;
    for (k = 0; k < TU_CHUNKS; k = k + 1) begin
      if ((dat_chunk == k[TU_CHUNK_IDX_W-1:0]) && (dat_req_mask[k*MSG_CWORDS+:MSG_CWORDS] != {MSG_CWORDS{1'b0}})) begin
        dat_chunk_named = 1'b1;
      end
    end
  end

  wire dat_range_ok = (tu_chunk_ext(dat_chunk) == dat_chunk_full) && dat_chunk_named;
  wire dat_is_fill = (dat_op == DAT_RSPV) && !dat_txn[TU_TXN_POOL] && (dat_idx < MISS_IDX)
      && ms_valid_q[dat_miss] && !ms_done_q[dat_miss] && dat_range_ok;
  wire dat_is_amo = (dat_op == DAT_RSPWTDATA) && dat_txn[TU_TXN_POOL] && (dat_idx < WR_IDX)
      && wr_valid_q[dat_wr] && wr_atomic_q[dat_wr] && dat_range_ok;

  // ---------------------------------------------------------------------------
  // L1 response port
  // ---------------------------------------------------------------------------
  // Priority: atomic data, write acknowledgements, loads, then the fence.

  reg drain_any;
  reg [LOAD_W-1:0] drain_idx;
  reg [MISS_ENTRIES-1:0] ms_has_waiter;
  integer d;

  always @(*) begin
    drain_any = 1'b0;
    drain_idx = {LOAD_W{1'b0}};
    ms_has_waiter = {MISS_ENTRIES{1'b0}};
    for (d = LOAD_ENTRIES - 1; d >= 0; d = d - 1) begin
      if (wt_valid_q[d]) begin
        ms_has_waiter[wt_miss_q[d]] = 1'b1;
        if (ms_done_q[wt_miss_q[d]]) begin
          drain_any = 1'b1;
          drain_idx = d[LOAD_W-1:0];
        end
      end
    end
  end

  wire dat_go = !dati_empty;
  wire dat_amo_go = dat_go && dat_is_amo;
  wire rsp_go = !rspi_empty && !(rsp_wants_l1 && dat_amo_go);
  wire rsp_l1_go = rsp_go && rsp_wants_l1;
  wire drain_go = drain_any && !dat_amo_go && !rsp_l1_go;
  wire fn_rsp_go = (fn_state_q == FN_RSP) && !dat_amo_go && !rsp_l1_go && !drain_go;
  wire [MISS_W-1:0] drain_miss = wt_miss_q[drain_idx];

  // A store taken in this cycle already counts, or a load response formed in
  // the same cycle would install data older than the store.
  wire acc_marks = acc_take && (acc_acq || acc_write);
  wire [MISS_ENTRIES-1:0] ms_marked_now = ms_marked_q | ({MISS_ENTRIES{acc_marks}} & (acc_acq ? ms_valid_q : line_hit));

  assign dati_pop = dat_go;
  assign rspi_pop = rsp_go;

  // Load and fence data come from the miss line RAM, read in the cycle the
  // response is formed. Atomic data is registered here.
  wire ms_rd = drain_go || fn_rsp_go;
  wire [MISS_W-1:0] ms_rd_idx = drain_go ? drain_miss : fn_miss_q;
  wire [TU_LINE_W-1:0] ms_rd_line;
  reg [MSG_CDATA_W-1:0] rsp_amo_data_q;
  reg rsp_from_ms_q;

  assign l1_rsp_data = rsp_from_ms_q ? ms_rd_line : {TU_CHUNKS{rsp_amo_data_q}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_rsp_valid  <= 1'b0;
      rsp_from_ms_q <= 1'b0;
    end else begin
      l1_rsp_valid <= dat_amo_go || rsp_l1_go || drain_go || fn_rsp_go;
      if (dat_amo_go) begin
        rsp_from_ms_q <= 1'b0;
      end else if (ms_rd) begin
        rsp_from_ms_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (dat_amo_go) begin
      l1_rsp_id <= wr_id_q[dat_wr];
      l1_rsp_op <= GTU_OP_ATOMIC;
      rsp_amo_data_q <= dat_data;
      l1_rsp_wmask <= wr_mask_q[dat_wr];
      l1_rsp_install <= 1'b0;
      l1_rsp_err <= 1'b0;
      l1_rsp_poison <= dat_poison;
    end else if (rsp_l1_go) begin
      l1_rsp_id <= wr_id_q[rsp_wr];
      l1_rsp_op <= wr_atomic_q[rsp_wr] ? GTU_OP_ATOMIC : GTU_OP_STORE;
      l1_rsp_wmask <= wr_mask_q[rsp_wr];
      l1_rsp_install <= 1'b0;
      l1_rsp_err <= rsp_is_wr_err;
      l1_rsp_poison <= 1'b0;
    end else if (drain_go) begin
      l1_rsp_id <= wt_id_q[drain_idx];
      l1_rsp_op <= GTU_OP_LOAD;
      l1_rsp_wmask <= ms_mask_q[drain_miss];
      l1_rsp_install <= !ms_marked_now[drain_miss] && !ms_err_q[drain_miss] && !ms_poison_q[drain_miss];
      l1_rsp_err <= ms_err_q[drain_miss];
      l1_rsp_poison <= ms_poison_q[drain_miss];
    end else if (fn_rsp_go) begin
      l1_rsp_id <= fn_id_q;
      l1_rsp_op <= fn_acq_q ? GTU_OP_ACQUIRE : GTU_OP_RELEASE;
      l1_rsp_wmask <= fn_has_miss_q ? ms_mask_q[fn_miss_q] : {TU_WORDS{1'b0}};
      l1_rsp_install <= 1'b0;
      l1_rsp_err <= fn_has_miss_q && ms_err_q[fn_miss_q];
      l1_rsp_poison <= fn_has_miss_q && ms_poison_q[fn_miss_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Fences
  // ---------------------------------------------------------------------------
  // An acquire marks every miss in flight as it is taken, so no later load
  // merges with one and no earlier ReqV installs after the invalidate-all.
  // It waits for its own ReqV and for every atomic, then invalidates the L1.
  // A release waits for every store and atomic to be acknowledged.

  wire fn_ready = fn_acq_q ? ((!fn_has_miss_q || ms_done_q[fn_miss_q]) && ((wr_valid_q & wr_atomic_q) == {WRITE_ENTRIES{1'b0}}))
                           : (wr_valid_q == {WRITE_ENTRIES{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fn_state_q    <= FN_NONE;
      fn_acq_q      <= 1'b0;
      fn_has_miss_q <= 1'b0;
      fn_miss_q     <= {MISS_W{1'b0}};
      l1_inv_valid  <= 1'b0;
    end else begin
      case (fn_state_q)
        FN_NONE: begin
          if (acc_take && (acc_acq || acc_rel)) begin
            fn_state_q    <= FN_WAIT;
            fn_acq_q      <= acc_acq;
            fn_has_miss_q <= acc_acq_load;
            fn_miss_q     <= miss_free_idx;
          end
        end
        FN_WAIT: begin
          if (fn_ready) begin
            fn_state_q   <= fn_acq_q ? FN_INV : FN_RSP;
            l1_inv_valid <= fn_acq_q;
          end
        end
        FN_INV: begin
          if (l1_inv_ready) begin
            l1_inv_valid <= 1'b0;
            fn_state_q   <= FN_RSP;
          end
        end
        default: begin
          if (fn_rsp_go) begin
            fn_state_q    <= FN_NONE;
            fn_has_miss_q <= 1'b0;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (acc_take && (acc_acq || acc_rel)) begin
      fn_id_q <= l1_acc_id;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------

  wire ms_fill_last = dat_go && dat_is_fill && dat_last;
  integer u;
  integer v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_valid_q    <= {MISS_ENTRIES{1'b0}};
      ms_marked_q   <= {MISS_ENTRIES{1'b0}};
      ms_acq_q      <= {MISS_ENTRIES{1'b0}};
      ms_done_q     <= {MISS_ENTRIES{1'b0}};
      ms_err_q      <= {MISS_ENTRIES{1'b0}};
      ms_poison_q   <= {MISS_ENTRIES{1'b0}};
      wt_valid_q    <= {LOAD_ENTRIES{1'b0}};
      wr_valid_q    <= {WRITE_ENTRIES{1'b0}};
      wr_atomic_q   <= {WRITE_ENTRIES{1'b0}};
      wr_amo_size_q <= {WRITE_ENTRIES{1'b0}};
    end else begin
      for (u = 0; u < MISS_ENTRIES; u = u + 1) begin
        // an acquire marks every miss, a store or atomic those of its line
        if (ms_marked_now[u]) begin
          ms_marked_q[u] <= 1'b1;
        end
        if (dat_go && dat_is_fill && (dat_miss == u[MISS_W-1:0]) && dat_poison) begin
          ms_poison_q[u] <= 1'b1;
        end
        if ((ms_fill_last && (dat_miss == u[MISS_W-1:0])) || (rsp_go && rsp_is_miss_err && (rsp_miss == u[MISS_W-1:0]))) begin
          ms_done_q[u] <= 1'b1;
        end
        if (rsp_go && rsp_is_miss_err && (rsp_miss == u[MISS_W-1:0])) begin
          ms_err_q[u] <= 1'b1;
        end
        // a miss leaves once its last waiter is answered
        if (ms_valid_q[u] && ms_done_q[u] && !ms_acq_q[u] && !ms_has_waiter[u]) begin
          ms_valid_q[u] <= 1'b0;
        end
        if (fn_rsp_go && fn_has_miss_q && (fn_miss_q == u[MISS_W-1:0])) begin
          ms_valid_q[u] <= 1'b0;
        end
        if (ms_alloc && (miss_free_idx == u[MISS_W-1:0])) begin
          ms_valid_q[u]  <= 1'b1;
          ms_marked_q[u] <= acc_acq;
          ms_acq_q[u]    <= acc_acq;
          ms_done_q[u]   <= 1'b0;
          ms_err_q[u]    <= 1'b0;
          ms_poison_q[u] <= 1'b0;
        end
      end
      for (u = 0; u < LOAD_ENTRIES; u = u + 1) begin
        if (drain_go && (drain_idx == u[LOAD_W-1:0])) begin
          wt_valid_q[u] <= 1'b0;
        end
        if (wt_alloc && (wt_free_idx == u[LOAD_W-1:0])) begin
          wt_valid_q[u] <= 1'b1;
        end
      end
      for (u = 0; u < WRITE_ENTRIES; u = u + 1) begin
        if ((dat_amo_go && (dat_wr == u[WR_W-1:0])) || (rsp_l1_go && (rsp_wr == u[WR_W-1:0]))) begin
          wr_valid_q[u] <= 1'b0;
        end
        if (wr_alloc && (wr_free_idx == u[WR_W-1:0])) begin
          wr_valid_q[u]    <= 1'b1;
          wr_atomic_q[u]   <= (l1_acc_op == GTU_OP_ATOMIC);
          wr_amo_size_q[u] <= l1_acc_amo_size;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < MISS_ENTRIES; v = v + 1) begin
      if (ms_alloc && (miss_free_idx == v[MISS_W-1:0])) begin
        ms_laddr_q[v] <= l1_acc_laddr;
        ms_mask_q[v]  <= l1_acc_wmask;
      end
    end
    for (v = 0; v < LOAD_ENTRIES; v = v + 1) begin
      if (wt_alloc && (wt_free_idx == v[LOAD_W-1:0])) begin
        wt_miss_q[v] <= wt_miss_idx;
        wt_id_q[v]   <= l1_acc_id;
      end
    end
    for (v = 0; v < WRITE_ENTRIES; v = v + 1) begin
      if (wr_alloc && (wr_free_idx == v[WR_W-1:0])) begin
        wr_laddr_q[v]  <= l1_acc_laddr;
        wr_mask_q[v]   <= l1_acc_wmask;
        wr_amo_op_q[v] <= l1_acc_amo_op;
        wr_id_q[v]     <= l1_acc_id;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Miss line RAM
  // ---------------------------------------------------------------------------
  // Fill chunks are written into the miss line one lane at a time.

  wire [TU_CHUNKS-1:0] fill_lane = {{(TU_CHUNKS - 1) {1'b0}}, 1'b1} << dat_chunk;

  shn_ram_1r1w #(
      .DEPTH  (MISS_ENTRIES),
      .WIDTH  (TU_LINE_W),
      .WMASK_W(TU_CHUNKS)
  ) u_ms_line (
      .clk  (clk),
      .re   (ms_rd),
      .raddr(ms_rd_idx),
      .rdata(ms_rd_line),
      .we   (dat_go && dat_is_fill),
      .waddr(dat_miss),
      .wdata({TU_CHUNKS{dat_data}}),
      .wmask(fill_lane)
  );

  // ---------------------------------------------------------------------------
  // Write line RAM
  // ---------------------------------------------------------------------------
  // The RAM is read with the head that the pull queue shows in the next cycle,
  // so a new head finds its line already read. A write of that entry in the
  // read cycle returns the old line, and the head then waits for a second read.

  wire pullq_full;
  wire [WR_W-1:0] pl_wr;
  wire pl_next_valid;
  wire [WR_W-1:0] pl_next_wr;
  wire pl_valid;
  wire [DAT_W-1:0] pl_flit;
  wire [TU_LINE_W-1:0] pl_line;
  wire [LINE_BYTES-1:0] pl_line_be;
  reg [WR_W-1:0] pl_rd_idx_q;
  reg pl_rd_ok_q;

  // Payload byte enables are formed as the write is taken. A store enables its
  // own bytes of the named words, an atomic every byte of the named word or
  // pair, and a CAS also its compare lanes at chunk word index XOR 4.
  reg [LINE_BYTES-1:0] acc_pay_be;
  integer b;

  always @(*) begin
    for (b = 0; b < LINE_BYTES; b = b + 1) begin
      if (l1_acc_op == GTU_OP_ATOMIC) begin
        acc_pay_be[b] = l1_acc_wmask[b/4] || ((l1_acc_amo_op == AMO_CAS) && l1_acc_wmask[(b/4)^4]);
      end else begin
        acc_pay_be[b] = l1_acc_wmask[b/4] && l1_acc_be[b];
      end
    end
  end

  shn_ram_1r1w #(
      .DEPTH  (WRITE_ENTRIES),
      .WIDTH  (LINE_BYTES + TU_LINE_W),
      .WMASK_W(1)
  ) u_wr_line (
      .clk  (clk),
      .re   (pl_next_valid),
      .raddr(pl_next_wr),
      .rdata({pl_line_be, pl_line}),
      .we   (wr_alloc),
      .waddr(wr_free_idx),
      .wdata({acc_pay_be, l1_acc_data}),
      .wmask(1'b1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_rd_idx_q <= {WR_W{1'b0}};
      pl_rd_ok_q  <= 1'b0;
    end else begin
      pl_rd_idx_q <= pl_next_wr;
      pl_rd_ok_q  <= pl_next_valid && !(wr_alloc && (wr_free_idx == pl_next_wr));
    end
  end

  wire pl_line_ok = pl_rd_ok_q && (pl_rd_idx_q == pl_wr);

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------

  shn_tu_payload #(
      .CLIENT_ID  (CLIENT_ID),
      .LINE_BYTES (LINE_BYTES),
      .PADDR_WIDTH(PADDR_WIDTH),
      .DEPTH      (WRITE_ENTRIES)
  ) u_pay (
      .clk          (clk),
      .rst_n        (rst_n),
      .pull_valid   (rsp_go && rsp_is_pull),
      .pull_idx     (rsp_wr),
      .pull_trk     (rsp_trk),
      .pull_slice   (rsp_slice),
      .pull_full    (pullq_full),
      .pl_idx       (pl_wr),
      .pl_next_valid(pl_next_valid),
      .pl_next_idx  (pl_next_wr),
      .pl_mask      (wr_mask_q[pl_wr]),
      .pl_line      (pl_line),
      .pl_line_be   (pl_line_be),
      .pl_poison    ({TU_GRANULES{1'b0}}),
      .pl_valid     (pl_valid),
      .pl_send      (send_dat),
      .pl_flit      (pl_flit)
  );

  assign send_dat = gtu_up && pl_valid && pl_line_ok && tx_nonzero[2];

  // ---------------------------------------------------------------------------
  // Forwards
  // ---------------------------------------------------------------------------
  // The GPU L1 owns nothing and shares nothing. Every forward and RvkO is
  // answered NotOwner and every Inv InvAck, and each one is a protocol error.

  wire [FWD_OP_W-1:0] fwd_op = fwd_head[FWD_OP_LSB+:FWD_OP_W];
  wire [MSG_SLICE_W-1:0] fwd_slice = fwd_head[FWD_SLICE_LSB+:MSG_SLICE_W];
  wire [MSG_WMASK_W-1:0] fwd_wmask = fwd_head[FWD_WMASK_LSB+:MSG_WMASK_W];
  wire [MSG_TRK_W-1:0] fwd_trk = fwd_head[FWD_TRK_LSB+:MSG_TRK_W];
  wire [MSG_CLIENT_W-1:0] fwd_dst_unused = fwd_head[FWD_DST_LSB+:MSG_CLIENT_W];
  wire [MSG_LADDR_W-1:0] fwd_laddr_unused = fwd_head[FWD_LADDR_LSB+:MSG_LADDR_W];

  assign send_rsp = gtu_up && !fwd_empty && tx_nonzero[1];
  assign fwd_pop  = send_rsp;

  reg [RSP_W-1:0] fwd_ans;
  always @(*) begin
    fwd_ans = {RSP_W{1'b0}};
    fwd_ans[RSP_OP_LSB+:RSP_OP_W] = (fwd_op == FWD_INV) ? RSP_INVACK : RSP_NOTOWNER;
    fwd_ans[RSP_CLIENT_LSB+:MSG_CLIENT_W] = CLIENT;
    fwd_ans[RSP_SLICE_LSB+:MSG_SLICE_W] = fwd_slice;
    fwd_ans[RSP_TRK_LSB+:MSG_TRK_W] = fwd_trk;
    fwd_ans[RSP_WMASK_LSB+:MSG_WMASK_W] = (fwd_op == FWD_INV) ? {MSG_WMASK_W{1'b0}} : fwd_wmask;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_rspo_valid <= 1'b0;
      lnk_dato_valid <= 1'b0;
    end else begin
      lnk_rspo_valid <= send_rsp;
      lnk_dato_valid <= send_dat;
    end
  end

  always @(posedge clk) begin
    if (send_rsp) begin
      lnk_rspo_flit <= fwd_ans;
    end
    if (send_dat) begin
      lnk_dato_flit <= pl_flit;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------

  // an access that may be taken counts as well, whether or not it is ready
  assign gtu_idle = (ms_valid_q == {MISS_ENTRIES{1'b0}}) && (wr_valid_q == {WRITE_ENTRIES{1'b0}})
      && !(l1_acc_valid && !stop_new);

  assign gtu_drained = fwd_empty && (wt_valid_q == {LOAD_ENTRIES{1'b0}}) && (fn_state_q == FN_NONE)
      && !l1_inv_valid && !l1_rsp_valid && !pl_valid && !lnk_req_valid && !lnk_rspo_valid
      && !lnk_dato_valid;

  // ---------------------------------------------------------------------------
  // Protocol error
  // ---------------------------------------------------------------------------

  wire dat_bad = dat_go && !dat_is_fill && !dat_is_amo;
  wire rsp_bad = rsp_go && (rsp_unexpected || (rsp_is_pull && pullq_full));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gtu_proto_err <= 1'b0;
    end else if (send_rsp || dat_bad || rsp_bad) begin
      gtu_proto_err <= 1'b1;
    end
  end

endmodule
