// ============================================================================
// shn_llc_core_chk.sv : slice core invariants and handshake checks
// ============================================================================

module shn_llc_core_chk #(
    parameter NUM_SETS       = 512,
    parameter NUM_WAYS       = 16,
    parameter LINE_BYTES     = 64,
    parameter NUM_CLIENTS    = 32,
    parameter NUM_TRACKERS   = 48,
    parameter PADDR_WIDTH    = 48,
    parameter COMPLETE_BOUND = 20000
) (
    input logic clk,
    input logic rst_n,

    // tracker
    input logic [3:0] st_q[NUM_TRACKERS],
    input logic [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] laddr_q[NUM_TRACKERS],
    input logic [LINE_BYTES/4-1:0] hold_q[NUM_TRACKERS],
    input logic hpark_q[NUM_TRACKERS],
    input logic hvic_q[NUM_TRACKERS],
    input logic [PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-1:0] vladdr_q[NUM_TRACKERS],
    input logic [6:0] cnt_q[NUM_TRACKERS],
    input logic vact_q[NUM_TRACKERS],
    input logic [LINE_BYTES/4-1:0] notown_q[NUM_TRACKERS],
    input logic w_fill_q[NUM_TRACKERS],
    input logic alloc_gen,
    input logic alloc_wb,
    input logic [NUM_TRACKERS-1:0] free_vec,
    input logic frees_now,
    input logic an_rsp_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] an_rsp_trk,
    input logic an_dat_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] an_dat_trk,
    input logic oe_sent_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] oe_sent_trk,
    input logic sd_sent_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] sd_sent_trk,
    input logic pl_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] pl_trk,
    input logic bt_valid,
    input logic bt_last_sure,
    input logic [$clog2(NUM_TRACKERS)-1:0] bt_trk,
    input logic dp_res_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] dp_res_trk,
    input logic [2:0] dp_res_kind,

    // line buffers
    input logic lb_dpw_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_dpw_trk,
    input logic lb_ra_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_ra_trk,
    input logic lb_rb_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_rb_trk,
    input logic lb_bw_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_bw_trk,
    input logic lb_nw_gnt,
    input logic [$clog2(NUM_TRACKERS)-1:0] lb_nw_trk,

    // tag pipeline
    input logic init_done,
    input logic tag_we,
    input logic [NUM_WAYS*(PADDR_WIDTH-((LINE_BYTES == 128) ? 7 : 6)-$clog2(
NUM_SETS
)
                           +LINE_BYTES/4+5)-1:0] tag_wrow,
    input logic [NUM_WAYS*NUM_CLIENTS-1:0] shr_wrow,
    input logic tk_iss_valid,
    input logic dp_room,
    input logic dp_cmd_valid,

    // queues
    input logic rs_q_push,
    input logic rs_q_full,
    input logic rs_q_pop,
    input logic oe_push,
    input logic oe_full,
    input logic oe_pop,
    input logic sd_push,
    input logic sd_full,
    input logic sd_pop,

    // handshakes
    input logic np_rspi_valid,
    input logic np_rspi_pop,
    input logic np_dati_valid,
    input logic np_dati_pop,
    input logic np_reqg_valid,
    input logic np_reqg_pop,
    input logic ig_gen_valid,
    input logic ig_gen_ready,
    input logic ig_wb_valid,
    input logic ig_wb_ready,
    input logic ms_beat_valid,
    input logic ms_beat_ready,

    // FWD output
    input logic fwd_oe_valid,
    input logic fwd_sd_valid,
    input logic fwd_out_valid,
    input logic fwd_out_ready,
    input logic fwd_out_inv,

    // owner engine head job
    input logic oe_head_valid,
    input logic [$clog2(NUM_TRACKERS)-1:0] oe_head_trk,
    input logic [LINE_BYTES/4-1:0] oe_head_wmask,
    input logic [NUM_TRACKERS*LINE_BYTES/4-1:0] wmask_all
);

  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TE_OWN_LSB = TAG_W;
  localparam TE_ST_LSB = TAG_W + WORDS;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Line state written by T3
  // ---------------------------------------------------------------------------
  // Owned words and sharers never coexist, a line is in S exactly when it
  // has sharers, and no tag sits in two ways.

  logic row_own_shr_bad;
  logic row_s_shr_bad;
  logic row_dup_tag;
  always_comb begin
    row_own_shr_bad = 1'b0;
    row_s_shr_bad = 1'b0;
    row_dup_tag = 1'b0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if ((tag_wrow[w*TE_W+TE_ST_LSB+:LS_W] != LS_I) &&
          (tag_wrow[w*TE_W+TE_OWN_LSB+:WORDS] != '0) &&
          (shr_wrow[w*NUM_CLIENTS+:NUM_CLIENTS] != '0)) begin
        row_own_shr_bad = 1'b1;
      end
      if ((tag_wrow[w*TE_W+TE_ST_LSB+:LS_W] == LS_S) !=
          (shr_wrow[w*NUM_CLIENTS+:NUM_CLIENTS] != '0)) begin
        row_s_shr_bad = 1'b1;
      end
      for (int v = w + 1; v < NUM_WAYS; v++) begin
        if ((tag_wrow[w*TE_W+TE_ST_LSB+:LS_W] != LS_I) &&
            (tag_wrow[v*TE_W+TE_ST_LSB+:LS_W] != LS_I) &&
            (tag_wrow[w*TE_W+:TAG_W] == tag_wrow[v*TE_W+:TAG_W])) begin
          row_dup_tag = 1'b1;
        end
      end
    end
  end

  a_own_xor_shr :
  assert property (tag_we && init_done |-> !row_own_shr_bad)
  else $error("line written with owned words and sharers");

  a_s_iff_sharers :
  assert property (tag_we && init_done |-> !row_s_shr_bad)
  else $error("line written in S without sharers, or with sharers outside S");

  a_no_dup_tag :
  assert property (tag_we && init_done |-> !row_dup_tag)
  else $error("one tag written into two ways of a set");

  a_last_sure_taken :
  assert property (bt_last_sure |-> bt_valid)
  else $error("last fill beat announced for the install pass was not taken");

  // ---------------------------------------------------------------------------
  // Holds
  // ---------------------------------------------------------------------------
  // Park holds only order younger requests, so only acting holds are
  // compared.

  logic hold_overlap;
  always_comb begin
    hold_overlap = 1'b0;
    for (int i = 0; i < NT; i++) begin
      for (int j = i + 1; j < NT; j++) begin
        if (!hpark_q[i] && !hpark_q[j]) begin
          if ((laddr_q[i] == laddr_q[j]) && ((hold_q[i] & hold_q[j]) != '0)) begin
            hold_overlap = 1'b1;
          end
          if (hvic_q[i] && (hold_q[j] != '0) && (vladdr_q[i] == laddr_q[j])) begin
            hold_overlap = 1'b1;
          end
          if (hvic_q[j] && (hold_q[i] != '0) && (vladdr_q[j] == laddr_q[i])) begin
            hold_overlap = 1'b1;
          end
        end
      end
    end
  end

  a_hold_exclusive :
  assert property (!hold_overlap)
  else $error("two trackers hold overlapping words of one line");

  // ---------------------------------------------------------------------------
  // Allocation and completion
  // ---------------------------------------------------------------------------
  logic two_free;
  assign two_free = ((free_vec & (free_vec - 1'b1)) != '0);

  a_reserved_trk :
  assert property (alloc_gen |-> two_free || ((free_vec != '0) && frees_now))
  else $error("general request took the reserved tracker");

  a_one_alloc :
  assert property (!(alloc_gen && alloc_wb))
  else $error("two allocations in one cycle");

  genvar e;
  generate
    for (e = 0; e < NT; e++) begin : g_entry
      int age;
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age <= 0;
        end else if (st_q[e] == TS_FREE) begin
          age <= 0;
        end else begin
          age <= age + 1;
        end
      end

      a_complete :
      assert property (age < COMPLETE_BOUND)
      else $error("tracker %0d busy for %0d cycles", e, COMPLETE_BOUND);

      a_cnt_no_underflow :
      assert property (
          ((an_rsp_valid && (an_rsp_trk == e)) || (an_dat_valid && (an_dat_trk == e))) |->
          (cnt_q[e] != 0) ||
          (oe_sent_valid && (oe_sent_trk == e)) || (sd_sent_valid && (sd_sent_trk == e)))
      else $error("answer for tracker %0d with none outstanding", e);

      a_cnt_two_answers :
      assert property (
          (an_rsp_valid && (an_rsp_trk == e) && an_dat_valid && (an_dat_trk == e)) |->
          (cnt_q[e] > 1) || ((cnt_q[e] != 0) && oe_sent_valid && (oe_sent_trk == e)))
      else $error("two answers for tracker %0d with fewer outstanding", e);

      a_ans_live :
      assert property ((an_rsp_valid && (an_rsp_trk == e)) |-> (st_q[e] != TS_FREE))
      else $error("answer names free tracker %0d", e);

      a_payload_phase :
      assert property ((pl_valid && (pl_trk == e)) |-> (st_q[e] == TS_PAYLD))
      else $error("payload for tracker %0d outside its payload phase", e);

      a_beat_wanted :
      assert property ((bt_valid && (bt_trk == e)) |-> w_fill_q[e])
      else $error("fill beat for tracker %0d without a fill", e);

      a_vic_notown_apart :
      assert property (vact_q[e] |-> (notown_q[e] == '0))
      else $error("victim NotOwner recorded against the own line of tracker %0d", e);

      a_resp_phase :
      assert property (
          (dp_res_valid && (dp_res_trk == e) && (dp_res_kind == DK_RESP)) |->
          (st_q[e] == TS_DPRSP))
      else $error("data response for tracker %0d outside its response phase", e);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Room checked before issue
  // ---------------------------------------------------------------------------
  a_dp_room :
  assert property (dp_cmd_valid |-> $past(dp_room, 3) && $past(tk_iss_valid, 3))
  else $error("data command without room at issue");

  a_rs_queue :
  assert property (!(rs_q_push && rs_q_full && !rs_q_pop))
  else $error("DAT response queue overflow");

  a_oe_queue :
  assert property (!(oe_push && oe_full && !oe_pop))
  else $error("owner engine job queue overflow");

  a_sd_queue :
  assert property (!(sd_push && sd_full && !sd_pop))
  else $error("Inv job queue overflow");

  // ---------------------------------------------------------------------------
  // Line buffer write of a data result
  // ---------------------------------------------------------------------------
  // The write lands one cycle after the result, so no read of that line may
  // meet it, and no fill beat or network flit may write the line in that
  // cycle or the one before, where it would have followed the write.
  logic lb_other_write;
  assign lb_other_write = (lb_bw_gnt && (lb_bw_trk == lb_dpw_trk)) ||
                          (lb_nw_gnt && (lb_nw_trk == lb_dpw_trk));

  logic lb_other_write_q;
  logic [$clog2(NUM_TRACKERS)-1:0] lb_bw_trk_q;
  logic [$clog2(NUM_TRACKERS)-1:0] lb_nw_trk_q;
  logic lb_bw_gnt_q;
  logic lb_nw_gnt_q;
  always_ff @(posedge clk) begin
    lb_bw_gnt_q <= lb_bw_gnt;
    lb_bw_trk_q <= lb_bw_trk;
    lb_nw_gnt_q <= lb_nw_gnt;
    lb_nw_trk_q <= lb_nw_trk;
  end
  assign lb_other_write_q = (lb_bw_gnt_q && (lb_bw_trk_q == lb_dpw_trk)) ||
                            (lb_nw_gnt_q && (lb_nw_trk_q == lb_dpw_trk));

  // Port A is presented one cycle ahead of its read.
  logic lb_ra_valid_q;
  logic [$clog2(NUM_TRACKERS)-1:0] lb_ra_trk_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lb_ra_valid_q <= 1'b0;
    end else begin
      lb_ra_valid_q <= lb_ra_valid;
    end
  end
  always_ff @(posedge clk) begin
    lb_ra_trk_q <= lb_ra_trk;
  end

  a_dpw_no_read :
  assert property (lb_dpw_valid |->
                   !(lb_ra_valid_q && (lb_ra_trk_q == lb_dpw_trk)) &&
                   !(lb_rb_gnt && (lb_rb_trk == lb_dpw_trk)))
  else $error("line buffer read of tracker %0d meets its data-result write", lb_dpw_trk);

  a_dpw_no_write :
  assert property (lb_dpw_valid |-> !lb_other_write && !lb_other_write_q)
  else $error("line buffer write of tracker %0d next to its data-result write", lb_dpw_trk);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  a_rspi_pop :
  assert property (np_rspi_pop |-> np_rspi_valid);
  a_dati_pop :
  assert property (np_dati_pop |-> np_dati_valid);
  a_reqg_pop :
  assert property (np_reqg_pop |-> np_reqg_valid);
  a_beat_rdy :
  assert property (ms_beat_ready |-> ms_beat_valid);

  a_gen_hold :
  assert property (ig_gen_valid && !ig_gen_ready |=> ig_gen_valid)
  else $error("ingress dropped a general request before allocation");

  a_wb_hold :
  assert property (ig_wb_valid && !ig_wb_ready |=> ig_wb_valid)
  else $error("ingress dropped a writeback before allocation");

  // ---------------------------------------------------------------------------
  // FWD output turn
  // ---------------------------------------------------------------------------
  // Forwards and Inv take turns. When both are offered and no flit is held
  // from a stalled cycle, the kind that was not sent last must leave, so the
  // turn passes only with a sent flit.
  logic fwd_sent_q;
  logic fwd_last_inv_q;
  logic fwd_held_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_sent_q     <= 1'b0;
      fwd_last_inv_q <= 1'b0;
      fwd_held_q     <= 1'b0;
    end else begin
      fwd_held_q <= fwd_out_valid && !fwd_out_ready;
      if (fwd_out_valid && fwd_out_ready) begin
        fwd_sent_q     <= 1'b1;
        fwd_last_inv_q <= fwd_out_inv;
      end
    end
  end

  a_fwd_turn :
  assert property (fwd_oe_valid && fwd_sd_valid && fwd_sent_q && !fwd_held_q |->
                   (fwd_out_inv == !fwd_last_inv_q))
  else $error("FWD output sent the kind that went last while the other waited");

  c_fwd_meet :
  cover property (fwd_oe_valid && fwd_sd_valid && fwd_sent_q && !fwd_held_q);

  // The owner engine keeps the word mask it took with the job, which holds
  // only while the tracker's own mask stays put.
  a_oe_wmask :
  assert property (oe_head_valid |-> oe_head_wmask == wmask_all[oe_head_trk*WORDS+:WORDS])
  else $error("owner engine: head job word mask differs from its tracker's");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  logic any_park;
  always_comb begin
    any_park = 1'b0;
    for (int i = 0; i < NT; i++) begin
      if (st_q[i] == TS_PARK) any_park = 1'b1;
    end
  end

  c_park :
  cover property (any_park);
  c_full :
  cover property (free_vec == '0);

endmodule
