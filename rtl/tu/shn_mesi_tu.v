// ============================================================================
// shn_mesi_tu.v : MESI L1 translation unit
// ============================================================================

module shn_mesi_tu #(
    parameter CLIENT_ID       = 0,
    parameter NUM_SLICES      = 8,
    parameter LINE_BYTES      = 64,
    parameter PADDR_WIDTH     = 48,
    parameter LINES_IN_FLIGHT = 4,
    parameter WB_DEPTH        = 2,
    parameter L1_ID_W         = 8,
    parameter FWD_DEPTH       = 4,
    parameter RSP_DEPTH       = 4,
    parameter DAT_DEPTH       = 8
) (
    clk,
    rst_n,
    l1_req_valid,
    l1_req_ready,
    l1_req_op,
    l1_req_laddr,
    l1_req_id,
    l1_req_data,
    l1_req_poison,
    l1_rsp_valid,
    l1_rsp_id,
    l1_rsp_op,
    l1_rsp_data,
    l1_rsp_install,
    l1_rsp_err,
    l1_rsp_poison,
    l1_snp_valid,
    l1_snp_ready,
    l1_snp_op,
    l1_snp_laddr,
    l1_sna_valid,
    l1_sna_had,
    l1_sna_data,
    l1_sna_poison,
    mtu_proto_err,
    mtu_quiesce,
    mtu_quiet,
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

  // L1 requests
  input wire l1_req_valid;
  output wire l1_req_ready;
  input wire [MTU_OP_W-1:0] l1_req_op;
  input wire [TU_LADDR_W-1:0] l1_req_laddr;
  input wire [L1_ID_W-1:0] l1_req_id;
  input wire [TU_LINE_W-1:0] l1_req_data;
  input wire [TU_GRANULES-1:0] l1_req_poison;

  // L1 responses
  output reg l1_rsp_valid;
  output reg [L1_ID_W-1:0] l1_rsp_id;
  output reg [1:0] l1_rsp_op;
  output reg [TU_LINE_W-1:0] l1_rsp_data;
  output reg l1_rsp_install;
  output reg l1_rsp_err;
  output reg [TU_GRANULES-1:0] l1_rsp_poison;

  // L1 snoops and their answers
  output wire l1_snp_valid;
  input wire l1_snp_ready;
  output wire [1:0] l1_snp_op;
  output wire [TU_LADDR_W-1:0] l1_snp_laddr;
  input wire l1_sna_valid;
  input wire l1_sna_had;
  input wire [TU_LINE_W-1:0] l1_sna_data;
  input wire [TU_GRANULES-1:0] l1_sna_poison;

  output reg mtu_proto_err;

  // quiesce before a reset of the unit alone
  input wire mtu_quiesce;
  output wire mtu_quiet;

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

  localparam SLOT_W = (LINES_IN_FLIGHT > 1) ? $clog2(LINES_IN_FLIGHT) : 1;
  localparam WBI_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;
  localparam OCC_W = 5;

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];
  localparam integer SLOTS_NUM = LINES_IN_FLIGHT;
  localparam integer WBS_NUM = WB_DEPTH;
  localparam [TU_TXN_IDX_W-1:0] SLOTS_IDX = SLOTS_NUM[TU_TXN_IDX_W-1:0];
  localparam [TU_TXN_IDX_W-1:0] WBS_IDX = WBS_NUM[TU_TXN_IDX_W-1:0];
  localparam [TU_WORDS-1:0] ALL_WORDS = {TU_WORDS{1'b1}};

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  wire mtu_up;
  wire mtu_idle;
  wire mtu_drained;
  wire stop_new;
  wire send_gen;
  wire send_wb;
  wire send_rsp;
  wire send_dat;
  wire [3:0] tx_nonzero;
  wire [FWD_W-1:0] fwd_head;
  wire fwd_empty;
  wire fwd_pop;
  wire [OCC_W-1:0] fwd_engine_occ;
  wire [RSP_W-1:0] rspi_head;
  wire rspi_empty;
  wire rspi_pop;
  wire [DAT_W-1:0] dati_head;
  wire dati_empty;
  wire dati_pop;

  shn_tu_link #(
      .NUM_TX   (4),
      .FWD_DEPTH(FWD_DEPTH),
      .RSP_DEPTH(RSP_DEPTH),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_link (
      .clk           (clk),
      .rst_n         (rst_n),
      .quiesce       (mtu_quiesce),
      .idle          (mtu_idle),
      .drained       (mtu_drained),
      .stop_new      (stop_new),
      .quiet         (mtu_quiet),
      .lnk_rdy_o     (lnk_rdy_o),
      .lnk_rdy_i     (lnk_rdy_i),
      .link_up       (mtu_up),
      .tx_crd_in     ({lnk_dato_crd, lnk_rspo_crd, lnk_req_crd_wb, lnk_req_crd_gen}),
      .tx_take       ({send_dat, send_rsp, send_wb, send_gen}),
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
      .fwd_outside   (fwd_engine_occ),
      .rspi_head     (rspi_head),
      .rspi_empty    (rspi_empty),
      .rspi_pop      (rspi_pop),
      .dati_head     (dati_head),
      .dati_empty    (dati_empty),
      .dati_pop      (dati_pop)
  );

  // ---------------------------------------------------------------------------
  // Request slots and writeback buffers
  // ---------------------------------------------------------------------------

  reg [LINES_IN_FLIGHT-1:0] slot_valid_q;
  reg [LINES_IN_FLIGHT-1:0] slot_own_q;
  reg [LINES_IN_FLIGHT-1:0] slot_noinst_q;
  reg [TU_LADDR_W-1:0] slot_laddr_q[0:LINES_IN_FLIGHT-1];
  reg [L1_ID_W-1:0] slot_id_q[0:LINES_IN_FLIGHT-1];
  reg [TU_LINE_W-1:0] slot_data_q[0:LINES_IN_FLIGHT-1];
  reg [TU_GRANULES-1:0] slot_poison_q[0:LINES_IN_FLIGHT-1];

  reg [WB_DEPTH-1:0] wb_valid_q;
  reg [WB_DEPTH-1:0] wb_given_q;
  reg [TU_LADDR_W-1:0] wb_laddr_q[0:WB_DEPTH-1];
  reg [L1_ID_W-1:0] wb_id_q[0:WB_DEPTH-1];
  reg [TU_LINE_W-1:0] wb_data_q[0:WB_DEPTH-1];
  reg [TU_GRANULES-1:0] wb_poison_q[0:WB_DEPTH-1];

  wire [LINES_IN_FLIGHT*TU_LADDR_W-1:0] slot_laddr_flat;
  wire [WB_DEPTH*TU_LADDR_W-1:0] wb_laddr_flat;
  wire [WB_DEPTH*TU_LINE_W-1:0] wb_data_flat;
  wire [WB_DEPTH*TU_GRANULES-1:0] wb_poison_flat;

  genvar gs;
  generate
    for (gs = 0; gs < LINES_IN_FLIGHT; gs = gs + 1) begin : g_slot_flat
      assign slot_laddr_flat[gs*TU_LADDR_W+:TU_LADDR_W] = slot_laddr_q[gs];
    end
    for (gs = 0; gs < WB_DEPTH; gs = gs + 1) begin : g_wb_flat
      assign wb_laddr_flat[gs*TU_LADDR_W+:TU_LADDR_W] = wb_laddr_q[gs];
      assign wb_data_flat[gs*TU_LINE_W+:TU_LINE_W] = wb_data_q[gs];
      assign wb_poison_flat[gs*TU_GRANULES+:TU_GRANULES] = wb_poison_q[gs];
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // L1 request acceptance
  // ---------------------------------------------------------------------------
  // One request per line: a request waits while its line has a request slot,
  // a writeback buffer or a forward in the engine.

  wire fe_line_valid;
  wire [TU_LADDR_W-1:0] fe_line;

  reg req_line_busy;
  reg slot_free_any;
  reg [SLOT_W-1:0] slot_free_idx;
  reg wb_free_any;
  reg [WBI_W-1:0] wb_free_idx;
  integer a;

  always @(*) begin
    req_line_busy = fe_line_valid && (fe_line == l1_req_laddr);
    slot_free_any = 1'b0;
    slot_free_idx = {SLOT_W{1'b0}};
    for (a = LINES_IN_FLIGHT - 1; a >= 0; a = a - 1) begin
      if (slot_valid_q[a] && (slot_laddr_q[a] == l1_req_laddr)) begin
        req_line_busy = 1'b1;
      end
      if (!slot_valid_q[a]) begin
        slot_free_any = 1'b1;
        slot_free_idx = a[SLOT_W-1:0];
      end
    end
    wb_free_any = 1'b0;
    wb_free_idx = {WBI_W{1'b0}};
    for (a = WB_DEPTH - 1; a >= 0; a = a - 1) begin
      if (wb_valid_q[a] && (wb_laddr_q[a] == l1_req_laddr)) begin
        req_line_busy = 1'b1;
      end
      if (!wb_valid_q[a]) begin
        wb_free_any = 1'b1;
        wb_free_idx = a[WBI_W-1:0];
      end
    end
  end

  wire req_putm = (l1_req_op == MTU_OP_PUTM);
  wire req_room = req_putm ? wb_free_any : slot_free_any;

  // a quiesced unit still takes PutM, so the L1 can write back its M lines
  assign l1_req_ready = mtu_up && !req_line_busy && req_room && (req_putm || !stop_new);

  wire req_take = l1_req_valid && l1_req_ready;
  wire slot_alloc = req_take && !req_putm;
  wire wb_alloc = req_take && req_putm;

  // ---------------------------------------------------------------------------
  // REQ send
  // ---------------------------------------------------------------------------

  wire [SLOT_W-1:0] genq_head;
  wire [WBI_W-1:0] wbq_head;

  shn_mesi_tu_req #(
      .CLIENT_ID      (CLIENT_ID),
      .LINE_BYTES     (LINE_BYTES),
      .PADDR_WIDTH    (PADDR_WIDTH),
      .LINES_IN_FLIGHT(LINES_IN_FLIGHT),
      .WB_DEPTH       (WB_DEPTH)
  ) u_req (
      .clk          (clk),
      .rst_n        (rst_n),
      .link_up      (mtu_up),
      .crd_gen_ok   (tx_nonzero[0]),
      .crd_wb_ok    (tx_nonzero[1]),
      .gen_push     (slot_alloc),
      .gen_push_idx (slot_free_idx),
      .wb_push      (wb_alloc),
      .wb_push_idx  (wb_free_idx),
      .genq_head    (genq_head),
      .gen_own      (slot_own_q[genq_head]),
      .gen_laddr    (slot_laddr_q[genq_head]),
      .wbq_head     (wbq_head),
      .wb_laddr     (wb_laddr_q[wbq_head]),
      .send_gen     (send_gen),
      .send_wb      (send_wb),
      .lnk_req_valid(lnk_req_valid),
      .lnk_req_flit (lnk_req_flit)
  );

  // ---------------------------------------------------------------------------
  // Responses from the home
  // ---------------------------------------------------------------------------

  wire [RSP_OP_W-1:0] rsp_op = rspi_head[RSP_OP_LSB+:RSP_OP_W];
  wire [MSG_TXN_W-1:0] rsp_txn = rspi_head[RSP_TXN_LSB+:MSG_TXN_W];
  wire [MSG_TRK_W-1:0] rsp_trk = rspi_head[RSP_TRK_LSB+:MSG_TRK_W];
  wire [MSG_SLICE_W-1:0] rsp_slice = rspi_head[RSP_SLICE_LSB+:MSG_SLICE_W];
  wire [TU_TXN_IDX_W-1:0] rsp_idx = rsp_txn[TU_TXN_IDX_W-1:0];
  wire [SLOT_W-1:0] rsp_slot = rsp_idx[SLOT_W-1:0];
  wire [WBI_W-1:0] rsp_wb = rsp_idx[WBI_W-1:0];
  wire [MSG_CLIENT_W-1:0] rsp_client = rspi_head[RSP_CLIENT_LSB+:MSG_CLIENT_W];
  wire [MSG_WMASK_W+MSG_ERR_W-1:0] rsp_fields_unused = rspi_head[RSP_WMASK_LSB+:MSG_WMASK_W+MSG_ERR_W];
  wire rsp_for_unit = (rsp_client == CLIENT);
  wire rsp_slot_ok = rsp_for_unit && !rsp_txn[TU_TXN_POOL] && (rsp_idx < SLOTS_IDX) && slot_valid_q[rsp_slot];
  wire rsp_wb_ok = rsp_for_unit && rsp_txn[TU_TXN_POOL] && (rsp_idx < WBS_IDX) && wb_valid_q[rsp_wb];

  // A DataPull must come from the home of its line, because the payload goes
  // to the slice it names. Other messages are matched by txn alone, since a
  // slice refuses a misrouted request with RspErr.
  wire rsp_home_ok = (rsp_slice == shn_home_slice(tu_laddr_ext(wb_laddr_q[rsp_wb])));

  wire rsp_is_pull = (rsp_op == RSP_PULL) && rsp_wb_ok && rsp_home_ok;
  wire rsp_is_wbdone = (rsp_op == RSP_RSPWB) && rsp_wb_ok;
  wire rsp_is_slot_err = (rsp_op == RSP_ERR) && rsp_slot_ok;
  wire rsp_is_wb_err = (rsp_op == RSP_ERR) && rsp_wb_ok;
  wire rsp_unexpected = !rsp_is_pull && !rsp_is_wbdone && !rsp_is_slot_err && !rsp_is_wb_err;
  wire rsp_wants_l1 = rsp_is_slot_err || rsp_is_wbdone || rsp_is_wb_err;

  wire [MSG_TXN_W-1:0] dat_txn = dati_head[DAT_TXN_LSB+:MSG_TXN_W];
  wire [DAT_OP_W-1:0] dat_op = dati_head[DAT_OP_LSB+:DAT_OP_W];
  wire [MSG_CLIENT_W-1:0] dat_client = dati_head[DAT_CLIENT_LSB+:MSG_CLIENT_W];
  wire [TU_TXN_IDX_W-1:0] dat_idx = dat_txn[TU_TXN_IDX_W-1:0];
  wire [SLOT_W-1:0] dat_slot = dat_idx[SLOT_W-1:0];
  wire [MSG_CHUNK_W-1:0] dat_chunk_full = dati_head[DAT_CHUNK_LSB+:MSG_CHUNK_W];
  wire [TU_CHUNK_IDX_W-1:0] dat_chunk = dat_chunk_full[TU_CHUNK_IDX_W-1:0];
  wire dat_last = dati_head[DAT_LAST_LSB];
  wire [MSG_CGRAN-1:0] dat_poison = dati_head[DAT_POISON_LSB+:MSG_CGRAN];
  wire [MSG_CDATA_W-1:0] dat_data = dati_head[DAT_DATA_LSB+:MSG_CDATA_W];
  wire dat_for_unit = (dat_client == CLIENT);
  wire dat_slot_ok = dat_for_unit && !dat_txn[TU_TXN_POOL] && (dat_idx < SLOTS_IDX) && slot_valid_q[dat_slot];
  wire dat_kind_ok = slot_own_q[dat_slot] ? (dat_op == DAT_RSPODATA) : (dat_op == DAT_RSPS);
  wire dat_range_ok = (tu_chunk_ext(dat_chunk) == dat_chunk_full);
  wire dat_is_fill = dat_slot_ok && dat_kind_ok && dat_range_ok;

  // A line response has priority for the L1 response port. An RSP that
  // needs the port waits one cycle behind it.
  wire dat_go = !dati_empty;
  wire dat_complete = dat_go && dat_is_fill && dat_last;
  wire rsp_go = !rspi_empty && !(rsp_wants_l1 && dat_complete);

  assign dati_pop = dat_go;
  assign rspi_pop = rsp_go;

  wire [LINES_IN_FLIGHT-1:0] slot_done = ({{(LINES_IN_FLIGHT - 1) {1'b0}}, dat_complete} << dat_slot)
      | ({{(LINES_IN_FLIGHT - 1) {1'b0}}, rsp_go && rsp_is_slot_err} << rsp_slot);

  reg [TU_LINE_W-1:0] fill_line;
  reg [TU_GRANULES-1:0] fill_poison;
  always @(*) begin
    fill_line = slot_data_q[dat_slot];
    fill_line[dat_chunk*MSG_CDATA_W+:MSG_CDATA_W] = dat_data;
    fill_poison = slot_poison_q[dat_slot];
    fill_poison[dat_chunk*MSG_CGRAN+:MSG_CGRAN] = dat_poison;
  end

  // a forward answered from the copy in the same cycle counts as well
  wire [WB_DEPTH-1:0] fe_wb_given;
  wire [WB_DEPTH-1:0] wb_given_now = wb_given_q | fe_wb_given;

  // ---------------------------------------------------------------------------
  // Slot and buffer state
  // ---------------------------------------------------------------------------

  wire [LINES_IN_FLIGHT-1:0] fe_noinst;
  integer u;
  integer v;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q  <= {LINES_IN_FLIGHT{1'b0}};
      slot_own_q    <= {LINES_IN_FLIGHT{1'b0}};
      slot_noinst_q <= {LINES_IN_FLIGHT{1'b0}};
      wb_valid_q    <= {WB_DEPTH{1'b0}};
      wb_given_q    <= {WB_DEPTH{1'b0}};
    end else begin
      for (u = 0; u < LINES_IN_FLIGHT; u = u + 1) begin
        if (fe_noinst[u]) begin
          slot_noinst_q[u] <= 1'b1;
        end
        if (slot_done[u]) begin
          slot_valid_q[u] <= 1'b0;
        end
        if (slot_alloc && (slot_free_idx == u[SLOT_W-1:0])) begin
          slot_valid_q[u]  <= 1'b1;
          slot_own_q[u]    <= (l1_req_op != MTU_OP_GETS);
          slot_noinst_q[u] <= 1'b0;
        end
      end
      for (u = 0; u < WB_DEPTH; u = u + 1) begin
        if (fe_wb_given[u]) begin
          wb_given_q[u] <= 1'b1;
        end
        if (rsp_go && (rsp_is_wbdone || rsp_is_wb_err) && (rsp_wb == u[WBI_W-1:0])) begin
          wb_valid_q[u] <= 1'b0;
        end
        if (wb_alloc && (wb_free_idx == u[WBI_W-1:0])) begin
          wb_valid_q[u] <= 1'b1;
          wb_given_q[u] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (v = 0; v < LINES_IN_FLIGHT; v = v + 1) begin
      if (slot_alloc && (slot_free_idx == v[SLOT_W-1:0])) begin
        slot_laddr_q[v] <= l1_req_laddr;
        slot_id_q[v]    <= l1_req_id;
        slot_poison_q[v] <= {TU_GRANULES{1'b0}};
      end
      if (dat_go && dat_is_fill && (dat_slot == v[SLOT_W-1:0])) begin
        slot_data_q[v][dat_chunk*MSG_CDATA_W+:MSG_CDATA_W] <= dat_data;
        slot_poison_q[v][dat_chunk*MSG_CGRAN+:MSG_CGRAN]   <= dat_poison;
      end
    end
    for (v = 0; v < WB_DEPTH; v = v + 1) begin
      if (wb_alloc && (wb_free_idx == v[WBI_W-1:0])) begin
        wb_laddr_q[v]  <= l1_req_laddr;
        wb_id_q[v]     <= l1_req_id;
        wb_data_q[v]   <= l1_req_data;
        wb_poison_q[v] <= l1_req_poison;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // L1 responses
  // ---------------------------------------------------------------------------

  wire rsp_l1_go = rsp_go && rsp_wants_l1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_rsp_valid <= 1'b0;
    end else begin
      l1_rsp_valid <= dat_complete || rsp_l1_go;
    end
  end

  always @(posedge clk) begin
    if (dat_complete) begin
      l1_rsp_id      <= slot_id_q[dat_slot];
      l1_rsp_op      <= slot_own_q[dat_slot] ? MTU_RSP_M : MTU_RSP_S;
      l1_rsp_data    <= fill_line;
      l1_rsp_install <= slot_own_q[dat_slot] || !slot_noinst_q[dat_slot];
      l1_rsp_err     <= 1'b0;
      l1_rsp_poison  <= fill_poison;
    end else if (rsp_l1_go) begin
      l1_rsp_id <= rsp_is_slot_err ? slot_id_q[rsp_slot] : wb_id_q[rsp_wb];
      l1_rsp_op <= rsp_is_slot_err ? (slot_own_q[rsp_slot] ? MTU_RSP_M : MTU_RSP_S) : MTU_RSP_PUT;
      l1_rsp_err <= rsp_is_slot_err || rsp_is_wb_err;
      // A refused PutM hands the line back, because the home still records
      // the L1 as its owner, unless a forward has taken it from the copy.
      l1_rsp_data <= wb_data_q[rsp_wb];
      l1_rsp_poison <= rsp_is_wb_err ? wb_poison_q[rsp_wb] : {TU_GRANULES{1'b0}};
      l1_rsp_install <= rsp_is_wb_err && !wb_given_now[rsp_wb];
    end
  end

  // ---------------------------------------------------------------------------
  // Payloads
  // ---------------------------------------------------------------------------

  wire pullq_full;
  wire [WBI_W-1:0] pl_wb;
  wire pl_next_valid_unused;
  wire [WBI_W-1:0] pl_next_wb_unused;
  wire pl_valid;
  wire send_pl;
  wire [DAT_W-1:0] pl_flit;

  shn_tu_payload #(
      .CLIENT_ID  (CLIENT_ID),
      .LINE_BYTES (LINE_BYTES),
      .PADDR_WIDTH(PADDR_WIDTH),
      .DEPTH      (WB_DEPTH)
  ) u_pay (
      .clk          (clk),
      .rst_n        (rst_n),
      .pull_valid   (rsp_go && rsp_is_pull),
      .pull_idx     (rsp_wb),
      .pull_trk     (rsp_trk),
      .pull_slice   (rsp_slice),
      .pull_full    (pullq_full),
      .pl_idx       (pl_wb),
      .pl_next_valid(pl_next_valid_unused),
      .pl_next_idx  (pl_next_wb_unused),
      .pl_mask      (ALL_WORDS),
      .pl_line      (wb_data_q[pl_wb]),
      .pl_line_be   ({LINE_BYTES{1'b1}}),
      .pl_poison    (wb_poison_q[pl_wb]),
      .pl_valid     (pl_valid),
      .pl_send      (send_pl),
      .pl_flit      (pl_flit)
  );

  // ---------------------------------------------------------------------------
  // Forward engine
  // ---------------------------------------------------------------------------

  wire fe_rsp_valid;
  wire fe_rsp_ready;
  wire [RSP_W-1:0] fe_rsp_flit;
  wire fe_dat_valid;
  wire fe_dat_ready;
  wire [DAT_W-1:0] fe_dat_flit;
  wire fe_proto;

  shn_mesi_tu_fwd #(
      .CLIENT_ID      (CLIENT_ID),
      .NUM_SLICES     (NUM_SLICES),
      .LINE_BYTES     (LINE_BYTES),
      .PADDR_WIDTH    (PADDR_WIDTH),
      .LINES_IN_FLIGHT(LINES_IN_FLIGHT),
      .WB_DEPTH       (WB_DEPTH),
      .FWD_DEPTH      (FWD_DEPTH)
  ) u_fwd (
      .clk          (clk),
      .rst_n        (rst_n),
      .fe_fwd_valid (!fwd_empty),
      .fe_fwd_flit  (fwd_head),
      .fe_fwd_pop   (fwd_pop),
      .fe_occupancy (fwd_engine_occ),
      .slot_valid   (slot_valid_q),
      .slot_own     (slot_own_q),
      .slot_laddr   (slot_laddr_flat),
      .slot_release (slot_done),
      .fe_noinst    (fe_noinst),
      .wb_valid     (wb_valid_q),
      .wb_laddr     (wb_laddr_flat),
      .wb_data      (wb_data_flat),
      .wb_poison    (wb_poison_flat),
      .fe_wb_given  (fe_wb_given),
      .l1_snp_valid (l1_snp_valid),
      .l1_snp_ready (l1_snp_ready),
      .l1_snp_op    (l1_snp_op),
      .l1_snp_laddr (l1_snp_laddr),
      .l1_sna_valid (l1_sna_valid),
      .l1_sna_had   (l1_sna_had),
      .l1_sna_data  (l1_sna_data),
      .l1_sna_poison(l1_sna_poison),
      .fe_rsp_valid (fe_rsp_valid),
      .fe_rsp_ready (fe_rsp_ready),
      .fe_rsp_flit  (fe_rsp_flit),
      .fe_dat_valid (fe_dat_valid),
      .fe_dat_ready (fe_dat_ready),
      .fe_dat_flit  (fe_dat_flit),
      .fe_line_valid(fe_line_valid),
      .fe_line      (fe_line),
      .fe_proto     (fe_proto)
  );

  // ---------------------------------------------------------------------------
  // RSP and DAT send
  // ---------------------------------------------------------------------------

  assign send_rsp = mtu_up && fe_rsp_valid && tx_nonzero[2];
  assign fe_rsp_ready = send_rsp;

  wire dat_room = mtu_up && tx_nonzero[3];
  assign fe_dat_ready = dat_room && fe_dat_valid;
  assign send_pl = dat_room && !fe_dat_valid && pl_valid;
  assign send_dat = fe_dat_ready || send_pl;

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
      lnk_rspo_flit <= fe_rsp_flit;
    end
    if (send_dat) begin
      lnk_dato_flit <= fe_dat_ready ? fe_dat_flit : pl_flit;
    end
  end

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------

  // A request that may be taken counts as well, whether or not it is ready,
  // which keeps the L1 ready logic off this path.
  assign mtu_idle = (slot_valid_q == {LINES_IN_FLIGHT{1'b0}}) && (wb_valid_q == {WB_DEPTH{1'b0}})
      && !(l1_req_valid && (req_putm || !stop_new));

  // the output registers count, so the last answer has been transferred
  assign mtu_drained = fwd_empty && (fwd_engine_occ == {OCC_W{1'b0}}) && !pl_valid && !lnk_req_valid
      && !lnk_rspo_valid && !lnk_dato_valid && !l1_rsp_valid;

  // ---------------------------------------------------------------------------
  // Protocol error
  // ---------------------------------------------------------------------------
  // Sticky. Set by a message the unit cannot place; the message is dropped.

  wire dat_bad = dat_go && !dat_is_fill;
  wire rsp_bad = rsp_go && (rsp_unexpected || (rsp_is_pull && pullq_full));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mtu_proto_err <= 1'b0;
    end else if (dat_bad || rsp_bad || fe_proto) begin
      mtu_proto_err <= 1'b1;
    end
  end

endmodule
