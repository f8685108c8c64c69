// ============================================================================
// tb_netport.sv : netport credit flow under stalls and link drops
// ============================================================================

module tb_netport;

  `include "shn_msg.vh"

  parameter REQ_GEN_DEPTH = 8;
  parameter REQ_WB_DEPTH = 4;
  parameter RSP_IN_DEPTH = 8;
  parameter DAT_IN_DEPTH = 8;

  // peer receive buffers
  localparam PEER_FWD_DEPTH = 4;
  localparam PEER_RSP_DEPTH = 16;
  localparam PEER_DAT_DEPTH = 2;

  localparam RANDOM_CYCLES = 20000;

  // ---------------------------------------------------------------------------
  // Clock, reset and the device under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;
  logic init_done = 1'b0;
  logic peer_rdy = 1'b0;

  always #5 clk = ~clk;

  wire lnk_rdy_o;
  wire np_link_up;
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
  wire lnk_fwd_crd;
  wire lnk_rspo_valid;
  wire [RSP_W-1:0] lnk_rspo_flit;
  wire lnk_rspo_crd;
  wire lnk_dato_valid;
  wire [DAT_W-1:0] lnk_dato_flit;
  wire lnk_dato_crd;

  wire np_reqg_valid;
  wire [REQ_W-1:0] np_reqg_flit;
  wire np_reqg_pop;
  wire np_reqw_valid;
  wire [REQ_W-1:0] np_reqw_flit;
  wire np_reqw_pop;
  wire np_rspi_valid;
  wire [RSP_W-1:0] np_rspi_flit;
  wire np_rspi_pop;
  wire np_dati_valid;
  wire [DAT_W-1:0] np_dati_flit;
  wire np_dati_pop;

  logic np_fwdo_valid = 1'b0;
  wire np_fwdo_ready;
  logic [FWD_W-1:0] np_fwdo_flit = '0;
  logic np_rspo_valid = 1'b0;
  wire np_rspo_ready;
  logic [RSP_W-1:0] np_rspo_flit = '0;
  logic np_erro_valid = 1'b0;
  wire np_erro_ready;
  logic [RSP_W-1:0] np_erro_flit = '0;
  logic np_dato_valid = 1'b0;
  wire np_dato_ready;
  logic [DAT_W-1:0] np_dato_flit = '0;

  shn_llc_netport #(
      .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
      .REQ_WB_DEPTH (REQ_WB_DEPTH),
      .RSP_IN_DEPTH (RSP_IN_DEPTH),
      .DAT_IN_DEPTH (DAT_IN_DEPTH)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (peer_rdy),
      .np_link_up     (np_link_up),
      .lnk_req_valid  (lnk_req_valid),
      .lnk_req_flit   (lnk_req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (lnk_rspi_valid),
      .lnk_rspi_flit  (lnk_rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (lnk_dati_valid),
      .lnk_dati_flit  (lnk_dati_flit),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (lnk_fwd_crd),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (lnk_rspo_crd),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (lnk_dato_crd),
      .np_reqg_valid  (np_reqg_valid),
      .np_reqg_flit   (np_reqg_flit),
      .np_reqg_pop    (np_reqg_pop),
      .np_reqw_valid  (np_reqw_valid),
      .np_reqw_flit   (np_reqw_flit),
      .np_reqw_pop    (np_reqw_pop),
      .np_rspi_valid  (np_rspi_valid),
      .np_rspi_flit   (np_rspi_flit),
      .np_rspi_pop    (np_rspi_pop),
      .np_dati_valid  (np_dati_valid),
      .np_dati_flit   (np_dati_flit),
      .np_dati_pop    (np_dati_pop),
      .np_fwdo_valid  (np_fwdo_valid),
      .np_fwdo_ready  (np_fwdo_ready),
      .np_fwdo_flit   (np_fwdo_flit),
      .np_rspo_valid  (np_rspo_valid),
      .np_rspo_ready  (np_rspo_ready),
      .np_rspo_flit   (np_rspo_flit),
      .np_erro_valid  (np_erro_valid),
      .np_erro_ready  (np_erro_ready),
      .np_erro_flit   (np_erro_flit),
      .np_dato_valid  (np_dato_valid),
      .np_dato_ready  (np_dato_ready),
      .np_dato_flit   (np_dato_flit)
  );

  // ---------------------------------------------------------------------------
  // Test control and reporting
  // ---------------------------------------------------------------------------

  int errors = 0;
  bit peer_send_en = 1'b0;
  bit peer_drain_en = 1'b1;
  bit core_src_en = 1'b0;
  bit core_sink_en = 1'b0;
  bit drops_en = 1'b0;
  int send_pct = 60;
  int sink_pct = 60;
  int drain_pct = 50;
  int src_pct = 50;
  int seq = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, msg);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // unique tag in the top 16 bits over random contents
  function automatic logic [DAT_W-1:0] random_bits(int tag);
    logic [DAT_W-1:0] value = '0;
    for (int i = 0; i < DAT_W; i += 32) value = (value << 32) | DAT_W'($urandom);
    return value ^ (DAT_W'(tag) << (DAT_W - 16));
  endfunction

  function automatic logic [REQ_W-1:0] random_req(bit wb);
    logic [DAT_W-1:0] bits = random_bits(seq);
    logic [REQ_W-1:0] flit = bits[DAT_W-1-:REQ_W];
    logic [2:0] op;
    seq++;
    if (wb) op = REQ_WB;
    else begin
      op = 3'($urandom_range(6));
      if (op == REQ_WB) op = 3'd7;
    end
    flit[REQ_OP_LSB+:REQ_OP_W] = op;
    return flit;
  endfunction

  function automatic logic [DAT_W-1:0] next_bits();
    seq++;
    return random_bits(seq);
  endfunction

  function automatic logic [FWD_W-1:0] next_fwd();
    logic [DAT_W-1:0] bits = next_bits();
    return bits[DAT_W-1-:FWD_W];
  endfunction

  function automatic logic [RSP_W-1:0] next_rsp();
    logic [DAT_W-1:0] bits = next_bits();
    return bits[DAT_W-1-:RSP_W];
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboards
  // ---------------------------------------------------------------------------

  logic [REQ_W-1:0] exp_reqg[$];
  logic [REQ_W-1:0] exp_reqw[$];
  logic [RSP_W-1:0] exp_rspi[$];
  logic [DAT_W-1:0] exp_dati[$];
  logic [FWD_W-1:0] exp_fwd[$];
  logic [RSP_W-1:0] exp_rsp[$];
  logic [DAT_W-1:0] exp_dat[$];
  int received = 0;

  function automatic void flush_all();
    exp_reqg.delete();
    exp_reqw.delete();
    exp_rspi.delete();
    exp_dati.delete();
    exp_fwd.delete();
    exp_rsp.delete();
    exp_dat.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Peer sender: REQ (both pools), RSP and DAT toward the slice
  // ---------------------------------------------------------------------------

  int   crd_gen = 0;
  int   crd_wb = 0;
  int   crd_rspi = 0;
  int   crd_dati = 0;
  int   pulses_unlinked = 0;

  wire  peer_link = lnk_rdy_o && peer_rdy;

  // The slice registers the peer level, so a credit may still leave in the
  // first cycle the peer level is low. The peer discards it.
  logic peer_rdy_q = 1'b0;
  wire  late_credit_ok = lnk_rdy_o && peer_rdy_q;

  always @(posedge clk) begin
    peer_rdy_q <= peer_rdy;
    // what was on the wire in the cycle that ends here
    if (rst_n) begin
      if (lnk_req_valid) begin
        if (lnk_req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_WB) exp_reqw.push_back(lnk_req_flit);
        else exp_reqg.push_back(lnk_req_flit);
      end
      if (lnk_rspi_valid) exp_rspi.push_back(lnk_rspi_flit);
      if (lnk_dati_valid) exp_dati.push_back(lnk_dati_flit);
    end

    if (!peer_link) begin
      if ((lnk_req_crd_gen || lnk_req_crd_wb || lnk_rspi_crd || lnk_dati_crd) && !late_credit_ok)
        pulses_unlinked++;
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
    if (crd_gen > REQ_GEN_DEPTH) fail($sformatf("peer holds %0d general credits", crd_gen));
    if (crd_wb > REQ_WB_DEPTH) fail($sformatf("peer holds %0d writeback credits", crd_wb));
    if (crd_rspi > RSP_IN_DEPTH) fail($sformatf("peer holds %0d RSP credits", crd_rspi));
    if (crd_dati > DAT_IN_DEPTH) fail($sformatf("peer holds %0d DAT credits", crd_dati));

    lnk_req_valid  <= 1'b0;
    lnk_rspi_valid <= 1'b0;
    lnk_dati_valid <= 1'b0;
    if (peer_link && peer_send_en) begin
      if (chance(send_pct)) begin
        static bit want_wb;
        want_wb = chance(35);
        if (want_wb && crd_wb > 0) begin
          crd_wb--;
          lnk_req_valid <= 1'b1;
          lnk_req_flit  <= random_req(1'b1);
        end else if (!want_wb && crd_gen > 0) begin
          crd_gen--;
          lnk_req_valid <= 1'b1;
          lnk_req_flit  <= random_req(1'b0);
        end
      end
      if (crd_rspi > 0 && chance(send_pct)) begin
        crd_rspi--;
        lnk_rspi_valid <= 1'b1;
        lnk_rspi_flit  <= next_rsp();
      end
      if (crd_dati > 0 && chance(send_pct)) begin
        crd_dati--;
        lnk_dati_valid <= 1'b1;
        lnk_dati_flit  <= next_bits();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Peer receiver: FWD, RSP and DAT from the slice
  // ---------------------------------------------------------------------------
  // Each class has a buffer and an owed-credit count. Credits start in the
  // second cycle of link up and are gated by the levels of the current cycle.

  int   occ_fwd = 0;
  int   occ_rsp = 0;
  int   occ_dat = 0;
  int   owed_fwd = 0;
  int   owed_rsp = 0;
  int   owed_dat = 0;
  bit   peer_was_up = 1'b0;
  logic fwd_pulse = 1'b0;
  logic rsp_pulse = 1'b0;
  logic dat_pulse = 1'b0;

  assign lnk_fwd_crd  = fwd_pulse && peer_link;
  assign lnk_rspo_crd = rsp_pulse && peer_link;
  assign lnk_dato_crd = dat_pulse && peer_link;

  always @(posedge clk) begin
    int freed_fwd;
    int freed_rsp;
    int freed_dat;
    if (lnk_fwd_valid) begin
      if (occ_fwd >= PEER_FWD_DEPTH) fail("FWD buffer of the peer overflows");
      occ_fwd++;
      if (exp_fwd.size() == 0) fail("FWD flit not expected");
      else if (exp_fwd.pop_front() != lnk_fwd_flit) fail("FWD flit differs");
      received++;
    end
    if (lnk_rspo_valid) begin
      if (occ_rsp >= PEER_RSP_DEPTH) fail("RSP buffer of the peer overflows");
      occ_rsp++;
      if (exp_rsp.size() == 0) fail("RSP flit not expected");
      else if (exp_rsp.pop_front() != lnk_rspo_flit) fail("RSP flit differs");
      received++;
    end
    if (lnk_dato_valid) begin
      if (occ_dat >= PEER_DAT_DEPTH) fail("DAT buffer of the peer overflows");
      occ_dat++;
      if (exp_dat.size() == 0) fail("DAT flit not expected");
      else if (exp_dat.pop_front() != lnk_dato_flit) fail("DAT flit differs");
      received++;
    end

    freed_fwd = (occ_fwd > 0 && peer_drain_en && chance(drain_pct)) ? 1 : 0;
    freed_rsp = (occ_rsp > 0 && peer_drain_en && chance(drain_pct)) ? 1 : 0;
    freed_dat = (occ_dat > 0 && peer_drain_en && chance(drain_pct)) ? 1 : 0;
    occ_fwd -= freed_fwd;
    occ_rsp -= freed_rsp;
    occ_dat -= freed_dat;

    fwd_pulse <= 1'b0;
    rsp_pulse <= 1'b0;
    dat_pulse <= 1'b0;
    if (!peer_link) begin
      peer_was_up = 1'b0;
      owed_fwd = 0;
      owed_rsp = 0;
      owed_dat = 0;
    end else if (!peer_was_up) begin
      peer_was_up = 1'b1;
      owed_fwd = PEER_FWD_DEPTH - occ_fwd;
      owed_rsp = PEER_RSP_DEPTH - occ_rsp;
      owed_dat = PEER_DAT_DEPTH - occ_dat;
    end else begin
      owed_fwd += freed_fwd;
      owed_rsp += freed_rsp;
      owed_dat += freed_dat;
      if (owed_fwd > 0) begin
        owed_fwd--;
        fwd_pulse <= 1'b1;
      end
      if (owed_rsp > 0) begin
        owed_rsp--;
        rsp_pulse <= 1'b1;
      end
      if (owed_dat > 0) begin
        owed_dat--;
        dat_pulse <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Core side: queue consumers
  // ---------------------------------------------------------------------------

  logic sink_reqg = 1'b0;
  logic sink_reqw = 1'b0;
  logic sink_rspi = 1'b0;
  logic sink_dati = 1'b0;

  assign np_reqg_pop = np_reqg_valid && sink_reqg;
  assign np_reqw_pop = np_reqw_valid && sink_reqw;
  assign np_rspi_pop = np_rspi_valid && sink_rspi;
  assign np_dati_pop = np_dati_valid && sink_dati;

  always @(posedge clk) begin
    if (rst_n) begin
      if (np_reqg_pop) begin
        if (exp_reqg.size() == 0) fail("general REQ popped but none sent");
        else if (exp_reqg.pop_front() != np_reqg_flit) fail("general REQ flit differs");
        received++;
      end
      if (np_reqw_pop) begin
        if (exp_reqw.size() == 0) fail("ReqWB popped but none sent");
        else if (exp_reqw.pop_front() != np_reqw_flit) fail("ReqWB flit differs");
        received++;
      end
      if (np_rspi_pop) begin
        if (exp_rspi.size() == 0) fail("RSP popped but none sent");
        else if (exp_rspi.pop_front() != np_rspi_flit) fail("RSP flit differs");
        received++;
      end
      if (np_dati_pop) begin
        if (exp_dati.size() == 0) fail("DAT popped but none sent");
        else if (exp_dati.pop_front() != np_dati_flit) fail("DAT flit differs");
        received++;
      end
    end
    sink_reqg <= rst_n && core_sink_en && chance(sink_pct);
    sink_reqw <= rst_n && core_sink_en && chance(sink_pct);
    sink_rspi <= rst_n && core_sink_en && chance(sink_pct);
    sink_dati <= rst_n && core_sink_en && chance(sink_pct);
  end

  // ---------------------------------------------------------------------------
  // Core side: flit sources
  // ---------------------------------------------------------------------------
  // A source holds its flit until it is taken. The sources run from the first
  // cycle after reset, so nothing may be taken before the link is up.

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      np_fwdo_valid <= 1'b0;
      np_rspo_valid <= 1'b0;
      np_erro_valid <= 1'b0;
      np_dato_valid <= 1'b0;
    end else begin
      if (np_fwdo_valid && np_fwdo_ready) exp_fwd.push_back(np_fwdo_flit);
      if (np_rspo_valid && np_rspo_ready) exp_rsp.push_back(np_rspo_flit);
      if (np_erro_valid && np_erro_ready) exp_rsp.push_back(np_erro_flit);
      if (np_dato_valid && np_dato_ready) exp_dat.push_back(np_dato_flit);
      if (!lnk_rdy_o && (np_fwdo_ready || np_rspo_ready || np_erro_ready || np_dato_ready))
        fail("output taken before the slice raised link ready");

      if (!np_fwdo_valid || np_fwdo_ready) begin
        np_fwdo_valid <= core_src_en && chance(src_pct);
        np_fwdo_flit  <= next_fwd();
      end
      if (!np_rspo_valid || np_rspo_ready) begin
        np_rspo_valid <= core_src_en && chance(src_pct);
        np_rspo_flit  <= next_rsp();
      end
      if (!np_erro_valid || np_erro_ready) begin
        np_erro_valid <= core_src_en && chance(src_pct / 2);
        np_erro_flit  <= next_rsp();
      end
      if (!np_dato_valid || np_dato_ready) begin
        np_dato_valid <= core_src_en && chance(src_pct);
        np_dato_flit  <= next_bits();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Link drops by the peer
  // ---------------------------------------------------------------------------

  int drop_left = 0;
  int drops = 0;

  bit peer_level = 1'b0;

  always @(posedge clk) begin
    if (!drops_en) begin
      drop_left = 0;
      peer_rdy <= peer_level;
    end else begin
      if (drop_left > 0) begin
        drop_left--;
        if (drop_left == 0) peer_rdy <= 1'b1;
      end else if (peer_rdy && chance(1)) begin
        drop_left = $urandom_range(1, 25);
        peer_rdy <= 1'b0;
        drops++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic bring_up(int walk);
    init_done <= 1'b0;
    cycles(3);
    rst_n <= 1'b1;
    for (int i = 0; i < walk; i++) begin
      @(posedge clk);
      if (lnk_rdy_o) fail("link ready during the tag walk");
      if (lnk_req_crd_gen || lnk_req_crd_wb || lnk_rspi_crd || lnk_dati_crd)
        fail("credit during the tag walk");
    end
    init_done <= 1'b1;
  endtask

  task automatic expect_credits(int gen, int wb, int rsp, int dat, string when);
    if (crd_gen != gen || crd_wb != wb || crd_rspi != rsp || crd_dati != dat)
      fail($sformatf(
           "%s: peer credits %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d",
           when,
           crd_gen,
           crd_wb,
           crd_rspi,
           crd_dati,
           gen,
           wb,
           rsp,
           dat
           ));
  endtask

  task automatic expect_slice_credits(string when);
    int fwd = int'(dut.tx_credits[4:0]);
    int rsp = int'(dut.tx_credits[9:5]);
    int dat = int'(dut.tx_credits[14:10]);
    if (fwd != PEER_FWD_DEPTH || rsp != PEER_RSP_DEPTH || dat != PEER_DAT_DEPTH)
      fail($sformatf(
           "%s: slice credits %0d/%0d/%0d, expected %0d/%0d/%0d",
           when,
           fwd,
           rsp,
           dat,
           PEER_FWD_DEPTH,
           PEER_RSP_DEPTH,
           PEER_DAT_DEPTH
           ));
  endtask

  // stop new traffic, drain everything and check every credit came home
  task automatic quiesce(string when);
    peer_send_en = 1'b0;
    core_src_en  = 1'b0;
    drops_en     = 1'b0;
    cycles(30);
    peer_level    = 1'b1;
    core_sink_en  = 1'b1;
    peer_drain_en = 1'b1;
    cycles(200);
    if (exp_reqg.size() + exp_reqw.size() + exp_rspi.size() + exp_dati.size() != 0)
      fail($sformatf("%s: flits lost toward the core", when));
    if (exp_fwd.size() + exp_rsp.size() + exp_dat.size() != 0)
      fail($sformatf("%s: flits lost toward the peer", when));
    expect_credits(REQ_GEN_DEPTH, REQ_WB_DEPTH, RSP_IN_DEPTH, DAT_IN_DEPTH, when);
    expect_slice_credits(when);
  endtask

  task automatic random_traffic(int n);
    peer_send_en = 1'b1;
    core_src_en  = 1'b1;
    core_sink_en = 1'b1;
    drops_en     = 1'b1;
    for (int i = 0; i < n; i += 500) begin
      send_pct  = $urandom_range(20, 100);
      sink_pct  = $urandom_range(10, 100);
      drain_pct = $urandom_range(10, 100);
      src_pct   = $urandom_range(20, 100);
      cycles(500);
    end
  endtask

  initial begin
    if ($test$plusargs("trace")) $dumpfile("tb_netport.fst");
    if ($test$plusargs("trace")) $dumpvars(0, tb_netport);

    // reset, tag walk and the first link-up
    bring_up(40);
    peer_level  = 1'b1;
    core_src_en = 1'b1;
    cycles(40);
    quiesce("after bring-up");

    // random traffic with stalls and link drops
    random_traffic(RANDOM_CYCLES);
    quiesce("after random traffic");
    $display("netport: %0d flits checked, %0d link drops", received, drops);

    // credits owed for buffered entries across a drop
    core_sink_en = 1'b0;
    peer_send_en = 1'b1;
    send_pct     = 100;
    cycles(60);
    peer_send_en = 1'b0;
    cycles(5);
    peer_level = 1'b0;
    cycles(10);
    peer_level = 1'b1;
    cycles(40);
    expect_credits(REQ_GEN_DEPTH - exp_reqg.size(), REQ_WB_DEPTH - exp_reqw.size(),
                   RSP_IN_DEPTH - exp_rspi.size(), DAT_IN_DEPTH - exp_dati.size(),
                   "full buffers across a drop");
    if (exp_reqg.size() == 0 || exp_dati.size() == 0) fail("buffers did not fill before the drop");
    quiesce("after the buffered drop");

    // slice reset in mid-traffic, with the sources active in the first cycle after it
    random_traffic(3000);
    rst_n <= 1'b0;
    @(posedge clk);
    flush_all();
    drops_en   = 1'b0;
    peer_level = 1'b1;
    bring_up(25);
    random_traffic(5000);
    quiesce("after slice reset");

    if (pulses_unlinked != 0) fail($sformatf("%0d credit pulses while unlinked", pulses_unlinked));
    $display("netport: %0d flits checked in all", received);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_netport");
      $finish;
    end else begin
      $display("FAIL tb_netport (%0d errors)", errors);
      $fatal(1);
    end
  end

  // watchdog
  int cycle_count = 0;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > 2000000) begin
      $display("FAIL tb_netport (watchdog at cycle %0d)", cycle_count);
      $fatal(1);
    end
  end

endmodule
