// ============================================================================
// shn_llc_miss_chk.sv : bound checker for the miss unit
// ============================================================================

module shn_llc_miss_chk #(
    parameter NUM_TRACKERS = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48
) (
    input logic clk,
    input logic rst_n,

    input logic                            ms_fill_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] ms_fill_trk,

    input logic                                                         ms_beat_valid,
    input logic                                                         ms_beat_ready,
    input logic [                             $clog2(NUM_TRACKERS)-1:0] ms_beat_trk,
    input logic [((LINE_BYTES > 32) ? $clog2(LINE_BYTES / 32) : 1)-1:0] ms_beat_chunk,
    input logic [                                                255:0] ms_beat_data,
    input logic [                                                  3:0] ms_beat_poison,
    input logic                                                         ms_beat_err,
    input logic                                                         ms_beat_last,

    input logic                                                 ms_vb_free,
    input logic [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_free_id,
    input logic                                                 ms_vb_alloc,
    input logic [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_vb_alloc_laddr,
    input logic                                                 ms_vbw_valid,
    input logic [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vbw_id,
    input logic [                             LINE_BYTES/4-1:0] ms_vbw_wmask,
    input logic                                                 ms_vb_done_valid,
    input logic [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input logic                                                 ms_vb_done_write,
    input logic                                                 ms_rerr_valid,
    input logic                                                 ms_werr_valid,

    input logic                   axi_awvalid,
    input logic                   axi_awready,
    input logic [            5:0] axi_awid,
    input logic [PADDR_WIDTH-1:0] axi_awaddr,
    input logic [            7:0] axi_awlen,
    input logic [            2:0] axi_awsize,
    input logic [            1:0] axi_awburst,
    input logic                   axi_wvalid,
    input logic                   axi_wready,
    input logic [          255:0] axi_wdata,
    input logic [           31:0] axi_wstrb,
    input logic                   axi_wlast,
    input logic [            3:0] axi_wuser,
    input logic                   axi_bvalid,
    input logic                   axi_bready,
    input logic [            5:0] axi_bid,
    input logic [            1:0] axi_bresp,
    input logic                   axi_arvalid,
    input logic                   axi_arready,
    input logic [            5:0] axi_arid,
    input logic [PADDR_WIDTH-1:0] axi_araddr,
    input logic [            7:0] axi_arlen,
    input logic [            2:0] axi_arsize,
    input logic [            1:0] axi_arburst,
    input logic                   axi_rvalid,
    input logic                   axi_rready,
    input logic [            5:0] axi_rid,
    input logic [          255:0] axi_rdata,
    input logic [            1:0] axi_rresp,
    input logic                   axi_rlast,
    input logic [            3:0] axi_ruser,

    // internal state
    input logic [NUM_VBUFS+NUM_TRACKERS-1:0] wpt_valid,
    input logic [(NUM_VBUFS+NUM_TRACKERS)*(PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6))-1:0] wpt_laddr,
    input logic [NUM_VBUFS*$clog2(NUM_VBUFS+NUM_TRACKERS)-1:0] vb_entry,
    input logic [NUM_VBUFS*$clog2(NUM_VBUFS+NUM_TRACKERS)-1:0] list_head,
    input logic arq_push,
    input logic arq_full,
    input logic awq_full,
    input logic wq_push,
    input logic wq_full,
    input logic w_out_valid,
    input logic [1:0] w_prefetch_count,
    input logic w_read_inflight,
    input logic [1:0] w_beats
);

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam WORDS = LINE_BYTES / 4;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam WPT_DEPTH = NUM_VBUFS + NUM_TRACKERS;
  localparam WPT_W = $clog2(WPT_DEPTH);
  localparam NUM_IDS = 64;

  wire aw_fire = axi_awvalid && axi_awready;
  wire w_fire = axi_wvalid && axi_wready;
  wire b_fire = axi_bvalid && axi_bready;
  wire ar_fire = axi_arvalid && axi_arready;
  wire r_fire = axi_rvalid && axi_rready;
  wire beat_fire = ms_beat_valid && ms_beat_ready;
  wire drop = ms_vb_done_valid && !ms_vb_done_write;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  // Sampling the reset itself is the point here: nothing may be offered or
  // accepted while the unit is held in reset.
  /* verilator lint_off SYNCASYNCNET */
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
                   !axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_rready && !axi_bready &&
                   !ms_beat_valid && !ms_rerr_valid && !ms_werr_valid);
  /* verilator lint_on SYNCASYNCNET */

  // ---------------------------------------------------------------------------
  // AXI4 handshakes, master side
  // ---------------------------------------------------------------------------

  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_awvalid && !axi_awready |=> axi_awvalid &&
                   $stable(
      {axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst}
  ));

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_wvalid && !axi_wready |=> axi_wvalid &&
                   $stable(
      {axi_wdata, axi_wstrb, axi_wlast, axi_wuser}
  ));

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid && !axi_arready |=> axi_arvalid &&
                   $stable(
      {axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst}
  ));

  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_awvalid |-> axi_awlen == 8'(CHUNKS - 1) && axi_awsize == 3'd5 &&
                   axi_awburst == 2'b01 && axi_awaddr[LINE_SHIFT-1:0] == '0 &&
                   int'(axi_awid) < NUM_VBUFS);

  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid |-> axi_arlen == 8'(CHUNKS - 1) && axi_arsize == 3'd5 &&
                   axi_arburst == 2'b01 && axi_araddr[LINE_SHIFT-1:0] == '0 &&
                   int'(axi_arid) < NUM_TRACKERS);

  a_w_strb :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> &axi_wstrb);

  // W beat count gives wlast
  int w_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= 0;
    end else if (w_fire) begin
      w_beat <= axi_wlast ? 0 : w_beat + 1;
    end
  end

  a_w_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_wvalid |-> axi_wlast == (w_beat == CHUNKS - 1));

  // ---------------------------------------------------------------------------
  // AXI4 handshakes, slave side
  // ---------------------------------------------------------------------------

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_rvalid && !axi_rready |=> axi_rvalid &&
                   $stable(
      {axi_rid, axi_rdata, axi_rresp, axi_rlast, axi_ruser}
  ));

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      {axi_bid, axi_bresp}
  ));

  // ---------------------------------------------------------------------------
  // Reads: one per ID, beats only for a requested fill
  // ---------------------------------------------------------------------------

  logic [     NUM_IDS-1:0] rd_out;
  int                      r_beat    [     NUM_IDS];
  logic [NUM_TRACKERS-1:0] fill_pend;
  int                      core_beat [NUM_TRACKERS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out <= '0;
      for (int i = 0; i < NUM_IDS; i++) r_beat[i] <= 0;
    end else begin
      if (ar_fire) rd_out[axi_arid] <= 1'b1;
      if (r_fire) begin
        r_beat[axi_rid] <= axi_rlast ? 0 : r_beat[axi_rid] + 1;
        if (axi_rlast) rd_out[axi_rid] <= 1'b0;
      end
    end
  end

  a_ar_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !rd_out[axi_arid]);

  a_ar_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_arvalid |-> fill_pend[axi_arid[TRK_W-1:0]]);

  a_r_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rd_out[axi_rid]);

  a_r_last :
  assert property (@(posedge clk) disable iff (!rst_n)
                   r_fire |-> axi_rlast == (r_beat[axi_rid] == CHUNKS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_pend <= '0;
      for (int i = 0; i < NUM_TRACKERS; i++) core_beat[i] <= 0;
    end else begin
      if (ms_fill_valid) fill_pend[ms_fill_trk] <= 1'b1;
      if (beat_fire) begin
        core_beat[ms_beat_trk] <= ms_beat_last ? 0 : core_beat[ms_beat_trk] + 1;
        if (ms_beat_last) fill_pend[ms_beat_trk] <= 1'b0;
      end
    end
  end

  a_fill_once :
  assert property (@(posedge clk) disable iff (!rst_n) ms_fill_valid |-> !fill_pend[ms_fill_trk]);

  a_beat_after_fill :
  assert property (@(posedge clk) disable iff (!rst_n) ms_beat_valid |-> fill_pend[ms_beat_trk]);

  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_beat_valid |-> int'(ms_beat_chunk) == core_beat[ms_beat_trk] &&
                   ms_beat_last == (core_beat[ms_beat_trk] == CHUNKS - 1));

  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_beat_valid && !ms_beat_ready |=> ms_beat_valid && $stable(
      {ms_beat_trk, ms_beat_chunk, ms_beat_data, ms_beat_poison, ms_beat_err, ms_beat_last}
  ));

  a_arq_room :
  assert property (@(posedge clk) disable iff (!rst_n) arq_push |-> !arq_full);

  // ---------------------------------------------------------------------------
  // Victim buffers
  // ---------------------------------------------------------------------------
  // Writes leave in done order, so the n-th W burst belongs to the n-th
  // buffer released for writing.

  logic [   NUM_VBUFS-1:0] vb_busy;
  logic [   NUM_VBUFS-1:0] vb_done;
  logic [       WORDS-1:0] vb_written [NUM_VBUFS];
  logic [     LADDR_W-1:0] vb_laddr   [NUM_VBUFS];
  logic [LADDR_W+VB_W-1:0] wr_order_aw[        $];
  logic [        VB_W-1:0] wr_order_w [        $];
  logic [     LADDR_W-1:0] id_addr    [NUM_VBUFS] [$];
  logic [        VB_W-1:0] w_owner;
  logic [LADDR_W+VB_W-1:0] aw_expect;
  int                      wpt_count;
  int                      b_count    [NUM_VBUFS];
  logic                    b_fire_q;
  logic [        VB_W-1:0] b_id_q;
  logic [     LADDR_W-1:0] b_addr_q;

  logic                    aw_pending;
  logic                    w_pending;

  always_comb begin
    aw_pending = (wr_order_aw.size() != 0);
    w_pending  = (wr_order_w.size() != 0);
    aw_expect  = aw_pending ? wr_order_aw[0] : '0;
    w_owner    = w_pending ? wr_order_w[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vb_busy   <= '0;
      vb_done   <= '0;
      wpt_count <= 0;
      b_fire_q  <= 1'b0;
      wr_order_aw.delete();
      wr_order_w.delete();
      for (int i = 0; i < NUM_VBUFS; i++) begin
        vb_written[i] <= '0;
        b_count[i]    <= 0;
        id_addr[i].delete();
      end
    end else begin
      b_fire_q <= b_fire;
      b_id_q   <= axi_bid[VB_W-1:0];
      if (b_fire && id_addr[axi_bid[VB_W-1:0]].size() != 0) begin
        b_addr_q <= id_addr[axi_bid[VB_W-1:0]][0];
        id_addr[axi_bid[VB_W-1:0]].pop_front();
      end
      if (ms_vb_alloc) begin
        vb_busy[ms_vb_free_id]    <= 1'b1;
        vb_done[ms_vb_free_id]    <= 1'b0;
        vb_written[ms_vb_free_id] <= '0;
        vb_laddr[ms_vb_free_id]   <= ms_vb_alloc_laddr;
      end
      if (ms_vbw_valid) vb_written[ms_vbw_id] <= vb_written[ms_vbw_id] | ms_vbw_wmask;
      if (ms_vb_done_valid) begin
        vb_done[ms_vb_done_id] <= 1'b1;
        if (ms_vb_done_write) begin
          wr_order_aw.push_back({vb_laddr[ms_vb_done_id], ms_vb_done_id});
          wr_order_w.push_back(ms_vb_done_id);
        end else begin
          vb_busy[ms_vb_done_id] <= 1'b0;
        end
      end
      if (aw_fire && wr_order_aw.size() != 0) begin
        void'(wr_order_aw.pop_front());
        id_addr[axi_awid[VB_W-1:0]].push_back(axi_awaddr[PADDR_WIDTH-1:LINE_SHIFT]);
      end
      if (w_fire && axi_wlast && wr_order_w.size() != 0) begin
        vb_busy[w_owner] <= 1'b0;
        void'(wr_order_w.pop_front());
      end
      for (int i = 0; i < NUM_VBUFS; i++) begin
        b_count[i] <= b_count[i] + int'(aw_fire && axi_awid[VB_W-1:0] == i[VB_W-1:0]) -
            int'(b_fire && axi_bid[VB_W-1:0] == i[VB_W-1:0]);
      end
      wpt_count <= wpt_count + int'(ms_vb_alloc) - int'(drop) - int'(b_fire_q);
    end
  end

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_vb_alloc |-> ms_vb_free && !vb_busy[ms_vb_free_id]);

  a_vbw_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_vbw_valid |-> vb_busy[ms_vbw_id] && !vb_done[ms_vbw_id]);

  a_done_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_vb_done_valid |-> vb_busy[ms_vb_done_id] && !vb_done[ms_vb_done_id]);

  // A line written to memory must be whole, or stale words of an earlier
  // victim would reach memory.
  a_done_full_line :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ms_vb_done_valid && ms_vb_done_write |->
                   &(vb_written[ms_vb_done_id] |
                     ((ms_vbw_valid && ms_vbw_id == ms_vb_done_id) ? ms_vbw_wmask : '0)));

  a_aw_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   axi_awvalid |-> aw_pending && axi_awid[VB_W-1:0] == aw_expect[VB_W-1:0] &&
                   axi_awaddr[PADDR_WIDTH-1:LINE_SHIFT] == aw_expect[VB_W+:LADDR_W]);

  a_w_owner :
  assert property (@(posedge clk) disable iff (!rst_n) axi_wvalid |-> w_pending);

  a_b_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) b_fire |-> b_count[axi_bid[VB_W-1:0]] > 0);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(ms_vb_done_valid && ms_vb_done_write && awq_full) && !(wq_push && wq_full));

  // ---------------------------------------------------------------------------
  // W read-ahead
  // ---------------------------------------------------------------------------
  // The output register, the prefetch pair and the read in flight hold every
  // beat read and not yet accepted, at most three.

  a_w_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(w_beats) == int'(w_out_valid) + int'(w_prefetch_count) +
                   int'(w_read_inflight));

  a_w_prefetch_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_prefetch_count != 2'd0 |-> w_out_valid && w_prefetch_count <= 2'd2);

  a_w_no_bubble_burst :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && !axi_wlast |=> axi_wvalid);

  a_w_no_bubble_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
                   w_fire && (w_prefetch_count != 2'd0 || w_read_inflight) |=> axi_wvalid);

  c_w_ready_toggle :
  cover property (@(posedge clk) disable iff (!rst_n)
                  axi_wvalid && !axi_wready ##1 w_fire ##1 axi_wvalid && !axi_wready ##1 w_fire);

  c_w_ready_held :
  cover property (@(posedge clk) disable iff (!rst_n) w_fire ##1 w_fire ##1 w_fire ##1 w_fire);

  // ---------------------------------------------------------------------------
  // Write-pending table
  // ---------------------------------------------------------------------------
  // An entry is held from alloc until the registered B has been looked up,
  // so the table holds exactly the shadow count.

  a_wpt_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(wpt_valid) == wpt_count);

  a_wpt_room :
  assert property (@(posedge clk) disable iff (!rst_n) ms_vb_free |-> $countones(
      wpt_valid
  ) < WPT_DEPTH);

  for (genvar b = 0; b < NUM_VBUFS; b++) begin : g_vb
    wire [WPT_W-1:0] entry = vb_entry[b*WPT_W+:WPT_W];
    a_wpt_entry :
    assert property (@(posedge clk) disable iff (!rst_n)
                     vb_busy[b] |-> wpt_valid[entry] &&
                     wpt_laddr[entry*LADDR_W+:LADDR_W] == vb_laddr[b]);
  end

  wire [WPT_W-1:0] b_entry = list_head[b_id_q*WPT_W+:WPT_W];

  a_wpt_b_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   b_fire_q |-> wpt_valid[b_entry] &&
                   wpt_laddr[b_entry*LADDR_W+:LADDR_W] == b_addr_q);

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------

  c_same_id_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) b_fire && b_count[axi_bid[VB_W-1:0]] > 1);

  c_beat_stall :
  cover property (@(posedge clk) disable iff (!rst_n) axi_rvalid && !axi_rready);

  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
                  w_fire && axi_wlast && axi_awvalid && !axi_awready);

  c_wpt_full :
  cover property (@(posedge clk) disable iff (!rst_n) &wpt_valid);

endmodule

bind shn_llc_miss shn_llc_miss_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .NUM_VBUFS   (NUM_VBUFS),
    .LINE_BYTES  (LINE_BYTES),
    .PADDR_WIDTH (PADDR_WIDTH)
) u_miss_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ms_fill_valid    (ms_fill_valid),
    .ms_fill_trk      (ms_fill_trk),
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
    .ms_vb_done_valid (ms_vb_done_valid),
    .ms_vb_done_id    (ms_vb_done_id),
    .ms_vb_done_write (ms_vb_done_write),
    .ms_rerr_valid    (ms_rerr_valid),
    .ms_werr_valid    (ms_werr_valid),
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
    .axi_ruser        (axi_ruser),
    .wpt_valid        (u_vbuf.ms_wpt_valid_q),
    .wpt_laddr        (u_vbuf.ms_wpt_laddr_q),
    .vb_entry         (u_vbuf.ms_vb_entry_q),
    .list_head        (u_vbuf.ms_list_head_q),
    .arq_push         (u_axi_rd.ms_arq_push),
    .arq_full         (u_axi_rd.ms_arq_full),
    .awq_full         (u_axi_wr.ms_awq_full),
    .wq_push          (u_axi_wr.ms_aw_load),
    .wq_full          (u_axi_wr.ms_wq_full),
    .w_out_valid      (u_axi_wr.ms_out_valid_q),
    .w_prefetch_count (u_axi_wr.ms_pf_count_q),
    .w_read_inflight  (u_axi_wr.ms_rd_inflight_q),
    .w_beats          (u_axi_wr.ms_w_beats_q)
);
