// ============================================================================
// shn_mesi_tu_req.v : MESI translation unit request issue
// ============================================================================

module shn_mesi_tu_req #(
    parameter CLIENT_ID       = 0,
    parameter LINE_BYTES      = 64,
    parameter PADDR_WIDTH     = 48,
    parameter LINES_IN_FLIGHT = 4,
    parameter WB_DEPTH        = 2
) (
    clk,
    rst_n,
    link_up,
    crd_gen_ok,
    crd_wb_ok,
    gen_push,
    gen_push_idx,
    wb_push,
    wb_push_idx,
    genq_head,
    gen_own,
    gen_laddr,
    wbq_head,
    wb_laddr,
    send_gen,
    send_wb,
    lnk_req_valid,
    lnk_req_flit
);

  `include "shn_msg.vh"
  `include "shn_tu.vh"

  localparam SLOT_W = (LINES_IN_FLIGHT > 1) ? $clog2(LINES_IN_FLIGHT) : 1;
  localparam WBI_W = (WB_DEPTH > 1) ? $clog2(WB_DEPTH) : 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  input wire link_up;
  input wire crd_gen_ok;
  input wire crd_wb_ok;

  // allocations, in order
  input wire gen_push;
  input wire [SLOT_W-1:0] gen_push_idx;
  input wire wb_push;
  input wire [WBI_W-1:0] wb_push_idx;

  // queue heads and the entries they name
  output wire [SLOT_W-1:0] genq_head;
  input wire gen_own;
  input wire [TU_LADDR_W-1:0] gen_laddr;
  output wire [WBI_W-1:0] wbq_head;
  input wire [TU_LADDR_W-1:0] wb_laddr;

  output wire send_gen;
  output wire send_wb;
  output reg lnk_req_valid;
  output reg [REQ_W-1:0] lnk_req_flit;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];
  localparam [TU_WORDS-1:0] ALL_WORDS = {TU_WORDS{1'b1}};

  // ---------------------------------------------------------------------------
  // Issue queues
  // ---------------------------------------------------------------------------
  // Requests leave in allocation order. ReqWB has its own credit pool and
  // goes first, so a writeback never waits behind general requests.

  wire genq_empty;
  wire genq_full_unused;
  wire [$clog2(LINES_IN_FLIGHT+1)-1:0] genq_count_unused;

  shn_fifo #(
      .DEPTH(LINES_IN_FLIGHT),
      .WIDTH(SLOT_W)
  ) u_genq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (gen_push),
      .push_data(gen_push_idx),
      .pop      (send_gen),
      .pop_data (genq_head),
      .full     (genq_full_unused),
      .empty    (genq_empty),
      .count    (genq_count_unused)
  );

  wire wbq_empty;
  wire wbq_full_unused;
  wire [$clog2(WB_DEPTH+1)-1:0] wbq_count_unused;

  shn_fifo #(
      .DEPTH(WB_DEPTH),
      .WIDTH(WBI_W)
  ) u_wbq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wb_push),
      .push_data(wb_push_idx),
      .pop      (send_wb),
      .pop_data (wbq_head),
      .full     (wbq_full_unused),
      .empty    (wbq_empty),
      .count    (wbq_count_unused)
  );

  assign send_wb  = link_up && !wbq_empty && crd_wb_ok;
  assign send_gen = link_up && !send_wb && !genq_empty && crd_gen_ok;

  // ---------------------------------------------------------------------------
  // REQ flit
  // ---------------------------------------------------------------------------

  reg [REQ_W-1:0] req_flit;
  always @(*) begin
    req_flit = {REQ_W{1'b0}};
    req_flit[REQ_SRC_LSB+:MSG_CLIENT_W] = CLIENT;
    if (send_wb) begin
      req_flit[REQ_OP_LSB+:REQ_OP_W] = REQ_WB;
      req_flit[REQ_GRAN_LSB] = GRAN_LINE;
      req_flit[REQ_WMASK_LSB+:MSG_WMASK_W] = tu_wmask_ext(ALL_WORDS);
      req_flit[REQ_LADDR_LSB+:MSG_LADDR_W] = tu_laddr_ext(wb_laddr);
      req_flit[REQ_TXN_LSB+:MSG_TXN_W] = {1'b1, {(TU_TXN_IDX_W - WBI_W) {1'b0}}, wbq_head};
    end else begin
      // The slot flag of an empty queue's head is unwritten, so it is gated to
      // keep an unknown out of the flit in the gate-level run.
      req_flit[REQ_OP_LSB+:REQ_OP_W] = (gen_own && !genq_empty) ? REQ_ODATA : REQ_S;
      req_flit[REQ_GRAN_LSB] = GRAN_LINE;
      req_flit[REQ_WMASK_LSB+:MSG_WMASK_W] = tu_wmask_ext(ALL_WORDS);
      req_flit[REQ_LADDR_LSB+:MSG_LADDR_W] = tu_laddr_ext(gen_laddr);
      req_flit[REQ_TXN_LSB+:MSG_TXN_W] = {1'b0, {(TU_TXN_IDX_W - SLOT_W) {1'b0}}, genq_head};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_req_valid <= 1'b0;
    end else begin
      lnk_req_valid <= send_wb || send_gen;
    end
  end

  always @(posedge clk) begin
    if (send_wb || send_gen) begin
      lnk_req_flit <= req_flit;
    end
  end

endmodule
