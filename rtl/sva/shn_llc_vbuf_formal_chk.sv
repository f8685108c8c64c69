// ============================================================================
// shn_llc_vbuf_formal_chk.sv : write-pending table lookup checks
// ============================================================================

module shn_llc_vbuf_formal_chk #(
    parameter NUM_TRACKERS = 48,
    parameter NUM_VBUFS    = 8,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 48
) (
    input wire                                                 clk,
    input wire                                                 rst_n,
    input wire                                                 ms_vb_free,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_free_id,
    input wire                                                 ms_vb_alloc,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_vb_alloc_laddr,
    input wire                                                 ms_vb_done_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input wire                                                 ms_vb_done_write,
    input wire                                                 ms_wlast_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wlast_id,
    input wire                                                 ms_b_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_b_id,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_wpt_laddr,
    input wire                                                 ms_wpt_hit
);

  localparam LADDR_W = PADDR_WIDTH - ((LINE_BYTES == 128) ? 7 : 6);

  // ---------------------------------------------------------------------------
  // Pending writes
  // ---------------------------------------------------------------------------
  // A line is pending from its allocation until its buffer is dropped or the
  // B of its write arrives. B returns in order per ID.

  logic               buf_live [NUM_VBUFS];
  logic [LADDR_W-1:0] buf_laddr[NUM_VBUFS];
  logic [LADDR_W-1:0] wait_b   [NUM_VBUFS] [$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < NUM_VBUFS; b++) begin
        buf_live[b] <= 1'b0;
        wait_b[b].delete();
      end
    end else begin
      if (ms_b_valid && wait_b[ms_b_id].size() != 0) begin
        void'(wait_b[ms_b_id].pop_front());
      end
      if (ms_wlast_valid) begin
        buf_live[ms_wlast_id] <= 1'b0;
        wait_b[ms_wlast_id].push_back(buf_laddr[ms_wlast_id]);
      end
      if (ms_vb_done_valid && !ms_vb_done_write) begin
        buf_live[ms_vb_done_id] <= 1'b0;
      end
      if (ms_vb_alloc) begin
        buf_live[ms_vb_free_id]  <= 1'b1;
        buf_laddr[ms_vb_free_id] <= ms_vb_alloc_laddr;
      end
    end
  end

  logic pending;

  always_comb begin
    pending = 1'b0;
    for (int b = 0; b < NUM_VBUFS; b++) begin
      if (buf_live[b] && buf_laddr[b] == ms_wpt_laddr) begin
        pending = 1'b1;
      end
      foreach (wait_b[b][k]) begin
        if (wait_b[b][k] == ms_wpt_laddr) begin
          pending = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_wpt_exact :
  assert property (@(posedge clk) disable iff (!rst_n) ms_wpt_hit == pending)
  else
    $error(
        "vbuf: write-pending hit %0b for line %h, %0b expected", ms_wpt_hit, ms_wpt_laddr, pending
    );

endmodule

bind shn_llc_vbuf shn_llc_vbuf_formal_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .NUM_VBUFS   (NUM_VBUFS),
    .LINE_BYTES  (LINE_BYTES),
    .PADDR_WIDTH (PADDR_WIDTH)
) u_vbuf_formal_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ms_vb_free       (ms_vb_free),
    .ms_vb_free_id    (ms_vb_free_id),
    .ms_vb_alloc      (ms_vb_alloc),
    .ms_vb_alloc_laddr(ms_vb_alloc_laddr),
    .ms_vb_done_valid (ms_vb_done_valid),
    .ms_vb_done_id    (ms_vb_done_id),
    .ms_vb_done_write (ms_vb_done_write),
    .ms_wlast_valid   (ms_wlast_valid),
    .ms_wlast_id      (ms_wlast_id),
    .ms_b_valid       (ms_b_valid),
    .ms_b_id          (ms_b_id),
    .ms_wpt_laddr     (ms_wpt_laddr),
    .ms_wpt_hit       (ms_wpt_hit)
);
