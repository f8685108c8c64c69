// ============================================================================
// shn_llc_maint_chk.sv : maintenance sequencer handshake checks
// ============================================================================

module shn_llc_maint_chk #(
    parameter LADDR_W        = 42,
    parameter WAY_W          = 4,
    parameter MAINT_INFLIGHT = 4,
    parameter FLIGHT_W       = 3
) (
    input wire                clk,
    input wire                rst_n,
    input wire                mt_start,
    input wire                mt_done,
    input wire                mt_err,
    input wire                mn_req_valid,
    input wire                mn_req_ready,
    input wire                mn_req_inv,
    input wire                mn_req_setway,
    input wire [ LADDR_W-1:0] mn_req_laddr,
    input wire [   WAY_W-1:0] mn_req_way,
    input wire                tk_mnt_done_valid,
    input wire                busy_q,
    input wire [FLIGHT_W-1:0] flight_q,
    input wire [FLIGHT_W-1:0] lost_count,
    input wire                lost_rd_valid_q,
    input wire                log_lost_valid
);

  wire [LADDR_W+WAY_W+1:0] request = {mn_req_inv, mn_req_setway, mn_req_laddr, mn_req_way};

  // ---------------------------------------------------------------------------
  // Operation handshake
  // ---------------------------------------------------------------------------

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      mn_req_valid && !mn_req_ready |=> mn_req_valid && $stable(
      request
  ))
  else $error("maint: operation dropped or changed before it was taken");

  a_req_only_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mn_req_valid |-> busy_q)
  else $error("maint: operation offered while idle");

  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q <= MAINT_INFLIGHT)
  else $error("maint: more than MAINT_INFLIGHT operations in trackers");

  a_flight_limit :
  assert property (@(posedge clk) disable iff (!rst_n) flight_q == MAINT_INFLIGHT |-> !mn_req_valid)
  else $error("maint: operation offered with every maintenance slot in use");

  a_done_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_mnt_done_valid |-> flight_q != {FLIGHT_W{1'b0}})
  else $error("maint: tracker reported an operation that was never issued");

  // ---------------------------------------------------------------------------
  // Command
  // ---------------------------------------------------------------------------

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) mt_start |-> !busy_q)
  else $error("maint: command started while the slice was busy");

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) mt_done |-> $past(
      busy_q
  ) && !busy_q && flight_q == {FLIGHT_W{1'b0}})
  else $error("maint: done without a finished command");

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) mt_err |-> mt_done)
  else $error("maint: error reported without done");

  // The register block captures a drop in the cycle its log pulse is seen
  // and sets done one cycle after mt_done, so the log leads done.
  a_lost_before_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mt_done |-> lost_count == {FLIGHT_W{1'b0}} && !lost_rd_valid_q && !log_lost_valid)
  else $error("maint: command done before its dropped way was logged");

  a_lost_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_count != {FLIGHT_W{1'b0}} |-> flight_q != {FLIGHT_W{1'b0}})
  else $error("maint: dropped way pending with no operation in flight");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({mn_req_valid, mt_done, mt_err}))
  else $error("maint: unknown control output");

endmodule
