// ============================================================================
// shn_llc_axi_rd.v : fill reads, AXI4 AR and R channels
// ============================================================================

module shn_llc_axi_rd #(
    parameter NUM_TRACKERS = 48,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48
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

    // read error event
    output wire                                                 ms_rerr_valid,
    output wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_rerr_laddr,
    output wire [                                          1:0] ms_rerr_resp,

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

  // shared message definitions, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "shn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam AR_ENTRY_W = TRK_W + LADDR_W;
  localparam BEAT_W = TRK_W + CHUNK_IDX_W + AXI_DATA_W + AXI_USER_W + 2;

  localparam integer LAST_CHUNK = CHUNKS - 1;
  localparam [CHUNK_IDX_W-1:0] CHUNK_LAST = LAST_CHUNK[CHUNK_IDX_W-1:0];
  localparam [7:0] BURST_LEN = LAST_CHUNK[7:0];

  // ---------------------------------------------------------------------------
  // Fill address store
  // ---------------------------------------------------------------------------
  // Each tracker's line address is kept for the error report. A tracker
  // cannot request a new fill before the last beat of its previous one has
  // reached the core, so the report read never meets a write of its row.

  wire             ms_rerr_re;
  wire [TRK_W-1:0] ms_rerr_trk;

  shn_ram_1r1w #(
      .DEPTH  (NUM_TRACKERS),
      .WIDTH  (LADDR_W),
      .WMASK_W(1)
  ) u_fill_addr (
      .clk  (clk),
      .re   (ms_rerr_re),
      .raddr(ms_rerr_trk),
      .rdata(ms_rerr_laddr),
      .we   (ms_fill_valid),
      .waddr(ms_fill_trk),
      .wdata(ms_fill_laddr),
      .wmask(1'b1)
  );

  // ---------------------------------------------------------------------------
  // AR queue
  // ---------------------------------------------------------------------------
  // A fill goes straight to the AR register when the queue is empty and the
  // register is free, so AR is valid in the cycle after the request.

  reg                               ms_ar_valid_q;
  reg  [                 TRK_W-1:0] ms_ar_trk_q;
  reg  [               LADDR_W-1:0] ms_ar_laddr_q;

  wire                              ms_arq_empty;
  wire                              ms_arq_full;
  wire [            AR_ENTRY_W-1:0] ms_arq_head;
  wire [$clog2(NUM_TRACKERS+1)-1:0] ms_arq_count_unused;

  wire                              ms_ar_free = !ms_ar_valid_q || axi_arready;
  wire                              ms_ar_from_queue = ms_ar_free && !ms_arq_empty;
  wire                              ms_ar_from_fill = ms_ar_free && ms_arq_empty && ms_fill_valid;
  wire                              ms_arq_push = ms_fill_valid && !ms_ar_from_fill;

  shn_fifo #(
      .DEPTH(NUM_TRACKERS),
      .WIDTH(AR_ENTRY_W)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ms_arq_push),
      .push_data({ms_fill_trk, ms_fill_laddr}),
      .pop      (ms_ar_from_queue),
      .pop_data (ms_arq_head),
      .full     (ms_arq_full),
      .empty    (ms_arq_empty),
      .count    (ms_arq_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_ar_valid_q <= 1'b0;
    end else if (ms_ar_free) begin
      ms_ar_valid_q <= ms_ar_from_queue || ms_ar_from_fill;
    end
  end

  always @(posedge clk) begin
    if (ms_ar_from_queue) begin
      ms_ar_trk_q   <= ms_arq_head[LADDR_W+:TRK_W];
      ms_ar_laddr_q <= ms_arq_head[LADDR_W-1:0];
    end else if (ms_ar_from_fill) begin
      ms_ar_trk_q   <= ms_fill_trk;
      ms_ar_laddr_q <= ms_fill_laddr;
    end
  end

  assign axi_arvalid = ms_ar_valid_q;
  assign axi_arid    = {{(AXI_ID_W - TRK_W) {1'b0}}, ms_ar_trk_q};
  assign axi_araddr  = {ms_ar_laddr_q, {LINE_SHIFT{1'b0}}};
  assign axi_arlen   = BURST_LEN;
  assign axi_arsize  = AXI_SIZE_32B;
  assign axi_arburst = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // R intake
  // ---------------------------------------------------------------------------
  // Beats of different IDs may interleave, so the chunk index and the error
  // seen so far are kept per tracker. The burst length is fixed, so rlast is
  // not needed here, and the bound checker compares it against the count.

  reg ms_live_q;
  reg ms_skid_valid_q;
  reg [NUM_TRACKERS*CHUNK_IDX_W-1:0] ms_beat_cnt_q;
  reg [NUM_TRACKERS-1:0] ms_fill_err_q;
  reg [NUM_TRACKERS*2-1:0] ms_fill_resp_q;

  wire ms_r_take = axi_rvalid && axi_rready;
  wire [TRK_W-1:0] ms_r_trk = axi_rid[TRK_W-1:0];
  wire [CHUNK_IDX_W-1:0] ms_r_chunk = ms_beat_cnt_q[ms_r_trk*CHUNK_IDX_W+:CHUNK_IDX_W];
  wire ms_r_last = (ms_r_chunk == CHUNK_LAST);
  wire ms_r_err = (axi_rresp != AXI_RESP_OKAY);
  wire ms_r_fill_err = ms_r_err || ms_fill_err_q[ms_r_trk];
  wire [1:0] ms_r_first_resp = ms_fill_err_q[ms_r_trk] ? ms_fill_resp_q[ms_r_trk*2+:2] : axi_rresp;
  wire [BEAT_W-1:0] ms_r_beat = {ms_r_trk, ms_r_chunk, axi_rdata, axi_ruser, ms_r_err, ms_r_last};

  assign axi_rready = ms_live_q && !ms_skid_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_live_q <= 1'b0;
    end else begin
      ms_live_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_beat_cnt_q  <= {(NUM_TRACKERS * CHUNK_IDX_W) {1'b0}};
      ms_fill_err_q  <= {NUM_TRACKERS{1'b0}};
      ms_fill_resp_q <= {(NUM_TRACKERS * 2) {1'b0}};
    end else if (ms_r_take) begin
      ms_beat_cnt_q[ms_r_trk*CHUNK_IDX_W+:CHUNK_IDX_W] <= ms_r_last ? {CHUNK_IDX_W{1'b0}} :
          ms_r_chunk + 1'b1;
      ms_fill_err_q[ms_r_trk] <= ms_r_fill_err && !ms_r_last;
      ms_fill_resp_q[ms_r_trk*2+:2] <= ms_r_first_resp;
    end
  end

  // ---------------------------------------------------------------------------
  // Read error report
  // ---------------------------------------------------------------------------
  // One report per fill, the cycle after its last beat is taken from R, with
  // the response of its first failing beat.

  reg       ms_rerr_valid_q;
  reg [1:0] ms_rerr_resp_q;

  assign ms_rerr_re  = ms_r_take && ms_r_last && ms_r_fill_err;
  assign ms_rerr_trk = ms_r_trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_rerr_valid_q <= 1'b0;
      ms_rerr_resp_q  <= AXI_RESP_OKAY;
    end else begin
      ms_rerr_valid_q <= ms_rerr_re;
      if (ms_rerr_re) begin
        ms_rerr_resp_q <= ms_r_first_resp;
      end
    end
  end

  assign ms_rerr_valid = ms_rerr_valid_q;
  assign ms_rerr_resp  = ms_rerr_resp_q;

  // ---------------------------------------------------------------------------
  // Beat output and skid
  // ---------------------------------------------------------------------------
  // rready comes from a register, so the core's ready reaches R one cycle
  // late and a beat taken in that cycle waits in the skid register.

  reg               ms_beat_valid_q;
  reg  [BEAT_W-1:0] ms_beat_q;
  reg  [BEAT_W-1:0] ms_skid_q;

  wire              ms_out_open = !ms_beat_valid_q || ms_beat_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_beat_valid_q <= 1'b0;
      ms_skid_valid_q <= 1'b0;
    end else begin
      if (ms_out_open) begin
        ms_beat_valid_q <= ms_skid_valid_q || ms_r_take;
      end
      if (ms_skid_valid_q) begin
        ms_skid_valid_q <= !ms_out_open;
      end else begin
        ms_skid_valid_q <= ms_r_take && !ms_out_open;
      end
    end
  end

  always @(posedge clk) begin
    if (ms_out_open) begin
      ms_beat_q <= ms_skid_valid_q ? ms_skid_q : ms_r_beat;
    end
    if (ms_r_take && !ms_out_open) begin
      ms_skid_q <= ms_r_beat;
    end
  end

  assign ms_beat_valid  = ms_beat_valid_q;
  assign ms_beat_trk    = ms_beat_q[BEAT_W-1-:TRK_W];
  assign ms_beat_chunk  = ms_beat_q[BEAT_W-TRK_W-1-:CHUNK_IDX_W];
  assign ms_beat_data   = ms_beat_q[AXI_USER_W+2+:AXI_DATA_W];
  assign ms_beat_poison = ms_beat_q[2+:AXI_USER_W];
  assign ms_beat_err    = ms_beat_q[1];
  assign ms_beat_last   = ms_beat_q[0];

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------

  wire ms_unused = &{1'b0, axi_rlast, axi_rid, ms_arq_full};

endmodule
