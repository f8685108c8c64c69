// ============================================================================
// shn_llc_miss.v : miss and victim unit with AXI4 master
// ============================================================================

module shn_llc_miss #(
    parameter NUM_TRACKERS = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48,
    /* verilator lint_off UNUSEDPARAM */
    // Every slice unit takes the same parameter set. No width here depends on it.
    parameter NUM_SETS     = 512
    /* verilator lint_on UNUSEDPARAM */
) (
    input wire clk,
    input wire rst_n,

    // fill request
    input wire                                                 ms_fill_valid,
    input wire [                     $clog2(NUM_TRACKERS)-1:0] ms_fill_trk,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_fill_laddr,

    // fill beats to the core
    output wire                                                         ms_beat_valid,
    input  wire                                                         ms_beat_ready,
    output wire [                             $clog2(NUM_TRACKERS)-1:0] ms_beat_trk,
    output wire [((LINE_BYTES > 32) ? $clog2(LINE_BYTES / 32) : 1)-1:0] ms_beat_chunk,
    output wire [                                                255:0] ms_beat_data,
    output wire [                                                  3:0] ms_beat_poison,
    output wire                                                         ms_beat_err,
    output wire                                                         ms_beat_last,

    // victim buffer allocation
    output wire                                                 ms_vb_free,
    output wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_free_id,
    input  wire                                                 ms_vb_alloc,
    input  wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_vb_alloc_laddr,
    output wire [         $clog2(NUM_VBUFS + NUM_TRACKERS)-1:0] ms_vb_alloc_entry,

    // victim buffer writes
    input wire                                                 ms_vbw_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vbw_id,
    input wire [                             LINE_BYTES/4-1:0] ms_vbw_wmask,
    input wire [                             LINE_BYTES*8-1:0] ms_vbw_data,
    input wire [                             LINE_BYTES/8-1:0] ms_vbw_poison,

    // victim buffer release
    input wire                                                 ms_vb_done_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input wire                                                 ms_vb_done_write,

    // write-pending lookup
    input  wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_wpt_laddr,
    output wire                                                 ms_wpt_hit,
    output wire                                                 ms_wpt_free,
    output wire                                                 ms_wpt_done_valid,
    output wire [         $clog2(NUM_VBUFS + NUM_TRACKERS)-1:0] ms_wpt_done_entry,
    output wire                                                 ms_wpt_done_err,

    // error events
    output wire                                                 ms_rerr_valid,
    output wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_rerr_laddr,
    output wire [                                          1:0] ms_rerr_resp,
    output wire                                                 ms_werr_valid,
    output wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_werr_laddr,
    output wire [                                          1:0] ms_werr_resp,

    // AXI4 write address
    output wire                   axi_awvalid,
    input  wire                   axi_awready,
    output wire [            5:0] axi_awid,
    output wire [PADDR_WIDTH-1:0] axi_awaddr,
    output wire [            7:0] axi_awlen,
    output wire [            2:0] axi_awsize,
    output wire [            1:0] axi_awburst,

    // AXI4 write data
    output wire         axi_wvalid,
    input  wire         axi_wready,
    output wire [255:0] axi_wdata,
    output wire [ 31:0] axi_wstrb,
    output wire         axi_wlast,
    output wire [  3:0] axi_wuser,

    // AXI4 write response
    input  wire       axi_bvalid,
    output wire       axi_bready,
    input  wire [5:0] axi_bid,
    input  wire [1:0] axi_bresp,

    // AXI4 read address
    output wire                   axi_arvalid,
    input  wire                   axi_arready,
    output wire [            5:0] axi_arid,
    output wire [PADDR_WIDTH-1:0] axi_araddr,
    output wire [            7:0] axi_arlen,
    output wire [            2:0] axi_arsize,
    output wire [            1:0] axi_arburst,

    // AXI4 read data
    input  wire         axi_rvalid,
    output wire         axi_rready,
    input  wire [  5:0] axi_rid,
    input  wire [255:0] axi_rdata,
    input  wire [  1:0] axi_rresp,
    input  wire         axi_rlast,
    input  wire [  3:0] axi_ruser
);

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;

  // ---------------------------------------------------------------------------
  // Internal links
  // ---------------------------------------------------------------------------

  wire [       VB_W-1:0] ms_awld_id;
  wire                   ms_awld_valid;
  wire [    LADDR_W-1:0] ms_awld_laddr;

  wire                   ms_wrd_valid;
  wire [       VB_W-1:0] ms_wrd_id;
  wire [CHUNK_IDX_W-1:0] ms_wrd_chunk;
  wire [          255:0] ms_wrd_data;
  wire [            3:0] ms_wrd_poison;

  wire                   ms_wlast_valid;
  wire [       VB_W-1:0] ms_wlast_id;

  wire                   ms_b_valid;
  wire [       VB_W-1:0] ms_b_id;
  wire [            1:0] ms_b_resp;

  // ---------------------------------------------------------------------------
  // Fill reads
  // ---------------------------------------------------------------------------

  shn_llc_axi_rd #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .LINE_BYTES  (LINE_BYTES),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_axi_rd (
      .clk           (clk),
      .rst_n         (rst_n),
      .ms_fill_valid (ms_fill_valid),
      .ms_fill_trk   (ms_fill_trk),
      .ms_fill_laddr (ms_fill_laddr),
      .ms_beat_valid (ms_beat_valid),
      .ms_beat_ready (ms_beat_ready),
      .ms_beat_trk   (ms_beat_trk),
      .ms_beat_chunk (ms_beat_chunk),
      .ms_beat_data  (ms_beat_data),
      .ms_beat_poison(ms_beat_poison),
      .ms_beat_err   (ms_beat_err),
      .ms_beat_last  (ms_beat_last),
      .ms_rerr_valid (ms_rerr_valid),
      .ms_rerr_laddr (ms_rerr_laddr),
      .ms_rerr_resp  (ms_rerr_resp),
      .axi_arvalid   (axi_arvalid),
      .axi_arready   (axi_arready),
      .axi_arid      (axi_arid),
      .axi_araddr    (axi_araddr),
      .axi_arlen     (axi_arlen),
      .axi_arsize    (axi_arsize),
      .axi_arburst   (axi_arburst),
      .axi_rvalid    (axi_rvalid),
      .axi_rready    (axi_rready),
      .axi_rid       (axi_rid),
      .axi_rdata     (axi_rdata),
      .axi_rresp     (axi_rresp),
      .axi_rlast     (axi_rlast),
      .axi_ruser     (axi_ruser)
  );

  // ---------------------------------------------------------------------------
  // Victim buffers and write-pending table
  // ---------------------------------------------------------------------------

  shn_llc_vbuf #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_BYTES  (LINE_BYTES),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_vbuf (
      .clk              (clk),
      .rst_n            (rst_n),
      .ms_vb_free       (ms_vb_free),
      .ms_vb_free_id    (ms_vb_free_id),
      .ms_vb_alloc      (ms_vb_alloc),
      .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
      .ms_vb_alloc_entry(ms_vb_alloc_entry),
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
      .ms_wpt_done_valid(ms_wpt_done_valid),
      .ms_wpt_done_entry(ms_wpt_done_entry),
      .ms_wpt_done_err  (ms_wpt_done_err),
      .ms_werr_valid    (ms_werr_valid),
      .ms_werr_laddr    (ms_werr_laddr),
      .ms_werr_resp     (ms_werr_resp),
      .ms_awld_valid    (ms_awld_valid),
      .ms_awld_id       (ms_awld_id),
      .ms_awld_laddr    (ms_awld_laddr),
      .ms_wrd_valid     (ms_wrd_valid),
      .ms_wrd_id        (ms_wrd_id),
      .ms_wrd_chunk     (ms_wrd_chunk),
      .ms_wrd_data      (ms_wrd_data),
      .ms_wrd_poison    (ms_wrd_poison),
      .ms_wlast_valid   (ms_wlast_valid),
      .ms_wlast_id      (ms_wlast_id),
      .ms_b_valid       (ms_b_valid),
      .ms_b_id          (ms_b_id),
      .ms_b_resp        (ms_b_resp)
  );

  // ---------------------------------------------------------------------------
  // Victim writes
  // ---------------------------------------------------------------------------

  shn_llc_axi_wr #(
      .NUM_VBUFS  (NUM_VBUFS),
      .LINE_BYTES (LINE_BYTES),
      .PADDR_WIDTH(PADDR_WIDTH)
  ) u_axi_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .ms_vb_done_valid(ms_vb_done_valid),
      .ms_vb_done_id   (ms_vb_done_id),
      .ms_vb_done_write(ms_vb_done_write),
      .ms_awld_valid   (ms_awld_valid),
      .ms_awld_id      (ms_awld_id),
      .ms_awld_laddr   (ms_awld_laddr),
      .ms_wrd_valid    (ms_wrd_valid),
      .ms_wrd_id       (ms_wrd_id),
      .ms_wrd_chunk    (ms_wrd_chunk),
      .ms_wrd_data     (ms_wrd_data),
      .ms_wrd_poison   (ms_wrd_poison),
      .ms_wlast_valid  (ms_wlast_valid),
      .ms_wlast_id     (ms_wlast_id),
      .ms_b_valid      (ms_b_valid),
      .ms_b_id         (ms_b_id),
      .ms_b_resp       (ms_b_resp),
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
      .axi_bresp       (axi_bresp)
  );

endmodule
