// ============================================================================
// shn_llc_trk_iss_prop.sv : tracker issue progress proof
// ============================================================================

module shn_llc_trk_iss_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12,
    parameter CHECK        = 7'b1111111
) (
    clk,
    rst_n,
    enable,
    rs_dat_room,
    alloc,
    alloc_idx,
    release_vec,
    inst_base,
    inst_fill,
    fill_last,
    replay_ok,
    order_ok,
    mnt_vec,
    st_all,
    op_all,
    laddr_all,
    mark,
    look_idx
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire enable;
  input wire rs_dat_room;
  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire [NT-1:0] release_vec;
  input wire [NT-1:0] inst_base;
  input wire [NT-1:0] inst_fill;
  input wire fill_last;
  input wire [NT-1:0] replay_ok;
  input wire [NT-1:0] order_ok;
  input wire [NT-1:0] mnt_vec;
  input wire [NT*TS_W-1:0] st_all;
  input wire [NT*3-1:0] op_all;
  input wire [NT*LADDR_W-1:0] laddr_all;
  input wire mark;
  input wire [TRK_W-1:0] look_idx;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Tracker entries
  // ---------------------------------------------------------------------------
  // An entry is allocated only while free and keeps its line address while
  // valid. Only a valid entry is a candidate. T1 holds the pass issued in the
  // cycle before, as in the tag pipeline.

  reg  [        NT-1:0] valid_q;
  reg  [NT*LADDR_W-1:0] laddr_q;
  wire [        NT-1:0] inst_now = inst_base | (inst_fill & {NT{fill_last}});
  reg                   t1_valid_q;
  reg  [     SET_W-1:0] t1_set_q;
  wire [        NT-1:0] iss_sel;
  wire [        NT-1:0] look_older;
  wire                  tk_iss_valid;
  wire [     TRK_W-1:0] tk_iss_trk;
  wire [    PASS_W-1:0] tk_iss_pass;
  wire [   LADDR_W-1:0] tk_iss_laddr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= {NT{1'b0}};
      t1_valid_q <= 1'b0;
      t1_set_q   <= {SET_W{1'b0}};
    end else begin
      valid_q    <= (valid_q & ~release_vec) | ({{(NT - 1) {1'b0}}, alloc} << alloc_idx);
      t1_valid_q <= tk_iss_valid;
      t1_set_q   <= tk_iss_laddr[SET_W-1:0];
    end
  end

  always @(posedge clk) begin
    laddr_q <= laddr_all;
  end

  integer e;

  always @(*) begin
    assume (!alloc || !valid_q[alloc_idx]);
    for (e = 0; e < NT; e = e + 1) begin
      if (!valid_q[e]) begin
        assume (st_all[e*TS_W+:TS_W] == TS_FREE);
        assume (!inst_now[e]);
      end
      if (started_q && valid_q[e] && !(alloc && alloc_idx == e)) begin
        assume (laddr_all[e*LADDR_W+:LADDR_W] == laddr_q[e*LADDR_W+:LADDR_W]);
      end
    end
  end

  shn_llc_trk_iss #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .enable          (enable),
      .rs_dat_room     (rs_dat_room),
      .tp_t1_valid     (t1_valid_q),
      .tp_t1_set       (t1_set_q),
      .alloc           (alloc),
      .alloc_idx       (alloc_idx),
      .valid_vec       (valid_q),
      .inst_base       (inst_base),
      .inst_fill       (inst_fill),
      .fill_last       (fill_last),
      .replay_ok       (replay_ok),
      .order_ok        (order_ok),
      .mnt_vec         (mnt_vec),
      .minv_vec        ({NT{1'b0}}),
      .msw_vec         ({NT{1'b0}}),
      .st_all          (st_all),
      .op_all          (op_all),
      .wmask_all       ({(NT * WORDS) {1'b0}}),
      .laddr_all       (laddr_all),
      .src_all         ({(NT * CLIENT_W) {1'b0}}),
      .amo_op_all      ({(NT * 3) {1'b0}}),
      .amo_size_all    ({NT{1'b0}}),
      .be_all          ({(NT * LINE_BYTES) {1'b0}}),
      .reported_all    ({NT{1'b0}}),
      .fwd_all         ({(NT * WORDS) {1'b0}}),
      .notown_all      ({(NT * WORDS) {1'b0}}),
      .keeps_all       ({NT{1'b0}}),
      .sown_all        ({(NT * CLIENT_W) {1'b0}}),
      .wbmiss_all      ({(NT * WORDS) {1'b0}}),
      .fill_err_all    ({NT{1'b0}}),
      .fpois_all       ({(NT * GRANULES) {1'b0}}),
      .way_all         ({(NT * WAY_W) {1'b0}}),
      .apois_all       ({(NT * GRANULES) {1'b0}}),
      .look_idx        (look_idx),
      .look_older      (look_older),
      .iss_sel         (iss_sel),
      .tk_iss_valid    (tk_iss_valid),
      .tk_iss_trk      (tk_iss_trk),
      .tk_iss_pass     (tk_iss_pass),
      .tk_iss_replay   (),
      .tk_iss_reported (),
      .tk_iss_op       (),
      .tk_iss_wmask    (),
      .tk_iss_laddr    (tk_iss_laddr),
      .tk_iss_src      (),
      .tk_iss_amo_op   (),
      .tk_iss_amo_size (),
      .tk_iss_be       (),
      .tk_iss_fwd_words(),
      .tk_iss_notown   (),
      .tk_iss_keeps    (),
      .tk_iss_sowner   (),
      .tk_iss_wbmiss   (),
      .tk_iss_fill_err (),
      .tk_iss_fpois    (),
      .tk_iss_way      (),
      .tk_iss_apois    (),
      .tk_iss_mnt      (),
      .tk_iss_minv     (),
      .tk_iss_msw      ()
  );

  // ---------------------------------------------------------------------------
  // Symbolic waiting entry
  // ---------------------------------------------------------------------------
  // One entry, picked by mark, is followed while it heads its class: it is a
  // candidate, no older entry is a candidate of its class and no entry is a
  // candidate of a higher class. Maintenance entries are left out, and so
  // are entries held for having issued within the wait of another. A replay
  // or new request waits for DAT room only if it is ReqV, ReqS, ReqO+data or
  // ReqWT+data.

  reg     [TRK_W-1:0] pick_q;
  reg                 picked_q;
  reg     [   NT-1:0] room;
  reg     [   NT-1:0] is_pass;
  reg     [   NT-1:0] is_replay;
  reg     [   NT-1:0] is_new;
  reg     [   NT-1:0] older;
  reg     [      2:0] op;
  integer             o;

  always @(*) begin
    for (o = 0; o < NT; o = o + 1) begin
      op = op_all[o*3+:3];
      room[o] = rs_dat_room || !((op == REQ_V) || (op == REQ_S) || (op == REQ_ODATA) || (op == REQ_WTDATA));
      is_pass[o] = valid_q[o] && !mnt_vec[o] &&
                   ((st_all[o*TS_W+:TS_W] == TS_COMMIT) || inst_now[o]);
      is_replay[o] = valid_q[o] && !mnt_vec[o] && !is_pass[o] &&
                     (st_all[o*TS_W+:TS_W] == TS_PARK) && replay_ok[o] && room[o];
      is_new[o] = valid_q[o] && !mnt_vec[o] && !is_pass[o] &&
                  (st_all[o*TS_W+:TS_W] == TS_NEW) && order_ok[o] && room[o];
      older[o] = u_dut.u_age.older_q[pick_q][o];
    end
  end

  // held vector of the late input case of this cycle
  wire [NT-1:0] held = fill_last ?
      (rs_dat_room ? u_dut.g_case[3].held_case : u_dut.g_case[2].held_case) :
      (rs_dat_room ? u_dut.g_case[1].held_case : u_dut.g_case[0].held_case);
  wire [NT-1:0] free_pass = is_pass & ~held;
  wire [NT-1:0] free_replay = is_replay & ~held;
  wire [NT-1:0] free_new = is_new & ~held;
  wire pick_pass = free_pass[pick_q] && ((free_pass & older) == {NT{1'b0}});
  wire pick_replay = free_replay[pick_q] && (free_pass == {NT{1'b0}}) &&
                     ((free_replay & older) == {NT{1'b0}});
  wire pick_new = free_new[pick_q] && (free_pass == {NT{1'b0}}) && (free_replay == {NT{1'b0}}) &&
                  ((free_new & older) == {NT{1'b0}});
  wire heads = picked_q && (pick_pass || pick_replay || pick_new);
  wire spaced = u_dut.set_ok[pick_q];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      picked_q <= 1'b0;
      pick_q   <= {TRK_W{1'b0}};
    end else if (!picked_q && mark) begin
      picked_q <= 1'b1;
      pick_q   <= look_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // Lost cycles
  // ---------------------------------------------------------------------------
  // An entry that heads its class loses an enabled cycle only to set spacing
  // or to a forced maintenance pass. Spacing never blocks it twice in a row,
  // and a forced cycle clears the starvation count. The bound of 4 enabled
  // cycles follows, checked as a count in the simulation checker.

  // The age proof shows that the pick is one-hot, comes from the candidates
  // and is made whenever enabled with a candidate. It is assumed here so that induction needs
  // no invariant of the age matrix.

  always @(*) begin
    assume ((iss_sel & (iss_sel - 1'b1)) == {NT{1'b0}});
    assume ((iss_sel & ~(u_dut.cand_pass | u_dut.cand_replay | u_dut.cand_new)) == {NT{1'b0}});
    assume ((iss_sel != {NT{1'b0}}) ==
            (enable && (u_dut.cand_pass | u_dut.cand_replay | u_dut.cand_new) != {NT{1'b0}}));
  end

  reg blocked_q;
  reg forced_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q <= 1'b0;
      forced_q  <= 1'b0;
    end else begin
      blocked_q <= heads && valid_q[pick_q] && !spaced && !release_vec[pick_q];
      forced_q  <= enable && u_dut.mnt_force;
    end
  end

  // ---------------------------------------------------------------------------
  // Wait of a candidate
  // ---------------------------------------------------------------------------
  // The symbolic entry is followed for as long as it stays a candidate of
  // its class, heading it or not. Each pass that issues ahead of it (a
  // higher class, or older in its class, or any pass while it is held) and
  // each forced maintenance cycle earns it two enabled cycles of wait, and
  // its first cycle is free, so the credit below never goes negative. Credit
  // above 2 is never needed, because spacing never blocks it twice in a row.

  wire waiting = picked_q && valid_q[pick_q] && (is_pass[pick_q] || is_replay[pick_q] || is_new[pick_q]);
  wire forced_cyc = enable && u_dut.mnt_force;
  wire [NT-1:0] ahead = held[pick_q] ? {NT{1'b1}} :
                        is_pass[pick_q] ? (free_pass & older) :
                        is_replay[pick_q] ? (free_pass | (free_replay & older)) :
                        (free_pass | free_replay | (free_new & older));
  wire ahead_iss = !forced_cyc && ((iss_sel & ahead) != {NT{1'b0}});

  reg waiting_q;
  reg [1:0] credit_q;

  wire [2:0] credit_in = (waiting_q ? {1'b0, credit_q} : 3'd1) + ((ahead_iss || forced_cyc) ? 3'd2 : 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      credit_q  <= 2'd0;
    end else begin
      waiting_q <= waiting && !iss_sel[pick_q] && !release_vec[pick_q];
      if (waiting && enable) begin
        credit_q <= (credit_in >= 3'd3) ? 2'd2 : credit_in[1:0] - 2'd1;
      end else if (waiting) begin
        credit_q <= (credit_in >= 3'd2) ? 2'd2 : credit_in[1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Passes within one wait
  // ---------------------------------------------------------------------------
  // The trackers issued while the symbolic entry is ready and not issued.
  // None of them issues again in that wait, but for a forced maintenance
  // pass.

  wire ready = picked_q && u_dut.waiter[pick_q];
  reg [NT-1:0] went_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      went_q <= {NT{1'b0}};
    end else if (ready && !iss_sel[pick_q]) begin
      went_q <= went_q | iss_sel;
    end else begin
      went_q <= {NT{1'b0}};
    end
  end

  // ---------------------------------------------------------------------------
  // Order of the wait rows
  // ---------------------------------------------------------------------------
  // A tracker named in a row issued after that row's wait began and began
  // its own wait later still, so the rows form a strict order: none names
  // its own tracker, no two name each other and a row names every tracker
  // named by a tracker it names. The wait bound needs this to see that the
  // first waiter is never held.

  reg rows_ordered;
  integer ra;
  integer rb;
  integer rc;

  always @(*) begin
    rows_ordered = 1'b1;
    for (ra = 0; ra < NT; ra = ra + 1) begin
      if (u_dut.went_q[ra*NT+ra]) rows_ordered = 1'b0;
      for (rb = 0; rb < NT; rb = rb + 1) begin
        if (u_dut.went_q[ra*NT+rb] && u_dut.went_q[rb*NT+ra]) rows_ordered = 1'b0;
        for (rc = 0; rc < NT; rc = rc + 1) begin
          if (u_dut.went_q[ra*NT+rb] && u_dut.went_q[rb*NT+rc] && !u_dut.went_q[ra*NT+rc]) begin
            rows_ordered = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Forced pass gap
  // ---------------------------------------------------------------------------

  localparam GAP_W = MAINT_STARVE_W + 1;
  localparam [GAP_W-1:0] GAP_FULL = MAINT_STARVE + 1;

  reg [GAP_W-1:0] gap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= GAP_FULL;
    end else if (u_dut.mnt_force) begin
      gap_q <= {{(GAP_W - 1) {1'b0}}, 1'b1};
    end else if (gap_q != GAP_FULL) begin
      gap_q <= gap_q + {{(GAP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_head_issue :
  assert property (@(posedge clk) !rst_n || !CHECK[0] || !heads || !enable || u_dut.mnt_force || !spaced ||
      iss_sel[pick_q]);

  a_block_once :
  assert property (@(posedge clk) !rst_n || !CHECK[1] || !blocked_q || !valid_q[pick_q] || spaced);

  a_force_clears :
  assert property (@(posedge clk) !rst_n || !CHECK[2] || !forced_q || u_dut.starve_q == {MAINT_STARVE_W{1'b0}});

  a_set_spacing :
  assert property (@(posedge clk) !rst_n || !CHECK[3] || !tk_iss_valid || !t1_valid_q ||
      tk_iss_laddr[SET_W-1:0] != t1_set_q);

  a_wait_bound :
  assert property (@(posedge clk) !rst_n || !CHECK[4] || !waiting || !enable || iss_sel[pick_q] ||
      ahead_iss || forced_cyc || (waiting_q ? credit_q : 2'd1) != 2'd0);

  a_force_gap :
  assert property (@(posedge clk) !rst_n || !CHECK[5] || !u_dut.mnt_force || gap_q == GAP_FULL);

  a_rows_ordered :
  assert property (@(posedge clk) !rst_n || !CHECK[4] || rows_ordered);

  a_once :
  assert property (@(posedge clk) !rst_n || !CHECK[6] || !ready || u_dut.mnt_force ||
      (iss_sel & went_q) == {NT{1'b0}});

endmodule
