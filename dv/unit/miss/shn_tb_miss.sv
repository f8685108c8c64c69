// ============================================================================
// shn_tb_miss.sv : miss unit testbench top
// ============================================================================

module shn_tb_miss #(
    parameter NUM_TRACKERS = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48
);

  import shn_tb_miss_pkg::*;

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam WORDS = LINE_BYTES / 4;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam GRANULES = LINE_BYTES / 8;
  localparam LINE_W = LINE_BYTES * 8;
  localparam WPT_DEPTH = NUM_VBUFS + NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT signals
  // ---------------------------------------------------------------------------

  // reset starts high so that its first fall is an event
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1.25 clk = !clk;

  logic                   ms_fill_valid;
  logic [      TRK_W-1:0] ms_fill_trk;
  logic [    LADDR_W-1:0] ms_fill_laddr;
  logic                   ms_beat_valid;
  logic                   ms_beat_ready;
  logic [      TRK_W-1:0] ms_beat_trk;
  logic [CHUNK_IDX_W-1:0] ms_beat_chunk;
  logic [          255:0] ms_beat_data;
  logic [            3:0] ms_beat_poison;
  logic                   ms_beat_err;
  logic                   ms_beat_last;
  logic                   ms_vb_free;
  logic [       VB_W-1:0] ms_vb_free_id;
  logic                   ms_vb_alloc;
  logic [    LADDR_W-1:0] ms_vb_alloc_laddr;
  logic                   ms_vbw_valid;
  logic [       VB_W-1:0] ms_vbw_id;
  logic [      WORDS-1:0] ms_vbw_wmask;
  logic [     LINE_W-1:0] ms_vbw_data;
  logic [   GRANULES-1:0] ms_vbw_poison;
  logic                   ms_vb_done_valid;
  logic [       VB_W-1:0] ms_vb_done_id;
  logic                   ms_vb_done_write;
  logic [    LADDR_W-1:0] ms_wpt_laddr;
  logic                   ms_wpt_hit;
  logic                   ms_wpt_free;
  logic                   ms_rerr_valid;
  logic [    LADDR_W-1:0] ms_rerr_laddr;
  logic [            1:0] ms_rerr_resp;
  logic                   ms_werr_valid;
  logic [    LADDR_W-1:0] ms_werr_laddr;
  logic [            1:0] ms_werr_resp;

  logic                   axi_awvalid;
  logic                   axi_awready;
  logic [            5:0] axi_awid;
  logic [PADDR_WIDTH-1:0] axi_awaddr;
  logic [            7:0] axi_awlen;
  logic [            2:0] axi_awsize;
  logic [            1:0] axi_awburst;
  logic                   axi_wvalid;
  logic                   axi_wready;
  logic [          255:0] axi_wdata;
  logic [           31:0] axi_wstrb;
  logic                   axi_wlast;
  logic [            3:0] axi_wuser;
  logic                   axi_bvalid;
  logic                   axi_bready;
  logic [            5:0] axi_bid;
  logic [            1:0] axi_bresp;
  logic                   axi_arvalid;
  logic                   axi_arready;
  logic [            5:0] axi_arid;
  logic [PADDR_WIDTH-1:0] axi_araddr;
  logic [            7:0] axi_arlen;
  logic [            2:0] axi_arsize;
  logic [            1:0] axi_arburst;
  logic                   axi_rvalid;
  logic                   axi_rready;
  logic [            5:0] axi_rid;
  logic [          255:0] axi_rdata;
  logic [            1:0] axi_rresp;
  logic                   axi_rlast;
  logic [            3:0] axi_ruser;

  // the core takes a buffer only while one is free
  logic                   tb_want_alloc;
  assign ms_vb_alloc = tb_want_alloc && ms_vb_free;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  int k_fill_pct;
  int k_trk_limit;
  int k_core_gap;
  int k_victim_pct;
  bit k_victim_per_fill;
  int k_vbw_pct;
  bit k_vbw_full;
  int k_done_pct;
  int k_drop_pct;
  int k_poison_pct;
  int k_beat_ready_pct;
  int k_pool;
  bit k_stop;
  bit k_first_access;

  int cfg_rd_latency;
  int cfg_rd_jitter;
  int cfg_wr_latency;
  int cfg_wr_jitter;
  int cfg_ar_ready_pct;
  int cfg_aw_ready_pct;
  int cfg_w_ready_pct;
  bit cfg_w_toggle;
  int cfg_r_valid_pct;
  int cfg_b_valid_pct;
  bit cfg_interleave;
  bit cfg_rerr_en;
  logic [PADDR_WIDTH-1:0] cfg_rerr_addr;
  int cfg_rerr_beat;
  logic [1:0] cfg_rerr_resp;
  bit cfg_werr_en;
  logic [PADDR_WIDTH-1:0] cfg_werr_addr;
  logic [1:0] cfg_werr_resp;

  // ---------------------------------------------------------------------------
  // DUT and memory
  // ---------------------------------------------------------------------------

  shn_llc_miss #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_BYTES  (LINE_BYTES),
      .PADDR_WIDTH (PADDR_WIDTH),
      .NUM_SETS    (64)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .ms_fill_valid    (ms_fill_valid),
      .ms_fill_trk      (ms_fill_trk),
      .ms_fill_laddr    (ms_fill_laddr),
      .ms_beat_valid    (ms_beat_valid),
      .ms_beat_ready    (ms_beat_ready),
      .ms_beat_trk      (ms_beat_trk),
      .ms_beat_chunk    (ms_beat_chunk),
      .ms_beat_data     (ms_beat_data),
      .ms_beat_poison   (ms_beat_poison),
      .ms_beat_err      (ms_beat_err),
      .ms_beat_last     (ms_beat_last),
      .ms_vb_free       (ms_vb_free),
      .ms_vb_free_id    (ms_vb_free_id),
      .ms_vb_alloc      (ms_vb_alloc),
      .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
      .ms_vbw_valid     (ms_vbw_valid),
      .ms_vbw_id        (ms_vbw_id),
      .ms_vbw_wmask     (ms_vbw_wmask),
      .ms_vbw_data      (ms_vbw_data),
      .ms_vbw_poison    (ms_vbw_poison),
      .ms_vb_done_valid (ms_vb_done_valid),
      .ms_vb_done_id    (ms_vb_done_id),
      .ms_vb_done_write (ms_vb_done_write),
      .ms_wpt_laddr     (ms_wpt_laddr),
      .ms_wpt_hit       (ms_wpt_hit),
      .ms_wpt_free      (ms_wpt_free),
      .ms_rerr_valid    (ms_rerr_valid),
      .ms_rerr_laddr    (ms_rerr_laddr),
      .ms_rerr_resp     (ms_rerr_resp),
      .ms_werr_valid    (ms_werr_valid),
      .ms_werr_laddr    (ms_werr_laddr),
      .ms_werr_resp     (ms_werr_resp),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .axi_wuser        (axi_wuser),
      .axi_bvalid       (axi_bvalid),
      .axi_bready       (axi_bready),
      .axi_bid          (axi_bid),
      .axi_bresp        (axi_bresp),
      .axi_arvalid      (axi_arvalid),
      .axi_arready      (axi_arready),
      .axi_arid         (axi_arid),
      .axi_araddr       (axi_araddr),
      .axi_arlen        (axi_arlen),
      .axi_arsize       (axi_arsize),
      .axi_arburst      (axi_arburst),
      .axi_rvalid       (axi_rvalid),
      .axi_rready       (axi_rready),
      .axi_rid          (axi_rid),
      .axi_rdata        (axi_rdata),
      .axi_rresp        (axi_rresp),
      .axi_rlast        (axi_rlast),
      .axi_ruser        (axi_ruser)
  );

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

  // ---------------------------------------------------------------------------
  // Memory settings
  // ---------------------------------------------------------------------------
  // The settings are copied at the falling edge, so the memory sees a change
  // made by a test before the next rising edge, as it would through a port.

  always @(negedge clk) shn_tb_pkg::cycle++;

  initial begin
    shn_tb_pkg::cfg_line_bytes = LINE_BYTES;
    u_mem.use_urandom          = 1'b1;
    u_mem.rerr_garbage         = 1'b1;
  end

  always @(negedge clk) begin
    u_mem.rd_lat       = cfg_rd_latency;
    u_mem.jitter       = cfg_rd_jitter;
    u_mem.wr_lat       = cfg_wr_latency;
    u_mem.wr_jitter    = cfg_wr_jitter;
    u_mem.ar_ready_pct = cfg_ar_ready_pct;
    u_mem.aw_ready_pct = cfg_aw_ready_pct;
    u_mem.w_ready_pct  = cfg_w_ready_pct;
    u_mem.w_toggle     = cfg_w_toggle;
    u_mem.r_valid_pct  = cfg_r_valid_pct;
    u_mem.b_valid_pct  = cfg_b_valid_pct;
    u_mem.interleave   = cfg_interleave;
    u_mem.rerr_resp    = cfg_rerr_resp;
    u_mem.werr_resp    = cfg_werr_resp;
    shn_tb_pkg::axi_rerr.delete();
    shn_tb_pkg::axi_werr.delete();
    if (cfg_rerr_en)
      shn_tb_pkg::axi_rerr[longint'(cfg_rerr_addr>>LINE_SHIFT)] = 4'(1 << cfg_rerr_beat);
    if (cfg_werr_en) shn_tb_pkg::axi_werr[longint'(cfg_werr_addr>>LINE_SHIFT)] = 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Reference memory
  // ---------------------------------------------------------------------------
  // Updated when a victim write gets an OKAY response, the point after which
  // the core lets a fill of that line go to memory.

  logic [  LINE_W-1:0] ref_data  [longint];
  logic [GRANULES-1:0] ref_poison[longint];

  function automatic logic [LINE_W-1:0] ref_line_data(input longint laddr);
    logic [LINE_W-1:0] line;
    if (ref_data.exists(laddr)) return ref_data[laddr];
    for (int c = 0; c < CHUNKS; c++) line[c*256+:256] = u_mem.peek_data(laddr * CHUNKS + c);
    return line;
  endfunction

  function automatic logic [GRANULES-1:0] ref_line_poison(input longint laddr);
    return ref_poison.exists(laddr) ? ref_poison[laddr] : '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state
  // ---------------------------------------------------------------------------

  int errors;
  longint cyc;

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) $display("[%0t] ERROR: %s", $time, what);
  endtask

  // trackers
  bit                    trk_busy   [NUM_TRACKERS];
  int                    trk_gap    [NUM_TRACKERS];
  longint                trk_laddr  [NUM_TRACKERS];
  logic   [  LINE_W-1:0] trk_data   [NUM_TRACKERS];
  logic   [GRANULES-1:0] trk_poison [NUM_TRACKERS];
  int                    trk_next   [NUM_TRACKERS];
  int                    trk_errbeat[NUM_TRACKERS];
  longint                trk_issued [NUM_TRACKERS];
  int                    fill_lines [longint];

  // victim buffers: 0 free, 1 being written, 2 released for writing
  int                    vb_state   [   NUM_VBUFS];
  longint                vb_laddr   [   NUM_VBUFS];
  logic   [  LINE_W-1:0] vb_data    [   NUM_VBUFS];
  logic   [GRANULES-1:0] vb_poison  [   NUM_VBUFS];
  logic   [   WORDS-1:0] vb_written [   NUM_VBUFS];

  typedef struct {
    int                  buf_id;
    longint              laddr;
    logic [LINE_W-1:0]   data;
    logic [GRANULES-1:0] poison;
  } wr_t;

  wr_t          aw_exp_q         [$];
  wr_t          w_exp_q          [$];
  wr_t          b_wait_q         [$];
  int           w_beat;

  // write-pending model
  int           wpt_lines        [longint];
  int           wpt_count;
  longint       clear_next       [$];
  longint       recent_clear     [$];
  bit           victim_lines     [longint];
  longint       tb_alloc_line;

  // expected events
  bit           exp_free;
  bit           exp_rerr;
  longint       exp_rerr_laddr;
  bit           exp_werr         [2];
  longint       exp_werr_laddr   [2];
  logic   [1:0] exp_werr_resp    [2];

  // statistics
  int           n_fills;
  int           n_beats;
  int           n_poison_beats;
  int           n_err_beats;
  int           n_rerr;
  int           n_werr;
  int           n_writes;
  int           n_drops;
  int           n_probe_hits;
  int           n_same_id;
  int           n_beat_stalls;
  int           victims_owed;
  int           n_wpt_full;
  bit           k_count_w_idle;
  int           n_w_idle;
  longint       next_fill_line;
  longint       next_victim_line;

  // bandwidth window
  int           bw_trk0_fills;
  int           bw_start_fill;
  int           bw_end_fill;
  longint       bw_start_cyc;
  longint       bw_end_cyc;
  longint       bw_start_rbytes;
  longint       bw_start_wbytes;
  longint       bw_rbytes;
  longint       bw_wbytes;
  longint       rbytes;
  longint       wbytes;
  longint       lat_sample;

  longint       pool_base;

  function automatic longint pool_line(input int index);
    return pool_base + longint'(index) * 37;
  endfunction

  function automatic bit line_is_rerr(input longint laddr);
    return cfg_rerr_en && (laddr == longint'(cfg_rerr_addr >> LINE_SHIFT));
  endfunction

  // ---------------------------------------------------------------------------
  // Per-cycle monitor and driver
  // ---------------------------------------------------------------------------
  // Each posedge first checks and records the cycle that just ended, with
  // the DUT outputs still at their values of that cycle, then drives the
  // inputs of the next cycle.

  task automatic clear_model();
    for (int t = 0; t < NUM_TRACKERS; t++) begin
      trk_busy[t] = 1'b0;
      trk_gap[t]  = 0;
    end
    for (int b = 0; b < NUM_VBUFS; b++) vb_state[b] = 0;
    fill_lines.delete();
    aw_exp_q.delete();
    w_exp_q.delete();
    b_wait_q.delete();
    wpt_lines.delete();
    victim_lines.delete();
    clear_next.delete();
    wpt_count    = 0;
    w_beat       = 0;
    exp_free     = 1'b0;
    exp_rerr     = 1'b0;
    exp_werr[0]  = 1'b0;
    exp_werr[1]  = 1'b0;
    victims_owed = 0;
  endtask

  task automatic drive_idle();
    ms_fill_valid    <= 1'b0;
    ms_beat_ready    <= 1'b0;
    tb_want_alloc    <= 1'b0;
    ms_vbw_valid     <= 1'b0;
    ms_vb_done_valid <= 1'b0;
    ms_vb_done_write <= 1'b0;
    ms_wpt_laddr     <= '0;
  endtask

  task automatic wpt_remove(input longint laddr);
    if (!wpt_lines.exists(laddr)) begin
      fail($sformatf("model: clearing line %0h that is not pending", laddr));
      return;
    end
    wpt_lines[laddr]--;
    if (wpt_lines[laddr] == 0) begin
      wpt_lines.delete(laddr);
      victim_lines.delete(laddr);
    end
    wpt_count--;
    exp_free = 1'b1;
    recent_clear.push_back(laddr);
    if (recent_clear.size() > 8) void'(recent_clear.pop_front());
  endtask

  // checks of the cycle that just ended, before any state changes
  task automatic check_outputs();
    bit any_free;
    bit want_free;
    any_free = 1'b0;
    for (int b = 0; b < NUM_VBUFS; b++) if (vb_state[b] == 0) any_free = 1'b1;
    want_free = any_free && (wpt_count < WPT_DEPTH);
    if (ms_vb_free !== want_free) begin
      fail($sformatf("ms_vb_free %0b, model %0b (wpt %0d)", ms_vb_free, want_free, wpt_count));
    end
    if (ms_vb_free && vb_state[ms_vb_free_id] != 0) begin
      fail($sformatf("ms_vb_free_id %0d is not free", ms_vb_free_id));
    end
    if (ms_wpt_hit !== wpt_lines.exists(longint'(ms_wpt_laddr))) begin
      fail($sformatf(
           "ms_wpt_hit %0b for line %0h, model %0b",
           ms_wpt_hit,
           ms_wpt_laddr,
           wpt_lines.exists(
               longint'(ms_wpt_laddr)
           )
           ));
    end
    if (ms_wpt_hit) n_probe_hits++;
    if (ms_wpt_free !== exp_free)
      fail($sformatf("ms_wpt_free %0b, model %0b", ms_wpt_free, exp_free));
    if (ms_rerr_valid !== exp_rerr) begin
      fail($sformatf("ms_rerr_valid %0b, model %0b", ms_rerr_valid, exp_rerr));
    end else if (exp_rerr && longint'(ms_rerr_laddr) != exp_rerr_laddr) begin
      fail($sformatf("ms_rerr_laddr %0h, model %0h", ms_rerr_laddr, exp_rerr_laddr));
    end else if (exp_rerr && ms_rerr_resp !== cfg_rerr_resp) begin
      // one beat of a line fails, so its response is the first failing one
      fail($sformatf("ms_rerr_resp %0b, injected %0b", ms_rerr_resp, cfg_rerr_resp));
    end
    if (ms_werr_valid !== exp_werr[1]) begin
      fail($sformatf("ms_werr_valid %0b, model %0b", ms_werr_valid, exp_werr[1]));
    end else if (exp_werr[1] && (longint'(ms_werr_laddr) != exp_werr_laddr[1] ||
                                  ms_werr_resp != exp_werr_resp[1])) begin
      fail($sformatf(
           "ms_werr %0h/%0d, model %0h/%0d",
           ms_werr_laddr,
           ms_werr_resp,
           exp_werr_laddr[1],
           exp_werr_resp[1]
           ));
    end
    if (ms_rerr_valid) n_rerr++;
    if (ms_werr_valid) n_werr++;
  endtask

  task automatic observe();
    if (wpt_count == WPT_DEPTH) n_wpt_full++;
    if (k_count_w_idle && !axi_wvalid) n_w_idle++;
    // registered B lookups of the previous cycle clear now
    exp_free = 1'b0;
    while (clear_next.size() != 0) wpt_remove(clear_next.pop_front());
    exp_rerr = 1'b0;
    exp_werr[1] = exp_werr[0];
    exp_werr_laddr[1] = exp_werr_laddr[0];
    exp_werr_resp[1] = exp_werr_resp[0];
    exp_werr[0] = 1'b0;

    // fills
    if (ms_fill_valid) begin
      int t;
      t = int'(ms_fill_trk);
      if (trk_busy[t]) fail($sformatf("model: fill on busy tracker %0d", t));
      trk_busy[t]    = 1'b1;
      trk_laddr[t]   = longint'(ms_fill_laddr);
      trk_data[t]    = ref_line_data(trk_laddr[t]);
      trk_poison[t]  = ref_line_poison(trk_laddr[t]);
      trk_next[t]    = 0;
      trk_errbeat[t] = line_is_rerr(trk_laddr[t]) ? cfg_rerr_beat : -1;
      trk_issued[t]  = cyc;
      fill_lines[trk_laddr[t]]++;
      n_fills++;
      if (t == 0) begin
        bw_trk0_fills++;
        if (bw_trk0_fills == bw_start_fill) begin
          bw_start_cyc    = cyc;
          bw_start_rbytes = rbytes;
          bw_start_wbytes = wbytes;
        end
        if (bw_trk0_fills == bw_end_fill) begin
          bw_end_cyc = cyc;
          bw_rbytes  = rbytes - bw_start_rbytes;
          bw_wbytes  = wbytes - bw_start_wbytes;
        end
      end
    end

    // read error report follows the last R beat of an erroring fill
    if (axi_rvalid && axi_rready && axi_rlast) begin
      int t;
      t = int'(axi_rid);
      if (t < NUM_TRACKERS && trk_busy[t] && trk_errbeat[t] >= 0) begin
        exp_rerr       = 1'b1;
        exp_rerr_laddr = trk_laddr[t];
      end
    end

    // fill beats to the core
    if (ms_beat_valid && !ms_beat_ready) n_beat_stalls++;
    if (ms_beat_valid && ms_beat_ready) begin
      int t;
      int c;
      t = int'(ms_beat_trk);
      c = trk_next[t];
      rbytes += 32;
      n_beats++;
      if (!trk_busy[t]) begin
        fail($sformatf("beat for idle tracker %0d", t));
      end else begin
        if (int'(ms_beat_chunk) != c)
          fail($sformatf("trk %0d chunk %0d, expected %0d", t, ms_beat_chunk, c));
        if (ms_beat_last != (c == CHUNKS - 1))
          fail($sformatf("trk %0d last %0b on chunk %0d", t, ms_beat_last, c));
        if (ms_beat_err != (trk_errbeat[t] == c)) begin
          fail($sformatf("trk %0d chunk %0d err %0b", t, c, ms_beat_err));
        end
        if (trk_errbeat[t] != c) begin
          if (ms_beat_data != trk_data[t][c*256+:256]) begin
            fail($sformatf("trk %0d line %0h chunk %0d data mismatch", t, trk_laddr[t], c));
          end
          if (ms_beat_poison != trk_poison[t][c*4+:4]) begin
            fail($sformatf(
                 "trk %0d line %0h chunk %0d poison %0h, expected %0h",
                 t,
                 trk_laddr[t],
                 c,
                 ms_beat_poison,
                 trk_poison[t][c*4+:4]
                 ));
          end
        end
        if (ms_beat_poison != 0) n_poison_beats++;
        if (ms_beat_err) n_err_beats++;
        trk_next[t]++;
        if (c == CHUNKS - 1) begin
          trk_busy[t] = 1'b0;
          trk_gap[t]  = (k_core_gap > 1) ? k_core_gap - 1 : 0;
          if (--fill_lines[trk_laddr[t]] == 0) fill_lines.delete(trk_laddr[t]);
          if (t == 0) lat_sample = cyc - trk_issued[t];
        end
      end
    end

    // buffer allocation
    if (ms_vb_alloc) begin
      int b;
      b = int'(ms_vb_free_id);
      vb_state[b] = 1;
      vb_laddr[b] = tb_alloc_line;
      vb_written[b] = '0;
      vb_poison[b] = '0;
      wpt_lines[tb_alloc_line]++;
      wpt_count++;
    end

    // buffer writes: whole granules take the new poison, partial ones keep it
    if (ms_vbw_valid) begin
      int b;
      b = int'(ms_vbw_id);
      if (vb_state[b] != 1)
        fail($sformatf("model: write to buffer %0d in state %0d", b, vb_state[b]));
      for (int w = 0; w < WORDS; w++) begin
        if (ms_vbw_wmask[w]) vb_data[b][w*32+:32] = ms_vbw_data[w*32+:32];
      end
      for (int g = 0; g < GRANULES; g++) begin
        case (ms_vbw_wmask[2*g+:2])
          2'b11: vb_poison[b][g] = ms_vbw_poison[g];
          2'b01, 2'b10: vb_poison[b][g] = vb_poison[b][g] | ms_vbw_poison[g];
          default: ;
        endcase
      end
      vb_written[b] |= ms_vbw_wmask;
    end

    // release
    if (ms_vb_done_valid) begin
      int b;
      b = int'(ms_vb_done_id);
      if (ms_vb_done_write) begin
        wr_t wr;
        wr = '{b, vb_laddr[b], vb_data[b], vb_poison[b]};
        vb_state[b] = 2;
        aw_exp_q.push_back(wr);
        w_exp_q.push_back(wr);
        n_writes++;
      end else begin
        vb_state[b] = 0;
        wpt_remove(vb_laddr[b]);
        n_drops++;
      end
    end

    // AW in release order
    if (axi_awvalid && axi_awready) begin
      if (aw_exp_q.size() == 0) begin
        fail("AW with no write released");
      end else begin
        wr_t wr;
        wr = aw_exp_q.pop_front();
        if (int'(axi_awid) != wr.buf_id || longint'(axi_awaddr >> LINE_SHIFT) != wr.laddr) begin
          fail($sformatf(
               "AW id %0d line %0h, expected id %0d line %0h",
               axi_awid,
               axi_awaddr >> LINE_SHIFT,
               wr.buf_id,
               wr.laddr
               ));
        end
        foreach (b_wait_q[i]) if (b_wait_q[i].buf_id == wr.buf_id) n_same_id++;
        b_wait_q.push_back(wr);
      end
    end

    // W beats in AW order; the buffer is free after the last one
    if (axi_wvalid && axi_wready) begin
      wbytes += 32;
      if (w_exp_q.size() == 0) begin
        fail("W beat with no write released");
      end else begin
        if (axi_wdata != w_exp_q[0].data[w_beat*256+:256]) begin
          fail($sformatf("W data mismatch, buffer %0d beat %0d", w_exp_q[0].buf_id, w_beat));
        end
        if (axi_wuser != w_exp_q[0].poison[w_beat*4+:4]) begin
          fail($sformatf("wuser %0h, expected %0h", axi_wuser, w_exp_q[0].poison[w_beat*4+:4]));
        end
        if (axi_wstrb != '1) fail("partial WSTRB");
        if (axi_wlast != (w_beat == CHUNKS - 1)) fail("wlast on the wrong beat");
        w_beat++;
        if (w_beat == CHUNKS) begin
          vb_state[w_exp_q[0].buf_id] = 0;
          void'(w_exp_q.pop_front());
          w_beat = 0;
        end
      end
    end

    // B: the line must be in memory, and its table entry clears a cycle later
    if (axi_bvalid && axi_bready) begin
      int hit;
      hit = -1;
      foreach (b_wait_q[i]) if (hit < 0 && b_wait_q[i].buf_id == int'(axi_bid)) hit = i;
      if (hit < 0) begin
        fail($sformatf("B on id %0d with no write waiting", axi_bid));
      end else begin
        wr_t wr;
        wr = b_wait_q[hit];
        b_wait_q.delete(hit);
        if (axi_bresp == 2'b00) begin
          for (int c = 0; c < CHUNKS; c++) begin
            if (u_mem.peek_data(
                    wr.laddr * CHUNKS + c
                ) != wr.data[c*256+:256] || u_mem.peek_poison(
                    wr.laddr * CHUNKS + c
                ) != wr.poison[c*4+:4]) begin
              fail($sformatf("memory line %0h chunk %0d differs from the victim", wr.laddr, c));
            end
          end
          ref_data[wr.laddr]   = wr.data;
          ref_poison[wr.laddr] = wr.poison;
        end else begin
          exp_werr[0]       = 1'b1;
          exp_werr_laddr[0] = wr.laddr;
          exp_werr_resp[0]  = axi_bresp;
        end
        clear_next.push_back(wr.laddr);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus for the next cycle
  // ---------------------------------------------------------------------------

  // a fill driven this cycle is not in fill_lines until it is observed
  bit     fill_driven;
  longint fill_driven_line;

  function automatic bit line_busy(input longint laddr);
    return fill_lines.exists(laddr) || victim_lines.exists(laddr) || wpt_lines.exists(laddr) ||
        (fill_driven && laddr == fill_driven_line);
  endfunction

  function automatic longint pick_line(input bit for_victim, output bit found);
    longint laddr;
    found = 1'b0;
    if (k_pool == 0) begin
      found = 1'b1;
      if (for_victim) return next_victim_line++;
      return next_fill_line++;
    end
    for (int tries = 0; tries < 8; tries++) begin
      laddr = pool_line($urandom_range(k_pool - 1));
      if (!line_busy(laddr)) begin
        found = 1'b1;
        return laddr;
      end
    end
    return 0;
  endfunction

  task automatic drive();
    bit                 found;
    longint             laddr;
    int                 t;
    int                 b;
    int                 vbw_buf;
    logic   [WORDS-1:0] vbw_mask;

    // fills
    ms_fill_valid <= 1'b0;
    fill_driven = 1'b0;
    if (!k_stop && chance(k_fill_pct)) begin
      t = -1;
      for (int i = 0; i < k_trk_limit; i++) begin
        if (!trk_busy[i] && trk_gap[i] == 0 && (t < 0 || chance(30))) t = i;
      end
      if (t >= 0) begin
        laddr = pick_line(1'b0, found);
        if (found) begin
          ms_fill_valid <= 1'b1;
          ms_fill_trk   <= t[TRK_W-1:0];
          ms_fill_laddr <= laddr[LADDR_W-1:0];
          fill_driven      = 1'b1;
          fill_driven_line = laddr;
          if (k_victim_per_fill) victims_owed++;
        end
      end
    end
    for (int i = 0; i < NUM_TRACKERS; i++) if (!trk_busy[i] && trk_gap[i] > 0) trk_gap[i]--;

    ms_beat_ready <= chance(k_beat_ready_pct);

    // allocation request stays up until a buffer is taken
    if (ms_vb_alloc) tb_want_alloc <= 1'b0;
    if ((ms_vb_alloc || !tb_want_alloc) && !k_stop &&
        (k_victim_per_fill ? (victims_owed > 0) : chance(
            k_victim_pct
        ))) begin
      laddr = pick_line(1'b1, found);
      if (found) begin
        tb_want_alloc <= 1'b1;
        tb_alloc_line = laddr;
        ms_vb_alloc_laddr <= laddr[LADDR_W-1:0];
        victim_lines[laddr] = 1'b1;
        if (k_victim_per_fill) victims_owed--;
      end
    end

    // buffer writes
    ms_vbw_valid <= 1'b0;
    vbw_buf = -1;
    if (chance(k_vbw_pct)) begin
      b = -1;
      for (int i = 0; i < NUM_VBUFS; i++) begin
        if (vb_state[i] == 1 && !(&vb_written[i]) && (b < 0 || chance(40))) b = i;
      end
      if (b >= 0) begin
        logic [WORDS-1:0] mask;
        logic [LINE_W-1:0] data;
        logic [GRANULES-1:0] poison;
        if (k_vbw_full) begin
          mask = '1;
        end else begin
          for (int w = 0; w < WORDS; w++) mask[w] = chance(vb_written[b] == 0 ? 70 : 40);
          if (chance(30)) mask = mask | ~vb_written[b];
          if (mask == 0) mask[$urandom_range(WORDS-1)] = 1'b1;
        end
        for (int w = 0; w < WORDS; w++) data[w*32+:32] = $urandom;
        for (int g = 0; g < GRANULES; g++) poison[g] = chance(k_poison_pct);
        ms_vbw_valid  <= 1'b1;
        ms_vbw_id     <= b[VB_W-1:0];
        ms_vbw_wmask  <= mask;
        ms_vbw_data   <= data;
        ms_vbw_poison <= poison;
        vbw_buf  = b;
        vbw_mask = mask;
      end
    end

    // release, sometimes in the cycle of the last write
    ms_vb_done_valid <= 1'b0;
    if (chance(k_done_pct)) begin
      logic [WORDS-1:0] whole[NUM_VBUFS];
      b = -1;
      for (int i = 0; i < NUM_VBUFS; i++) begin
        whole[i] = vb_written[i] | ((i == vbw_buf) ? vbw_mask : '0);
        if (vb_state[i] == 1 && (&whole[i] || chance(k_drop_pct)) && (b < 0 || chance(40))) begin
          b = i;
        end
      end
      if (b >= 0) begin
        ms_vb_done_valid <= 1'b1;
        ms_vb_done_id    <= b[VB_W-1:0];
        ms_vb_done_write <= (&whole[b]) && !chance(k_drop_pct);
      end
    end

    // table probe
    begin
      longint keys[$];
      int     sel;
      foreach (wpt_lines[k]) keys.push_back(k);
      sel = $urandom_range(99);
      if (sel < 50 && keys.size() != 0) begin
        laddr = keys[$urandom_range(keys.size()-1)];
      end else if (sel < 75 && recent_clear.size() != 0) begin
        laddr = recent_clear[$urandom_range(recent_clear.size()-1)];
      end else begin
        laddr = (k_pool > 0) ? pool_line($urandom_range(k_pool - 1)) : next_victim_line - 1;
      end
      ms_wpt_laddr <= laddr[LADDR_W-1:0];
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
      drive_idle();
      if (k_first_access) begin
        // an access in the first cycle out of reset
        ms_fill_valid <= 1'b1;
        ms_fill_trk   <= '0;
        ms_fill_laddr <= pool_line(0);
        tb_want_alloc <= 1'b1;
        tb_alloc_line = pool_line(1);
        ms_vb_alloc_laddr <= pool_line(1);
        victim_lines[pool_line(1)] = 1'b1;
        ms_beat_ready <= 1'b1;
      end
    end else begin
      cyc++;
      check_outputs();
      observe();
      drive();
    end
  end

  always @(posedge clk) begin
    if (!rst_n && (axi_awvalid || axi_wvalid || axi_arvalid || axi_rready || axi_bready ||
                   ms_beat_valid)) begin
      fail("DUT offers or accepts a transfer in reset");
    end
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic set_traffic_defaults();
    k_fill_pct        = 50;
    k_trk_limit       = NUM_TRACKERS;
    k_core_gap        = 0;
    k_victim_pct      = 30;
    k_victim_per_fill = 1'b0;
    k_vbw_pct         = 60;
    k_vbw_full        = 1'b0;
    k_done_pct        = 50;
    k_drop_pct        = 10;
    k_poison_pct      = 10;
    k_beat_ready_pct  = 100;
    k_pool            = 64;
    k_stop            = 1'b0;
    k_first_access    = 1'b0;
  endtask

  task automatic set_memory_defaults();
    cfg_rd_latency   = 20;
    cfg_rd_jitter    = 0;
    cfg_wr_latency   = 20;
    cfg_wr_jitter    = 0;
    cfg_ar_ready_pct = 100;
    cfg_aw_ready_pct = 100;
    cfg_w_ready_pct  = 100;
    cfg_w_toggle     = 1'b0;
    cfg_r_valid_pct  = 100;
    cfg_b_valid_pct  = 100;
    cfg_interleave   = 1'b0;
    cfg_rerr_en      = 1'b0;
    cfg_rerr_addr    = '0;
    cfg_rerr_beat    = 0;
    cfg_rerr_resp    = 2'b10;
    cfg_werr_en      = 1'b0;
    cfg_werr_addr    = '0;
    cfg_werr_resp    = 2'b10;
  endtask

  task automatic set_backpressure();
    cfg_rd_jitter    = 40;
    cfg_wr_jitter    = 40;
    cfg_ar_ready_pct = 60;
    cfg_aw_ready_pct = 50;
    cfg_w_ready_pct  = 60;
    cfg_r_valid_pct  = 70;
    cfg_b_valid_pct  = 60;
    cfg_interleave   = 1'b1;
    k_beat_ready_pct = 60;
  endtask

  task automatic run_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain();
    int waited;
    k_stop = 1'b1;
    waited = 0;
    forever begin
      bit idle;
      @(posedge clk);
      idle = !tb_want_alloc && aw_exp_q.size() == 0 && w_exp_q.size() == 0 &&
          b_wait_q.size() == 0 && wpt_count == 0 && clear_next.size() == 0;
      for (int t = 0; t < NUM_TRACKERS; t++) if (trk_busy[t]) idle = 1'b0;
      for (int b = 0; b < NUM_VBUFS; b++) if (vb_state[b] != 0) idle = 1'b0;
      if (idle) break;
      if (++waited > 20000) begin
        fail("drain timed out");
        break;
      end
    end
    run_cycles(4);
  endtask

  task automatic reset_dut(input bit first_access);
    longint open_lines[$];
    // lines whose writes were in flight are left to whatever memory holds
    foreach (aw_exp_q[i]) open_lines.push_back(aw_exp_q[i].laddr);
    foreach (w_exp_q[i]) open_lines.push_back(w_exp_q[i].laddr);
    foreach (b_wait_q[i]) open_lines.push_back(b_wait_q[i].laddr);
    #0.4 rst_n = 1'b0;
    run_cycles(5);
    foreach (open_lines[i]) begin
      logic [  LINE_W-1:0] line;
      logic [GRANULES-1:0] poison;
      for (int c = 0; c < CHUNKS; c++) begin
        line[c*256+:256] = u_mem.peek_data(open_lines[i] * CHUNKS + c);
        poison[c*4+:4]   = u_mem.peek_poison(open_lines[i] * CHUNKS + c);
      end
      ref_data[open_lines[i]]   = line;
      ref_poison[open_lines[i]] = poison;
    end
    k_first_access = first_access;
    @(posedge clk);
    #0.4 rst_n = 1'b1;
    k_first_access = 1'b0;
  endtask

  task automatic test_basic();
    k_pool = 16;
    run_cycles(2000);
  endtask

  task automatic test_random();
    set_backpressure();
    k_pool = 48;
    run_cycles(20000);
  endtask

  task automatic test_errors();
    set_backpressure();
    k_pool        = 24;
    cfg_rerr_en   = 1'b1;
    cfg_rerr_addr = PADDR_WIDTH'(pool_line(3) << LINE_SHIFT);
    cfg_rerr_beat = CHUNKS - 1;
    cfg_werr_en   = 1'b1;
    cfg_werr_addr = PADDR_WIDTH'(pool_line(5) << LINE_SHIFT);
    run_cycles(6000);
    drain();
    cfg_rerr_beat = 0;
    cfg_rerr_resp = 2'b11;
    cfg_werr_resp = 2'b11;
    k_stop        = 1'b0;
    set_traffic_defaults();
    set_backpressure();
    k_pool = 24;
    run_cycles(6000);
  endtask

  task automatic test_reset();
    set_backpressure();
    k_pool = 32;
    repeat (3) begin
      run_cycles(1500 + $urandom_range(500));
      reset_dut(1'b1);
    end
    run_cycles(3000);
  endtask

  task automatic bandwidth_setup(input int gap, input bit victims);
    set_traffic_defaults();
    set_memory_defaults();
    cfg_rd_latency    = 120;
    cfg_wr_latency    = 120;
    k_fill_pct        = 100;
    k_trk_limit       = NUM_TRACKERS - 1;
    k_core_gap        = gap;
    k_pool            = 0;
    k_victim_pct      = 0;
    k_victim_per_fill = victims;
    k_vbw_pct         = 100;
    k_vbw_full        = 1'b1;
    k_done_pct        = 100;
    k_drop_pct        = 0;
    k_poison_pct      = 5;
  endtask

  task automatic bandwidth_phase(input string name, input int gap, input bit victims,
                                 input real floor);
    real rd_rate;
    real wr_rate;
    bandwidth_setup(gap, victims);
    bw_trk0_fills = 0;
    bw_start_fill = 10;
    bw_end_fill   = 40;
    bw_end_cyc    = 0;
    run_cycles(128 * 45);
    drain();
    if (bw_end_cyc == 0) begin
      fail($sformatf("%s: measurement window never closed", name));
      return;
    end
    rd_rate = real'(bw_rbytes) / real'(bw_end_cyc - bw_start_cyc);
    wr_rate = real'(bw_wbytes) / real'(bw_end_cyc - bw_start_cyc);
    $display(
        "BANDWIDTH %-20s %0d fills in flight, %0d-cycle latency, next fill %0d after last beat",
        name, k_trk_limit, cfg_rd_latency, gap);
    $display("BANDWIDTH   fill %6.2f bytes/cycle, victim writes %6.2f bytes/cycle", rd_rate,
             wr_rate);
    $display("BANDWIDTH   fill request to last beat %0d cycles (%0d beyond memory latency)",
             lat_sample, lat_sample - cfg_rd_latency);
    if (floor > 0.0 && rd_rate < floor) begin
      fail($sformatf("%s: fills at %0.2f bytes/cycle, below %0.2f", name, rd_rate, floor));
    end
    // every miss evicts a dirty line, so writes must keep up with fills
    if (floor > 0.0 && victims && wr_rate < floor) begin
      fail($sformatf("%s: victim writes at %0.2f bytes/cycle, below %0.2f", name, wr_rate, floor));
    end
  endtask

  task automatic victim_stream_phase(input string name, input int ready_pct, input bit toggle,
                                     input bit no_idle);
    longint start_bytes;
    real    wr_rate;
    bandwidth_setup(1, 1'b0);
    cfg_wr_latency  = 20;
    cfg_w_ready_pct = ready_pct;
    cfg_w_toggle    = toggle;
    k_fill_pct      = 0;
    k_victim_pct    = 100;
    run_cycles(500);
    start_bytes    = wbytes;
    n_w_idle       = 0;
    k_count_w_idle = 1'b1;
    run_cycles(4000);
    k_count_w_idle = 1'b0;
    wr_rate = real'(wbytes - start_bytes) / 4000.0;
    drain();
    $display("BANDWIDTH %-22s W %6.2f bytes/cycle, %0d idle W cycles in 4000", name, wr_rate,
             n_w_idle);
    if (no_idle && n_w_idle != 0) fail($sformatf("%s: W idle for %0d cycles", name, n_w_idle));
  endtask

  task automatic test_bandwidth();
    if (NUM_TRACKERS < 48) begin
      $display("bandwidth: needs 48 trackers");
      errors++;
      return;
    end
    // A miss may take 8 cycles beyond the memory latency from one fill request
    // of its tracker to the next. The core's share, its install pass and the
    // next miss reaching T3, is modelled as the next fill request 5 cycles
    // after the last beat; the rest belongs to this unit.
    bandwidth_phase("fills", 5, 1'b0, 23.5);
    bandwidth_phase("fills+dirty victims", 5, 1'b1, 23.5);
    bandwidth_phase("unit ceiling", 1, 1'b1, 0.0);
    victim_stream_phase("victim stream", 100, 1'b0, 1'b1);
  endtask

  // W beats under random, toggling and held-high wready. With every cycle a
  // victim, W may never go idle under a toggling or a held-high ready. Below
  // 16 buffered beats a buffer is not refilled as fast as W drains it, so
  // those configurations only run the phases.
  task automatic test_w_stream();
    bit no_idle;
    no_idle = (NUM_VBUFS * CHUNKS >= 16);
    set_backpressure();
    cfg_w_ready_pct = 50;
    k_pool          = 32;
    run_cycles(6000);
    drain();
    victim_stream_phase("victim stream random", 50, 1'b0, 1'b0);
    victim_stream_phase("victim stream toggle", 100, 1'b1, no_idle);
    victim_stream_phase("victim stream held", 100, 1'b0, no_idle);
  endtask

  // Slow write responses fill the write-pending table, so allocation has to
  // wait for a B even with buffers free.
  task automatic test_wpt_full();
    k_pool           = 0;
    k_fill_pct       = 20;
    k_victim_pct     = 90;
    k_vbw_pct        = 90;
    k_done_pct       = 80;
    k_drop_pct       = 3;
    cfg_wr_latency   = 20 * WPT_DEPTH;
    cfg_wr_jitter    = 100;
    cfg_aw_ready_pct = 70;
    cfg_w_ready_pct  = 70;
    cfg_b_valid_pct  = 70;
    run_cycles(10000);
  endtask

  string test_name;

  initial begin
    errors           = 0;
    cyc              = 0;
    rbytes           = 0;
    wbytes           = 0;
    next_fill_line   = 64'h10_0000;
    next_victim_line = 64'h80_0000;
    pool_base        = 64'h4_0000;
    tb_want_alloc    = 1'b0;
    k_count_w_idle   = 1'b0;
    set_traffic_defaults();
    set_memory_defaults();
    #0.1 rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    $display("TEST %s  trackers %0d  buffers %0d  line %0d bytes  paddr %0d bits", test_name,
             NUM_TRACKERS, NUM_VBUFS, LINE_BYTES, PADDR_WIDTH);
    run_cycles(3);
    #0.4 rst_n = 1'b1;
    run_cycles(2);

    case (test_name)
      "basic":     test_basic();
      "random":    test_random();
      "errors":    test_errors();
      "reset":     test_reset();
      "bandwidth": test_bandwidth();
      "wpt_full":  test_wpt_full();
      "w_stream":  test_w_stream();
      default: begin
        $display("unknown test %s", test_name);
        errors++;
      end
    endcase
    drain();
    errors += int'(shn_tb_pkg::errors);

    $display("fills %0d, beats %0d (%0d poisoned, %0d errored, %0d stalled cycles)", n_fills,
             n_beats, n_poison_beats, n_err_beats, n_beat_stalls);
    $display("victim writes %0d, drops %0d, same-id writes in flight %0d, probe hits %0d",
             n_writes, n_drops, n_same_id, n_probe_hits);
    $display("read errors %0d, write errors %0d", n_rerr, n_werr);

    // every test must have done what it is for
    if (n_fills == 0 || n_writes == 0) fail("no traffic");
    if (test_name == "random" && (n_poison_beats == 0 || n_same_id == 0 || n_drops == 0 ||
                                  n_beat_stalls == 0 || n_probe_hits == 0)) begin
      fail("random test missed poison, same-id writes, drops, stalls or table hits");
    end
    if (test_name == "errors" && (n_rerr < 2 || n_werr < 2))
      fail("errors test raised too few errors");
    if (test_name == "wpt_full" && n_wpt_full == 0) fail("write-pending table never filled");
    $display("cycles with the write-pending table full %0d", n_wpt_full);

    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
  end

endmodule
