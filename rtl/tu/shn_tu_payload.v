// ============================================================================
// shn_tu_payload.v : translation unit payload sender
// ============================================================================

module shn_tu_payload #(
    parameter CLIENT_ID   = 0,
    parameter LINE_BYTES  = 64,
    parameter PADDR_WIDTH = 48,
    parameter DEPTH       = 2
) (
    clk,
    rst_n,
    pull_valid,
    pull_idx,
    pull_trk,
    pull_slice,
    pull_full,
    pl_idx,
    pl_next_valid,
    pl_next_idx,
    pl_mask,
    pl_line,
    pl_line_be,
    pl_poison,
    pl_valid,
    pl_send,
    pl_flit
);

  `include "shn_msg.vh"
  `include "shn_tu.vh"

  localparam IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam PULL_W = IDX_W + MSG_TRK_W + MSG_SLICE_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  // DataPull from the home
  input wire pull_valid;
  input wire [IDX_W-1:0] pull_idx;
  input wire [MSG_TRK_W-1:0] pull_trk;
  input wire [MSG_SLICE_W-1:0] pull_slice;
  output wire pull_full;

  // entry being sent, read by the parent
  output wire [IDX_W-1:0] pl_idx;
  output wire pl_next_valid;
  output wire [IDX_W-1:0] pl_next_idx;
  input wire [TU_WORDS-1:0] pl_mask;
  input wire [TU_LINE_W-1:0] pl_line;
  input wire [LINE_BYTES-1:0] pl_line_be;
  input wire [TU_GRANULES-1:0] pl_poison;

  // DAT flit
  output wire pl_valid;
  input wire pl_send;
  output reg [DAT_W-1:0] pl_flit;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];

  // ---------------------------------------------------------------------------
  // Pull queue
  // ---------------------------------------------------------------------------
  // Payloads leave in DataPull order, one chunk per flit, only the chunks
  // that hold words of the entry. The head is held in a register in front of
  // the queue, so the head of the next cycle is known one cycle ahead and a
  // parent can read its line early.

  localparam QUEUE_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam ONE_SLOT = (DEPTH == 1);

  wire [PULL_W-1:0] pull_entry = {pull_idx, pull_trk, pull_slice};
  wire [PULL_W-1:0] pullq_first;
  wire pullq_none;
  wire pullq_full;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] pullq_count_unused;
  reg pl_head_valid_q;
  reg [PULL_W-1:0] pl_head_q;
  wire pull_pop;

  wire pullq_empty = !pl_head_valid_q;
  wire pull_take = pull_valid && !pull_full;
  wire head_load = !pl_head_valid_q || pull_pop;
  wire head_from_queue = head_load && !pullq_none;
  wire head_from_pull = head_load && pullq_none && pull_take;

  assign pull_full = pl_head_valid_q && (pullq_full || ONE_SLOT);

  shn_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH(PULL_W)
  ) u_pullq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (pull_take && !head_from_pull),
      .push_data(pull_entry),
      .pop      (head_from_queue),
      .pop_data (pullq_first),
      .full     (pullq_full),
      .empty    (pullq_none),
      .count    (pullq_count_unused)
  );

  // head of the next cycle
  wire [PULL_W-1:0] pl_next = !head_load ? pl_head_q : head_from_queue ? pullq_first : pull_entry;

  assign pl_next_valid = !head_load || head_from_queue || head_from_pull;
  assign pl_next_idx   = pl_next[MSG_TRK_W+MSG_SLICE_W+:IDX_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_head_valid_q <= 1'b0;
      pl_head_q       <= {PULL_W{1'b0}};
    end else if (head_load) begin
      pl_head_valid_q <= head_from_queue || head_from_pull;
      pl_head_q       <= pl_next;
    end
  end

  wire [  MSG_TRK_W-1:0] pl_trk = pl_head_q[MSG_SLICE_W+:MSG_TRK_W];
  wire [MSG_SLICE_W-1:0] pl_slice = pl_head_q[0+:MSG_SLICE_W];

  assign pl_idx = pl_head_q[MSG_TRK_W+MSG_SLICE_W+:IDX_W];

  // ---------------------------------------------------------------------------
  // Chunk choice
  // ---------------------------------------------------------------------------

  reg [TU_CHUNKS-1:0] pl_sent_q;
  reg [TU_CHUNKS-1:0] pl_todo;
  reg [TU_CHUNKS-1:0] pl_pick;
  reg [TU_CHUNK_IDX_W-1:0] pl_chunk;
  integer p;

  always @(*) begin
    for (p = 0; p < TU_CHUNKS; p = p + 1) begin
      pl_todo[p] = (pl_mask[p*MSG_CWORDS+:MSG_CWORDS] != {MSG_CWORDS{1'b0}}) && !pl_sent_q[p];
    end
    pl_pick  = {TU_CHUNKS{1'b0}};
    pl_chunk = {TU_CHUNK_IDX_W{1'b0}};
    for (p = TU_CHUNKS - 1; p >= 0; p = p - 1) begin
      if (pl_todo[p]) begin
        pl_pick    = {TU_CHUNKS{1'b0}};
        pl_pick[p] = 1'b1;
        pl_chunk   = p[TU_CHUNK_IDX_W-1:0];
      end
    end
  end

  wire pl_last = ((pl_todo & ~pl_pick) == {TU_CHUNKS{1'b0}});

  assign pl_valid = !pullq_empty && (pl_todo != {TU_CHUNKS{1'b0}});
  assign pull_pop = (pl_send && pl_last) || (!pullq_empty && (pl_todo == {TU_CHUNKS{1'b0}}));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_sent_q <= {TU_CHUNKS{1'b0}};
    end else if (pull_pop) begin
      pl_sent_q <= {TU_CHUNKS{1'b0}};
    end else if (pl_send) begin
      pl_sent_q <= pl_sent_q | pl_pick;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit
  // ---------------------------------------------------------------------------
  // Byte enables are sent as the parent gives them, not masked with wval,
  // because a CAS also enables its compare lanes, which wval leaves out.

  reg [MSG_CWORDS-1:0] pl_wval;
  reg [MSG_CBYTES-1:0] pl_be;
  reg [MSG_CGRAN-1:0] pl_pois;
  integer g;

  always @(*) begin
    pl_wval = pl_mask[pl_chunk*MSG_CWORDS+:MSG_CWORDS];
    pl_be   = pl_line_be[pl_chunk*MSG_CBYTES+:MSG_CBYTES];
    for (g = 0; g < MSG_CGRAN; g = g + 1) begin
      pl_pois[g] = pl_poison[pl_chunk*MSG_CGRAN+g] && (pl_wval[2*g] || pl_wval[2*g+1]);
    end
    pl_flit = {DAT_W{1'b0}};
    pl_flit[DAT_OP_LSB+:DAT_OP_W] = DAT_PAYLOAD;
    pl_flit[DAT_CLIENT_LSB+:MSG_CLIENT_W] = CLIENT;
    pl_flit[DAT_SLICE_LSB+:MSG_SLICE_W] = pl_slice;
    pl_flit[DAT_TXN_LSB+:MSG_TXN_W] = {1'b1, {(TU_TXN_IDX_W - IDX_W) {1'b0}}, pl_idx};
    pl_flit[DAT_TRK_LSB+:MSG_TRK_W] = pl_trk;
    pl_flit[DAT_CHUNK_LSB+:MSG_CHUNK_W] = tu_chunk_ext(pl_chunk);
    pl_flit[DAT_WVAL_LSB+:MSG_CWORDS] = pl_wval;
    pl_flit[DAT_BE_LSB+:MSG_CBYTES] = pl_be;
    pl_flit[DAT_LAST_LSB] = pl_last;
    pl_flit[DAT_POISON_LSB+:MSG_CGRAN] = pl_pois;
    pl_flit[DAT_DATA_LSB+:MSG_CDATA_W] = pl_line[pl_chunk*MSG_CDATA_W+:MSG_CDATA_W];
  end

endmodule
