// ============================================================================
// shn_gpu_tu_req.v : GPU translation unit request issue
// ============================================================================

module shn_gpu_tu_req #(
    parameter CLIENT_ID     = 0,
    parameter LINE_BYTES    = 64,
    parameter PADDR_WIDTH   = 48,
    parameter MISS_ENTRIES  = 8,
    parameter WRITE_ENTRIES = 8
) (
    clk,
    rst_n,
    link_up,
    crd_ok,
    push_miss,
    push_miss_idx,
    push_wr,
    push_wr_idx,
    reqq_miss,
    ms_mask,
    ms_laddr,
    reqq_wr,
    wr_atomic,
    wr_mask,
    wr_laddr,
    wr_amo_op,
    wr_amo_size,
    send_gen,
    lnk_req_valid,
    lnk_req_flit
);

  `include "shn_msg.vh"
  `include "shn_tu.vh"

  localparam MISS_W = (MISS_ENTRIES > 1) ? $clog2(MISS_ENTRIES) : 1;
  localparam WR_W = (WRITE_ENTRIES > 1) ? $clog2(WRITE_ENTRIES) : 1;
  localparam ENT_W = (MISS_W > WR_W) ? MISS_W : WR_W;
  localparam REQQ_DEPTH = MISS_ENTRIES + WRITE_ENTRIES;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  input wire link_up;
  input wire crd_ok;

  // allocations, in order
  input wire push_miss;
  input wire [MISS_W-1:0] push_miss_idx;
  input wire push_wr;
  input wire [WR_W-1:0] push_wr_idx;

  // queue head and the entry it names
  output wire [MISS_W-1:0] reqq_miss;
  input wire [TU_WORDS-1:0] ms_mask;
  input wire [TU_LADDR_W-1:0] ms_laddr;
  output wire [WR_W-1:0] reqq_wr;
  input wire wr_atomic;
  input wire [TU_WORDS-1:0] wr_mask;
  input wire [TU_LADDR_W-1:0] wr_laddr;
  input wire [MSG_AMO_OP_W-1:0] wr_amo_op;
  input wire wr_amo_size;

  output wire send_gen;
  output reg lnk_req_valid;
  output reg [REQ_W-1:0] lnk_req_flit;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];

  // ---------------------------------------------------------------------------
  // Issue queue
  // ---------------------------------------------------------------------------
  // ReqV and writes leave in the order the L1 issued them.


  wire [ENT_W:0] reqq_head;
  wire reqq_empty;
  wire reqq_full_unused;
  wire [$clog2(REQQ_DEPTH+1)-1:0] reqq_count_unused;
  wire [ENT_W:0] reqq_push_data = push_miss ? {1'b0, {(ENT_W - MISS_W) {1'b0}}, push_miss_idx}
                                            : {1'b1, {(ENT_W - WR_W) {1'b0}}, push_wr_idx};

  shn_fifo #(
      .DEPTH(REQQ_DEPTH),
      .WIDTH(ENT_W + 1)
  ) u_reqq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push_miss || push_wr),
      .push_data(reqq_push_data),
      .pop      (send_gen),
      .pop_data (reqq_head),
      .full     (reqq_full_unused),
      .empty    (reqq_empty),
      .count    (reqq_count_unused)
  );

  assign send_gen = link_up && !reqq_empty && crd_ok;

  wire reqq_write = reqq_head[ENT_W];
  assign reqq_miss = reqq_head[MISS_W-1:0];
  assign reqq_wr   = reqq_head[WR_W-1:0];

  reg [REQ_W-1:0] req_flit;
  always @(*) begin
    req_flit = {REQ_W{1'b0}};
    req_flit[REQ_SRC_LSB+:MSG_CLIENT_W] = CLIENT;
    req_flit[REQ_GRAN_LSB] = GRAN_WORD;
    if (reqq_write) begin
      req_flit[REQ_OP_LSB+:REQ_OP_W] = wr_atomic ? REQ_WTDATA : REQ_WT;
      req_flit[REQ_WMASK_LSB+:MSG_WMASK_W] = tu_wmask_ext(wr_mask);
      req_flit[REQ_LADDR_LSB+:MSG_LADDR_W] = tu_laddr_ext(wr_laddr);
      req_flit[REQ_TXN_LSB+:MSG_TXN_W] = {1'b1, {(TU_TXN_IDX_W - WR_W) {1'b0}}, reqq_wr};
      req_flit[REQ_AMO_LSB+:MSG_AMO_OP_W] = wr_atomic ? wr_amo_op : {MSG_AMO_OP_W{1'b0}};
      req_flit[REQ_AMOSZ_LSB] = wr_atomic && wr_amo_size;
    end else begin
      req_flit[REQ_OP_LSB+:REQ_OP_W] = REQ_V;
      req_flit[REQ_WMASK_LSB+:MSG_WMASK_W] = tu_wmask_ext(ms_mask);
      req_flit[REQ_LADDR_LSB+:MSG_LADDR_W] = tu_laddr_ext(ms_laddr);
      req_flit[REQ_TXN_LSB+:MSG_TXN_W] = {1'b0, {(TU_TXN_IDX_W - MISS_W) {1'b0}}, reqq_miss};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_req_valid <= 1'b0;
    end else begin
      lnk_req_valid <= send_gen;
    end
  end

  always @(posedge clk) begin
    if (send_gen) begin
      lnk_req_flit <= req_flit;
    end
  end

endmodule
