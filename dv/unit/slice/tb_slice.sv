// ============================================================================
// tb_slice.sv : one-slice smoke testbench with client and memory models
// ============================================================================

module tb_slice;

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  localparam NUM_SLICES = 1;
`ifdef SLICE_ACCEL
  localparam SHARERS = 0;
`else
  localparam SHARERS = 1;
`endif
  localparam LINE_BYTES = 64;
  localparam PADDR_WIDTH = 40;
`ifdef SLICE_PERF
  localparam NUM_VBUFS = 8;
  localparam NUM_SETS = 64;
  localparam NUM_WAYS = 16;
  localparam NUM_CLIENTS = 8;
  localparam NUM_TRACKERS = 48;
`else
  localparam NUM_VBUFS = 2;
  localparam NUM_SETS = 16;
  localparam NUM_WAYS = 4;
  localparam NUM_CLIENTS = 4;
  localparam NUM_TRACKERS = 8;
`endif
  localparam TIMEOUT = 5000;

  `include "shn_msg.vh"
  `include "shn_cfg.vh"

  typedef logic [LINE_W-1:0] line_t;
  typedef logic [WORDS-1:0] wmask_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  always #1 clk = ~clk;

  wire lnk_rdy_o;
  logic lnk_rdy_i = 1'b0;
  logic lnk_req_valid = 1'b0;
  logic [REQ_W-1:0] lnk_req_flit = '0;
  wire lnk_req_crd_gen;
  wire lnk_req_crd_wb;
  logic lnk_rspi_valid = 1'b0;
  logic [RSP_W-1:0] lnk_rspi_flit = '0;
  wire lnk_rspi_crd;
  logic lnk_dati_valid = 1'b0;
  logic [DAT_W-1:0] lnk_dati_flit = '0;
  wire lnk_dati_crd;
  wire lnk_fwd_valid;
  wire [FWD_W-1:0] lnk_fwd_flit;
  logic lnk_fwd_crd = 1'b0;
  wire lnk_rspo_valid;
  wire [RSP_W-1:0] lnk_rspo_flit;
  logic lnk_rspo_crd = 1'b0;
  wire lnk_dato_valid;
  wire [DAT_W-1:0] lnk_dato_flit;
  logic lnk_dato_crd = 1'b0;

  wire axi_awvalid;
  wire [5:0] axi_awid;
  wire [PADDR_WIDTH-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire axi_wvalid;
  wire [255:0] axi_wdata;
  wire [31:0] axi_wstrb;
  wire axi_wlast;
  wire [3:0] axi_wuser;
  wire axi_awready;
  wire axi_wready;
  wire axi_bvalid;
  wire axi_bready;
  wire [5:0] axi_bid;
  wire [1:0] axi_bresp;
  wire axi_arvalid;
  wire [5:0] axi_arid;
  wire [PADDR_WIDTH-1:0] axi_araddr;
  wire [7:0] axi_arlen;
  wire [2:0] axi_arsize;
  wire [1:0] axi_arburst;
  wire axi_arready;
  wire axi_rvalid;
  wire axi_rready;
  wire [5:0] axi_rid;
  wire [255:0] axi_rdata;
  wire [1:0] axi_rresp;
  wire axi_rlast;
  wire [3:0] axi_ruser;

  wire init_done;
  wire ev_hit, ev_miss, ev_rvk, ev_inv, ev_fwd, ev_rej;
  wire log_ce_valid, log_ue_valid, log_tpar_valid, log_axi_valid, log_proto_valid;
  wire [LADDR_W-1:0] log_ecc_laddr, log_axi_laddr;
  wire [$clog2(GRANULES)-1:0] log_ecc_granule;
  wire [7:0] log_ecc_syndrome;
  wire [SET_W-1:0] log_tpar_set;
  wire [WAY_W-1:0] log_tpar_way;
  wire log_axi_write;
  wire [1:0] log_axi_resp;
  wire [4:0] log_proto_client;
  wire [TRK_W-1:0] log_proto_trk;
  wire log_lost_valid;
  wire [SET_W-1:0] log_lost_set;
  wire [WAY_W-1:0] log_lost_way;
  wire log_lost_dirty;
  wire [WORDS-1:0] log_lost_words;
  wire [NUM_CLIENTS-1:0] log_lost_owners;
  wire log_wbl_valid;
  wire [CLIENT_W-1:0] log_wbl_client;
  wire [TRK_W-1:0] log_wbl_trk;

  // stands in for the LOST registers of the register block
  logic rg_lost_valid = 1'b0;
  logic [SET_W-1:0] rg_lost_set = '0;
  logic [WORDS-1:0] rg_lost_words = '0;
  logic [NUM_CLIENTS-1:0] rg_lost_owners = '0;

  logic mt_start = 1'b0;
  logic [1:0] mt_action = '0;
  logic [1:0] mt_scope = '0;
  logic [LADDR_W-1:0] mt_laddr = '0;
  logic [SET_W-1:0] mt_set = '0;
  logic [WAY_W-1:0] mt_way = '0;
  wire mt_done;
  wire mt_err;

  shn_llc_slice #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .SHARERS_EN  (SHARERS),
      .NUM_VBUFS   (NUM_VBUFS)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id        (4'd0),
      .lnk_rdy_o       (lnk_rdy_o),
      .lnk_rdy_i       (lnk_rdy_i),
      .lnk_req_valid   (lnk_req_valid),
      .lnk_req_flit    (lnk_req_flit),
      .lnk_req_crd_gen (lnk_req_crd_gen),
      .lnk_req_crd_wb  (lnk_req_crd_wb),
      .lnk_rspi_valid  (lnk_rspi_valid),
      .lnk_rspi_flit   (lnk_rspi_flit),
      .lnk_rspi_crd    (lnk_rspi_crd),
      .lnk_dati_valid  (lnk_dati_valid),
      .lnk_dati_flit   (lnk_dati_flit),
      .lnk_dati_crd    (lnk_dati_crd),
      .lnk_fwd_valid   (lnk_fwd_valid),
      .lnk_fwd_flit    (lnk_fwd_flit),
      .lnk_fwd_crd     (lnk_fwd_crd),
      .lnk_rspo_valid  (lnk_rspo_valid),
      .lnk_rspo_flit   (lnk_rspo_flit),
      .lnk_rspo_crd    (lnk_rspo_crd),
      .lnk_dato_valid  (lnk_dato_valid),
      .lnk_dato_flit   (lnk_dato_flit),
      .lnk_dato_crd    (lnk_dato_crd),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (axi_awready),
      .axi_awid        (axi_awid),
      .axi_awaddr      (axi_awaddr),
      .axi_awlen       (axi_awlen),
      .axi_awsize      (axi_awsize),
      .axi_awburst     (axi_awburst),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (axi_wready),
      .axi_wdata       (axi_wdata),
      .axi_wstrb       (axi_wstrb),
      .axi_wlast       (axi_wlast),
      .axi_wuser       (axi_wuser),
      .axi_bvalid      (axi_bvalid),
      .axi_bready      (axi_bready),
      .axi_bid         (axi_bid),
      .axi_bresp       (axi_bresp),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (axi_arready),
      .axi_arid        (axi_arid),
      .axi_araddr      (axi_araddr),
      .axi_arlen       (axi_arlen),
      .axi_arsize      (axi_arsize),
      .axi_arburst     (axi_arburst),
      .axi_rvalid      (axi_rvalid),
      .axi_rready      (axi_rready),
      .axi_rid         (axi_rid),
      .axi_rdata       (axi_rdata),
      .axi_rresp       (axi_rresp),
      .axi_rlast       (axi_rlast),
      .axi_ruser       (axi_ruser),
      .rg_s_capable    ({NUM_CLIENTS{1'b1}}),
      .init_done       (init_done),
      .ev_hit          (ev_hit),
      .ev_miss         (ev_miss),
      .ev_rvk          (ev_rvk),
      .ev_inv          (ev_inv),
      .ev_fwd          (ev_fwd),
      .ev_rej          (ev_rej),
      .log_ce_valid    (log_ce_valid),
      .log_ue_valid    (log_ue_valid),
      .log_ecc_laddr   (log_ecc_laddr),
      .log_ecc_granule (log_ecc_granule),
      .log_ecc_syndrome(log_ecc_syndrome),
      .log_tpar_valid  (log_tpar_valid),
      .log_tpar_set    (log_tpar_set),
      .log_tpar_way    (log_tpar_way),
      .log_axi_valid   (log_axi_valid),
      .log_axi_write   (log_axi_write),
      .log_axi_resp    (log_axi_resp),
      .log_axi_laddr   (log_axi_laddr),
      .log_proto_valid (log_proto_valid),
      .log_proto_client(log_proto_client),
      .log_proto_trk   (log_proto_trk),
      .log_lost_valid  (log_lost_valid),
      .log_lost_set    (log_lost_set),
      .log_lost_way    (log_lost_way),
      .log_lost_dirty  (log_lost_dirty),
      .log_lost_words  (log_lost_words),
      .log_lost_owners (log_lost_owners),
      .log_wbl_valid   (log_wbl_valid),
      .log_wbl_client  (log_wbl_client),
      .log_wbl_trk     (log_wbl_trk),
      .rg_lost_valid   (rg_lost_valid),
      .rg_lost_set     (rg_lost_set),
      .rg_lost_words   (rg_lost_words),
      .rg_lost_owners  (rg_lost_owners),
      .mt_start        (mt_start),
      .mt_action       (mt_action),
      .mt_scope        (mt_scope),
      .mt_laddr        (mt_laddr),
      .mt_set          (mt_set),
      .mt_way          (mt_way),
      .mt_done         (mt_done),
      .mt_err          (mt_err)
  );

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------
  int errors = 0;
  int cycle = 0;
  int fwd_count[8];
  int inv_lines[logic [LADDR_W-1:0]];
  int proto_logs = 0;
  int ce_logs = 0;
  int ue_logs = 0;
  int tpar_logs = 0;
  logic [SET_W-1:0] tpar_set;
  int lost_logs = 0;
  logic [SET_W-1:0] lost_set_seen;
  logic [WAY_W-1:0] lost_way_seen;
  logic lost_dirty_seen;
  logic [WORDS-1:0] lost_words_seen;
  logic [NUM_CLIENTS-1:0] lost_owners_seen;
  int wbl_logs = 0;
  logic [CLIENT_W-1:0] wbl_client_seen;
  logic [TRK_W-1:0] wbl_trk_seen;
  logic [TRK_W-1:0] wb_trk_seen;
  int commits = 0;
  int hit_events = 0;
  int miss_events = 0;
  int vb_parks = 0;
  int wpt_parks = 0;
  int fwd_drop_word = -1;
  bit fwd_ack = 1'b0;
  logic [3:0] fwd_poison = 4'd0;
  logic [3:0] payload_poison = 4'd0;
  logic [LADDR_W-1:0] watch_line = '1;
  int watch_word = 0;
  int watch_order[$];
  int rd_err_logs = 0;
  logic [1:0] rd_err_resp;
  int axi_reads = 0;
  int axi_writes = 0;
  int poison_beats = 0;
  logic [LADDR_W-1:0] ue_laddr_seen;
  int rvk_events = 0;
  int inv_events = 0;
  logic [LADDR_W-1:0] written_lines[$];

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(input string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // ---------------------------------------------------------------------------
  // Link: flits into the slice, sent against credits
  // ---------------------------------------------------------------------------
  logic [REQ_W-1:0] req_q[$];
  logic [RSP_W-1:0] rspi_q[$];
  logic [DAT_W-1:0] dati_q[$];
  int crd_gen = 0;
  int crd_wb = 0;
  int crd_rspi = 0;
  int crd_dati = 0;
  bit hold_answers = 1'b0;

  always @(posedge clk) begin
    if (!lnk_rdy_o) begin
      crd_gen  = 0;
      crd_wb   = 0;
      crd_rspi = 0;
      crd_dati = 0;
    end else begin
      crd_gen += lnk_req_crd_gen;
      crd_wb += lnk_req_crd_wb;
      crd_rspi += lnk_rspi_crd;
      crd_dati += lnk_dati_crd;
    end

    lnk_req_valid  <= 1'b0;
    lnk_rspi_valid <= 1'b0;
    lnk_dati_valid <= 1'b0;
    if (req_q.size() > 0) begin
      if (req_q[0][REQ_OP_LSB+:3] == REQ_WB ? crd_wb > 0 : crd_gen > 0) begin
        if (req_q[0][REQ_OP_LSB+:3] == REQ_WB) crd_wb--;
        else crd_gen--;
        lnk_req_valid <= 1'b1;
        lnk_req_flit  <= req_q.pop_front();
      end
    end
    if (!hold_answers && rspi_q.size() > 0 && crd_rspi > 0) begin
      crd_rspi--;
      lnk_rspi_valid <= 1'b1;
      lnk_rspi_flit  <= rspi_q.pop_front();
    end
    if (!hold_answers && dati_q.size() > 0 && crd_dati > 0) begin
      crd_dati--;
      lnk_dati_valid <= 1'b1;
      lnk_dati_flit  <= dati_q.pop_front();
    end
  end

  // ---------------------------------------------------------------------------
  // Link: flits out of the slice, credits returned with random stalls
  // ---------------------------------------------------------------------------
  // A case sets the chance in percent that a stall of 1 to STALL_MAX cycles
  // starts in a cycle, per channel. Credits owed meanwhile are returned one
  // per cycle after the stall.
  localparam STALL_MAX = 40;
  int   stall_pct_fwd = 0;
  int   stall_pct_rsp = 0;
  int   stall_pct_dat = 0;
  int   stall_fwd = 0;
  int   stall_rsp = 0;
  int   stall_dat = 0;
  int   dato_credits = 0;
  int   dato_starved = 0;
  int   ret_fwd = 0;
  int   ret_rsp = 0;
  int   ret_dat = 0;
  logic link_was_up = 1'b0;

  function automatic int next_stall(input int left, input int pct);
    if (left > 0) return left - 1;
    if (pct > 0 && $urandom_range(99) < pct) return $urandom_range(STALL_MAX, 1);
    return 0;
  endfunction

  task automatic set_stalls(input int pct_fwd, input int pct_rsp, input int pct_dat);
    stall_pct_fwd = pct_fwd;
    stall_pct_rsp = pct_rsp;
    stall_pct_dat = pct_dat;
  endtask

  always @(posedge clk) begin
    link_was_up <= lnk_rdy_o && lnk_rdy_i;
    if (lnk_rdy_o && lnk_rdy_i && !link_was_up) begin
      ret_fwd = 8;
      ret_rsp = 8;
      ret_dat = 8;
    end
    if (lnk_fwd_valid) ret_fwd++;
    if (lnk_rspo_valid) ret_rsp++;
    if (lnk_dato_valid) begin
      ret_dat++;
      dato_credits--;
    end
    if (lnk_dato_crd) dato_credits++;
    if (dato_credits == 0) dato_starved++;
    stall_fwd = next_stall(stall_fwd, stall_pct_fwd);
    stall_rsp = next_stall(stall_rsp, stall_pct_rsp);
    stall_dat = next_stall(stall_dat, stall_pct_dat);
    lnk_fwd_crd  <= 1'b0;
    lnk_rspo_crd <= 1'b0;
    lnk_dato_crd <= 1'b0;
    if (link_was_up && ret_fwd > 0 && stall_fwd == 0) begin
      ret_fwd--;
      lnk_fwd_crd <= 1'b1;
    end
    if (link_was_up && ret_rsp > 0 && stall_rsp == 0) begin
      ret_rsp--;
      lnk_rspo_crd <= 1'b1;
    end
    if (link_was_up && ret_dat > 0 && stall_dat == 0) begin
      ret_dat--;
      lnk_dato_crd <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Client requests and responses
  // ---------------------------------------------------------------------------
  typedef struct {
    bit done;
    logic [3:0] rsp_op;
    logic [3:0] err;
    logic [2:0] dat_op;
    bit is_dat;
    line_t data;
    wmask_t got;
    logic [GRANULES-1:0] poison;
  } result_t;

  typedef struct {
    line_t data;
    logic [LINE_BYTES-1:0] be;
    wmask_t wmask;
    logic [2:0] op;
  } payload_t;

  result_t results[int];
  bit open_txn[int];
  payload_t payloads[int];
  int accept_cycle[int];
  int first_dat_cycle[int];
  int last_rsp_cycle = 0;
  logic [7:0] next_txn[NUM_CLIENTS];

  function automatic int key(input int client, input int txn);
    return client * 256 + txn;
  endfunction

  function automatic logic [LINE_BYTES-1:0] word_bytes(input wmask_t words);
    logic [LINE_BYTES-1:0] b;
    for (int w = 0; w < WORDS; w++) b[w*4+:4] = {4{words[w]}};
    return b;
  endfunction

  task automatic send_req(input int client, input logic [2:0] op, input logic [LADDR_W-1:0] laddr,
                          input wmask_t wmask, input line_t data, input logic [LINE_BYTES-1:0] be,
                          input logic [2:0] amo_op, input bit amo_size, output int txn);
    logic [REQ_W-1:0] f;
    txn = next_txn[client];
    next_txn[client]++;
    f = '0;
    f[REQ_OP_LSB+:3] = op;
    f[REQ_GRAN_LSB] = (op == REQ_S) ? GRAN_LINE : GRAN_WORD;
    f[REQ_WMASK_LSB+:32] = 32'(wmask);
    f[REQ_LADDR_LSB+:46] = 46'(laddr);
    f[REQ_SRC_LSB+:5] = 5'(client);
    f[REQ_TXN_LSB+:8] = 8'(txn);
    f[REQ_AMO_LSB+:3] = amo_op;
    f[REQ_AMOSZ_LSB] = amo_size;
    if (open_txn.exists(key(client, txn)))
      fail($sformatf("client %0d txn %0d reused while open", client, txn));
    open_txn[key(client, txn)] = 1'b1;
    results.delete(key(client, txn));
    first_dat_cycle.delete(key(client, txn));
    payloads[key(client, txn)] = '{data: data, be: be, wmask: wmask, op: op};
    req_q.push_back(f);
  endtask

  task automatic wait_result(input int client, input int txn, output result_t r);
    int k = key(client, txn);
    int t = 0;
    while (!(results.exists(
        k
    ) && results[k].done) && t < TIMEOUT) begin
      @(posedge clk);
      t++;
    end
    if (t >= TIMEOUT) begin
      fail($sformatf("client %0d txn %0d: no response", client, txn));
      r = '{default: '0};
    end else begin
      r = results[k];
    end
  endtask

  // responses and data pulls
  always @(posedge clk) begin
    if (lnk_req_valid) begin
      accept_cycle[key(int'(lnk_req_flit[REQ_SRC_LSB+:5]), int'(lnk_req_flit[REQ_TXN_LSB+:8]))] =
          cycle;
    end
    if (lnk_dato_valid) begin
      automatic
      int
      k = key(
          int'(lnk_dato_flit[DAT_CLIENT_LSB+:5]), int'(lnk_dato_flit[DAT_TXN_LSB+:8])
      );
      if (!first_dat_cycle.exists(k)) first_dat_cycle[k] = cycle;
      if (lnk_dato_flit[DAT_LAST_LSB]) last_rsp_cycle = cycle;
    end
    if (lnk_rspo_valid) begin
      automatic int c = int'(lnk_rspo_flit[RSP_CLIENT_LSB+:5]);
      automatic int t = int'(lnk_rspo_flit[RSP_TXN_LSB+:8]);
      automatic int k = key(c, t);
      automatic logic [3:0] op = lnk_rspo_flit[RSP_OP_LSB+:4];
      if (!open_txn.exists(k)) begin
        fail($sformatf("RSP op %0d to client %0d txn %0d, which has no open request", op, c, t));
      end else if (op != RSP_PULL) begin
        open_txn.delete(k);
      end
      if (op == RSP_PULL) begin
        automatic payload_t p = payloads[k];
        automatic logic [5:0] trk = lnk_rspo_flit[RSP_TRK_LSB+:6];
        automatic int last_c = 0;
        for (int ch = 0; ch < CHUNKS; ch++) if (p.wmask[ch*8+:8] != 0) last_c = ch;
        for (int ch = 0; ch < CHUNKS; ch++) begin
          if (p.wmask[ch*8+:8] != 0) begin
            automatic logic [DAT_W-1:0] d = '0;
            d[DAT_OP_LSB+:3] = DAT_PAYLOAD;
            d[DAT_CLIENT_LSB+:5] = 5'(c);
            d[DAT_TXN_LSB+:8] = 8'(t);
            d[DAT_TRK_LSB+:6] = trk;
            d[DAT_CHUNK_LSB+:2] = 2'(ch);
            d[DAT_WVAL_LSB+:8] = p.wmask[ch*8+:8];
            d[DAT_BE_LSB+:32] = p.be[ch*32+:32];
            d[DAT_LAST_LSB] = (ch == last_c);
            d[DAT_POISON_LSB+:4] = payload_poison;
            d[DAT_DATA_LSB+:256] = p.data[ch*256+:256];
            dati_q.push_back(d);
          end
        end
      end else begin
        automatic result_t r;
        r.done = 1'b1;
        r.rsp_op = op;
        r.err = lnk_rspo_flit[RSP_ERR_LSB+:4];
        r.is_dat = 1'b0;
        r.dat_op = '0;
        r.data = '0;
        r.got = '0;
        r.poison = '0;
        results[k] = r;
      end
    end
    if (lnk_dato_valid) begin
      automatic int c = int'(lnk_dato_flit[DAT_CLIENT_LSB+:5]);
      automatic int t = int'(lnk_dato_flit[DAT_TXN_LSB+:8]);
      automatic int k = key(c, t);
      automatic int ch = int'(lnk_dato_flit[DAT_CHUNK_LSB+:2]);
      automatic result_t r;
      if (!open_txn.exists(k)) begin
        fail($sformatf("DAT chunk %0d to client %0d txn %0d, which has no open request", ch, c, t));
      end else if (lnk_dato_flit[DAT_LAST_LSB]) begin
        open_txn.delete(k);
      end
      if (results.exists(k)) r = results[k];
      else r = '{default: '0};
      r.is_dat = 1'b1;
      r.dat_op = lnk_dato_flit[DAT_OP_LSB+:3];
      r.data[ch*256+:256] = lnk_dato_flit[DAT_DATA_LSB+:256];
      r.got[ch*8+:8] = lnk_dato_flit[DAT_WVAL_LSB+:8];
      r.poison[ch*4+:4] = lnk_dato_flit[DAT_POISON_LSB+:4];
      if (lnk_dato_flit[DAT_LAST_LSB]) r.done = 1'b1;
      results[k] = r;
    end
  end

  // ---------------------------------------------------------------------------
  // Client caches: owned words answer forwards
  // ---------------------------------------------------------------------------
  logic [31:0] owned_data[NUM_CLIENTS][logic [LADDR_W-1:0]][int];

  function automatic bit owns(input int c, input logic [LADDR_W-1:0] la, input int w);
    return owned_data[c].exists(la) && owned_data[c][la].exists(w);
  endfunction

  task automatic send_fwd_data(input int c, input logic [5:0] trk, input logic [LADDR_W-1:0] la,
                               input wmask_t words, input bit keeps);
    automatic int last_c = 0;
    for (int ch = 0; ch < CHUNKS; ch++) if (words[ch*8+:8] != 0) last_c = ch;
    for (int ch = 0; ch < CHUNKS; ch++) begin
      if (words[ch*8+:8] != 0) begin
        automatic logic [DAT_W-1:0] d = '0;
        d[DAT_OP_LSB+:3] = DAT_FWDDATA;
        d[DAT_CLIENT_LSB+:5] = 5'(c);
        d[DAT_TRK_LSB+:6] = trk;
        d[DAT_CHUNK_LSB+:2] = 2'(ch);
        d[DAT_WVAL_LSB+:8] = words[ch*8+:8];
        d[DAT_BE_LSB+:32] = word_bytes(words) [ch*32+:32];
        d[DAT_LAST_LSB] = (ch == last_c);
        d[DAT_KEEPS_LSB] = keeps;
        d[DAT_POISON_LSB+:4] = fwd_poison;
        if (fwd_drop_word >= ch * 8 && fwd_drop_word < ch * 8 + 8) begin
          d[DAT_WVAL_LSB+fwd_drop_word-ch*8] = 1'b0;
        end
        for (int w = 0; w < 8; w++) begin
          if (words[ch*8+w] && owns(c, la, ch * 8 + w)) begin
            d[DAT_DATA_LSB+w*32+:32] = owned_data[c][la][ch*8+w];
          end
        end
        dati_q.push_back(d);
      end
    end
  endtask

  task automatic send_rsp(input int c, input logic [3:0] op, input logic [5:0] trk,
                          input wmask_t words);
    logic [RSP_W-1:0] f = '0;
    f[RSP_OP_LSB+:4] = op;
    f[RSP_CLIENT_LSB+:5] = 5'(c);
    f[RSP_TRK_LSB+:6] = trk;
    f[RSP_WMASK_LSB+:32] = 32'(words);
    rspi_q.push_back(f);
  endtask

  always @(posedge clk) begin
    if (lnk_fwd_valid) begin
      automatic logic [2:0] op = lnk_fwd_flit[FWD_OP_LSB+:3];
      automatic int c = int'(lnk_fwd_flit[FWD_DST_LSB+:5]);
      automatic logic [LADDR_W-1:0] la = LADDR_W'(lnk_fwd_flit[FWD_LADDR_LSB+:46]);
      automatic wmask_t words = WORDS'(lnk_fwd_flit[FWD_WMASK_LSB+:32]);
      automatic logic [5:0] trk = lnk_fwd_flit[FWD_TRK_LSB+:6];
      automatic bit any_owned = 1'b0;
      fwd_count[op]++;
      if ($test$plusargs("trace_fwd"))
        $display("[%0d] fwd op %0d to %0d line %0h words %h trk %0d", cycle, op, c, la, words, trk);
      if (op == FWD_INV) inv_lines[la] = inv_lines.exists(la) ? inv_lines[la] + 1 : 1;
      for (int w = 0; w < WORDS; w++) if (words[w] && owns(c, la, w)) any_owned = 1'b1;
      case (op)
        FWD_INV: send_rsp(c, RSP_INVACK, trk, words);
        FWD_REQV: begin
          if (any_owned && fwd_ack) send_rsp(c, RSP_FWDACK, trk, words);
          else if (any_owned) send_fwd_data(c, trk, la, words, 1'b0);
          else send_rsp(c, RSP_NOTOWNER, trk, words);
        end
        FWD_REQO: begin
          if (any_owned) send_rsp(c, RSP_FWDACK, trk, words);
          else send_rsp(c, RSP_NOTOWNER, trk, words);
        end
        default: begin
          if (any_owned && fwd_ack) send_rsp(c, RSP_FWDACK, trk, words);
          else if (any_owned) send_fwd_data(c, trk, la, words, op == FWD_REQS);
          else send_rsp(c, RSP_NOTOWNER, trk, words);
        end
      endcase
      if (op != FWD_REQV && op != FWD_INV) begin
        for (int w = 0; w < WORDS; w++) begin
          if (words[w] && owns(c, la, w)) owned_data[c][la].delete(w);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // FWD output meetings
  // ---------------------------------------------------------------------------
  // Cycles in which a forward and an Inv are offered together and no flit is
  // held from a stalled cycle. The core checker asserts which one leaves.
  int   fwd_meet = 0;
  logic fwd_held = 1'b0;
  always @(posedge clk) begin
    if (dut.u_owner.oe_fwd_valid && dut.sd_fwd_valid && !fwd_held) fwd_meet++;
    fwd_held <= dut.np_fwdo_valid && !dut.np_fwdo_ready;
  end

  // ---------------------------------------------------------------------------
  // Error log pulses
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (log_proto_valid) proto_logs++;
    if (ev_rvk) rvk_events++;
    if (ev_inv) inv_events++;
    if (ev_hit) hit_events++;
    if (ev_miss) miss_events++;
    if (log_ce_valid) ce_logs++;
    if (log_ue_valid) begin
      ue_logs++;
      ue_laddr_seen = log_ecc_laddr;
    end
    if (log_tpar_valid) begin
      tpar_logs++;
      tpar_set = log_tpar_set;
    end
    if (log_lost_valid) begin
      lost_logs++;
      lost_set_seen    = log_lost_set;
      lost_way_seen    = log_lost_way;
      lost_dirty_seen  = log_lost_dirty;
      lost_words_seen  = log_lost_words;
      lost_owners_seen = log_lost_owners;
    end
    if (log_wbl_valid) begin
      wbl_logs++;
      wbl_client_seen = log_wbl_client;
      wbl_trk_seen    = log_wbl_trk;
    end
    if (dut.cm_valid_t3 && dut.cm_op_t3 == REQ_WB) wb_trk_seen = dut.cm_trk_t3;
    if (dut.cm_valid_t3) begin
      commits++;
      if (dut.cm_laddr_t3 == watch_line && dut.cm_wmask_t3[watch_word]) begin
        watch_order.push_back(int'(dut.cm_src_t3) * 8 + int'(dut.cm_op_t3));
      end
    end
    if (dut.tp_up_valid && dut.tp_up_retry_vb) vb_parks++;
    if (dut.tp_up_valid && dut.tp_up_wpt) wpt_parks++;
    if (log_axi_valid && !log_axi_write) begin
      rd_err_logs++;
      rd_err_resp = log_axi_resp;
      $display("[%0d] info read error logged for line %0h, response %0d", cycle, log_axi_laddr,
               log_axi_resp);
    end
  end

  // ---------------------------------------------------------------------------
  // AXI memory
  // ---------------------------------------------------------------------------
  // Reads and write responses leave in request order, at a fixed latency and
  // with every ready held high.

  shn_tb_axi_mem #(
      .PADDR_WIDTH(PADDR_WIDTH),
      .LINE_BYTES (LINE_BYTES)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(axi_awvalid),
      .awready(axi_awready),
      .awid   (axi_awid),
      .awaddr (axi_awaddr),
      .awlen  (axi_awlen),
      .awsize (axi_awsize),
      .awburst(axi_awburst),
      .wvalid (axi_wvalid),
      .wready (axi_wready),
      .wdata  (axi_wdata),
      .wstrb  (axi_wstrb),
      .wlast  (axi_wlast),
      .wuser  (axi_wuser),
      .bvalid (axi_bvalid),
      .bready (axi_bready),
      .bid    (axi_bid),
      .bresp  (axi_bresp),
      .arvalid(axi_arvalid),
      .arready(axi_arready),
      .arid   (axi_arid),
      .araddr (axi_araddr),
      .arlen  (axi_arlen),
      .arsize (axi_arsize),
      .arburst(axi_arburst),
      .rvalid (axi_rvalid),
      .rready (axi_rready),
      .rid    (axi_rid),
      .rdata  (axi_rdata),
      .rresp  (axi_rresp),
      .rlast  (axi_rlast),
      .ruser  (axi_ruser)
  );

  always @(negedge clk) shn_tb_pkg::cycle++;

  initial begin
    shn_tb_pkg::cfg_line_bytes = LINE_BYTES;
    u_mem.rd_lat               = 20;
    u_mem.wr_lat               = 0;
    u_mem.jitter               = 0;
    u_mem.ready_pct            = 100;
    u_mem.in_order             = 1'b1;
  end

  function automatic line_t mem_line(input logic [LADDR_W-1:0] la);
    line_t l;
    for (int c = 0; c < CHUNKS; c++) l[c*256+:256] = u_mem.peek_data(longint'(la) * CHUNKS + c);
    return l;
  endfunction

  // WUSER marks as written by the last write of the line
  function automatic logic [GRANULES-1:0] mem_granule_poison(input logic [LADDR_W-1:0] la);
    logic [GRANULES-1:0] g;
    for (int c = 0; c < CHUNKS; c++) g[c*4+:4] = u_mem.peek_poison(longint'(la) * CHUNKS + c);
    return g;
  endfunction

  // fill error on the last beat of one line
  task automatic set_fill_error(input logic [LADDR_W-1:0] la, input logic [1:0] resp);
    shn_tb_pkg::axi_rerr[longint'(la)] = 4'(1 << (CHUNKS - 1));
    u_mem.rerr_resp = resp;
  endtask

  task automatic clear_fill_error(input logic [LADDR_W-1:0] la);
    shn_tb_pkg::axi_rerr.delete(longint'(la));
    u_mem.rerr_resp = AXI_RESP_SLVERR;
  endtask

  // ---------------------------------------------------------------------------
  // AXI traffic counts
  // ---------------------------------------------------------------------------
  // A write is counted at its last W beat. Its AW may come later, so the
  // line is taken once both are seen.

  logic [LADDR_W-1:0] aw_lines[$];
  int r_beats = 0;
  int w_lasts = 0;

  always @(posedge clk) begin
    if (axi_arvalid && axi_arready) axi_reads++;
    if (axi_rvalid && axi_rready) r_beats++;
    if (axi_awvalid && axi_awready) aw_lines.push_back(LADDR_W'(axi_awaddr >> LINE_SHIFT));
    if (axi_wvalid && axi_wready) begin
      if (axi_wstrb != '1) fail($sformatf("AXI write beat with wstrb %h", axi_wstrb));
      if (axi_wuser != 4'd0) poison_beats++;
      if (axi_wlast) w_lasts++;
    end
    while (w_lasts > 0 && aw_lines.size() > 0) begin
      written_lines.push_back(aw_lines.pop_front());
      axi_writes++;
      w_lasts--;
    end
  end

  // ---------------------------------------------------------------------------
  // Test helpers
  // ---------------------------------------------------------------------------
  function automatic wmask_t wbit(input int w);
    return wmask_t'(1) << w;
  endfunction

  function automatic logic [31:0] word_of(input line_t l, input int w);
    return l[w*32+:32];
  endfunction

  task automatic do_req(input int c, input logic [2:0] op, input logic [LADDR_W-1:0] la,
                        input wmask_t wm, input line_t data, input logic [LINE_BYTES-1:0] be,
                        output result_t r);
    int txn;
    send_req(c, op, la, wm, data, be, 3'd0, 1'b0, txn);
    wait_result(c, txn, r);
  endtask

  task automatic read_word(input int c, input logic [LADDR_W-1:0] la, input int w,
                           output logic [31:0] v);
    result_t r;
    do_req(c, REQ_V, la, wbit(w), '0, '0, r);
    if (!r.is_dat || r.dat_op != DAT_RSPV) fail($sformatf("ReqV %0h.%0d: not RspV", la, w));
    if (!r.got[w]) fail($sformatf("ReqV %0h.%0d: word missing", la, w));
    v = word_of(r.data, w);
  endtask

  task automatic expect_word(input int c, input logic [LADDR_W-1:0] la, input int w,
                             input logic [31:0] exp, input string what);
    logic [31:0] v;
    read_word(c, la, w, v);
    if (v !== exp) fail($sformatf("%s: word %0h.%0d is %08h, expected %08h", what, la, w, v, exp));
    else $display("[%0d] ok   %s: %08h", cycle, what, v);
  endtask

  task automatic take_owner(input int c, input logic [LADDR_W-1:0] la, input int w,
                            input logic [31:0] v);
    result_t r;
    do_req(c, REQ_O, la, wbit(w), '0, '0, r);
    if (r.rsp_op !== RSP_RSPO)
      fail($sformatf("ReqO %0h.%0d by %0d: op %0d err %0d", la, w, c, r.rsp_op, r.err));
    owned_data[c][la][w] = v;
  endtask

  task automatic write_word(input int c, input logic [LADDR_W-1:0] la, input int w,
                            input logic [31:0] v, input logic [3:0] be4);
    result_t r;
    line_t d = '0;
    logic [LINE_BYTES-1:0] be = '0;
    d[w*32+:32] = v;
    be[w*4+:4]  = be4;
    do_req(c, REQ_WT, la, wbit(w), d, be, r);
    if (r.rsp_op !== RSP_RSPWT)
      fail($sformatf("ReqWT %0h.%0d: op %0d err %0d", la, w, r.rsp_op, r.err));
  endtask

  // ---------------------------------------------------------------------------
  // Data array backdoor
  // ---------------------------------------------------------------------------
  // Flips one bit of the row word that holds a marker value. The marker must
  // be unique in the array.
  localparam DATA_ROWS = NUM_SETS * NUM_WAYS * CHUNKS / 4;

  `define FLIP_IN_BANK(b) \
    for (int r = 0; r < DATA_ROWS; r++) begin \
      if (dut.u_data.g_bank[b].u_bank.u_ram.mem[r][32*slot+:32] == marker) begin \
        dut.u_data.g_bank[b].u_bank.u_ram.mem[r][32*slot+bit_pos] ^= 1'b1; \
        found++; \
      end \
    end

  task automatic flip_data_bit(input logic [31:0] marker, input int slot, input int bit_pos);
    int found = 0;
    `FLIP_IN_BANK(0)
    `FLIP_IN_BANK(1)
    `FLIP_IN_BANK(2)
    `FLIP_IN_BANK(3)
    if (found != 1) fail($sformatf("backdoor: marker %08h found %0d times", marker, found));
  endtask

  // ---------------------------------------------------------------------------
  // Maintenance commands and tag backdoor
  // ---------------------------------------------------------------------------
  localparam logic [1:0] M_CLEAN = 2'd1;
  localparam logic [1:0] M_INV = 2'd2;
  localparam logic [1:0] M_ADDR = 2'd0;
  localparam logic [1:0] M_SETWAY = 2'd1;
  localparam logic [1:0] M_ALL = 2'd2;
  localparam TE_W = LADDR_W - SET_W + WORDS + 3 + 2;

  task automatic maint(input logic [1:0] action, input logic [1:0] scope,
                       input logic [LADDR_W-1:0] la, input int set, input int way, output bit err,
                       output int took);
    int t = 0;
    @(posedge clk);
    mt_start  <= 1'b1;
    mt_action <= action;
    mt_scope  <= scope;
    mt_laddr  <= la;
    mt_set    <= SET_W'(set);
    mt_way    <= WAY_W'(way);
    @(posedge clk);
    mt_start <= 1'b0;
    while (!mt_done && t < 20 * TIMEOUT) begin
      @(posedge clk);
      t++;
    end
    if (!mt_done) fail("maintenance command never finished");
    err  = mt_err;
    took = t;
  endtask

  // tag entry of a present line, or state I when absent
  function automatic logic [TE_W-1:0] tag_entry(input logic [LADDR_W-1:0] la);
    logic [TE_W*NUM_WAYS-1:0] row = dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[la[SET_W-1:0]];
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (row[w*TE_W+LADDR_W-SET_W+WORDS+:3] != 3'd0 &&
          row[w*TE_W+:LADDR_W-SET_W] == la[LADDR_W-1:SET_W])
        return row[w*TE_W+:TE_W];
    end
    return '0;
  endfunction

  // way that holds a present line, or -1
  function automatic int way_of(input logic [LADDR_W-1:0] la);
    logic [TE_W*NUM_WAYS-1:0] row = dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[la[SET_W-1:0]];
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (row[w*TE_W+LADDR_W-SET_W+WORDS+:3] != 3'd0 &&
          row[w*TE_W+:LADDR_W-SET_W] == la[LADDR_W-1:SET_W])
        return w;
    end
    return -1;
  endfunction

  function automatic bit line_dirty(input logic [LADDR_W-1:0] la);
    logic [TE_W-1:0] e = tag_entry(la);
    return e[LADDR_W-SET_W+WORDS+3];
  endfunction

  function automatic logic [2:0] line_state(input logic [LADDR_W-1:0] la);
    logic [TE_W-1:0] e = tag_entry(la);
    return e[LADDR_W-SET_W+WORDS+:3];
  endfunction

  function automatic int writes_of(input logic [LADDR_W-1:0] la);
    int n = 0;
    foreach (written_lines[i]) if (written_lines[i] == la) n++;
    return n;
  endfunction

`ifndef SLICE_PERF
  // ---------------------------------------------------------------------------
  // Directed cases
  // ---------------------------------------------------------------------------
  localparam logic [LADDR_W-1:0] LA = 'h101;
  localparam logic [LADDR_W-1:0] LB = 'h102;

  initial begin
    result_t r;
    logic [31:0] v;
    int txn;
    int f0;
    int reads0;

    for (int c = 0; c < NUM_CLIENTS; c++) next_txn[c] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    lnk_rdy_i = 1'b1;
    wait (init_done);
    repeat (10) @(posedge clk);

    // A free tracker entry is not visible at the ports, so its reset word
    // mask is read through the hierarchy.
    for (int e = 0; e < NUM_TRACKERS; e++) begin
      if (dut.u_trk.u_ent.wmask_q[e] != '0)
        fail($sformatf("tracker %0d left reset with mask %h", e, dut.u_trk.u_ent.wmask_q[e]));
    end

    // 1: ReqV miss, then hit
    reads0 = axi_reads;
    expect_word(0, LA, 3, mem_line(LA) [3*32+:32], "ReqV miss");
    expect_word(0, LA, 3, mem_line(LA) [3*32+:32], "ReqV hit");
    if (axi_reads != reads0 + 1) fail($sformatf("expected one fill, saw %0d", axi_reads - reads0));

    // 2: ReqO, then a ReqV forwarded to the owner
    take_owner(1, LA, 5, 32'h1111_5555);
    f0 = fwd_count[FWD_REQV];
    expect_word(0, LA, 5, 32'h1111_5555, "forwarded ReqV");
    if (fwd_count[FWD_REQV] != f0 + 1) fail("no forwarded ReqV");
    if (!owns(1, LA, 5)) fail("owner lost O after forwarded ReqV");

    // 3: two clients take disjoint words of one line, no revocation
    f0 = fwd_count[FWD_RVKO] + fwd_count[FWD_REQO] + fwd_count[FWD_REQODATA];
    take_owner(2, LA, 6, 32'h2222_6666);
    take_owner(3, LA, 7, 32'h3333_7777);
    if (fwd_count[FWD_RVKO] + fwd_count[FWD_REQO] + fwd_count[FWD_REQODATA] != f0)
      fail("disjoint ReqO caused a revocation or forward");
    else $display("[%0d] ok   disjoint ReqO without revocation", cycle);

    // 4: byte write through on an owned word revokes it
    f0 = fwd_count[FWD_RVKO];
    write_word(0, LA, 5, 32'h0000_00AB, 4'b0001);
    if (fwd_count[FWD_RVKO] != f0 + 1) fail("ReqWT on an owned word sent no RvkO");
    expect_word(0, LA, 5, 32'h1111_55AB, "ReqWT after RvkO");

    // 5: writeback of an owned word
    begin
      line_t d = '0;
      d[6*32+:32] = 32'hCAFE_0006;
      do_req(2, REQ_WB, LA, wbit(6), d, word_bytes(wbit(6)), r);
      if (r.rsp_op !== RSP_RSPWB) fail($sformatf("ReqWB: op %0d", r.rsp_op));
      owned_data[2][LA].delete(6);
      expect_word(0, LA, 6, 32'hCAFE_0006, "ReqWB data");
    end

    // 6: ReqS makes a sharer, ReqWT invalidates it
    if (SHARERS == 0) begin
      do_req(3, REQ_S, LB, '1, '0, '0, r);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_REQS_OFF) fail("ReqS not refused without sharers");
      else $display("[%0d] ok   ReqS refused without sharers", cycle);
      write_word(0, LB, 1, 32'hBEEF_0001, 4'hF);
      expect_word(1, LB, 1, 32'hBEEF_0001, "ReqWT miss");
    end else begin
      do_req(3, REQ_S, LB, '1, '0, '0, r);
      if (!r.is_dat || r.dat_op != DAT_RSPS || r.got != '1) fail("ReqS: no full RspS");
      else if (r.data !== mem_line(LB)) fail("ReqS: wrong data");
      else $display("[%0d] ok   ReqS", cycle);
      f0 = fwd_count[FWD_INV];
      write_word(0, LB, 1, 32'hBEEF_0001, 4'hF);
      if (fwd_count[FWD_INV] != f0 + 1) fail("ReqWT on a shared line sent no Inv");
      expect_word(1, LB, 1, 32'hBEEF_0001, "ReqWT after Inv");
    end

    // 7: atomic add
    begin
      line_t d = '0;
      d[2*32+:32] = 32'd5;
      send_req(0, REQ_WTDATA, LB, wbit(2), d, '0, AMO_ADD, AMO_SIZE_32, txn);
      wait_result(0, txn, r);
      if (!r.is_dat || r.dat_op != DAT_RSPWTDATA) fail("atomic: no RspWT+data");
      else if (word_of(r.data, 2) !== mem_line(LB) [2*32+:32])
        fail($sformatf("atomic: old value %08h", word_of(r.data, 2)));
      expect_word(0, LB, 2, mem_line(LB) [2*32+:32] + 32'd5, "atomic add");
    end

    // 8: eviction of lines whose words are all owned
    begin
      logic [LADDR_W-1:0] set_lines[5];
      int writes0;
      for (int k = 0; k < 5; k++) set_lines[k] = LADDR_W'('h200 + k * NUM_SETS);
      for (int k = 0; k < NUM_WAYS; k++) take_owner(1, set_lines[k], 0, 32'hE000_0000 + k);
      writes0 = axi_writes;
      f0 = fwd_count[FWD_RVKO];
      expect_word(0, set_lines[4], 0, mem_line(set_lines[4]) [31:0], "miss into a full set");
      if (fwd_count[FWD_RVKO] != f0 + 1) fail("eviction sent no RvkO");
      repeat (50) @(posedge clk);
      if (axi_writes != writes0 + 1) fail("evicted owned line not written back");
      for (int k = 0; k < NUM_WAYS; k++) begin
        if (!owns(1, set_lines[k], 0)) begin
          expect_word(2, set_lines[k], 0, 32'hE000_0000 + k, "evicted owned word");
        end
      end
    end

    // 9: unloaded read hit latency
    repeat (30) @(posedge clk);
    send_req(0, REQ_V, LA, wbit(3), '0, '0, 3'd0, 1'b0, txn);
    wait_result(0, txn, r);
    begin
      automatic int lat = first_dat_cycle[key(0, txn)] - accept_cycle[key(0, txn)];
      if (lat > 16) fail($sformatf("read hit latency %0d cycles", lat));
      else $display("[%0d] ok   read hit latency %0d cycles", cycle, lat);
    end

    // 10: ReqS to a line owned entirely by one S-capable client
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] lc = 'h103;
      do_req(1, REQ_O, lc, '1, '0, '0, r);
      if (r.rsp_op !== RSP_RSPO) fail("ReqO of a whole line refused");
      for (int w = 0; w < WORDS; w++) owned_data[1][lc][w] = 32'hC100_0000 + w;
      f0 = fwd_count[FWD_REQS];
      do_req(2, REQ_S, lc, '1, '0, '0, r);
      if (fwd_count[FWD_REQS] != f0 + 1) fail("no forwarded ReqS to the single owner");
      if (!r.is_dat || r.dat_op != DAT_RSPS) fail("ReqS to an O line: no RspS");
      else if (word_of(r.data, 9) !== 32'hC100_0009) fail("ReqS to an O line: wrong data");
      else $display("[%0d] ok   forwarded ReqS", cycle);
      f0 = fwd_count[FWD_INV];
      write_word(0, lc, 4, 32'h0404_0404, 4'hF);
      if (fwd_count[FWD_INV] != f0 + 2)
        fail($sformatf("expected Inv to two sharers, saw %0d", fwd_count[FWD_INV] - f0));
      expect_word(3, lc, 4, 32'h0404_0404, "write after two sharers");
      expect_word(3, lc, 9, 32'hC100_0009, "forwarded ReqS data in the array");
    end

    // 11: ReqS to a line owned by two accelerators revokes both
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] ld = 'h104;
      take_owner(1, ld, 0, 32'hD100_0000);
      take_owner(2, ld, 8, 32'hD200_0008);
      f0 = fwd_count[FWD_RVKO];
      do_req(3, REQ_S, ld, '1, '0, '0, r);
      if (fwd_count[FWD_RVKO] != f0 + 2) fail("ReqS to a two-owner line: expected two RvkO");
      if (word_of(r.data, 0) !== 32'hD100_0000 || word_of(r.data, 8) !== 32'hD200_0008)
        fail("ReqS to a two-owner line: wrong data");
      else $display("[%0d] ok   ReqS revokes two owners", cycle);
    end

    // 12: ReqO+data on a word owned by another client
    begin
      logic [LADDR_W-1:0] le = 'h105;
      take_owner(1, le, 2, 32'hE100_0002);
      f0 = fwd_count[FWD_REQODATA];
      do_req(2, REQ_ODATA, le, wbit(2) | wbit(3), '0, '0, r);
      if (fwd_count[FWD_REQODATA] != f0 + 1) fail("ReqO+data: no forward to the owner");
      if (!r.is_dat || r.dat_op != DAT_RSPODATA) fail("ReqO+data: no RspO+data");
      else if (word_of(
              r.data, 2
          ) !== 32'hE100_0002 || word_of(
              r.data, 3
          ) !== mem_line(
              le
          ) [3*32+:32])
        fail("ReqO+data: wrong data");
      else $display("[%0d] ok   ReqO+data from an owner", cycle);
      owned_data[2][le][2] = 32'hE200_0002;
      owned_data[2][le][3] = 32'hE200_0003;
      expect_word(0, le, 3, 32'hE200_0003, "ReqV after ReqO+data");
    end

    // 13: a request naming a word its sender owns
    begin
      logic [LADDR_W-1:0] le = 'h105;
      f0 = fwd_count[FWD_REQV];
      do_req(2, REQ_V, le, wbit(2), '0, '0, r);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_OWNED) fail("own word: no ERR_OWNED");
      else if (fwd_count[FWD_REQV] != f0) fail("own word: forward sent");
      else $display("[%0d] ok   ERR_OWNED", cycle);
    end

    // 14: ReqWB racing a ReqWT on the same word
    begin
      logic [LADDR_W-1:0] lf = 'h106;
      int t_wb;
      int t_wt;
      line_t dwb = '0;
      line_t dwt = '0;
      logic [LINE_BYTES-1:0] bwt = '0;
      result_t r2;
      take_owner(1, lf, 5, 32'h5555_5555);
      dwb[5*32+:32] = 32'h1234_5678;
      owned_data[1][lf][5] = 32'h1234_5678;
      dwt[5*32+:32] = 32'h0000_AA00;
      bwt[5*4+1] = 1'b1;
      send_req(1, REQ_WB, lf, wbit(5), dwb, word_bytes(wbit(5)), 3'd0, 1'b0, t_wb);
      send_req(0, REQ_WT, lf, wbit(5), dwt, bwt, 3'd0, 1'b0, t_wt);
      wait_result(1, t_wb, r);
      wait_result(0, t_wt, r2);
      if (r.rsp_op !== RSP_RSPWB || r2.rsp_op !== RSP_RSPWT) fail("WB/WT race: wrong responses");
      if (owned_data[1][lf].exists(5)) owned_data[1][lf].delete(5);
      expect_word(3, lf, 5, 32'h1234_AA78, "ReqWB racing ReqWT");
    end

    // 15: back-to-back atomics to one word, then again with DAT credits
    // stalled, so that responses wait in the DAT queue
    begin
      logic [LADDR_W-1:0] lg = 'h107;
      int tx[20];
      int first_done;
      int starved0;
      int offset;
      bit seen[int];
      logic [31:0] base;
      base = mem_line(lg) [31:0];
      expect_word(0, lg, 0, base, "atomic line fill");
      for (int round = 0; round < 2; round++) begin
        if (round == 1) begin
          set_stalls(0, 0, 20);
          starved0 = dato_starved;
        end
        for (int k = 0; k < 20; k++) begin
          line_t d = '0;
          d[31:0] = 32'd1;
          send_req(k % 3, REQ_WTDATA, lg, wbit(0), d, '0, AMO_ADD, AMO_SIZE_32, tx[k]);
        end
        for (int k = 0; k < 20; k++) begin
          wait_result(k % 3, tx[k], r);
          if (k == 0) first_done = cycle;
          if (!r.is_dat || r.dat_op != DAT_RSPWTDATA) fail("atomic burst: no RspWT+data");
          offset = int'(word_of(r.data, 0) - base);
          seen[offset] = 1'b1;
        end
        $display("[%0d] info 20 atomics, %0d cycles from first to last response", cycle,
                 cycle - first_done);
      end
      set_stalls(0, 0, 0);
      $display("[%0d] info atomic burst with DAT stalls: %0d cycles without a DAT credit", cycle,
               dato_starved - starved0);
      for (int k = 0; k < 40; k++) begin
        if (!seen.exists(k)) fail($sformatf("atomic burst: no add returned old value +%0d", k));
      end
      expect_word(0, lg, 0, base + 32'd40, "40 atomic adds");
    end

    // 18: upgrade of a shared line with ReqO+data for the whole line
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] lj = 'h10A;
      do_req(3, REQ_S, lj, '1, '0, '0, r);
      do_req(2, REQ_S, lj, '1, '0, '0, r);
      f0 = fwd_count[FWD_INV];
      do_req(3, REQ_ODATA, lj, '1, '0, '0, r);
      if (fwd_count[FWD_INV] != f0 + 1) fail("upgrade: expected one Inv");
      if (!r.is_dat || r.dat_op != DAT_RSPODATA || r.data !== mem_line(lj))
        fail("upgrade: no RspO+data with the line");
      else $display("[%0d] ok   upgrade of a shared line", cycle);
      for (int w = 0; w < WORDS; w++) owned_data[3][lj][w] = 32'hF300_0000 + w;
      f0 = fwd_count[FWD_INV];
      expect_word(0, lj, 7, 32'hF300_0007, "ReqV after upgrade");
      if (fwd_count[FWD_INV] != f0) fail("upgrade: sharer left behind");
    end

    // 16: an owner that answers NotOwner
    begin
      logic [LADDR_W-1:0] lh = 'h108;
      take_owner(3, lh, 9, 32'h3333_0009);
      owned_data[3][lh].delete(9);
      do_req(0, REQ_V, lh, wbit(9), '0, '0, r);
      if (!r.is_dat || r.poison[4] !== 1'b1) fail("NotOwner: RspV without poison");
      else $display("[%0d] ok   NotOwner gives poisoned RspV", cycle);
      f0 = fwd_count[FWD_REQV];
      do_req(0, REQ_V, lh, wbit(9), '0, '0, r);
      if (fwd_count[FWD_REQV] != f0) fail("NotOwner: word still recorded as owned");
      if (r.poison[4] !== 1'b1) fail("NotOwner: word not poisoned in the array");
    end

    // 17: fill read errors
    begin
      logic [LADDR_W-1:0] li = 'h109;
      set_fill_error(li, AXI_RESP_SLVERR);
      do_req(1, REQ_O, li, wbit(1), '0, '0, r);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_FILL) fail("fill error: ReqO not refused");
      else $display("[%0d] ok   fill error refuses ReqO", cycle);
      do_req(0, REQ_V, li, wbit(1) | wbit(12), '0, '0, r);
      if (!r.is_dat || r.poison[0] !== 1'b0 || r.poison[6] !== 1'b1)
        fail($sformatf("fill error: RspV poison %b", r.poison));
      else $display("[%0d] ok   fill error poisons the failed chunk only", cycle);
      clear_fill_error(li);
      expect_word(0, li, 1, mem_line(li) [1*32+:32], "refill after a fill error");
    end

    // 19: fill error logs the response of the failing beat
    begin
      logic [LADDR_W-1:0] lk = 'h10C;
      int logs0;
      logs0 = rd_err_logs;
      set_fill_error(lk, AXI_RESP_DECERR);
      do_req(1, REQ_O, lk, wbit(1), '0, '0, r);
      repeat (5) @(posedge clk);
      clear_fill_error(lk);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_FILL) fail("DECERR fill: ReqO not refused");
      if (rd_err_logs != logs0 + 1)
        fail($sformatf("DECERR fill: %0d read logs", rd_err_logs - logs0));
      else if (rd_err_resp !== AXI_RESP_DECERR)
        fail($sformatf("DECERR fill: logged response %0d", rd_err_resp));
      else $display("[%0d] ok   fill error logs DECERR", cycle);
    end

    // 20: atomic on a word owned by another client operates on the revoked value
    begin
      logic [LADDR_W-1:0] lm = 'h10D;
      line_t d = '0;
      take_owner(1, lm, 6, 32'hCF89_F0FC);
      f0 = fwd_count[FWD_RVKO];
      d[6*32+:32] = 32'h8000_0000;
      // the byte enables of the operand must not mask the owner's data
      send_req(0, REQ_WTDATA, lm, wbit(6), d, word_bytes(wbit(6)), AMO_UMAX, AMO_SIZE_32, txn);
      wait_result(0, txn, r);
      if (fwd_count[FWD_RVKO] != f0 + 1) fail("atomic on an owned word: no RvkO");
      if (!r.is_dat || r.dat_op != DAT_RSPWTDATA) fail("atomic on an owned word: no RspWT+data");
      else if (word_of(r.data, 6) !== 32'hCF89_F0FC)
        fail($sformatf("atomic on an owned word: old value %08h", word_of(r.data, 6)));
      else $display("[%0d] ok   atomic on an owned word returns the revoked value", cycle);
      expect_word(2, lm, 6, 32'hCF89_F0FC, "UMAX on the revoked value");
      take_owner(1, lm, 7, 32'h0000_0010);
      d = '0;
      d[7*32+:32] = 32'd3;
      send_req(0, REQ_WTDATA, lm, wbit(7), d, word_bytes(wbit(7)), AMO_ADD, AMO_SIZE_32, txn);
      wait_result(0, txn, r);
      if (word_of(r.data, 7) !== 32'h0000_0010)
        fail($sformatf("add on an owned word: old value %08h", word_of(r.data, 7)));
      expect_word(2, lm, 7, 32'h0000_0013, "ADD on the revoked value");
    end

    // 21: answers to a tracker that waits for none are dropped and logged
    begin
      int logs0;
      logs0 = proto_logs;
      send_rsp(2, RSP_INVACK, 6'd3, wbit(0));
      repeat (10) @(posedge clk);
      send_fwd_data(2, 6'd4, LA, wbit(1), 1'b0);
      repeat (30) @(posedge clk);
      if (proto_logs != logs0 + 2)
        fail($sformatf("stray answers: %0d protocol logs, expected 2", proto_logs - logs0));
      else $display("[%0d] ok   stray answers dropped and logged", cycle);
      expect_word(0, LA, 3, mem_line(LA) [3*32+:32], "ReqV after stray answers");
    end

    // 22: a late ReqWB finds its word owned by another client, which keeps it
    begin
      logic [LADDR_W-1:0] ln = 'h306;
      line_t d = '0;
      take_owner(1, ln, 5, 32'h1515_0005);
      take_owner(2, ln, 5, 32'h2525_0005);
      d[5*32+:32] = 32'h1515_0005;
      do_req(1, REQ_WB, ln, wbit(5), d, word_bytes(wbit(5)), r);
      if (r.rsp_op !== RSP_RSPWB) fail($sformatf("late ReqWB: op %0d", r.rsp_op));
      f0 = fwd_count[FWD_REQV];
      expect_word(0, ln, 5, 32'h2525_0005, "late ReqWB leaves the new owner");
      if (fwd_count[FWD_REQV] != f0 + 1) fail("late ReqWB: word no longer owned");
      if (!owns(2, ln, 5)) fail("late ReqWB: new owner lost its word");
    end

    // 23: a miss to a line whose writeback waits for its write response
    begin
      logic [LADDR_W-1:0] lx = 'h317;
      int writes0;
      int parks0;
      parks0 = wpt_parks;
      write_word(0, lx, 2, 32'h7777_0002, 4'hF);
      u_mem.b_hold = 1'b1;
      writes0 = axi_writes;
      // the set also holds a dirty line from the atomic case, so both go
      for (int k = 2; k < 10 && axi_writes < writes0 + 2; k++) begin
        read_word(0, LADDR_W'('h307 + k * 'h10), 0, v);
      end
      if (axi_writes != writes0 + 2) fail("write-pending: dirty lines not written back");
      send_req(0, REQ_V, lx, wbit(2), '0, '0, 3'd0, 1'b0, txn);
      repeat (100) @(posedge clk);
      if (results.exists(key(0, txn)) && results[key(0, txn)].done)
        fail("write-pending: miss completed before the write response");
      if (wpt_parks == parks0) fail("write-pending: miss did not park");
      u_mem.b_hold = 1'b0;
      wait_result(0, txn, r);
      if (word_of(r.data, 2) !== 32'h7777_0002)
        fail($sformatf("write-pending: read %08h", word_of(r.data, 2)));
      else $display("[%0d] ok   miss parked on the write-pending table", cycle);
    end

    // 24: a miss waits for a free victim buffer, with credits stalled
    begin
      int tv[3];
      int parks0;
      parks0 = vb_parks;
      for (int k = 0; k < NUM_WAYS; k++) begin
        take_owner(1, LADDR_W'('h30B + k * 'h10), 0, 32'hB000_0000 + k);
      end
      hold_answers = 1'b1;
      set_stalls(10, 10, 20);
      for (int k = 0; k < 3; k++) begin
        send_req(0, REQ_V, LADDR_W'('h34B + k * 'h10), wbit(2), '0, '0, 3'd0, 1'b0, tv[k]);
      end
      repeat (100) @(posedge clk);
      if (vb_parks == parks0) fail("victim buffers: no miss parked for a buffer");
      hold_answers = 1'b0;
      for (int k = 0; k < 3; k++) begin
        wait_result(0, tv[k], r);
        if (word_of(r.data, 2) !== mem_line(LADDR_W'('h34B + k * 'h10)) [2*32+:32])
          fail($sformatf("victim buffers: miss %0d read %08h", k, word_of(r.data, 2)));
      end
      set_stalls(0, 0, 0);
      for (int k = 0; k < NUM_WAYS; k++) begin
        if (!owns(1, LADDR_W'('h30B + k * 'h10), 0)) begin
          expect_word(2, LADDR_W'('h30B + k * 'h10), 0, 32'hB000_0000 + k, "revoked victim word");
        end
      end
    end

    // 25: an owner's victim FwdData leaves out one of its words, which counts
    // as answered and is written back zero and poisoned, and the poison fills
    // back with its granule
    begin
      logic [LADDR_W-1:0] lv = 'h30A;
      int reads1;
      int pz0;
      // only a set with every way owned evicts an owned line
      take_owner(1, lv, 0, 32'hA000_0000);
      take_owner(1, lv, 1, 32'hA000_0001);
      for (int k = 1; k < NUM_WAYS; k++) begin
        take_owner(1, LADDR_W'('h30A + k * 'h10), 0, 32'hA100_0000 + k);
      end
      pz0 = poison_beats;
      fwd_drop_word = 1;
      for (int k = NUM_WAYS; k <= 3 * NUM_WAYS && owns(1, lv, 0); k++) begin
        take_owner(1, LADDR_W'('h30A + k * 'h10), 0, 32'hA100_0000 + k);
        repeat (20) @(posedge clk);
      end
      fwd_drop_word = -1;
      if (owns(1, lv, 0)) fail("short victim FwdData: line not evicted");
      if (writes_of(lv) == 0) fail("short victim FwdData: victim not written");
      if (poison_beats != pz0 + 1)
        fail($sformatf("short victim FwdData: %0d poisoned write beats", poison_beats - pz0));
      reads1 = axi_reads;
      do_req(2, REQ_V, lv, wbit(0) | wbit(1), '0, '0, r);
      if (axi_reads != reads1 + 1) fail("short victim FwdData: line not filled from memory");
      if (!r.is_dat || !r.got[0] || !r.got[1])
        fail("short victim FwdData: no data for the granule");
      else if (r.poison[0] !== 1'b1)
        fail("short victim FwdData: granule poison not returned by the fill");
      else if (word_of(r.data, 0) !== 32'hA000_0000 || word_of(r.data, 1) !== 32'd0)
        fail($sformatf(
             "short victim FwdData: granule written back as %08h %08h",
             word_of(
                 r.data, 0
             ),
             word_of(
                 r.data, 1
             )
             ));
      else $display("[%0d] ok   short victim FwdData writes its granule back poisoned", cycle);
    end

    // 26: corrected and uncorrectable data errors
    begin
      logic [LADDR_W-1:0] le = 'h10E;
      int ce0;
      int ue0;
      write_word(0, le, 3, 32'h5EC0_DED3, 4'hF);
      read_word(0, le, 3, v);
      repeat (10) @(posedge clk);
      ce0 = ce_logs;
      ue0 = ue_logs;
      flip_data_bit(32'h5EC0_DED3, 3, 9);
      expect_word(0, le, 3, 32'h5EC0_DED3, "corrected data error");
      repeat (10) @(posedge clk);
      if (ce_logs != ce0 + 1 || ue_logs != ue0)
        fail($sformatf("corrected error: %0d CE, %0d UE logs", ce_logs - ce0, ue_logs - ue0));
      flip_data_bit(32'h5EC0_DED3 ^ 32'h200, 3, 17);
      ce0 = ce_logs;
      do_req(0, REQ_V, le, wbit(3), '0, '0, r);
      repeat (10) @(posedge clk);
      if (!r.is_dat || r.poison[1] !== 1'b1) fail("uncorrectable error: RspV without poison");
      if (ue_logs != ue0 + 1 || ce_logs != ce0)
        fail($sformatf("uncorrectable error: %0d CE, %0d UE logs", ce_logs - ce0, ue_logs - ue0));
      else $display("[%0d] ok   ECC log pulses", cycle);
    end

    // 27: tag parity error refuses the request without a commit report
    begin
      logic [LADDR_W-1:0] lp = 'h10F;
      int c0;
      int t0;
      t0 = tpar_logs;
      dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[lp[SET_W-1:0]][0] ^= 1'b1;
      c0 = commits;
      do_req(0, REQ_V, lp, wbit(0), '0, '0, r);
      repeat (5) @(posedge clk);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_TAG_PAR)
        fail($sformatf("tag parity: op %0d err %0d", r.rsp_op, r.err));
      else if (tpar_logs != t0 + 1 || tpar_set !== lp[SET_W-1:0])
        fail($sformatf("tag parity: %0d logs, set %0d", tpar_logs - t0, tpar_set));
      else if (commits != c0) fail("tag parity: refused request reported at T3");
      else $display("[%0d] ok   tag parity error refused and logged", cycle);
      dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[lp[SET_W-1:0]][0] ^= 1'b1;
      expect_word(0, lp, 0, mem_line(lp) [31:0], "ReqV after the parity repair");
    end

    // 28: parked requests do not wait on younger parked ones
    begin
      logic [LADDR_W-1:0] lq = 'h41C;
      int t0;
      int t1;
      int t2;
      line_t d = '0;
      result_t r1;
      result_t r2;
      watch_line = lq;
      watch_word = 1;
      watch_order.delete();
      for (int w = 0; w < WORDS; w++) owned_data[0][lq][w] = 32'hC0C0_0000 + w;
      send_req(0, REQ_ODATA, lq, '1, '0, '0, 3'd0, 1'b0, t0);
      send_req(1, REQ_V, lq, wbit(1), '0, '0, 3'd0, 1'b0, t1);
      send_req(2, REQ_V, lq, wbit(1), '0, '0, 3'd0, 1'b0, t2);
      wait_result(0, t0, r);
      if (!r.is_dat || r.dat_op != DAT_RSPODATA) fail("park cycle: no RspO+data");
      for (int w = 0; w < WORDS; w++) d[w*32+:32] = 32'hC0C0_0000 + w;
      send_req(0, REQ_WB, lq, wbit(0) | wbit(1), d, '1, 3'd0, 1'b0, txn);
      wait_result(1, t1, r1);
      wait_result(2, t2, r2);
      wait_result(0, txn, r);
      for (int w = 0; w < WORDS; w++) owned_data[0][lq].delete(w);
      if (word_of(r1.data, 1) !== 32'hC0C0_0001 || word_of(r2.data, 1) !== 32'hC0C0_0001)
        fail($sformatf("park cycle: RspV %08h %08h", word_of(r1.data, 1), word_of(r2.data, 1)));
      if (r.rsp_op !== RSP_RSPWB) fail("park cycle: no RspWB");
      if (watch_order.size() != 4 || watch_order[0] != 0 * 8 + REQ_ODATA ||
          watch_order[1] != 1 * 8 + REQ_V || watch_order[2] != 2 * 8 + REQ_V ||
          watch_order[3] != 0 * 8 + REQ_WB)
        fail($sformatf("park cycle: commit order on w1 %p", watch_order));
      else $display("[%0d] ok   parked requests replay in order", cycle);
      watch_line = '1;
    end

    // 29: a ReqWB release while a request on its word moves from T2 to T3
    for (int gap = 0; gap < 8; gap++) begin
      logic [LADDR_W-1:0] lr = 'h42D;
      line_t d = '0;
      int t_wb;
      int t_a;
      int t_b;
      result_t ra;
      result_t rb;
      take_owner(0, lr, 0, 32'hD0D0_0000 + gap);
      d[31:0] = 32'hD0D0_0000 + gap;
      send_req(0, REQ_WB, lr, wbit(0), d, word_bytes(wbit(0)), 3'd0, 1'b0, t_wb);
      repeat (gap) @(posedge clk);
      send_req(1, REQ_V, lr, wbit(0), '0, '0, 3'd0, 1'b0, t_a);
      send_req(1, REQ_V, lr, wbit(0), '0, '0, 3'd0, 1'b0, t_b);
      wait_result(0, t_wb, r);
      owned_data[0][lr].delete(0);
      wait_result(1, t_a, ra);
      wait_result(1, t_b, rb);
      if (word_of(
              ra.data, 0
          ) !== 32'hD0D0_0000 + gap || word_of(
              rb.data, 0
          ) !== 32'hD0D0_0000 + gap)
        fail($sformatf(
             "release in flight, gap %0d: RspV %08h %08h",
             gap,
             word_of(
                 ra.data, 0
             ),
             word_of(
                 rb.data, 0
             )
             ));
    end
    $display("[%0d] ok   ReqWB release against a request entering T3", cycle);

    // 30: back-to-back misses to one set take different ways
    begin
      logic [LADDR_W-1:0] l0 = 'h414;
      logic [LADDR_W-1:0] l1 = 'h424;
      int t_0;
      int t_1;
      int reads1;
      reads0 = axi_reads;
      send_req(2, REQ_V, l0, wbit(3), '0, '0, 3'd0, 1'b0, t_0);
      send_req(3, REQ_O, l1, wbit(4), '0, '0, 3'd0, 1'b0, t_1);
      wait_result(2, t_0, r);
      if (word_of(r.data, 3) !== mem_line(l0) [3*32+:32]) fail("same-set misses: wrong ReqV data");
      wait_result(3, t_1, r);
      if (r.rsp_op !== RSP_RSPO) fail("same-set misses: no RspO");
      owned_data[3][l1][4] = 32'h3434_0004;
      reads1 = axi_reads;
      expect_word(0, l0, 5, mem_line(l0) [5*32+:32], "first same-set miss resident");
      expect_word(0, l1, 4, 32'h3434_0004, "second same-set miss resident");
      if (reads1 != reads0 + 2 || axi_reads != reads1)
        fail($sformatf("same-set misses: %0d fills, then %0d", reads1 - reads0, axi_reads - reads1
             ));
    end

    // 31: a poisoned operand poisons its granule, and an atomic never clears poison
    begin
      logic [LADDR_W-1:0] lt = 'h42E;
      line_t d = '0;
      expect_word(0, lt, 2, mem_line(lt) [2*32+:32], "atomic poison line fill");
      d[2*32+:32] = 32'd7;
      payload_poison = 4'b0010;
      send_req(1, REQ_WTDATA, lt, wbit(2), d, word_bytes(wbit(2)), AMO_ADD, AMO_SIZE_32, txn);
      wait_result(1, txn, r);
      payload_poison = 4'd0;
      if (r.poison[1] !== 1'b0) fail("poisoned operand: old value returned with poison");
      do_req(0, REQ_V, lt, wbit(2), '0, '0, r);
      if (r.poison[1] !== 1'b1) fail("poisoned operand: granule not poisoned");
      else if (word_of(r.data, 2) !== mem_line(lt) [2*32+:32] + 32'd7)
        fail($sformatf("poisoned operand: word %08h", word_of(r.data, 2)));
      d[2*32+:32] = 32'd1;
      send_req(1, REQ_WTDATA, lt, wbit(2), d, word_bytes(wbit(2)), AMO_ADD, AMO_SIZE_32, txn);
      wait_result(1, txn, r);
      if (r.poison[1] !== 1'b1) fail("atomic on poison: old value returned without poison");
      do_req(0, REQ_V, lt, wbit(2), '0, '0, r);
      if (r.poison[1] !== 1'b1) fail("atomic on poison: poison cleared");
      else $display("[%0d] ok   atomic operand poison kept", cycle);
    end

    // 32: a ReqS waits for a hold on another word of its line
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] ls = 'h43A;
      int t_o;
      int t_s;
      int logs0;
      result_t ro;
      result_t rs;
      take_owner(0, ls, 0, 32'hE0E0_0000);
      take_owner(1, ls, 1, 32'hE1E1_0001);
      logs0 = proto_logs;
      owned_data[2][ls][0] = 32'hE2E2_0000;
      send_req(2, REQ_ODATA, ls, wbit(0), '0, '0, 3'd0, 1'b0, t_o);
      send_req(3, REQ_S, ls, '1, '0, '0, 3'd0, 1'b0, t_s);
      wait_result(2, t_o, ro);
      wait_result(3, t_s, rs);
      if (!ro.is_dat || ro.dat_op != DAT_RSPODATA || word_of(ro.data, 0) !== 32'hE0E0_0000)
        fail($sformatf("ReqS behind a word hold: RspO+data %08h", word_of(ro.data, 0)));
      if (!rs.is_dat || rs.dat_op != DAT_RSPS || word_of(
              rs.data, 0
          ) !== 32'hE2E2_0000 || word_of(
              rs.data, 1
          ) !== 32'hE1E1_0001)
        fail($sformatf(
             "ReqS behind a word hold: RspS %08h %08h", word_of(rs.data, 0), word_of(rs.data, 1)));
      else if (proto_logs != logs0) fail("ReqS behind a word hold: unexpected owner answer");
      else $display("[%0d] ok   ReqS waits for a word hold on its line", cycle);
    end

    // 33: an owner's ReqWB writes its word and sets dirty. A ReqWB naming a
    // word owned by another client writes nothing, keeps the owner and sets
    // dirty too, since dirty is set before the owner IDs are read.
    begin
      logic [LADDR_W-1:0] lw = 'h45C;
      line_t d = '0;
      bit err;
      int took;
      expect_word(0, lw, 4, mem_line(lw) [4*32+:32], "ReqWB dirty: fill");
      take_owner(0, lw, 4, 32'hB0B0_0004);
      d[4*32+:32] = 32'hB0B0_1004;
      do_req(0, REQ_WB, lw, wbit(4), d, word_bytes(wbit(4)), r);
      owned_data[0][lw].delete(4);
      if (!line_dirty(lw)) fail("owner ReqWB did not set dirty");
      expect_word(2, lw, 4, 32'hB0B0_1004, "ReqWB dirty: owner data");

      maint(M_CLEAN, M_ADDR, lw, 0, 0, err, took);
      if (err || line_dirty(lw)) fail("ReqWB dirty: clean left the line dirty");
      take_owner(0, lw, 4, 32'hB0B0_2004);
      d[4*32+:32] = 32'hDEAD_0004;
      do_req(1, REQ_WB, lw, wbit(4), d, word_bytes(wbit(4)), r);
      if (r.rsp_op !== RSP_RSPWB) fail("ReqWB of a word owned elsewhere: no RspWB");
      if (!line_dirty(lw)) fail("ReqWB of a word owned elsewhere left the line clean");
      else if (line_state(lw) != 3'd3) fail("ReqWB of a word owned elsewhere: line not O");
      else
        $display(
            "[%0d] ok   ReqWB of a word owned elsewhere keeps the owner and sets dirty", cycle
        );
      expect_word(2, lw, 4, 32'hB0B0_2004, "ReqWB dirty: word kept by its owner");

      // the owner gives the word back
      d[4*32+:32] = 32'hB0B0_1004;
      do_req(0, REQ_WB, lw, wbit(4), d, word_bytes(wbit(4)), r);
      owned_data[0][lw].delete(4);
      expect_word(2, lw, 4, 32'hB0B0_1004, "ReqWB dirty: owner data after the stale ReqWB");
    end

    // 34: clean by address of a dirty line writes it once and keeps it
    begin
      logic [LADDR_W-1:0] lc = 'h461;
      bit err;
      int took;
      int reads0;
      write_word(0, lc, 1, 32'hC1EA_0001, 4'hF);
      reads0 = axi_reads;
      maint(M_CLEAN, M_ADDR, lc, 0, 0, err, took);
      if (err) fail("clean of a dirty line reported an error");
      if (writes_of(lc) != 1 || mem_line(lc) [1*32+:32] !== 32'hC1EA_0001)
        fail(
            $sformatf(
            "clean of a dirty line: %0d writes, memory %08h", writes_of(lc), mem_line(lc) [1*32+:32]
            ));
      if (line_dirty(lc) || line_state(lc) != 3'd1) fail("clean left the line dirty or not V");
      maint(M_CLEAN, M_ADDR, lc, 0, 0, err, took);
      if (writes_of(lc) != 1) fail("clean of a clean line wrote it");
      expect_word(1, lc, 1, 32'hC1EA_0001, "clean keeps the line");
      if (axi_reads != reads0) fail("read after clean missed");
      else $display("[%0d] ok   clean by address writes a dirty line once", cycle);
    end

    // 35: clean waits for the B response of its write
    begin
      logic [LADDR_W-1:0] lb2 = 'h472;
      bit err;
      int took;
      write_word(0, lb2, 0, 32'hB0FF_0000, 4'hF);
      u_mem.b_hold = 1'b1;
      fork
        maint(M_CLEAN, M_ADDR, lb2, 0, 0, err, took);
        begin
          repeat (300) @(posedge clk);
          if (writes_of(lb2) != 1) fail("clean under held B: no write");
          if (mt_done) fail("clean reported done before its B response");
          u_mem.b_hold = 1'b0;
        end
      join
      if (took < 300) fail($sformatf("clean finished after %0d cycles with B held", took));
      else $display("[%0d] ok   clean reports done after the B response", cycle);
    end

    // 36: clean of an owned line revokes it and keeps the line valid
    begin
      logic [LADDR_W-1:0] lo = 'h483;
      bit err;
      int took;
      int rvk0;
      int cnt0;
      rvk0 = fwd_count[FWD_RVKO];
      cnt0 = rvk_events;
      expect_word(0, lo, 6, mem_line(lo) [6*32+:32], "clean owned: fill");
      take_owner(1, lo, 6, 32'h0E0E_0006);
      take_owner(2, lo, 7, 32'h0E0E_0007);
      maint(M_CLEAN, M_ADDR, lo, 0, 0, err, took);
      if (err) fail("clean of an owned line reported an error");
      if (fwd_count[FWD_RVKO] != rvk0 + 2 || rvk_events != cnt0 + 2)
        fail($sformatf(
             "clean of an owned line sent %0d RvkO, counted %0d",
             fwd_count[FWD_RVKO] - rvk0,
             rvk_events - cnt0
             ));
      if (mem_line(lo) [6*32+:32] !== 32'h0E0E_0006 || mem_line(lo) [7*32+:32] !== 32'h0E0E_0007)
        fail("clean of an owned line: revoked words not in memory");
      if (line_state(lo) != 3'd1 || line_dirty(lo)) fail("clean of an owned line: not V clean");
      expect_word(3, lo, 7, 32'h0E0E_0007, "clean owned: revoked word in the array");
    end

    // 37: invalidate by address of an owned, shared or dirty line
    begin
      logic [LADDR_W-1:0] li = 'h494;
      bit err;
      int took;
      int reads0;
      int inv0;
      inv0 = inv_events;
      take_owner(1, li, 2, 32'h1A1A_0002);
      maint(M_INV, M_ADDR, li, 0, 0, err, took);
      if (line_state(li) != 3'd0) fail("invalidate left the owned line present");
      if (mem_line(li) [2*32+:32] !== 32'h1A1A_0002) fail("invalidate lost the owned word");
      reads0 = axi_reads;
      expect_word(0, li, 2, 32'h1A1A_0002, "invalidate owned: refetched");
      if (axi_reads != reads0 + 1) fail("read after invalidate did not miss");
      if (SHARERS != 0) begin
        do_req(1, REQ_S, li, '1, '0, '0, r);
        do_req(2, REQ_S, li, '1, '0, '0, r);
        maint(M_INV, M_ADDR, li, 0, 0, err, took);
        if (inv_events != inv0 + 2) fail($sformatf("invalidate sent %0d Inv", inv_events - inv0));
        if (line_state(li) != 3'd0) fail("invalidate left the shared line present");
      end
      write_word(3, li, 9, 32'h1A1A_0009, 4'hF);
      maint(M_INV, M_ADDR, li, 0, 0, err, took);
      if (mem_line(li) [9*32+:32] !== 32'h1A1A_0009) fail("invalidate lost a dirty word");
      else if (err) fail("invalidate reported an error");
      else $display("[%0d] ok   invalidate by address revokes, invalidates and drops", cycle);
    end

    // 38: double error on a maintenance victim read
    begin
      logic [LADDR_W-1:0] le = 'h4A5;
      bit err;
      int took;
      int ue0;
      int pz0;
      ue0 = ue_logs;
      pz0 = poison_beats;
      write_word(0, le, 3, 32'h5EC0_DE03, 4'hF);
      read_word(0, le, 3, v);
      repeat (10) @(posedge clk);
      flip_data_bit(32'h5EC0_DE03, 3, 1);
      flip_data_bit(32'h5EC0_DE01, 3, 5);
      maint(M_CLEAN, M_ADDR, le, 0, 0, err, took);
      if (!err) fail("double error on a clean: no error reported");
      if (ue_logs == ue0) fail("double error on a clean: not logged");
      if (ue_laddr_seen !== le) fail("double error on a clean: wrong address captured");
      if (poison_beats == pz0) fail("double error on a clean: written without poison");
      else $display("[%0d] ok   double error on a clean is logged and written poisoned", cycle);
      if (mem_granule_poison(le) !== GRANULES'(1) << 1)
        fail($sformatf("double error on a clean: WUSER granules %b", mem_granule_poison(le)));

      // the clean line is dropped unread, and the fill brings the poison back
      maint(M_INV, M_ADDR, le, 0, 0, err, took);
      if (line_state(le) != 3'd0) fail("double error: invalidate left the line present");
      reads0 = axi_reads;
      do_req(0, REQ_V, le, wbit(0) | wbit(3) | wbit(4) | wbit(6) | wbit(9), '0, '0, r);
      if (axi_reads != reads0 + 1) fail("double error: invalidated line not filled from memory");
      if (!r.is_dat || r.poison !== GRANULES'(1) << 1)
        fail($sformatf("double error: refilled line poison %b, expected granule 1", r.poison));
      else $display("[%0d] ok   victim poison returns on RUSER for its granule only", cycle);

      // a write of every byte of the granule clears it, in the array and in memory
      begin
        line_t d = '0;
        d[2*32+:32] = 32'h5EC0_0E02;
        d[3*32+:32] = 32'h5EC0_0E03;
        do_req(1, REQ_WT, le, wbit(2) | wbit(3), d, word_bytes(wbit(2) | wbit(3)), r);
        if (r.rsp_op !== RSP_RSPWT) fail("double error: granule rewrite not acknowledged");
      end
      do_req(0, REQ_V, le, wbit(3), '0, '0, r);
      v = word_of(r.data, 3);
      if (r.poison[1] !== 1'b0 || v !== 32'h5EC0_0E03)
        fail($sformatf("double error: rewritten word %08h, poison %b", v, r.poison[1]));
      maint(M_CLEAN, M_ADDR, le, 0, 0, err, took);
      if (err || mem_granule_poison(le) !== '0)
        fail($sformatf("double error: rewritten line has WUSER %b", mem_granule_poison(le)));
      else $display("[%0d] ok   rewritten granule written back without poison", cycle);
    end

    // 39: walk of every set and way, then set-and-way invalidate
    begin
      bit err;
      int took;
      logic [LADDR_W-1:0] lines[6] = '{'h501, 'h512, 'h523, 'h534, 'h545, 'h556};
      foreach (lines[i]) write_word(i % NUM_CLIENTS, lines[i], i, 32'hA110_0000 + i, 4'hF);
      maint(M_CLEAN, M_ALL, '0, 0, 0, err, took);
      foreach (lines[i]) begin
        if (writes_of(lines[i]) != 1)
          fail($sformatf("all clean: line %0h written %0d times", lines[i], writes_of(lines[i])));
        if (line_dirty(lines[i])) fail($sformatf("all clean: line %0h still dirty", lines[i]));
      end
      maint(M_CLEAN, M_ALL, '0, 0, 0, err, took);
      $display("[%0d] ok   all clean of %0d clean ways took %0d cycles", cycle,
               NUM_SETS * NUM_WAYS, took);
      if (took > 8 * NUM_SETS * NUM_WAYS) fail("all clean slower than one way per 8 cycles");
      for (int w = 0; w < NUM_WAYS; w++) maint(M_INV, M_SETWAY, '0, 'h1, w, err, took);
      if (line_state('h501) != 3'd0) fail("set-and-way invalidate left line 501 present");
      maint(M_INV, M_ALL, '0, 0, 0, err, took);
      foreach (lines[i]) if (line_state(lines[i]) != 3'd0) fail("all invalidate left a line");
      if (err) fail("all invalidate reported an error");
      expect_word(0, 'h534, 3, 32'hA110_0003, "all invalidate: data in memory");
    end

    // 40: set-and-way invalidate clears a way with a tag parity error
    begin
      logic [LADDR_W-1:0] lq = 'h70D;
      bit err;
      int took;
      expect_word(0, lq, 0, mem_line(lq) [31:0], "parity recovery: fill");
      dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[lq[SET_W-1:0]][TE_W+1] ^= 1'b1;
      maint(M_CLEAN, M_SETWAY, '0, int'(lq[SET_W-1:0]), 1, err, took);
      if (!err) fail("clean of a way with a parity error: no error");
      do_req(0, REQ_V, lq, wbit(0), '0, '0, r);
      if (r.rsp_op !== RSP_ERR || r.err !== ERR_TAG_PAR) fail("parity error gone after a clean");
      maint(M_INV, M_SETWAY, '0, int'(lq[SET_W-1:0]), 1, err, took);
      if (!err) fail("invalidate of a way with a parity error: no error");
      expect_word(0, lq, 0, mem_line(lq) [31:0], "ReqV after set-and-way invalidate of a bad way");
    end

    // 41: a walk under traffic
    begin
      bit err;
      int took;
      int txns [8];
      fork
        maint(M_CLEAN, M_ALL, '0, 0, 0, err, took);
        for (int k = 0; k < 8; k++) begin
          write_word(k % NUM_CLIENTS, LADDR_W'('h600 + k * 17), k, 32'h7AF0_0000 + k, 4'hF);
        end
      join
      for (int k = 0; k < 8; k++)
      expect_word((k + 1) % NUM_CLIENTS, LADDR_W'('h600 + k * 17), k, 32'h7AF0_0000 + k,
                  "write during a walk");
    end

    // 42: a miss parks on the park hold of an older request to another word
    // of its line. No victim buffer is free while the older miss passes T3,
    // and one is free again when the younger one does.
    begin
      logic [LADDR_W-1:0] lm = 'h505;
      logic [31:0] v;
      int t_a;
      int t_b;
      int parks0;
      result_t ra;
      result_t rb;
      for (int k = 1; k <= NUM_WAYS; k++) read_word(0, LADDR_W'(lm + k * NUM_SETS), 0, v);
      repeat (20) @(posedge clk);
      parks0 = vb_parks;
      force dut.ms_vb_free = 1'b0;
      send_req(1, REQ_V, lm, wbit(0), '0, '0, 3'd0, 1'b0, t_a);
      send_req(2, REQ_V, lm, wbit(5), '0, '0, 3'd0, 1'b0, t_b);
      for (int t = 0; t < 100 && vb_parks == parks0; t++) @(posedge clk);
      release dut.ms_vb_free;
      wait_result(1, t_a, ra);
      wait_result(2, t_b, rb);
      if (word_of(
              ra.data, 0
          ) !== mem_line(
              lm
          ) [31:0] || word_of(
              rb.data, 5
          ) !== mem_line(
              lm
          ) [5*32+:32])
        fail($sformatf("line park: RspV %08h %08h", word_of(ra.data, 0), word_of(rb.data, 5)));
      else if (vb_parks != parks0 + 1)
        fail($sformatf("line park: %0d victim buffer parks", vb_parks - parks0));
      else if (first_dat_cycle[key(2, t_b)] <= first_dat_cycle[key(1, t_a)])
        fail("line park: younger miss completed before the older parked one");
      else $display("[%0d] ok   miss parks on an older park hold of its line", cycle);
    end

    // 43: an evicted S line is back-invalidated and a written V line is not
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] ls = 'h506;
      logic [LADDR_W-1:0] lv = 'h516;
      logic [31:0] v;
      do_req(3, REQ_S, ls, '1, '0, '0, r);
      if (!r.is_dat || r.dat_op != DAT_RSPS) fail("S eviction: no RspS");
      read_word(0, lv, 0, v);
      write_word(1, lv, 2, 32'h5160_0002, 4'hF);
      inv_lines.delete(ls);
      inv_lines.delete(lv);
      for (int k = 2; k < 2 + 2 * NUM_WAYS; k++) read_word(0, LADDR_W'(ls + k * NUM_SETS), 0, v);
      if (!inv_lines.exists(ls) || inv_lines[ls] != 1)
        fail($sformatf(
             "S eviction: %0d Inv for the S line", inv_lines.exists(ls) ? inv_lines[ls] : 0));
      else if (inv_lines.exists(lv)) fail("V eviction: Inv sent for a line without sharers");
      else $display("[%0d] ok   evicted S line back-invalidated, V line not", cycle);
      expect_word(2, lv, 2, 32'h5160_0002, "written line after eviction");
    end

    // 44: a forward and an Inv offered together leave in turn
    if (SHARERS != 0) begin
      logic [LADDR_W-1:0] lo = 'h7A1;
      logic [LADDR_W-1:0] ls1 = 'h7A2;
      logic [LADDR_W-1:0] ls2 = 'h7A3;
      line_t d = '0;
      int t_inv;
      int t_fwd;
      int meet0;
      take_owner(3, lo, 0, 32'h7A10_0000);
      meet0 = fwd_meet;
      // A lone Inv goes first each round, so the forward has the turn when
      // both arrive. The offset sweep makes them arrive in one cycle.
      for (int off = -8; off <= 8; off++) begin
        do_req(1, REQ_S, ls1, '1, '0, '0, r);
        do_req(1, REQ_S, ls2, '1, '0, '0, r);
        write_word(0, ls1, 0, 32'h7A20_0000 + off, 4'hF);
        repeat (4) @(posedge clk);
        fork
          begin
            repeat ((off < 0) ? -off : 0) @(posedge clk);
            send_req(0, REQ_O, ls2, wbit(1), '0, '0, 3'd0, 1'b0, t_inv);
          end
          begin
            repeat ((off > 0) ? off : 0) @(posedge clk);
            send_req(2, REQ_V, lo, wbit(0), '0, '0, 3'd0, 1'b0, t_fwd);
          end
        join
        wait_result(0, t_inv, r);
        if (r.rsp_op !== RSP_RSPO)
          fail($sformatf("FWD turn round %0d: ReqO op %0d", off, r.rsp_op));
        wait_result(2, t_fwd, r);
        if (!r.is_dat || word_of(r.data, 0) !== 32'h7A10_0000)
          fail($sformatf("FWD turn round %0d: forwarded ReqV returned %08h", off, word_of(r.data, 0)
               ));
        d[32+:32] = 32'h7A30_0000 + off;
        do_req(0, REQ_WB, ls2, wbit(1), d, word_bytes(wbit(1)), r);
        if (r.rsp_op !== RSP_RSPWB)
          fail($sformatf("FWD turn round %0d: ReqWB op %0d", off, r.rsp_op));
      end
      expect_word(2, ls2, 1, 32'h7A30_0008, "FWD turn: written back word");
      if (fwd_meet == meet0) fail("FWD turn: a forward and an Inv never met at the FWD output");
      else
        $display(
            "[%0d] ok   forward and Inv met %0d times at the FWD output", cycle, fwd_meet - meet0
        );
    end

    // 45: set-and-way invalidate of a bad way with owned words logs them,
    // and a later ReqWB of those words by a named owner is logged
    begin
      logic [LADDR_W-1:0] ll = 'h7C5;
      logic [SET_W-1:0] set = ll[SET_W-1:0];
      logic [WORDS-1:0] exp_words = wbit(2) | wbit(5) | wbit(7);
      logic [NUM_CLIENTS-1:0] exp_owners = NUM_CLIENTS'('b0110);
      line_t d = '0;
      bit err;
      int took;
      int way;
      int l0;
      int w0;
      int p0;
      write_word(0, ll, 0, 32'h7C50_0000, 4'hF);
      take_owner(1, ll, 2, 32'h7C51_0002);
      take_owner(1, ll, 5, 32'h7C51_0005);
      take_owner(2, ll, 7, 32'h7C52_0007);
      way = way_of(ll);
      if (way < 0) fail("lost log: line not present");

      // a flipped tag bit leaves the owned mask and dirty bit as they were
      l0 = lost_logs;
      dut.u_tp.u_tags.g_tag[0].u_tag_ram.mem[set][way*TE_W] ^= 1'b1;
      maint(M_INV, M_SETWAY, '0, int'(set), way, err, took);
      if (!err) fail("lost log: invalidate of a bad way reported no error");
      if (lost_logs != l0 + 1) fail($sformatf("lost log: %0d log pulses", lost_logs - l0));
      else if (lost_set_seen !== set || lost_way_seen !== WAY_W'(way) || lost_dirty_seen !== 1'b1 ||
               lost_words_seen !== exp_words || lost_owners_seen !== exp_owners)
        fail($sformatf(
             "lost log: set %0h way %0d dirty %0d words %h owners %h",
             lost_set_seen,
             lost_way_seen,
             lost_dirty_seen,
             lost_words_seen,
             lost_owners_seen
             ));
      else $display("[%0d] ok   dropped way logged with its owners", cycle);

      rg_lost_valid  <= 1'b1;
      rg_lost_set    <= lost_set_seen;
      rg_lost_words  <= lost_words_seen;
      rg_lost_owners <= lost_owners_seen;
      @(posedge clk);

      // a named owner writes back a lost word: RspWB, nothing written, logged
      w0 = wbl_logs;
      p0 = proto_logs;
      d[2*32+:32] = 32'hDEAD_7C52;
      do_req(1, REQ_WB, ll, wbit(2), d, word_bytes(wbit(2)), r);
      repeat (4) @(posedge clk);
      if (r.rsp_op !== RSP_RSPWB) fail($sformatf("lost ReqWB: op %0d", r.rsp_op));
      if (wbl_logs != w0 + 1 || wbl_client_seen !== CLIENT_W'(1) || wbl_trk_seen !== wb_trk_seen)
        fail($sformatf("lost ReqWB: %0d logs, client %0d", wbl_logs - w0, wbl_client_seen));
      else if (proto_logs != p0) fail("lost ReqWB: logged as an unexpected answer");
      else $display("[%0d] ok   ReqWB of a lost word logged", cycle);
      expect_word(0, ll, 2, mem_line(ll) [2*32+:32], "lost ReqWB: memory data kept");

      // no match for a client that is not named, for another word, or once
      // the log is rearmed
      d[5*32+:32] = 32'hDEAD_7C55;
      do_req(3, REQ_WB, ll, wbit(5), d, word_bytes(wbit(5)), r);
      d[3*32+:32] = 32'hDEAD_7C53;
      do_req(1, REQ_WB, ll, wbit(3), d, word_bytes(wbit(3)), r);
      rg_lost_valid <= 1'b0;
      @(posedge clk);
      d[7*32+:32] = 32'hDEAD_7C57;
      do_req(2, REQ_WB, ll, wbit(7), d, word_bytes(wbit(7)), r);
      repeat (4) @(posedge clk);
      if (wbl_logs != w0 + 1) fail($sformatf("lost ReqWB: %0d unmatched logs", wbl_logs - w0 - 1));
      else $display("[%0d] ok   ReqWB not matching the log is not logged", cycle);
      owned_data[1][ll].delete(2);
      owned_data[1][ll].delete(5);
      owned_data[2][ll].delete(7);
    end

    // 46: a FwdData that leaves out a named word, and a FwdAck to a
    // forwarded ReqV or an RvkO, count as the expected answer. The granule of
    // such a word is poisoned in the response and in the array, unless the
    // write that revoked it covers the word. None is logged.
    begin
      logic [LADDR_W-1:0] lx = 'h7D6;
      logic [LADDR_W-1:0] ly = 'h7E7;
      logic [LADDR_W-1:0] lz = 'h7F8;
      logic [LADDR_W-1:0] lw = 'h7A9;
      line_t wd;
      logic [LINE_BYTES-1:0] wbe;
      bit err;
      int took;
      int p0;
      int e0;
      p0 = proto_logs;
      e0 = errors;

      // forwarded ReqV: the owner keeps both words
      take_owner(1, lx, 4, 32'h7D61_0004);
      take_owner(1, lx, 5, 32'h7D61_0005);
      fwd_drop_word = 5;
      do_req(0, REQ_V, lx, wbit(4) | wbit(5), '0, '0, r);
      fwd_drop_word = -1;
      if (!r.is_dat || r.dat_op != DAT_RSPV || !r.got[4] || !r.got[5])
        fail("short FwdData to ReqV: no RspV with both words");
      else if (word_of(r.data, 4) !== 32'h7D61_0004) fail("short FwdData to ReqV: wrong data");
      else if (r.poison[2] !== 1'b1) fail("short FwdData to ReqV: granule left out not poisoned");
      f0 = fwd_count[FWD_REQV];
      expect_word(2, lx, 5, 32'h7D61_0005, "owner kept the word left out of a FwdData");
      if (fwd_count[FWD_REQV] != f0 + 1) fail("short FwdData to ReqV: word no longer owned");
      fwd_ack = 1'b1;
      do_req(0, REQ_V, lx, wbit(4), '0, '0, r);
      fwd_ack = 1'b0;
      if (!r.is_dat || r.dat_op != DAT_RSPV || !r.got[4]) fail("FwdAck to ReqV: no RspV");
      else if (r.poison[2] !== 1'b1) fail("FwdAck to ReqV: word not poisoned");
      f0 = fwd_count[FWD_REQV];
      expect_word(2, lx, 4, 32'h7D61_0004, "owner kept the word answered with FwdAck");
      if (fwd_count[FWD_REQV] != f0 + 1) fail("FwdAck to ReqV: word no longer owned");

      // forwarded ReqO+data: both words move to the requester
      take_owner(1, ly, 2, 32'h7E71_0002);
      take_owner(1, ly, 3, 32'h7E71_0003);
      fwd_drop_word = 3;
      do_req(2, REQ_ODATA, ly, wbit(2) | wbit(3), '0, '0, r);
      fwd_drop_word = -1;
      if (!r.is_dat || r.dat_op != DAT_RSPODATA || !r.got[2] || !r.got[3])
        fail("short FwdData to ReqO+data: no RspO+data with both words");
      else if (word_of(r.data, 2) !== 32'h7E71_0002) fail("short FwdData to ReqO+data: wrong data");
      else if (r.poison[1] !== 1'b1)
        fail("short FwdData to ReqO+data: granule left out not poisoned");
      owned_data[2][ly][2] = 32'h7E72_0002;
      owned_data[2][ly][3] = 32'h7E72_0003;
      f0 = fwd_count[FWD_REQV];
      expect_word(0, ly, 3, 32'h7E72_0003, "requester owns the word left out of a FwdData");
      if (fwd_count[FWD_REQV] != f0 + 1) fail("short FwdData to ReqO+data: word not owned");

      // clean: a word left out or answered with FwdAck is poisoned
      take_owner(1, lz, 5, 32'h7F81_0005);
      take_owner(1, lz, 6, 32'h7F81_0006);
      take_owner(2, lz, 9, 32'h7F82_0009);
      fwd_drop_word = 6;
      maint(M_CLEAN, M_ADDR, lz, 0, 0, err, took);
      fwd_drop_word = -1;
      take_owner(2, lz, 9, 32'h7F82_0009);
      fwd_ack = 1'b1;
      maint(M_CLEAN, M_ADDR, lz, 0, 0, err, took);
      fwd_ack = 1'b0;
      do_req(0, REQ_V, lz, wbit(5) | wbit(6) | wbit(9), '0, '0, r);
      if (word_of(r.data, 5) !== 32'h7F81_0005 || r.poison[2] !== 1'b0)
        fail("short FwdData to a clean: carried word lost");
      if (r.poison[3] !== 1'b1) fail("short FwdData to a clean: word left out not poisoned");
      if (r.poison[4] !== 1'b1) fail("FwdAck to a clean: word not poisoned");

      // the cleaned line's poison comes back from memory
      maint(M_INV, M_ADDR, lz, 0, 0, err, took);
      if (line_state(lz) != 3'd0) fail("clean poison: invalidate left the line present");
      reads0 = axi_reads;
      do_req(0, REQ_V, lz, wbit(5) | wbit(6) | wbit(9), '0, '0, r);
      if (axi_reads != reads0 + 1) fail("clean poison: invalidated line not filled from memory");
      v = word_of(r.data, 5);
      if (!r.is_dat || r.poison !== GRANULES'('b0001_1000) || v !== 32'h7F81_0005)
        fail($sformatf("clean poison: refill poison %b, word 5 %08h", r.poison, v));

      // RvkO before a write: the commit stores a word left out poisoned,
      // unless the write covers every byte of it
      take_owner(1, lw, 8, 32'h7A91_0008);
      take_owner(1, lw, 9, 32'h7A91_0009);
      take_owner(1, lw, 12, 32'h7A91_000C);
      wd = '0;
      wbe = '0;
      wd[8*32+:32] = 32'h7A90_0008;
      wbe[8*4+:4] = 4'hF;
      wd[9*32+:32] = 32'h7A90_0009;
      wbe[9*4+:4] = 4'h3;
      fwd_drop_word = 9;
      do_req(0, REQ_WT, lw, wbit(8) | wbit(9), wd, wbe, r);
      fwd_drop_word = -1;
      if (r.rsp_op !== RSP_RSPWT) fail("short FwdData to a ReqWT: no RspWT");
      wd = '0;
      wbe = '0;
      wd[12*32+:32] = 32'h7A90_000C;
      wbe[12*4+:4] = 4'hF;
      fwd_ack = 1'b1;
      do_req(0, REQ_WT, lw, wbit(12), wd, wbe, r);
      fwd_ack = 1'b0;
      if (r.rsp_op !== RSP_RSPWT) fail("FwdAck to a ReqWT: no RspWT");
      do_req(0, REQ_V, lw, wbit(8) | wbit(9) | wbit(12), '0, '0, r);
      if (!r.is_dat || !r.got[8] || !r.got[9] || !r.got[12])
        fail("read after short answers to ReqWT: words missing");
      else if (r.poison[4] !== 1'b1)
        fail("short FwdData to a ReqWT: word written in part not poisoned");
      else if (r.poison[6] !== 1'b0 || word_of(r.data, 12) !== 32'h7A90_000C)
        fail("FwdAck to a ReqWT: word written in full not kept");

      if (proto_logs != p0) fail($sformatf("short FwdData: %0d protocol logs", proto_logs - p0));
      else if (errors == e0)
        $display("[%0d] ok   short FwdData and FwdAck to ReqV count as answers", cycle);
      owned_data[1][lx].delete(4);
      owned_data[1][lx].delete(5);
      owned_data[2][ly].delete(2);
      owned_data[2][ly].delete(3);
    end

    // 47: reads of two chunks from three clients while every home-to-client
    // channel stalls its credits, so whole responses queue in the DAT queue
    begin
      int tq[3][8];
      int starved0;
      int e0;
      e0 = errors;
      for (int k = 0; k < 4; k++) take_owner(3, LADDR_W'('h800 + k), 1, 32'h8000_0001 + k * 'h100);
      starved0 = dato_starved;
      set_stalls(10, 10, 20);
      for (int pass = 0; pass < 2; pass++) begin
        for (int k = 0; k < 8; k++) begin
          for (int c = 0; c < 3; c++) begin
            automatic int w = (c * 3 + k) % 8;
            send_req(c, REQ_V, LADDR_W'('h800 + k), wbit(w) | wbit(w + 8), '0, '0, 3'd0, 1'b0,
                     tq[c][k]);
          end
        end
        for (int k = 0; k < 8; k++) begin
          for (int c = 0; c < 3; c++) begin
            int w;
            logic [LADDR_W-1:0] la;
            line_t exp_data;
            logic [63:0] exp_pair;
            logic [63:0] got_pair;
            w = (c * 3 + k) % 8;
            la = LADDR_W'('h800 + k);
            exp_data = mem_line(la);
            if (owns(3, la, w)) exp_data[w*32+:32] = owned_data[3][la][w];
            exp_pair = {word_of(exp_data, w + 8), word_of(exp_data, w)};
            wait_result(c, tq[c][k], r);
            got_pair = {word_of(r.data, w + 8), word_of(r.data, w)};
            if (!r.is_dat || r.dat_op != DAT_RSPV || r.got !== (wbit(w) | wbit(w + 8)))
              fail($sformatf("stalled reads: client %0d line %0h, words %h", c, la, r.got));
            else if (got_pair !== exp_pair)
              fail($sformatf(
                   "stalled reads: client %0d line %0h, %h for %h", c, la, got_pair, exp_pair));
          end
        end
      end
      set_stalls(0, 0, 0);
      if (errors == e0)
        $display(
            "[%0d] ok   stalled reads, %0d cycles without a DAT credit",
            cycle,
            dato_starved - starved0
        );
    end

    // 48: an owner's poison on a granule that a ReqWT writes in every byte is
    // cleared, and a word that no answer carried reads as zeros under poison
    begin
      logic [LADDR_W-1:0] lp = 'h8A1;
      logic [LADDR_W-1:0] lq = 'h8B2;
      logic [LADDR_W-1:0] ls = 'h8C3;
      line_t wd;
      logic [LINE_BYTES-1:0] wbe;
      int e0;
      e0 = errors;

      // poisoned FwdData to a ReqWT: granule 2 written whole, granule 3 in part
      take_owner(1, lp, 4, 32'h8A11_0004);
      take_owner(1, lp, 5, 32'h8A11_0005);
      take_owner(1, lp, 6, 32'h8A11_0006);
      wd  = '0;
      wbe = '0;
      for (int w = 4; w < 7; w++) begin
        wd[w*32+:32] = 32'h8A10_0000 + w;
        wbe[w*4+:4]  = 4'hF;
      end
      fwd_poison = 4'b1100;
      do_req(0, REQ_WT, lp, wbit(4) | wbit(5) | wbit(6), wd, wbe, r);
      fwd_poison = 4'd0;
      if (r.rsp_op !== RSP_RSPWT) fail("poisoned FwdData to a ReqWT: no RspWT");
      do_req(0, REQ_V, lp, wbit(4) | wbit(5) | wbit(6) | wbit(7), '0, '0, r);
      if (!r.is_dat || r.got[7:4] !== 4'hF) fail("poisoned FwdData to a ReqWT: read lacks words");
      else if (r.poison[2] !== 1'b0)
        fail("poisoned FwdData to a ReqWT: whole granule still poisoned");
      else if (word_of(r.data, 4) !== 32'h8A10_0004 || word_of(r.data, 5) !== 32'h8A10_0005)
        fail("poisoned FwdData to a ReqWT: written words lost");
      else if (r.poison[3] !== 1'b1)
        fail("poisoned FwdData to a ReqWT: partial granule not poisoned");

      // NotOwner to a ReqWT that writes the granule in every byte
      take_owner(1, lp, 8, 32'h8A11_0008);
      take_owner(1, lp, 9, 32'h8A11_0009);
      owned_data[1][lp].delete(8);
      owned_data[1][lp].delete(9);
      wd = '0;
      wbe = '0;
      wd[8*32+:32] = 32'h8A10_0008;
      wd[9*32+:32] = 32'h8A10_0009;
      wbe[8*4+:8] = 8'hFF;
      do_req(0, REQ_WT, lp, wbit(8) | wbit(9), wd, wbe, r);
      if (r.rsp_op !== RSP_RSPWT) fail("NotOwner to a ReqWT: no RspWT");
      do_req(0, REQ_V, lp, wbit(8) | wbit(9), '0, '0, r);
      if (!r.is_dat || r.poison[4] !== 1'b0)
        fail("NotOwner to a ReqWT: whole granule still poisoned");
      else if (word_of(r.data, 8) !== 32'h8A10_0008 || word_of(r.data, 9) !== 32'h8A10_0009)
        fail("NotOwner to a ReqWT: written words lost");

      // Each forward below follows a miss to another line, which leaves that
      // line's data in the tracker's line buffer.
      take_owner(1, lq, 4, 32'h8B21_0004);
      take_owner(1, lq, 5, 32'h8B21_0005);
      expect_word(0, 'h8D4, 5, mem_line('h8D4) [5*32+:32], "miss ahead of a short FwdData");
      fwd_drop_word = 5;
      do_req(0, REQ_V, lq, wbit(4) | wbit(5), '0, '0, r);
      fwd_drop_word = -1;
      if (!r.is_dat || !r.got[4] || !r.got[5]) fail("short FwdData to ReqV: words missing");
      else if (word_of(r.data, 4) !== 32'h8B21_0004)
        fail("short FwdData to ReqV: carried word lost");
      else if (word_of(r.data, 5) !== 32'd0 || r.poison[2] !== 1'b1)
        fail($sformatf(
             "short FwdData to ReqV: word left out %08h, poison %b", word_of(r.data, 5), r.poison[2]
             ));

      expect_word(0, 'h8E5, 4, mem_line('h8E5) [4*32+:32], "miss ahead of a FwdAck");
      fwd_ack = 1'b1;
      do_req(0, REQ_V, lq, wbit(4), '0, '0, r);
      fwd_ack = 1'b0;
      if (!r.is_dat || !r.got[4]) fail("FwdAck to ReqV: word missing");
      else if (word_of(r.data, 4) !== 32'd0 || r.poison[2] !== 1'b1)
        fail($sformatf("FwdAck to ReqV: word %08h, poison %b", word_of(r.data, 4), r.poison[2]));

      take_owner(1, ls, 2, 32'h8C31_0002);
      take_owner(1, ls, 3, 32'h8C31_0003);
      expect_word(0, 'h8F6, 3, mem_line('h8F6) [3*32+:32], "miss ahead of a short FwdData");
      fwd_drop_word = 3;
      do_req(2, REQ_ODATA, ls, wbit(2) | wbit(3), '0, '0, r);
      fwd_drop_word = -1;
      if (!r.is_dat || r.dat_op != DAT_RSPODATA || !r.got[2] || !r.got[3])
        fail("short FwdData to ReqO+data: words missing");
      else if (word_of(r.data, 2) !== 32'h8C31_0002)
        fail("short FwdData to ReqO+data: carried word lost");
      else if (word_of(r.data, 3) !== 32'd0 || r.poison[1] !== 1'b1)
        fail($sformatf(
             "short FwdData to ReqO+data: word left out %08h, poison %b",
             word_of(
                 r.data, 3
             ),
             r.poison[1]
             ));

      // a ReqWT writes bytes 0 and 1 of the word left out, the rest is zero
      take_owner(1, ls, 10, 32'h8C31_000A);
      take_owner(1, ls, 11, 32'h8C31_000B);
      expect_word(0, 'h8A7, 3, mem_line('h8A7) [3*32+:32], "miss ahead of a short FwdData");
      wd = '0;
      wbe = '0;
      wd[10*32+:32] = 32'h8C30_000A;
      wd[11*32+:32] = 32'h8C30_BEEF;
      wbe[10*4+:4] = 4'hF;
      wbe[11*4+:4] = 4'h3;
      fwd_drop_word = 11;
      do_req(0, REQ_WT, ls, wbit(10) | wbit(11), wd, wbe, r);
      fwd_drop_word = -1;
      if (r.rsp_op !== RSP_RSPWT) fail("short FwdData to a ReqWT: no RspWT");
      do_req(0, REQ_V, ls, wbit(10) | wbit(11), '0, '0, r);
      if (!r.is_dat || !r.got[10] || !r.got[11]) fail("short FwdData to a ReqWT: read lacks words");
      else if (word_of(r.data, 10) !== 32'h8C30_000A)
        fail("short FwdData to a ReqWT: written word lost");
      else if (word_of(r.data, 11) !== 32'h0000_BEEF || r.poison[5] !== 1'b1)
        fail($sformatf(
             "short FwdData to a ReqWT: stored word %08h, poison %b",
             word_of(
                 r.data, 11
             ),
             r.poison[5]
             ));

      // poisoned FwdData to a ReqO+data: owner IDs cover granule 6 whole and
      // granule 7 in part
      take_owner(1, 'h8B8, 12, 32'h8B81_000C);
      take_owner(1, 'h8B8, 13, 32'h8B81_000D);
      take_owner(1, 'h8B8, 14, 32'h8B81_000E);
      fwd_poison = 4'b1100;
      do_req(2, REQ_ODATA, 'h8B8, wbit(12) | wbit(13) | wbit(14), '0, '0, r);
      fwd_poison = 4'd0;
      if (!r.is_dat || r.dat_op != DAT_RSPODATA || r.poison[7:6] !== 2'b11)
        fail($sformatf("poisoned FwdData to ReqO+data: response poison %b", r.poison));
      owned_data[2]['h8B8][13] = 32'h8B82_000D;
      owned_data[2]['h8B8][14] = 32'h8B82_000E;
      wd = '0;
      wd[12*32+:32] = 32'h8B82_000C;
      do_req(2, REQ_WB, 'h8B8, wbit(12), wd, word_bytes(wbit(12)), r);
      if (r.rsp_op !== RSP_RSPWB) fail("ReqWB after a poisoned ReqO+data: no RspWB");
      do_req(0, REQ_V, 'h8B8, wbit(12) | wbit(15), '0, '0, r);
      if (!r.is_dat || !r.got[12] || !r.got[15])
        fail("read after a poisoned ReqO+data: words missing");
      else if (r.poison[6] !== 1'b0 || word_of(r.data, 12) !== 32'h8B82_000C)
        fail($sformatf(
             "poisoned ReqO+data: granule named whole reads %08h, poison %b",
             word_of(
                 r.data, 12
             ),
             r.poison[6]
             ));
      else if (r.poison[7] !== 1'b1) fail("poisoned ReqO+data: granule named in part not poisoned");

      if (errors == e0)
        $display("[%0d] ok   owner poison cleared by a whole write, lost words zero", cycle);
      owned_data[1][lq].delete(4);
      owned_data[1][lq].delete(5);
    end

    // every commit report counts once as a hit or a miss
    repeat (20) @(posedge clk);
    if (hit_events + miss_events != commits)
      fail(
          $sformatf(
          "%0d hits and %0d misses counted for %0d commit reports", hit_events, miss_events, commits
          ));
    errors += int'(shn_tb_pkg::errors);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS: tb_slice");
    end else begin
      $display("FAIL: tb_slice, %0d errors", errors);
    end
    $finish;
  end

`else
  // ---------------------------------------------------------------------------
  // Uniform hit mix throughput
  // ---------------------------------------------------------------------------
  // Each client works on its own lines: LINES_PER lines for writes and
  // ownership, and one line for ReqS that is never owned. No two outstanding
  // requests name the same word.
  //
  // The next type is the one furthest behind its share among those the client
  // can issue now. Only ReqWB returns ownership, so an equal mix leaves one
  // more owned word for every KINDS requests. LINES_PER is sized so the pool
  // of unowned words outlasts the run.

  localparam LINES_PER = 32;
  localparam MEASURE = 10000;
  localparam KINDS = SHARERS ? 7 : 6;
  localparam TRIES = 8;

  typedef struct {
    int client;
    logic [2:0] op;
    logic [LADDR_W-1:0] la;
    int word;
  } pend_t;

  typedef struct {
    logic [LADDR_W-1:0] la;
    int word;
  } word_ref_t;

  pend_t pend[int];
  bit busy_word[logic [LADDR_W-1:0]][int];
  bit own_word[logic [LADDR_W-1:0]][int];
  word_ref_t held[NUM_CLIENTS][$];
  int issued_op[8];
  int accepted = 0;
  bit measuring = 1'b0;

  int stall_credit = 0;
  int stall_empty = 0;
  int full_trk = 0;
  int accepted_op[8];
  always @(posedge clk) begin
    if (measuring && lnk_req_valid) accepted++;
    if (measuring && lnk_req_valid) accepted_op[lnk_req_flit[REQ_OP_LSB+:3]]++;
    if (measuring && !lnk_req_valid && req_q.size() == 0) stall_empty++;
    if (measuring && !lnk_req_valid && req_q.size() != 0) stall_credit++;
    if (measuring && !dut.u_trk.two_free) full_trk++;
  end

  function automatic logic [LADDR_W-1:0] own_line(input int c, input int k);
    return LADDR_W'('h1000 + (c * (LINES_PER + 1) + k) * 7);
  endfunction

  function automatic bit word_busy(input logic [LADDR_W-1:0] la, input int w);
    return busy_word.exists(la) && busy_word[la].exists(w);
  endfunction

  function automatic bit word_owned(input logic [LADDR_W-1:0] la, input int w);
    return own_word.exists(la) && own_word[la].exists(w);
  endfunction

  task automatic retire();
    int keys[$];
    foreach (pend[k]) if (results.exists(k) && results[k].done) keys.push_back(k);
    foreach (keys[i]) begin
      automatic pend_t   p = pend[keys[i]];
      automatic result_t r = results[keys[i]];
      if (r.rsp_op == RSP_ERR && !r.is_dat) fail($sformatf("op %0d refused, err %0d", p.op, r.err));
      case (p.op)
        REQ_O, REQ_ODATA: own_word[p.la][p.word] = 1'b1;
        REQ_WB: own_word[p.la].delete(p.word);
        default: ;
      endcase
      if (p.op != REQ_S) busy_word[p.la].delete(p.word);
      else busy_word[p.la].delete(-1);
      pend.delete(keys[i]);
      results.delete(keys[i]);
    end
  endtask

  task automatic send_one(input int c, input logic [2:0] op, input logic [LADDR_W-1:0] la,
                          input int w);
    int txn;
    line_t d = '0;
    issued_op[op]++;
    if (op == REQ_S) begin
      busy_word[la][-1] = 1'b1;
      send_req(c, REQ_S, la, '1, '0, '0, 3'd0, 1'b0, txn);
    end else begin
      busy_word[la][w] = 1'b1;
      d[w*32+:32] = $urandom;
      send_req(c, op, la, wbit(w), d, word_bytes(wbit(w)), AMO_ADD, AMO_SIZE_32, txn);
    end
    pend[key(c, txn)] = '{client: c, op: op, la: la, word: w};
  endtask

  // returns 1 when a request of type op was sent for client c
  task automatic try_op(input int c, input logic [2:0] op, output bit sent);
    logic [LADDR_W-1:0] la;
    int w;
    sent = 1'b0;

    // ReqS on the client's shared line, whole line idle
    if (op == REQ_S) begin
      la = own_line(c, LINES_PER);
      if (busy_word.exists(la) && busy_word[la].num() != 0) return;
      send_one(c, REQ_S, la, -1);
      sent = 1'b1;
      return;
    end

    // ReqWB on a word the client owns
    if (op == REQ_WB) begin
      for (int t = 0; t < TRIES && held[c].size() > 0; t++) begin
        automatic int i = $urandom_range(held[c].size() - 1);
        automatic word_ref_t h = held[c][i];
        if (word_owned(h.la, h.word) && !word_busy(h.la, h.word)) begin
          held[c][i] = held[c][held[c].size()-1];
          void'(held[c].pop_back());
          send_one(c, REQ_WB, h.la, h.word);
          sent = 1'b1;
          return;
        end
      end
      return;
    end

    // every other type on an unowned, idle word
    for (int t = 0; t < TRIES; t++) begin
      la = own_line(c, $urandom_range(LINES_PER - 1));
      w  = $urandom_range(WORDS - 1);
      if (word_busy(la, w) || word_owned(la, w)) continue;
      if (op == REQ_O || op == REQ_ODATA) held[c].push_back('{la: la, word: w});
      send_one(c, op, la, w);
      sent = 1'b1;
      return;
    end
  endtask

  task automatic issue_one();
    int c = $urandom_range(NUM_CLIENTS - 1);
    logic [2:0] order[$];
    bit sent;
    for (int op = 0; op < 7; op++) if (SHARERS || op != REQ_S) order.push_back(3'(op));
    order.shuffle();
    order.sort(op) with (issued_op[op]);
    foreach (order[i]) begin
      try_op(c, order[i], sent);
      if (sent) return;
    end
  endtask

  task automatic check_mix();
    string names[7] = '{"ReqV", "ReqS", "ReqWT", "ReqO", "ReqWT+data", "ReqO+data", "ReqWB"};
    string line = "";
    real share;
    for (int op = 0; op < 7; op++) begin
      if (!SHARERS && op == REQ_S) continue;
      share = real'(accepted_op[op]) / real'(accepted);
      line  = {line, $sformatf(" %s %0d (%0.1f%%)", names[op], accepted_op[op], 100.0 * share)};
      if (share < 0.9 / KINDS || share > 1.1 / KINDS)
        fail($sformatf("%s share %0.3f is more than 10%% off 1/%0d", names[op], share, KINDS));
    end
    $display("[%0d] info mix:%s", cycle, line);
  endtask

  initial begin
    result_t r;
    int start;
    for (int c = 0; c < NUM_CLIENTS; c++) next_txn[c] = 0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    lnk_rdy_i = 1'b1;
    wait (init_done);
    repeat (10) @(posedge clk);

    // make every line resident
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      for (int k = 0; k <= LINES_PER; k++) begin
        logic [31:0] v;
        read_word(c, own_line(c, k), 0, v);
      end
    end

    // warm up, then measure
    for (int t = 0; t < 1000 + MEASURE; t++) begin
      if (t == 1000) begin
        measuring = 1'b1;
        start = cycle;
      end
      retire();
      for (int a = 0; a < 8 && req_q.size() < 4; a++) issue_one();
      @(posedge clk);
    end
    measuring = 1'b0;
    $display("[%0d] info %0d requests accepted in %0d cycles: %0.3f per cycle", cycle, accepted,
             cycle - start, real'(accepted) / real'(cycle - start));
    $display(
        "[%0d] info cycles without REQ: %0d queue empty, %0d no credit; %0d cycles with trackers full",
        cycle, stall_empty, stall_credit, full_trk);
    check_mix();
    if (real'(accepted) / real'(cycle - start) < 0.85) fail("throughput below 0.85");
    repeat (2000) begin
      retire();
      @(posedge clk);
    end
    if (pend.num() != 0) fail($sformatf("%0d requests never completed", pend.num()));

    // ReqV misses to fresh lines at 120-cycle memory latency
    u_mem.rd_lat = 120;
    begin
      int next_line = 'h40000;
      int beats0;
      int max_out = 0;
      int window = 5000;
      for (int t = 0; t < 1000 + window; t++) begin
        if (t == 1000) begin
          beats0 = r_beats;
          start  = cycle;
        end
        retire();
        for (int a = 0; a < 4 && req_q.size() < 4; a++) begin
          automatic int c = $urandom_range(NUM_CLIENTS - 1);
          automatic int txn;
          automatic logic [LADDR_W-1:0] la = LADDR_W'(next_line);
          next_line++;
          busy_word[la][0] = 1'b1;
          send_req(c, REQ_V, la, wbit(0), '0, '0, 3'd0, 1'b0, txn);
          pend[key(c, txn)] = '{client: c, op: REQ_V, la: la, word: 0};
        end
        if (t >= 1000 && u_mem.rd_out > max_out) max_out = u_mem.rd_out;
        @(posedge clk);
      end
      $display("[%0d] info miss stream: %0.2f fill bytes per cycle, %0d reads outstanding at most",
               cycle, real'(r_beats - beats0) * 32.0 / real'(cycle - start), max_out);
      if (real'(r_beats - beats0) * 32.0 / real'(cycle - start) < 23.5)
        fail("miss bandwidth below 23.5 bytes per cycle");
      if (max_out < 47) fail("fewer than 47 misses in flight");
      repeat (3000) begin
        retire();
        @(posedge clk);
      end
      if (pend.num() != 0) fail($sformatf("%0d misses never completed", pend.num()));
    end

    errors += int'(shn_tb_pkg::errors);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) $display("PASS: tb_slice perf");
    else $display("FAIL: tb_slice perf, %0d errors", errors);
    $finish;
  end
`endif

  initial begin
    #400000;
    $display("FAIL: tb_slice, global timeout");
    $finish;
  end

endmodule
