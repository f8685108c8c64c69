// ============================================================================
// shn_llc_vbuf.v : victim buffers and write-pending table
// ============================================================================

module shn_llc_vbuf #(
    parameter NUM_TRACKERS = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48
) (
    input wire clk,
    input wire rst_n,

    // allocation
    output wire                                                 ms_vb_free,
    output reg  [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_free_id,
    input  wire                                                 ms_vb_alloc,
    input  wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_vb_alloc_laddr,
    output wire [         $clog2(NUM_VBUFS + NUM_TRACKERS)-1:0] ms_vb_alloc_entry,

    // buffer writes
    input wire                                                 ms_vbw_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vbw_id,
    input wire [                             LINE_BYTES/4-1:0] ms_vbw_wmask,
    input wire [                             LINE_BYTES*8-1:0] ms_vbw_data,
    input wire [                             LINE_BYTES/8-1:0] ms_vbw_poison,

    // release
    input wire                                                 ms_vb_done_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input wire                                                 ms_vb_done_write,

    // write-pending lookup
    input  wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_wpt_laddr,
    output reg                                                  ms_wpt_hit,
    output wire                                                 ms_wpt_free,

    // table entry released by its B response
    output wire                                        ms_wpt_done_valid,
    output wire [$clog2(NUM_VBUFS + NUM_TRACKERS)-1:0] ms_wpt_done_entry,
    output wire                                        ms_wpt_done_err,

    // write error event
    output wire                                                 ms_werr_valid,
    output wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_werr_laddr,
    output wire [                                          1:0] ms_werr_resp,

    // AW register loaded
    input  wire                                                 ms_awld_valid,
    input  wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_awld_id,
    output wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_awld_laddr,

    // W beat read, data one cycle later
    input  wire                                                         ms_wrd_valid,
    input  wire [        ((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wrd_id,
    input  wire [((LINE_BYTES > 32) ? $clog2(LINE_BYTES / 32) : 1)-1:0] ms_wrd_chunk,
    output reg  [                                                255:0] ms_wrd_data,
    output wire [                                                  3:0] ms_wrd_poison,

    // last W beat accepted
    input wire                                                 ms_wlast_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wlast_id,

    // write response
    input wire                                                 ms_b_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_b_id,
    input wire [                                          1:0] ms_b_resp
);

  // shared message definitions, most of them used by other units
  /* verilator lint_off UNUSEDPARAM */
  `include "shn_msg.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam GRANULES = LINE_BYTES / 8;
  localparam CHUNKS = LINE_BYTES / 32;
  localparam CHUNK_IDX_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1;
  localparam CHUNK_WORDS = 8;
  localparam CHUNK_GRAN = 4;

  // One entry for every buffer plus one for every write that has left its
  // buffer and still waits for B. Misses are limited by the trackers, so
  // NUM_TRACKERS writes in flight cover a full memory latency of victims.
  localparam WPT_DEPTH = NUM_VBUFS + NUM_TRACKERS;
  localparam WPT_W = $clog2(WPT_DEPTH);

  // ---------------------------------------------------------------------------
  // Free buffer and free table entry
  // ---------------------------------------------------------------------------

  reg [NUM_VBUFS-1:0] ms_vb_busy_q;
  reg [WPT_DEPTH-1:0] ms_wpt_valid_q;
  reg [    WPT_W-1:0] ms_wpt_free_idx;

  always @(*) begin : pick_buffer
    integer i;
    ms_vb_free_id = {VB_W{1'b0}};
    for (i = NUM_VBUFS - 1; i >= 0; i = i - 1) begin
      if (!ms_vb_busy_q[i]) begin
        ms_vb_free_id = i[VB_W-1:0];
      end
    end
  end

  always @(*) begin : pick_entry
    integer i;
    ms_wpt_free_idx = {WPT_W{1'b0}};
    for (i = WPT_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!ms_wpt_valid_q[i]) begin
        ms_wpt_free_idx = i[WPT_W-1:0];
      end
    end
  end

  assign ms_vb_free = !(&ms_vb_busy_q) && !(&ms_wpt_valid_q);
  assign ms_vb_alloc_entry = ms_wpt_free_idx;

  // ---------------------------------------------------------------------------
  // Buffer state
  // ---------------------------------------------------------------------------

  reg  [ NUM_VBUFS*LADDR_W-1:0] ms_vb_laddr_q;
  reg  [   NUM_VBUFS*WPT_W-1:0] ms_vb_entry_q;
  reg  [NUM_VBUFS*GRANULES-1:0] ms_vb_poison_q;

  wire                          ms_drop = ms_vb_done_valid && !ms_vb_done_write;
  wire [             WPT_W-1:0] ms_drop_entry = ms_vb_entry_q[ms_vb_done_id*WPT_W+:WPT_W];

  genvar b;
  generate
    for (b = 0; b < NUM_VBUFS; b = b + 1) begin : g_buffer
      localparam [VB_W-1:0] ID = b;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ms_vb_busy_q[b] <= 1'b0;
        end else if (ms_vb_alloc && (ms_vb_free_id == ID)) begin
          ms_vb_busy_q[b] <= 1'b1;
        end else if ((ms_drop && (ms_vb_done_id == ID)) || (ms_wlast_valid && (ms_wlast_id == ID))) begin
          ms_vb_busy_q[b] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ms_vb_alloc) begin
      ms_vb_laddr_q[ms_vb_free_id*LADDR_W+:LADDR_W] <= ms_vb_alloc_laddr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_vb_entry_q <= {(NUM_VBUFS * WPT_W) {1'b0}};
    end else if (ms_vb_alloc) begin
      ms_vb_entry_q[ms_vb_free_id*WPT_W+:WPT_W] <= ms_wpt_free_idx;
    end
  end

  assign ms_awld_laddr = ms_vb_laddr_q[ms_awld_id*LADDR_W+:LADDR_W];

  // ---------------------------------------------------------------------------
  // Poison merge
  // ---------------------------------------------------------------------------
  // A granule written in full takes the new poison bit. A granule written in
  // part also keeps its old poison, because its other word is unchanged.

  reg [GRANULES-1:0] ms_vbw_poison_new;

  always @(*) begin : poison_merge
    integer g;
    for (g = 0; g < GRANULES; g = g + 1) begin
      if (ms_vbw_wmask[2*g] && ms_vbw_wmask[2*g+1]) begin
        ms_vbw_poison_new[g] = ms_vbw_poison[g];
      end else if (ms_vbw_wmask[2*g] || ms_vbw_wmask[2*g+1]) begin
        ms_vbw_poison_new[g] = ms_vbw_poison[g] || ms_vb_poison_q[ms_vbw_id*GRANULES+g];
      end else begin
        ms_vbw_poison_new[g] = ms_vb_poison_q[ms_vbw_id*GRANULES+g];
      end
    end
  end

  generate
    for (b = 0; b < NUM_VBUFS; b = b + 1) begin : g_poison
      localparam [VB_W-1:0] ID = b;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ms_vb_poison_q[b*GRANULES+:GRANULES] <= {GRANULES{1'b0}};
        end else if (ms_vb_alloc && (ms_vb_free_id == ID)) begin
          ms_vb_poison_q[b*GRANULES+:GRANULES] <= {GRANULES{1'b0}};
        end else if (ms_vbw_valid && (ms_vbw_id == ID)) begin
          ms_vb_poison_q[b*GRANULES+:GRANULES] <= ms_vbw_poison_new;
        end
      end
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Buffer data
  // ---------------------------------------------------------------------------
  // One RAM holds every chunk, so that a 128-byte line store maps to macros
  // as a whole. The word mask selects the chunks a write touches. The write
  // is registered in the RAM wrapper, whose bypass still gives a W beat read
  // in the next cycle the written words.

  wire [CHUNKS*AXI_DATA_W-1:0] ms_vb_rdata;
  reg  [      CHUNK_IDX_W-1:0] ms_wrd_chunk_q;
  reg  [       AXI_USER_W-1:0] ms_wrd_poison_q;

  shn_ram_1r1w_lw #(
      .DEPTH  (NUM_VBUFS),
      .WIDTH  (CHUNKS * AXI_DATA_W),
      .WMASK_W(CHUNKS * CHUNK_WORDS)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ms_wrd_valid),
      .raddr(ms_wrd_id),
      .rdata(ms_vb_rdata),
      .we   (ms_vbw_valid && (|ms_vbw_wmask)),
      .waddr(ms_vbw_id),
      .wdata(ms_vbw_data),
      .wmask(ms_vbw_wmask)
  );

  always @(posedge clk) begin
    if (ms_wrd_valid) begin
      ms_wrd_chunk_q  <= ms_wrd_chunk;
      ms_wrd_poison_q <= ms_vb_poison_q[ms_wrd_id*GRANULES+ms_wrd_chunk*CHUNK_GRAN+:CHUNK_GRAN];
    end
  end

  always @(*) begin : chunk_select
    integer i;
    ms_wrd_data = ms_vb_rdata[AXI_DATA_W-1:0];
    for (i = 1; i < CHUNKS; i = i + 1) begin
      if (ms_wrd_chunk_q == i[CHUNK_IDX_W-1:0]) begin
        ms_wrd_data = ms_vb_rdata[i*AXI_DATA_W+:AXI_DATA_W];
      end
    end
  end

  assign ms_wrd_poison = ms_wrd_poison_q;

  // ---------------------------------------------------------------------------
  // Write-pending table
  // ---------------------------------------------------------------------------
  // A buffer can be reused after its last W beat, so one AXI ID can have
  // several writes waiting for B. B returns in order per ID, so the entries
  // of each ID are kept in a linked list in AW order and B takes the head.

  reg  [WPT_DEPTH*LADDR_W-1:0] ms_wpt_laddr_q;
  reg  [  WPT_DEPTH*WPT_W-1:0] ms_wpt_next_q;
  reg  [  NUM_VBUFS*WPT_W-1:0] ms_list_head_q;
  reg  [  NUM_VBUFS*WPT_W-1:0] ms_list_tail_q;
  reg  [        NUM_VBUFS-1:0] ms_list_busy_q;

  wire [            WPT_W-1:0] ms_b_entry = ms_list_head_q[ms_b_id*WPT_W+:WPT_W];
  wire [            WPT_W-1:0] ms_awld_entry = ms_vb_entry_q[ms_awld_id*WPT_W+:WPT_W];

  always @(*) begin : lookup
    integer i;
    ms_wpt_hit = 1'b0;
    for (i = 0; i < WPT_DEPTH; i = i + 1) begin
      if (ms_wpt_valid_q[i] && (ms_wpt_laddr_q[i*LADDR_W+:LADDR_W] == ms_wpt_laddr)) begin
        ms_wpt_hit = 1'b1;
      end
    end
  end

  genvar e;
  generate
    for (e = 0; e < WPT_DEPTH; e = e + 1) begin : g_entry
      localparam [WPT_W-1:0] IDX = e;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ms_wpt_valid_q[e] <= 1'b0;
        end else if (ms_vb_alloc && (ms_wpt_free_idx == IDX)) begin
          ms_wpt_valid_q[e] <= 1'b1;
        end else if ((ms_drop && (ms_drop_entry == IDX)) || (ms_b_valid && (ms_b_entry == IDX))) begin
          ms_wpt_valid_q[e] <= 1'b0;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (ms_vb_alloc) begin
      ms_wpt_laddr_q[ms_wpt_free_idx*LADDR_W+:LADDR_W] <= ms_vb_alloc_laddr;
    end
  end

  // per-ID lists
  reg [NUM_VBUFS-1:0] ms_list_pop;
  reg [NUM_VBUFS-1:0] ms_list_push;
  reg [NUM_VBUFS-1:0] ms_list_empty_after_pop;

  always @(*) begin : list_events
    integer i;
    for (i = 0; i < NUM_VBUFS; i = i + 1) begin
      ms_list_pop[i] = ms_b_valid && (ms_b_id == i[VB_W-1:0]);
      ms_list_push[i] = ms_awld_valid && (ms_awld_id == i[VB_W-1:0]);
      ms_list_empty_after_pop[i] = !ms_list_busy_q[i] || (ms_list_pop[i] &&
          (ms_list_head_q[i*WPT_W+:WPT_W] == ms_list_tail_q[i*WPT_W+:WPT_W]));
    end
  end

  generate
    for (b = 0; b < NUM_VBUFS; b = b + 1) begin : g_list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ms_list_busy_q[b]              <= 1'b0;
          ms_list_head_q[b*WPT_W+:WPT_W] <= {WPT_W{1'b0}};
          ms_list_tail_q[b*WPT_W+:WPT_W] <= {WPT_W{1'b0}};
        end else begin
          if (ms_list_push[b]) begin
            ms_list_busy_q[b]              <= 1'b1;
            ms_list_tail_q[b*WPT_W+:WPT_W] <= ms_awld_entry;
          end else if (ms_list_pop[b]) begin
            ms_list_busy_q[b] <= !ms_list_empty_after_pop[b];
          end
          if (ms_list_push[b] && ms_list_empty_after_pop[b]) begin
            ms_list_head_q[b*WPT_W+:WPT_W] <= ms_awld_entry;
          end else if (ms_list_pop[b]) begin
            ms_list_head_q[b*WPT_W+:WPT_W] <= ms_wpt_next_q[ms_b_entry*WPT_W+:WPT_W];
          end
        end
      end
    end
  endgenerate

  // The link from the old tail is written only when the list stays non-empty.
  wire [WPT_W-1:0] ms_awld_tail = ms_list_tail_q[ms_awld_id*WPT_W+:WPT_W];
  wire ms_link_write = ms_awld_valid && !ms_list_empty_after_pop[ms_awld_id];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_wpt_next_q <= {(WPT_DEPTH * WPT_W) {1'b0}};
    end else if (ms_link_write) begin
      ms_wpt_next_q[ms_awld_tail*WPT_W+:WPT_W] <= ms_awld_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Table events
  // ---------------------------------------------------------------------------

  reg               ms_wpt_free_q;
  reg               ms_wpt_done_valid_q;
  reg [  WPT_W-1:0] ms_wpt_done_entry_q;
  reg               ms_wpt_done_err_q;
  reg               ms_werr_valid_q;
  reg [LADDR_W-1:0] ms_werr_laddr_q;
  reg [        1:0] ms_werr_resp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ms_wpt_free_q       <= 1'b0;
      ms_wpt_done_valid_q <= 1'b0;
      ms_wpt_done_entry_q <= {WPT_W{1'b0}};
      ms_wpt_done_err_q   <= 1'b0;
      ms_werr_valid_q     <= 1'b0;
    end else begin
      ms_wpt_done_valid_q <= ms_b_valid;
      ms_wpt_done_entry_q <= ms_b_entry;
      ms_wpt_done_err_q <= ms_b_valid && (ms_b_resp != AXI_RESP_OKAY);
      ms_wpt_free_q <= ms_drop || ms_b_valid;
      ms_werr_valid_q <= ms_b_valid && (ms_b_resp != AXI_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (ms_b_valid) begin
      ms_werr_laddr_q <= ms_wpt_laddr_q[ms_b_entry*LADDR_W+:LADDR_W];
      ms_werr_resp_q  <= ms_b_resp;
    end
  end

  assign ms_wpt_free = ms_wpt_free_q;

  assign ms_wpt_done_valid = ms_wpt_done_valid_q;
  assign ms_wpt_done_entry = ms_wpt_done_entry_q;
  assign ms_wpt_done_err = ms_wpt_done_err_q;
  assign ms_werr_valid = ms_werr_valid_q;
  assign ms_werr_laddr = ms_werr_laddr_q;
  assign ms_werr_resp = ms_werr_resp_q;

endmodule
