// ============================================================================
// shn_gpu_tu_chk.sv : GPU translation unit assertions
// ============================================================================

module shn_gpu_tu_chk #(
    parameter LADDR_W       = 42,
    parameter WORDS         = 16,
    parameter MISS_ENTRIES  = 8,
    parameter WRITE_ENTRIES = 8
) (
    input wire clk,
    input wire rst_n,

    input wire               l1_acc_valid,
    input wire               l1_acc_ready,
    input wire [        2:0] l1_acc_op,
    input wire [LADDR_W-1:0] l1_acc_laddr,
    input wire [  WORDS-1:0] l1_acc_wmask,
    input wire               l1_inv_valid,
    input wire               l1_inv_ready,
    input wire               l1_rsp_install,
    input wire               gtu_proto_err,

    input wire gtu_up,
    input wire send_gen,
    input wire send_rsp,
    input wire send_dat,

    input wire [        MISS_ENTRIES-1:0] ms_valid_q,
    input wire [        MISS_ENTRIES-1:0] ms_marked_q,
    input wire [       WRITE_ENTRIES-1:0] wr_valid_q,
    input wire [       WRITE_ENTRIES-1:0] wr_atomic_q,
    input wire [                     1:0] fn_state_q,
    input wire                            fn_acq_q,
    input wire                            acc_take,
    input wire                            merge_hit,
    input wire [$clog2(MISS_ENTRIES)-1:0] merge_idx,
    input wire                            drain_go,
    input wire                            drain_marked,
    input wire                            fn_rsp_go,

    input wire                             pullq_empty,
    input wire                             pl_next_valid,
    input wire [$clog2(WRITE_ENTRIES)-1:0] pl_next_wr,
    input wire [$clog2(WRITE_ENTRIES)-1:0] pl_wr,
    input wire                             pl_next_written,
    input wire                             pl_line_ok,

    input wire gtu_quiesce,
    input wire gtu_quiet,
    input wire lnk_rdy_o,
    input wire lnk_fwd_crd,
    input wire fwd_empty,
    input wire lnk_rspo_valid,
    input wire lnk_dato_valid,
    input wire lnk_req_valid
);

  localparam [2:0] OP_ACQUIRE = 3'd3;
  localparam [1:0] FN_NONE = 2'd0;
  localparam [1:0] FN_INV = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // L1 handshakes
  // ---------------------------------------------------------------------------

  a_acc_hold :
  assert property (l1_acc_valid && !l1_acc_ready |=> l1_acc_valid && $stable(
      l1_acc_op
  ) && $stable(
      l1_acc_laddr
  ) && $stable(
      l1_acc_wmask
  ));

  a_inv_hold :
  assert property (l1_inv_valid && !l1_inv_ready |=> l1_inv_valid);

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  // counters, levels and buffer bounds are checked on shn_link_credit
  a_send_up :
  assert property ((send_gen || send_rsp || send_dat) |-> gtu_up);

  // ---------------------------------------------------------------------------
  // Fences
  // ---------------------------------------------------------------------------

  // nothing is taken behind a fence
  a_fence_blocks :
  assert property (fn_state_q != FN_NONE |-> !l1_acc_ready);

  // a release completes only with every store and atomic acknowledged
  a_release_drained :
  assert property (fn_rsp_go && !fn_acq_q |-> wr_valid_q == {WRITE_ENTRIES{1'b0}});

  // an acquire invalidates the L1 only after every atomic and before it answers
  a_acquire_atomics :
  assert property (l1_inv_valid |-> (wr_valid_q & wr_atomic_q) == {WRITE_ENTRIES{1'b0}});
  a_acquire_inv_first :
  assert property (fn_rsp_go && fn_acq_q |-> !l1_inv_valid);
  a_inv_only_acquire :
  assert property (l1_inv_valid |-> fn_state_q == FN_INV);

  // every miss in flight is marked when an acquire is taken
  a_acquire_marks :
  assert property (acc_take && l1_acc_op == OP_ACQUIRE |=> (ms_valid_q & ~ms_marked_q) == {MISS_ENTRIES{1'b0}});

  // no load merges into a marked miss, and a marked miss never installs
  a_no_merge_marked :
  assert property (acc_take && l1_acc_op == 3'd0 && merge_hit |-> !ms_marked_q[merge_idx]);
  a_marked_no_install :
  assert property (drain_go && drain_marked |=> !l1_rsp_install);

  // ---------------------------------------------------------------------------
  // Payload line read ahead
  // ---------------------------------------------------------------------------

  // the line read in one cycle is the pull queue's head in the next
  a_pl_next_head :
  assert property (pl_next_valid |=> !pullq_empty && (pl_wr == $past(pl_next_wr)));
  a_pl_next_none :
  assert property (!pl_next_valid |=> pullq_empty);

  // a new head waits for its line only after a write of its entry
  a_pl_line_ahead :
  assert property (pl_next_valid && !pl_next_written |=> pl_line_ok);

  // ---------------------------------------------------------------------------
  // Forwards
  // ---------------------------------------------------------------------------

  a_fwd_flags :
  assert property (send_rsp |=> gtu_proto_err);
  a_err_sticky :
  assert property (gtu_proto_err |=> gtu_proto_err);

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------

  // quiesce and lnk_rdy_o of the cycles before
  reg       quiesce_seen_q;
  reg [3:0] rdy_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_seen_q <= 1'b0;
      rdy_seen_q     <= 4'd0;
    end else begin
      quiesce_seen_q <= gtu_quiesce;
      rdy_seen_q     <= {rdy_seen_q[2:0], lnk_rdy_o};
    end
  end

  wire rdy_fell = rdy_seen_q[0] && !lnk_rdy_o;

  wire idle = (ms_valid_q == '0) && (wr_valid_q == '0) && !(l1_acc_valid && !quiesce_seen_q);

  // Phase B: the level fell while quiesce was high with nothing outstanding
  // or presented, and neither has changed since.
  reg  phase_b_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_b_q <= 1'b0;
    end else begin
      phase_b_q <= gtu_quiesce && idle && (phase_b_q || rdy_fell);
    end
  end

  a_qs_no_fwd_crd :
  assert property (phase_b_q |-> !lnk_fwd_crd)
  else $error("FWD credit returned in phase B of quiesce");

  a_rdy_low_min :
  assert property ($fell(lnk_rdy_o) |=> !lnk_rdy_o ##1 !lnk_rdy_o)
  else $error("link level low for less than 3 cycles");

  // cycles since reset release, up to 3
  reg [1:0] awake_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_q <= 2'd0;
    end else if (awake_q != 2'd3) begin
      awake_q <= awake_q + 2'd1;
    end
  end

  a_rdy_low_reset :
  assert property (awake_q != 2'd3 |-> !lnk_rdy_o)
  else $error("link level high within 3 cycles of reset release");

  a_qs_no_take :
  assert property (quiesce_seen_q |-> !acc_take)
  else $error("L1 access taken while quiesced");

  a_quiet_drained :
  assert property (gtu_quiet |-> quiesce_seen_q && fwd_empty && (fn_state_q == FN_NONE)
                   && !send_rsp && !send_dat && !lnk_rspo_valid && !lnk_dato_valid && !lnk_req_valid
                   && (ms_valid_q == '0) && (wr_valid_q == '0))
  else $error("quiet while a forward, answer or access is pending");

  a_quiet_late :
  assert property (gtu_quiet |-> lnk_rdy_o && (rdy_seen_q == 4'hF))
  else $error("quiet within 4 cycles of the level rising");

  a_quiet_holds :
  assert property (gtu_quiet && gtu_quiesce |=> gtu_quiet);

  a_quiet_falls :
  assert property (!gtu_quiesce |=> !gtu_quiet);

endmodule
