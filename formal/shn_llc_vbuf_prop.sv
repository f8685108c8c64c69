// ============================================================================
// shn_llc_vbuf_prop.sv : victim buffer and write-pending table proof
// ============================================================================

module shn_llc_vbuf_prop #(
    parameter NUM_TRACKERS = 2,
    parameter NUM_VBUFS    = 2,
    parameter LINE_BYTES   = 64,
    parameter PADDR_WIDTH  = 9
) (
    input wire                                                 clk,
    input wire                                                 rst_n,
    input wire                                                 ms_vb_alloc,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_vb_alloc_laddr,
    input wire                                                 ms_vbw_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vbw_id,
    input wire [                             LINE_BYTES/4-1:0] ms_vbw_wmask,
    input wire [                             LINE_BYTES*8-1:0] ms_vbw_data,
    input wire [                             LINE_BYTES/8-1:0] ms_vbw_poison,
    input wire                                                 ms_vb_done_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_vb_done_id,
    input wire                                                 ms_vb_done_write,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] ms_wpt_laddr,
    input wire                                                 ms_awld_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_awld_id,
    input wire                                                 ms_wrd_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wrd_id,
    input wire [                                          0:0] ms_wrd_chunk,
    input wire                                                 ms_wlast_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_wlast_id,
    input wire                                                 ms_b_valid,
    input wire [((NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1)-1:0] ms_b_id,
    input wire [                                          1:0] ms_b_resp,
    input wire [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] symbolic
);

  localparam LADDR_W = PADDR_WIDTH - ((LINE_BYTES == 128) ? 7 : 6);
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;
  localparam WPT_DEPTH = NUM_VBUFS + NUM_TRACKERS;
  localparam OUT_W = $clog2(WPT_DEPTH + 1);

  // buffer stages of the write model
  localparam [1:0] ST_FREE = 2'd0;
  localparam [1:0] ST_FILL = 2'd1;
  localparam [1:0] ST_AW = 2'd2;
  localparam [1:0] ST_W = 2'd3;

  wire               ms_vb_free;
  wire [   VB_W-1:0] ms_vb_free_id;
  wire               ms_wpt_hit;
  wire               ms_wpt_free;
  wire               ms_werr_valid;
  wire [LADDR_W-1:0] ms_werr_laddr;
  wire [        1:0] ms_werr_resp;
  wire [LADDR_W-1:0] ms_awld_laddr;
  wire [      255:0] ms_wrd_data;
  wire [        3:0] ms_wrd_poison;

  shn_llc_vbuf #(
      .NUM_TRACKERS(NUM_TRACKERS),
      .NUM_VBUFS   (NUM_VBUFS),
      .LINE_BYTES  (LINE_BYTES),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Write model
  // ---------------------------------------------------------------------------
  // Each buffer passes fill, AW and W, and a written line then waits for B
  // behind the older writes of its ID. The symbolic line is picked at the
  // start and allocated at most once. The table treats line addresses only by
  // comparison, so one symbolic line stands for every line.

  reg [LADDR_W-1:0] symbolic_q;

  always @(posedge clk) begin
    symbolic_q <= symbolic;
  end

  always @(*) begin
    if (started_q) assume (symbolic == symbolic_q);
  end

  reg [      1:0] stage_q  [0:NUM_VBUFS-1];
  reg [OUT_W-1:0] waiting_q[0:NUM_VBUFS-1];

  // symbolic write: not yet, in its buffer, waiting for B, finished
  localparam [1:0] SYM_NONE = 2'd0;
  localparam [1:0] SYM_BUF = 2'd1;
  localparam [1:0] SYM_B = 2'd2;
  localparam [1:0] SYM_DONE = 2'd3;

  reg [      1:0] sym_state_q;
  reg [ VB_W-1:0] sym_id_q;
  reg [OUT_W-1:0] sym_ahead_q;

  // legal use by the miss unit
  always @(*) begin
    assume (!ms_vb_alloc || ms_vb_free);
    assume (!ms_vb_done_valid || stage_q[ms_vb_done_id] == ST_FILL);
    assume (!ms_awld_valid || stage_q[ms_awld_id] == ST_AW);
    assume (!ms_wlast_valid || stage_q[ms_wlast_id] == ST_W);
    assume (!ms_b_valid || waiting_q[ms_b_id] != {OUT_W{1'b0}});
    assume (!(ms_vb_done_valid && ms_awld_valid && ms_vb_done_id == ms_awld_id));
    assume (!(ms_awld_valid && ms_wlast_valid && ms_awld_id == ms_wlast_id));
    assume (!ms_vb_alloc || ms_vb_alloc_laddr != symbolic || sym_state_q == SYM_NONE);
  end

  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < NUM_VBUFS; b = b + 1) begin
        stage_q[b]   <= ST_FREE;
        waiting_q[b] <= {OUT_W{1'b0}};
      end
    end else begin
      for (b = 0; b < NUM_VBUFS; b = b + 1) begin
        if (ms_vb_alloc && ms_vb_free_id == b) begin
          stage_q[b] <= ST_FILL;
        end else if (ms_vb_done_valid && ms_vb_done_id == b) begin
          stage_q[b] <= ms_vb_done_write ? ST_AW : ST_FREE;
        end else if (ms_awld_valid && ms_awld_id == b) begin
          stage_q[b] <= ST_W;
        end else if (ms_wlast_valid && ms_wlast_id == b) begin
          stage_q[b] <= ST_FREE;
        end
        waiting_q[b] <= waiting_q[b] + (ms_wlast_valid && ms_wlast_id == b) - (ms_b_valid && ms_b_id == b);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_state_q <= SYM_NONE;
      sym_id_q    <= {VB_W{1'b0}};
      sym_ahead_q <= {OUT_W{1'b0}};
    end else begin
      case (sym_state_q)
        SYM_NONE: begin
          if (ms_vb_alloc && ms_vb_alloc_laddr == symbolic) begin
            sym_state_q <= SYM_BUF;
            sym_id_q    <= ms_vb_free_id;
          end
        end
        SYM_BUF: begin
          if (ms_vb_done_valid && ms_vb_done_id == sym_id_q && !ms_vb_done_write) begin
            sym_state_q <= SYM_DONE;
          end else if (ms_wlast_valid && ms_wlast_id == sym_id_q) begin
            sym_state_q <= SYM_B;
            sym_ahead_q <= waiting_q[sym_id_q] - (ms_b_valid && ms_b_id == sym_id_q);
          end
        end
        SYM_B: begin
          if (ms_b_valid && ms_b_id == sym_id_q) begin
            if (sym_ahead_q == {OUT_W{1'b0}}) begin
              sym_state_q <= SYM_DONE;
            end else begin
              sym_ahead_q <= sym_ahead_q - 1'b1;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // writes in the model
  reg [OUT_W:0] outstanding;
  reg           any_free;

  always @(*) begin
    outstanding = {(OUT_W + 1) {1'b0}};
    any_free    = 1'b0;
    for (b = 0; b < NUM_VBUFS; b = b + 1) begin
      outstanding = outstanding + (stage_q[b] != ST_FREE) + waiting_q[b];
      any_free    = any_free || (stage_q[b] == ST_FREE);
    end
  end

  wire sym_pending = (sym_state_q == SYM_BUF) || (sym_state_q == SYM_B);

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_alloc_once :
  assert property (@(posedge clk) !rst_n || !ms_vb_alloc || stage_q[ms_vb_free_id] == ST_FREE);

  a_symbolic_queued :
  assert property (@(posedge clk) !rst_n || sym_state_q != SYM_B || sym_ahead_q < waiting_q[sym_id_q]);

  a_free_flag :
  assert property (@(posedge clk) !rst_n || ms_vb_free == (any_free && outstanding < WPT_DEPTH));

  a_wpt_exact :
  assert property (@(posedge clk) !rst_n || ms_wpt_laddr != symbolic || ms_wpt_hit == sym_pending);

endmodule
