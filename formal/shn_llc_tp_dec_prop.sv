// ============================================================================
// shn_llc_tp_dec_prop.sv : T3 sharer row on Inv jobs proof
// ============================================================================

module shn_llc_tp_dec_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12
) (
    clk,
    t3_valid,
    t3_pass,
    t3_op,
    t3_wmask,
    t3_laddr,
    t3_src,
    t3_fwd,
    t3_notown,
    t3_keeps,
    t3_sowner,
    t3_wbmiss,
    t3_fill_err,
    t3_fpois,
    t3_apois,
    t3_mnt,
    t3_minv,
    t3_msw,
    t3_way_perr,
    t3_hit,
    t3_perr,
    dep_any,
    t3_wpt,
    t3_vic_found,
    t3_vic_way,
    t3_hit_way,
    hit_ent,
    hit_shr,
    vic_ent,
    vic_shr,
    oe_room,
    sd_room,
    ms_vb_free
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_data.vh"
  `include "shn_core.vh"

  localparam TE_W = TAG_W + WORDS + LS_W + 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire t3_valid;
  input wire [PASS_W-1:0] t3_pass;
  input wire [2:0] t3_op;
  input wire [WORDS-1:0] t3_wmask;
  input wire [LADDR_W-1:0] t3_laddr;
  input wire [CLIENT_W-1:0] t3_src;
  input wire [WORDS-1:0] t3_fwd;
  input wire [WORDS-1:0] t3_notown;
  input wire t3_keeps;
  input wire [CLIENT_W-1:0] t3_sowner;
  input wire [WORDS-1:0] t3_wbmiss;
  input wire t3_fill_err;
  input wire [GRANULES-1:0] t3_fpois;
  input wire [GRANULES-1:0] t3_apois;
  input wire t3_mnt;
  input wire t3_minv;
  input wire t3_msw;
  input wire t3_way_perr;
  input wire t3_hit;
  input wire t3_perr;
  input wire dep_any;
  input wire t3_wpt;
  input wire t3_vic_found;
  input wire [WAY_W-1:0] t3_vic_way;
  input wire [WAY_W-1:0] t3_hit_way;
  input wire [TE_W-1:0] hit_ent;
  input wire [NUM_CLIENTS-1:0] hit_shr;
  input wire [TE_W-1:0] vic_ent;
  input wire [NUM_CLIENTS-1:0] vic_shr;
  input wire oe_room;
  input wire sd_room;
  input wire ms_vb_free;

  wire wr_en;
  wire [WAY_W-1:0] wr_way;
  wire [NUM_CLIENTS-1:0] wr_shr;
  wire sd_job_valid;
  wire [LADDR_W-1:0] sd_job_laddr;
  wire [NUM_CLIENTS-1:0] sd_job_vec;

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  // The decision is combinational, so every input is free in every cycle and
  // one step covers every reachable T3 pass.

  shn_llc_tp_dec #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_dut (
      .t3_valid        (t3_valid),
      .t3_pass         (t3_pass),
      .t3_op           (t3_op),
      .t3_wmask        (t3_wmask),
      .t3_laddr        (t3_laddr),
      .t3_src          (t3_src),
      .t3_be           ({LINE_BYTES{1'b0}}),
      .t3_fwd          (t3_fwd),
      .t3_notown       (t3_notown),
      .t3_keeps        (t3_keeps),
      .t3_sowner       (t3_sowner),
      .t3_wbmiss       (t3_wbmiss),
      .t3_fill_err     (t3_fill_err),
      .t3_fpois        (t3_fpois),
      .t3_apois        (t3_apois),
      .t3_mnt          (t3_mnt),
      .t3_minv         (t3_minv),
      .t3_msw          (t3_msw),
      .t3_way_perr     (t3_way_perr),
      .t3_hit          (t3_hit),
      .t3_perr         (t3_perr),
      .dep_any         (dep_any),
      .t3_wpt          (t3_wpt),
      .t3_vic_found    (t3_vic_found),
      .t3_vic_way      (t3_vic_way),
      .t3_hit_way      (t3_hit_way),
      .hit_ent         (hit_ent),
      .hit_shr         (hit_shr),
      .vic_ent         (vic_ent),
      .vic_shr         (vic_shr),
      .oe_room         (oe_room),
      .sd_room         (sd_room),
      .ms_vb_free      (ms_vb_free),
      .lb_rdata        ({LINE_W{1'b0}}),
      .lb_amo_rdata    (256'd0),
      .lb_amo_rpois    (4'd0),
      .wr_en           (wr_en),
      .wr_way          (wr_way),
      .wr_ent          (),
      .wr_shr          (wr_shr),
      .plru_touch_en   (),
      .plru_way        (),
      .dk              (),
      .park            (),
      .fill_go         (),
      .dp_cmd_valid    (),
      .dp_cmd_op       (),
      .dp_cmd_way      (),
      .dp_cmd_wmask    (),
      .dp_cmd_be       (),
      .dp_cmd_wdata    (),
      .dp_cmd_own_mask (),
      .dp_cmd_own_check(),
      .dp_cmd_wpoison  (),
      .tp_up_next      (),
      .tp_up_after     (),
      .tp_up_rsp_op    (),
      .tp_up_rsp_err   (),
      .tp_up_wpt       (),
      .tp_up_retry_vb  (),
      .tp_up_retry_rsc (),
      .tp_up_hold_words(),
      .tp_up_park_hold (),
      .tp_up_w_dp      (),
      .tp_up_w_own     (),
      .tp_up_w_inv     (),
      .tp_up_w_fill    (),
      .tp_up_w_vdp     (),
      .tp_up_way_valid (),
      .tp_up_way       (),
      .tp_up_fwd_words (),
      .tp_up_vic_act   (),
      .tp_up_vb_valid  (),
      .tp_up_vb_write  (),
      .tp_up_resolve   (),
      .sd_job_valid    (sd_job_valid),
      .sd_job_laddr    (sd_job_laddr),
      .sd_job_vec      (sd_job_vec),
      .oe_resv         (),
      .ms_vb_alloc     (),
      .ev_hit          (),
      .ev_miss         ()
  );

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A pass that sends Inv writes the row of the line in the same cycle, with
  // none of the invalidated clients left in it. The job names only sharers
  // of that line.

  wire hit_row = (wr_way == t3_hit_way) && (sd_job_laddr == t3_laddr) &&
                 ((sd_job_vec & ~hit_shr) == {NUM_CLIENTS{1'b0}});
  wire vic_row = (wr_way == t3_vic_way) && ((sd_job_vec & ~vic_shr) == {NUM_CLIENTS{1'b0}});

  a_inv_row :
  assert property (@(posedge clk) !sd_job_valid ||
      (wr_en && (wr_shr & sd_job_vec) == {NUM_CLIENTS{1'b0}} && (hit_row || vic_row)));

endmodule
