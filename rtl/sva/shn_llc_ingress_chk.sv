// ============================================================================
// shn_llc_ingress_chk.sv : ingress handshake and decode checks
// ============================================================================

module shn_llc_ingress_chk #(
    parameter NUM_SLICES   = 8,
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter SHARERS_EN   = 1
) (
    clk,
    rst_n,
    slice_id,
    np_reqg_valid,
    np_reqg_op,
    np_reqg_pop,
    np_reqw_valid,
    np_reqw_op,
    np_reqw_pop,
    ig_gen_valid,
    ig_gen_ready,
    ig_gen_op,
    ig_gen_gran,
    ig_gen_wmask,
    ig_gen_laddr,
    ig_gen_src,
    ig_gen_txn,
    ig_gen_amo_op,
    ig_gen_amo_size,
    ig_wb_valid,
    ig_wb_ready,
    ig_wb_wmask,
    ig_wb_laddr,
    ig_wb_src,
    ig_wb_txn,
    np_erro_valid,
    np_erro_ready,
    np_erro_flit,
    ig_rej_pulse,
    gen_valid_s1,
    gen_err_s1,
    wb_valid_s1,
    wb_err_s1
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;
  input wire np_reqg_valid;
  input wire [REQ_OP_W-1:0] np_reqg_op;
  input wire np_reqg_pop;
  input wire np_reqw_valid;
  input wire [REQ_OP_W-1:0] np_reqw_op;
  input wire np_reqw_pop;
  input wire ig_gen_valid;
  input wire ig_gen_ready;
  input wire [REQ_OP_W-1:0] ig_gen_op;
  input wire ig_gen_gran;
  input wire [WORDS-1:0] ig_gen_wmask;
  input wire [LADDR_W-1:0] ig_gen_laddr;
  input wire [CLIENT_W-1:0] ig_gen_src;
  input wire [MSG_TXN_W-1:0] ig_gen_txn;
  input wire [MSG_AMO_OP_W-1:0] ig_gen_amo_op;
  input wire ig_gen_amo_size;
  input wire ig_wb_valid;
  input wire ig_wb_ready;
  input wire [WORDS-1:0] ig_wb_wmask;
  input wire [LADDR_W-1:0] ig_wb_laddr;
  input wire [CLIENT_W-1:0] ig_wb_src;
  input wire [MSG_TXN_W-1:0] ig_wb_txn;
  input wire np_erro_valid;
  input wire np_erro_ready;
  input wire [RSP_W-1:0] np_erro_flit;
  input wire ig_rej_pulse;
  input wire gen_valid_s1;
  input wire gen_err_s1;
  input wire wb_valid_s1;
  input wire wb_err_s1;

  reg armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  wire [REQ_OP_W+WORDS+LADDR_W+CLIENT_W+MSG_TXN_W+MSG_AMO_OP_W+1:0] gen_fields = {
    ig_gen_op,
    ig_gen_gran,
    ig_gen_wmask,
    ig_gen_laddr,
    ig_gen_src,
    ig_gen_txn,
    ig_gen_amo_op,
    ig_gen_amo_size
  };
  wire [WORDS+LADDR_W+CLIENT_W+MSG_TXN_W-1:0] wb_fields = {
    ig_wb_wmask, ig_wb_laddr, ig_wb_src, ig_wb_txn
  };

  // ---------------------------------------------------------------------------
  // Queue side
  // ---------------------------------------------------------------------------

  a_gen_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqg_pop |-> np_reqg_valid)
  else $error("ingress: pop of the empty general queue");

  a_wb_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqw_pop |-> np_reqw_valid)
  else $error("ingress: pop of the empty writeback queue");

  a_gen_head_op :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqg_valid |-> np_reqg_op != REQ_WB)
  else $error("ingress: ReqWB in the general queue");

  a_wb_head_op :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqw_valid |-> np_reqw_op == REQ_WB)
  else $error("ingress: opcode %0d in the writeback queue", np_reqw_op);

  // no bubble: the stage takes the head whenever it is empty or moving on
  a_gen_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_reqg_valid && (!gen_valid_s1 || (!gen_err_s1 && ig_gen_ready)) |-> np_reqg_pop)
  else $error("ingress: general queue head left waiting");

  a_wb_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_reqw_valid && (!wb_valid_s1 || (!wb_err_s1 && ig_wb_ready)) |-> np_reqw_pop)
  else $error("ingress: writeback queue head left waiting");

  // ---------------------------------------------------------------------------
  // Tracker side
  // ---------------------------------------------------------------------------

  a_gen_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_gen_valid && !ig_gen_ready |=> ig_gen_valid && $stable(
      gen_fields
  ))
  else $error("ingress: general request withdrawn or changed while waiting");

  a_wb_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_wb_valid && !ig_wb_ready |=> ig_wb_valid && $stable(
      wb_fields
  ))
  else $error("ingress: writeback request withdrawn or changed while waiting");

  a_gen_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      ig_gen_valid |-> ig_gen_op != 3'd7 && ig_gen_op != REQ_WB && ig_gen_wmask != 0 &&
      (ig_gen_gran == GRAN_WORD || &ig_gen_wmask) &&
      (ig_gen_op != REQ_S || (SHARERS_EN != 0 && ig_gen_gran == GRAN_LINE)) &&
      (ig_gen_op != REQ_WTDATA || ig_gen_amo_op != 3'd7))
  else $error("ingress: illegal general request passed to the tracker");

  a_wb_legal :
  assert property (@(posedge clk) disable iff (!rst_n) ig_wb_valid |-> ig_wb_wmask != 0)
  else $error("ingress: writeback with an empty mask passed to the tracker");

  a_gen_src :
  assert property (@(posedge clk) disable iff (!rst_n) ig_gen_valid |-> 32'(ig_gen_src) < NUM_CLIENTS)
  else $error("ingress: general request from client %0d", ig_gen_src);

  a_wb_src :
  assert property (@(posedge clk) disable iff (!rst_n) ig_wb_valid |-> 32'(ig_wb_src) < NUM_CLIENTS)
  else $error("ingress: writeback from client %0d", ig_wb_src);

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------

  a_erro_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_erro_valid && !np_erro_ready |=> np_erro_valid && $stable(
      np_erro_flit
  ))
  else $error("ingress: error response withdrawn or changed while waiting");

  a_erro_format :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_erro_valid |-> np_erro_flit[RSP_OP_LSB+:RSP_OP_W] == RSP_ERR &&
      np_erro_flit[RSP_ERR_LSB+:MSG_ERR_W] != ERR_NONE &&
      np_erro_flit[RSP_SLICE_LSB+:MSG_SLICE_W] == slice_id &&
      np_erro_flit[RSP_TRK_LSB+:MSG_TRK_W] == 0)
  else $error("ingress: malformed error response");

  a_slice_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slice_id) < NUM_SLICES)
  else $error("ingress: slice number %0d out of range", slice_id);

  a_rej_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> ig_rej_pulse == $past(
      np_erro_valid && np_erro_ready
  ))
  else $error("ingress: reject pulse does not match the error responses sent");

endmodule
