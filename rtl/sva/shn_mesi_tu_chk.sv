// ============================================================================
// shn_mesi_tu_chk.sv : MESI translation unit assertions
// ============================================================================

module shn_mesi_tu_chk #(
    parameter LADDR_W         = 42,
    parameter LINES_IN_FLIGHT = 4,
    parameter WB_DEPTH        = 2,
    parameter FWD_DEPTH       = 4
) (
    input wire clk,
    input wire rst_n,

    input wire               l1_req_valid,
    input wire               l1_req_ready,
    input wire [        1:0] l1_req_op,
    input wire [LADDR_W-1:0] l1_req_laddr,
    input wire               l1_snp_valid,
    input wire               l1_snp_ready,
    input wire [        1:0] l1_snp_op,
    input wire [LADDR_W-1:0] l1_snp_laddr,
    input wire               l1_sna_valid,

    input wire mtu_up,
    input wire send_gen,
    input wire send_wb,
    input wire send_rsp,
    input wire send_dat,

    input wire [LINES_IN_FLIGHT-1:0] slot_valid_q,
    input wire [LINES_IN_FLIGHT*LADDR_W-1:0] slot_laddr_ext,
    input wire [WB_DEPTH-1:0] wb_valid_q,
    input wire [WB_DEPTH*LADDR_W-1:0] wb_laddr_ext,
    input wire [LADDR_W-1:0] send_gen_laddr,

    input wire [2:0] fe_state_q,
    input wire [2:0] fwd_op,
    input wire class_hold,
    input wire class_go,
    input wire fwd_bad,
    input wire fwd_partial,
    input wire [3:0] ans_op_q,
    input wire mtu_proto_err,
    input wire fe_dat_valid,
    input wire fe_dat_ready,
    input wire send_pl,
    input wire pullq_empty,

    input wire                 mtu_quiesce,
    input wire                 mtu_quiet,
    input wire                 lnk_rdy_o,
    input wire                 lnk_fwd_crd,
    input wire                 fwd_empty,
    input wire [FWD_DEPTH-1:0] hb_valid_q,
    input wire                 fe_rsp_valid,
    input wire                 lnk_rspo_valid,
    input wire                 lnk_dato_valid,
    input wire                 lnk_req_valid
);

  `include "shn_msg.vh"

  localparam [1:0] MTU_OP_PUTM = 2'd3;

  localparam [2:0] FE_IDLE = 3'd0;
  localparam [2:0] FE_SNOOP = 3'd2;
  localparam [2:0] FE_ANSWER = 3'd4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // L1 handshakes
  // ---------------------------------------------------------------------------

  a_req_hold :
  assert property (l1_req_valid && !l1_req_ready |=> l1_req_valid && $stable(
      l1_req_op
  ) && $stable(
      l1_req_laddr
  ));

  a_snp_hold :
  assert property (l1_snp_valid && !l1_snp_ready |=> l1_snp_valid && $stable(
      l1_snp_op
  ) && $stable(
      l1_snp_laddr
  ));

  // a snoop answer only while the engine waits for one
  a_sna_expected :
  assert property (l1_sna_valid |-> fe_state_q == 3'd3);

  // ---------------------------------------------------------------------------
  // Link
  // ---------------------------------------------------------------------------

  // counters, levels and buffer bounds are checked on shn_link_credit
  a_send_up :
  assert property ((send_gen || send_wb || send_rsp || send_dat) |-> mtu_up);
  a_one_req :
  assert property (!(send_gen && send_wb));

  // ---------------------------------------------------------------------------
  // One request per line
  // ---------------------------------------------------------------------------
  // Slots and writeback buffers never name the same line twice, so no
  // request can name a word that a ReqWB still covers.

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < LINES_IN_FLIGHT + WB_DEPTH; i++) begin
        for (int j = i + 1; j < LINES_IN_FLIGHT + WB_DEPTH; j++) begin
          logic vi, vj;
          logic [LADDR_W-1:0] li, lj;
          vi = (i < LINES_IN_FLIGHT) ? slot_valid_q[i] : wb_valid_q[i-LINES_IN_FLIGHT];
          vj = (j < LINES_IN_FLIGHT) ? slot_valid_q[j] : wb_valid_q[j-LINES_IN_FLIGHT];
          li = (i < LINES_IN_FLIGHT) ? slot_laddr_ext[i*LADDR_W+:LADDR_W]
                                     : wb_laddr_ext[(i-LINES_IN_FLIGHT)*LADDR_W+:LADDR_W];
          lj = (j < LINES_IN_FLIGHT) ? slot_laddr_ext[j*LADDR_W+:LADDR_W]
                                     : wb_laddr_ext[(j-LINES_IN_FLIGHT)*LADDR_W+:LADDR_W];
          a_line_unique :
          assert (!(vi && vj && (li == lj)))
          else $error("two entries on line %h", li);
        end
      end
      if (send_gen) begin
        for (int w = 0; w < WB_DEPTH; w++) begin
          a_no_req_over_wb :
          assert (!(wb_valid_q[w] && (wb_laddr_ext[w*LADDR_W+:LADDR_W] == send_gen_laddr)))
          else $error("request sent on a line with a ReqWB in flight");
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forwards
  // ---------------------------------------------------------------------------

  // an Inv is never parked and goes straight to the L1
  a_inv_not_held :
  assert property (class_hold |-> fwd_op != FWD_INV);
  a_inv_to_l1 :
  assert property (class_go && fwd_op == FWD_INV && !fwd_bad |=> fe_state_q == FE_SNOOP);

  // a forward that moves part of a line is malformed, never a snoop
  a_partial_refused :
  assert property (class_go && fwd_partial |=> fe_state_q == FE_ANSWER && ans_op_q == RSP_NOTOWNER && mtu_proto_err)
  else $error("partial take not handled as a malformed forward");
  a_snoop_whole :
  assert property (l1_snp_valid |-> !fwd_partial);

  // the engine and the payload sender never share a DAT cycle
  a_dat_one :
  assert property (!(fe_dat_valid && fe_dat_ready && send_pl));
  a_pl_after_pull :
  assert property (send_pl |-> !pullq_empty);

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------

  wire       req_take = l1_req_valid && l1_req_ready;
  // quiesce and lnk_rdy_o of the cycles before
  reg        quiesce_seen_q;
  reg  [3:0] rdy_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiesce_seen_q <= 1'b0;
      rdy_seen_q     <= 4'd0;
    end else begin
      quiesce_seen_q <= mtu_quiesce;
      rdy_seen_q     <= {rdy_seen_q[2:0], lnk_rdy_o};
    end
  end

  wire rdy_fell = rdy_seen_q[0] && !lnk_rdy_o;

  wire may_take = l1_req_valid && ((l1_req_op == MTU_OP_PUTM) || !quiesce_seen_q);
  wire idle = (slot_valid_q == '0) && (wb_valid_q == '0) && !may_take;

  // Phase B: the level fell while quiesce was high with nothing outstanding
  // or presented, and neither has changed since.
  reg  phase_b_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_b_q <= 1'b0;
    end else begin
      phase_b_q <= mtu_quiesce && idle && (phase_b_q || rdy_fell);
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

  a_qs_putm_only :
  assert property (req_take && quiesce_seen_q |-> l1_req_op == MTU_OP_PUTM)
  else $error("L1 request other than PutM taken while quiesced");

  a_quiet_drained :
  assert property (mtu_quiet |-> quiesce_seen_q && fwd_empty && (fe_state_q == FE_IDLE) && (hb_valid_q == '0)
                   && !l1_snp_valid && !fe_rsp_valid && !fe_dat_valid && !lnk_rspo_valid && !lnk_dato_valid
                   && !lnk_req_valid && (slot_valid_q == '0) && (wb_valid_q == '0))
  else $error("quiet while a forward, answer or request is pending");

  a_quiet_late :
  assert property (mtu_quiet |-> lnk_rdy_o && (rdy_seen_q == 4'hF))
  else $error("quiet within 4 cycles of the level rising");

  a_quiet_holds :
  assert property (mtu_quiet && mtu_quiesce && !may_take |=> mtu_quiet);

  a_quiet_falls :
  assert property (!mtu_quiesce |=> !mtu_quiet);

endmodule
