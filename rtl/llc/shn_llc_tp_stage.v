// ============================================================================
// shn_llc_tp_stage.v : tag pipeline stage registers, issue to T3
// ============================================================================

module shn_llc_tp_stage #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    tk_iss_valid,
    tk_iss_trk,
    tk_iss_pass,
    tk_iss_replay,
    tk_iss_reported,
    tk_iss_op,
    tk_iss_wmask,
    tk_iss_laddr,
    tk_iss_src,
    tk_iss_amo_op,
    tk_iss_amo_size,
    tk_iss_be,
    tk_iss_fwd_words,
    tk_iss_notown,
    tk_iss_keeps,
    tk_iss_sowner,
    tk_iss_wbmiss,
    tk_iss_fill_err,
    tk_iss_fpois,
    tk_iss_way,
    tk_iss_apois,
    tk_iss_mnt,
    tk_iss_minv,
    tk_iss_msw,
    t1_valid,
    t1_trk,
    t1_pass,
    t1_op,
    t1_set,
    t2_valid,
    t2_trk,
    t2_pass,
    t2_op,
    t2_laddr,
    t2_wmask,
    t3_valid,
    t3_rb
);

  `include "shn_cfg.vh"
  `include "shn_core.vh"
  `include "shn_tp_bundle.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire tk_iss_valid;
  input wire [TRK_W-1:0] tk_iss_trk;
  input wire [PASS_W-1:0] tk_iss_pass;
  input wire tk_iss_replay;
  input wire tk_iss_reported;
  input wire [2:0] tk_iss_op;
  input wire [WORDS-1:0] tk_iss_wmask;
  input wire [LADDR_W-1:0] tk_iss_laddr;
  input wire [CLIENT_W-1:0] tk_iss_src;
  input wire [2:0] tk_iss_amo_op;
  input wire tk_iss_amo_size;
  input wire [LINE_BYTES-1:0] tk_iss_be;
  input wire [WORDS-1:0] tk_iss_fwd_words;
  input wire [WORDS-1:0] tk_iss_notown;
  input wire tk_iss_keeps;
  input wire [CLIENT_W-1:0] tk_iss_sowner;
  input wire [WORDS-1:0] tk_iss_wbmiss;
  input wire tk_iss_fill_err;
  input wire [GRANULES-1:0] tk_iss_fpois;
  input wire [WAY_W-1:0] tk_iss_way;
  input wire [GRANULES-1:0] tk_iss_apois;
  input wire tk_iss_mnt;
  input wire tk_iss_minv;
  input wire tk_iss_msw;

  output wire t1_valid;
  output wire [TRK_W-1:0] t1_trk;
  output wire [PASS_W-1:0] t1_pass;
  output wire [2:0] t1_op;
  output wire [SET_W-1:0] t1_set;
  output wire t2_valid;
  output wire [TRK_W-1:0] t2_trk;
  output wire [PASS_W-1:0] t2_pass;
  output wire [2:0] t2_op;
  output wire [LADDR_W-1:0] t2_laddr;
  output wire [WORDS-1:0] t2_wmask;
  output wire t3_valid;
  output wire [RB_W-1:0] t3_rb;

  // ---------------------------------------------------------------------------
  // Issue to T3
  // ---------------------------------------------------------------------------
  // The tracker presents the pass kind, opcode and line address in the issue
  // cycle and the other fields in T1, where they join the registered head.
  localparam HEAD_W = TRK_W + PASS_W + 1 + 3 + LADDR_W;

  reg t1_valid_q;
  reg t2_valid_q;
  reg t3_valid_q;
  reg [HEAD_W-1:0] t1_head_q;
  reg [RB_W-1:0] t2_rb_q;
  reg [RB_W-1:0] t3_rb_q;

  wire [LADDR_W-1:0] t1_laddr;
  wire t1_replay;
  assign {t1_laddr, t1_op, t1_replay, t1_pass, t1_trk} = t1_head_q;

  wire [RB_W-1:0] t1_bundle = {
    tk_iss_msw,
    tk_iss_minv,
    tk_iss_mnt,
    tk_iss_apois,
    tk_iss_way,
    tk_iss_fpois,
    tk_iss_fill_err,
    tk_iss_wbmiss,
    tk_iss_sowner,
    tk_iss_keeps,
    tk_iss_notown,
    tk_iss_fwd_words,
    tk_iss_be,
    tk_iss_amo_size,
    tk_iss_amo_op,
    tk_iss_src,
    t1_laddr,
    tk_iss_wmask,
    t1_op,
    tk_iss_reported,
    t1_replay,
    t1_pass,
    t1_trk
  };

  // The set copies of the tag and PLRU RAMs load the same value at issue.
  // Keeping the head register stops synthesis merging it into one of them,
  // which would load that copy with every set compare of the tracker.
  (* keep *)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_head_q <= {HEAD_W{1'b0}};
    end else if (tk_iss_valid) begin
      t1_head_q <= {tk_iss_laddr, tk_iss_op, tk_iss_replay, tk_iss_pass, tk_iss_trk};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
      t2_rb_q    <= {RB_W{1'b0}};
      t3_rb_q    <= {RB_W{1'b0}};
    end else begin
      t1_valid_q <= tk_iss_valid;
      t2_valid_q <= t1_valid_q;
      t3_valid_q <= t2_valid_q;
      if (t1_valid_q) begin
        t2_rb_q <= t1_bundle;
      end
      if (t2_valid_q) begin
        t3_rb_q <= t2_rb_q;
      end
    end
  end

  assign t1_valid = t1_valid_q;
  assign t1_set   = t1_laddr[SET_W-1:0];
  assign t2_valid = t2_valid_q;
  assign t2_trk   = t2_rb_q[RB_TRK+:TRK_W];
  assign t2_pass  = t2_rb_q[RB_PASS+:PASS_W];
  assign t2_op    = t2_rb_q[RB_OP+:3];
  assign t2_laddr = t2_rb_q[RB_LADDR+:LADDR_W];
  assign t2_wmask = t2_rb_q[RB_WMASK+:WORDS];
  assign t3_valid = t3_valid_q;
  assign t3_rb    = t3_rb_q;

endmodule
