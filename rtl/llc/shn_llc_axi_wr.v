// ============================================================================
// shn_llc_axi_wr.v : victim writes, AXI4 AW, W and B channels
// ============================================================================

module shn_llc_axi_wr #(
    parameter NUM_VBUFS   = 8,
    parameter LINE_BYTES  = 64,
    parameter PADDR_WIDTH = 48
) (
    input wire clk,
    input wire rst_n,

    // buffer release
    input wire                                                 ms_vb_done_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input wire                                                 ms_vb_done_write,

    // AW register loaded
    output wire                                                 ms_awld_valid,
    output wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_awld_id,
    input  wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_awld_laddr,

    // W beat read, data one cycle later
    output wire                                                         ms_wrd_valid,
    output wire [        ((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wrd_id,
    output wire [((LINE_BYTES > 32) ? $clog2(LINE_BYTES / 32) : 1)-1:0] ms_wrd_chunk,
    input  wire [                                                255:0] ms_wrd_data,
    input  wire [                                                  3:0] ms_wrd_poison,

    // last W beat accepted
    output wire                                                 ms_wlast_valid,
    output wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wlast_id,

    // write response, registered
    output wire                                                 ms_b_valid,
    output wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_b_id,
    output wire [                                          1:0] ms_b_resp,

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
    input  wire [1:0] axi_bresp
);

  // shared message definitions, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "shn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam BEAT_W = AXI_DATA_W + AXI_USER_W + VB_W + 1;

  localparam integer LAST_CHUNK = CHUNKS - 1;
  localparam [CHUNK_IDX_W-1:0] CHUNK_LAST = LAST_CHUNK[CHUNK_IDX_W-1:0];
  localparam [7:0] BURST_LEN = LAST_CHUNK[7:0];

  reg ms_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_live_q <= 1'b0;
    end else begin
      ms_live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // AW queue and register
  // ---------------------------------------------------------------------------
  // Every buffer is in at most one of the AW queue, the W queue and the W
  // engine, so queues of NUM_VBUFS entries never overflow.

  reg                            ms_aw_valid_q;
  reg  [               VB_W-1:0] ms_aw_id_q;
  reg  [            LADDR_W-1:0] ms_aw_laddr_q;

  wire                           ms_awq_empty;
  wire                           ms_awq_full;
  wire [               VB_W-1:0] ms_awq_head;
  wire [$clog2(NUM_VBUFS+1)-1:0] ms_awq_count_unused;

  wire                           ms_aw_free = !ms_aw_valid_q || axi_awready;
  wire                           ms_aw_load = ms_aw_free && !ms_awq_empty;

  shn_fifo #(
      .DEPTH(NUM_VBUFS),
      .WIDTH(VB_W)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ms_vb_done_valid && ms_vb_done_write),
      .push_data(ms_vb_done_id),
      .pop      (ms_aw_load),
      .pop_data (ms_awq_head),
      .full     (ms_awq_full),
      .empty    (ms_awq_empty),
      .count    (ms_awq_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_aw_valid_q <= 1'b0;
    end else if (ms_aw_free) begin
      ms_aw_valid_q <= ms_aw_load;
    end
  end

  always @(posedge clk) begin
    if (ms_aw_load) begin
      ms_aw_id_q    <= ms_awq_head;
      ms_aw_laddr_q <= ms_awld_laddr;
    end
  end

  assign ms_awld_valid = ms_aw_load;
  assign ms_awld_id    = ms_awq_head;

  assign axi_awvalid   = ms_aw_valid_q;
  assign axi_awid      = {{(AXI_ID_W - VB_W) {1'b0}}, ms_aw_id_q};
  assign axi_awaddr    = {ms_aw_laddr_q, {LINE_SHIFT{1'b0}}};
  assign axi_awlen     = BURST_LEN;
  assign axi_awsize    = AXI_SIZE_32B;
  assign axi_awburst   = AXI_BURST_INCR;

  // ---------------------------------------------------------------------------
  // W queue and read engine
  // ---------------------------------------------------------------------------
  // A buffer enters the W queue when its AW register is loaded, so W data
  // keeps AW order and never waits for awready. The engine reads one chunk
  // per cycle while fewer than W_ROOM beats are read and not yet accepted.

  // The read enable is taken from registers only, because it drives macro
  // pins at 128-byte lines and axi_wready arrives late from outside the
  // slice. Three beats of room keep one read per cycle under a held wready.
  localparam [1:0] W_ROOM = 2'd3;

  wire ms_wq_empty;
  wire ms_wq_full;
  wire [VB_W-1:0] ms_wq_head;
  wire [$clog2(NUM_VBUFS+1)-1:0] ms_wq_count_unused;

  reg ms_eng_active_q;
  reg [VB_W-1:0] ms_eng_id_q;
  reg [CHUNK_IDX_W-1:0] ms_eng_chunk_q;
  reg ms_rd_inflight_q;
  reg [VB_W-1:0] ms_rd_id_q;
  reg ms_rd_last_q;
  reg [1:0] ms_w_beats_q;

  reg ms_out_valid_q;
  reg [BEAT_W-1:0] ms_out_q;

  wire ms_w_take = ms_out_valid_q && axi_wready;
  wire ms_rd_go = ms_live_q && (ms_w_beats_q != W_ROOM) && (ms_eng_active_q || !ms_wq_empty);
  wire [VB_W-1:0] ms_rd_id = ms_eng_active_q ? ms_eng_id_q : ms_wq_head;
  wire [CHUNK_IDX_W-1:0] ms_rd_chunk = ms_eng_active_q ? ms_eng_chunk_q : {CHUNK_IDX_W{1'b0}};
  wire ms_rd_last = (ms_rd_chunk == CHUNK_LAST);
  wire ms_wq_pop = ms_rd_go && !ms_eng_active_q;

  shn_fifo #(
      .DEPTH(NUM_VBUFS),
      .WIDTH(VB_W)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ms_aw_load),
      .push_data(ms_awq_head),
      .pop      (ms_wq_pop),
      .pop_data (ms_wq_head),
      .full     (ms_wq_full),
      .empty    (ms_wq_empty),
      .count    (ms_wq_count_unused)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_eng_active_q  <= 1'b0;
      ms_eng_id_q      <= {VB_W{1'b0}};
      ms_eng_chunk_q   <= {CHUNK_IDX_W{1'b0}};
      ms_rd_inflight_q <= 1'b0;
      ms_rd_id_q       <= {VB_W{1'b0}};
      ms_rd_last_q     <= 1'b0;
    end else begin
      ms_rd_inflight_q <= ms_rd_go;
      if (ms_rd_go) begin
        ms_eng_active_q <= !ms_rd_last;
        ms_eng_id_q     <= ms_rd_id;
        ms_eng_chunk_q  <= ms_rd_chunk + 1'b1;
        ms_rd_id_q      <= ms_rd_id;
        ms_rd_last_q    <= ms_rd_last;
      end
    end
  end

  // beats read and not yet accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_w_beats_q <= 2'd0;
    end else if (ms_rd_go != ms_w_take) begin
      ms_w_beats_q <= ms_rd_go ? (ms_w_beats_q + 2'd1) : (ms_w_beats_q - 2'd1);
    end
  end

  assign ms_wrd_valid = ms_rd_go;
  assign ms_wrd_id    = ms_rd_id;
  assign ms_wrd_chunk = ms_rd_chunk;

  // ---------------------------------------------------------------------------
  // W output and prefetch pair
  // ---------------------------------------------------------------------------
  // A beat read ahead waits in the prefetch pair behind the output register,
  // oldest in slot 0. The pair never overflows, because the output, the pair
  // and the read in flight together hold at most W_ROOM beats.

  reg [1:0] ms_pf_count_q;
  reg [BEAT_W-1:0] ms_pf0_q;
  reg [BEAT_W-1:0] ms_pf1_q;

  wire [BEAT_W-1:0] ms_rd_beat = {ms_wrd_data, ms_wrd_poison, ms_rd_id_q, ms_rd_last_q};
  wire ms_out_open = !ms_out_valid_q || ms_w_take;
  wire ms_pf_empty = (ms_pf_count_q == 2'd0);
  wire ms_pf_pop = ms_out_open && !ms_pf_empty;
  wire ms_pf_push = ms_rd_inflight_q && !(ms_out_open && ms_pf_empty);
  wire ms_pf0_load = ms_pf_pop || (ms_pf_push && ms_pf_empty);
  wire ms_pf1_load = ms_pf_push && (ms_pf_pop ? (ms_pf_count_q == 2'd2) : (ms_pf_count_q == 2'd1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_out_valid_q <= 1'b0;
      ms_pf_count_q  <= 2'd0;
    end else begin
      if (ms_out_open) begin
        ms_out_valid_q <= !ms_pf_empty || ms_rd_inflight_q;
      end
      if (ms_pf_pop != ms_pf_push) begin
        ms_pf_count_q <= ms_pf_push ? (ms_pf_count_q + 2'd1) : (ms_pf_count_q - 2'd1);
      end
    end
  end

  always @(posedge clk) begin
    if (ms_out_open) begin
      ms_out_q <= ms_pf_empty ? ms_rd_beat : ms_pf0_q;
    end
    if (ms_pf0_load) begin
      ms_pf0_q <= (ms_pf_pop && (ms_pf_count_q == 2'd2)) ? ms_pf1_q : ms_rd_beat;
    end
    if (ms_pf1_load) begin
      ms_pf1_q <= ms_rd_beat;
    end
  end

  assign axi_wvalid     = ms_out_valid_q;
  assign axi_wdata      = ms_out_q[BEAT_W-1-:AXI_DATA_W];
  assign axi_wuser      = ms_out_q[VB_W+1+:AXI_USER_W];
  assign axi_wlast      = ms_out_q[0];
  assign axi_wstrb      = {AXI_STRB_W{1'b1}};

  assign ms_wlast_valid = ms_w_take && ms_out_q[0];
  assign ms_wlast_id    = ms_out_q[1+:VB_W];

  // ---------------------------------------------------------------------------
  // B intake
  // ---------------------------------------------------------------------------
  // B is always accepted once out of reset and registered before the table
  // looks up its entry.

  reg            ms_b_valid_q;
  reg [VB_W-1:0] ms_b_id_q;
  reg [     1:0] ms_b_resp_q;

  assign axi_bready = ms_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_b_valid_q <= 1'b0;
    end else begin
      ms_b_valid_q <= axi_bvalid && axi_bready;
    end
  end

  always @(posedge clk) begin
    if (axi_bvalid && axi_bready) begin
      ms_b_id_q   <= axi_bid[VB_W-1:0];
      ms_b_resp_q <= axi_bresp;
    end
  end

  assign ms_b_valid = ms_b_valid_q;
  assign ms_b_id    = ms_b_id_q;
  assign ms_b_resp  = ms_b_resp_q;

  // ---------------------------------------------------------------------------
  // Unused inputs
  // ---------------------------------------------------------------------------

  wire ms_unused = &{1'b0, axi_bid, ms_awq_full, ms_wq_full};

endmodule
