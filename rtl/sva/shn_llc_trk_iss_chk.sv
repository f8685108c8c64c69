// ============================================================================
// shn_llc_trk_iss_chk.sv : tracker issue spacing and progress checks
// ============================================================================

module shn_llc_trk_iss_chk #(
    parameter NUM_TRACKERS = 48,
    parameter SET_W        = 9,
    parameter TS_W         = 4,
    parameter TS_NEW       = 4'd3,
    parameter TS_PARK      = 4'd5,
    parameter TS_COMMIT    = 4'd7,
    parameter PASS_BOUND   = 4,
    parameter REQ_BOUND    = 4,
    parameter STARVE       = 16
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            enable,
    input wire                            rs_dat_room,
    input wire                            tp_t1_valid,
    input wire [               SET_W-1:0] tp_t1_set,
    input wire [        NUM_TRACKERS-1:0] valid_vec,
    input wire [        NUM_TRACKERS-1:0] inst_now,
    input wire [        NUM_TRACKERS-1:0] replay_ok,
    input wire [        NUM_TRACKERS-1:0] order_ok,
    input wire [      NUM_TRACKERS*3-1:0] op_all,
    input wire [        NUM_TRACKERS-1:0] mnt_vec,
    input wire [   NUM_TRACKERS*TS_W-1:0] st_all,
    input wire [        NUM_TRACKERS-1:0] older       [NUM_TRACKERS],
    input wire [        NUM_TRACKERS-1:0] iss_sel,
    input wire                            tk_iss_valid,
    input wire [               SET_W-1:0] tk_iss_set,
    input wire                            alloc,
    input wire [$clog2(NUM_TRACKERS)-1:0] alloc_idx,
    input wire                            mnt_force
);

  `include "shn_msg.vh"

  localparam NT = NUM_TRACKERS;
  localparam F_MNT = (2 * NT + STARVE) / (STARVE - 1);

  // ---------------------------------------------------------------------------
  // Candidate classes
  // ---------------------------------------------------------------------------
  // Maintenance entries are left out. Only ReqV, ReqS, ReqO+data and
  // ReqWT+data need a DAT queue entry, and a replay or new request of one of
  // them counts only while an entry is free, as in the issue logic.

  logic [NT-1:0] room;
  logic [NT-1:0] is_pass;
  logic [NT-1:0] is_replay;
  logic [NT-1:0] is_new;

  function automatic logic needs_dat(input logic [2:0] op);
    return (op == REQ_V) || (op == REQ_S) || (op == REQ_ODATA) || (op == REQ_WTDATA);
  endfunction

  always_comb begin
    for (int i = 0; i < NT; i++) begin
      room[i] = rs_dat_room || !needs_dat(op_all[i*3+:3]);
      is_pass[i] = valid_vec[i] && !mnt_vec[i] &&
                   ((st_all[i*TS_W+:TS_W] == TS_COMMIT) || inst_now[i]);
      is_replay[i] = valid_vec[i] && !mnt_vec[i] && !is_pass[i] && room[i] &&
                     (st_all[i*TS_W+:TS_W] == TS_PARK) && replay_ok[i];
      is_new[i] = valid_vec[i] && !mnt_vec[i] && !is_pass[i] && room[i] &&
                  (st_all[i*TS_W+:TS_W] == TS_NEW) && order_ok[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Passes within one wait
  // ---------------------------------------------------------------------------
  // An entry is ready while the issue logic could pick it but for set
  // spacing. Row e of went names the trackers issued since entry e became
  // ready, and a tracker named in the row of a ready entry is held. The
  // classes used for issue order are those of the trackers not held.

  logic [NT-1:0] ready;
  logic [NT-1:0] went        [NT];
  logic [NT-1:0] held;
  logic [NT-1:0] free_pass;
  logic [NT-1:0] free_replay;
  logic [NT-1:0] free_new;

  always_comb begin
    ready = is_pass | is_replay | is_new;
    held  = '0;
    for (int i = 0; i < NT; i++) begin
      if (ready[i]) held |= went[i];
    end
    free_pass   = is_pass & ~held;
    free_replay = is_replay & ~held;
    free_new    = is_new & ~held;
  end

  // The tracker whose wait began first is never held, so a ready tracker
  // that is not held always exists.
  a_first_free :
  assert property (@(posedge clk) disable iff (!rst_n) (ready != '0) |-> ((ready & ~held) != '0))
  else $error("issue: every ready tracker is held");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // An entry that heads its class, with no candidate of a higher class,
  // counts the enabled cycles in which it is not issued.

  genvar e;
  generate
    for (e = 0; e < NT; e++) begin : g_entry
      int wait_pass;
      int wait_req;
      wire head_pass = free_pass[e] && ((free_pass & older[e]) == '0);
      wire head_req = (free_replay[e] && (free_pass == '0) && ((free_replay & older[e]) == '0)) ||
                      (free_new[e] && (free_pass == '0) && (free_replay == '0) &&
                       ((free_new & older[e]) == '0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          went[e] <= '0;
        end else if (ready[e] && !iss_sel[e]) begin
          went[e] <= went[e] | iss_sel;
        end else begin
          went[e] <= '0;
        end
      end

      a_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          iss_sel[e] && !(enable && mnt_force) |-> !held[e])
      else $error("issue: tracker %0d issued twice within the wait of another", e);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_pass <= 0;
          wait_req  <= 0;
        end else begin
          if (!head_pass || iss_sel[e]) begin
            wait_pass <= 0;
          end else if (enable) begin
            wait_pass <= wait_pass + 1;
          end
          if (!head_req || iss_sel[e]) begin
            wait_req <= 0;
          end else if (enable) begin
            wait_req <= wait_req + 1;
          end
        end
      end

      a_pass_bound :
      assert property (@(posedge clk) disable iff (!rst_n) head_pass |-> wait_pass < PASS_BOUND)
      else $error("issue: pass of tracker %0d waited %0d enabled cycles", e, wait_pass);

      // Each pass issued ahead of the entry and each forced maintenance
      // cycle allows it two enabled cycles of wait, and its first cycle is
      // free (the pass to its set in the cycle before it became a candidate).
      // Every pass is ahead of a held entry.
      wire waiting = is_pass[e] || is_replay[e] || is_new[e];
      wire [NT-1:0] ahead = held[e] ? '1 :
                            is_pass[e] ? (free_pass & older[e]) :
                            is_replay[e] ? (free_pass | (free_replay & older[e])) :
                            (free_pass | free_replay | (free_new & older[e]));
      wire forced = enable && mnt_force;
      wire earned = forced || ((iss_sel & ahead) != '0);
      logic waiting_q;
      int credit_q;
      wire [31:0] credit_now = waiting_q ? credit_q : 1;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          waiting_q <= 1'b0;
          credit_q  <= 0;
        end else begin
          waiting_q <= waiting && !iss_sel[e] && !(alloc && alloc_idx == e);
          if (waiting && enable) begin
            credit_q <= (credit_now + (earned ? 2 : 0) - 1 > 2) ? 2 : credit_now + (earned ? 2 : 0) - 1;
          end else if (waiting) begin
            credit_q <= credit_now;
          end
        end
      end

      a_wait_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          waiting && enable && !iss_sel[e] && !earned |-> credit_now != 0)
      else
        $error("issue: tracker %0d lost more cycles than passes ahead and forced cycles allow", e);

      // The cycles lost in one wait stay within the issue part of T_PASS_L.
      // F_MNT counts only in a wait that met a forced maintenance cycle.
      int lost_q;
      int lost_max_q;
      logic forced_q;
      wire [31:0] lost_now = waiting_q ? lost_q : 0;
      wire forced_now = (waiting_q && forced_q) || forced;
      wire lose = waiting && enable && !iss_sel[e];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lost_q     <= 0;
          lost_max_q <= 0;
          forced_q   <= 1'b0;
        end else begin
          lost_q   <= lost_now + (lose ? 1 : 0);
          forced_q <= forced_now;
          if (lose && (lost_now + 1 > lost_max_q)) begin
            lost_max_q <= lost_now + 1;
          end
        end
      end

      a_wait_total :
      assert property (@(posedge clk) disable iff (!rst_n)
          lose |-> lost_now + 1 <= 2 * (NT + (forced_now ? F_MNT : 0)))
      else $error("issue: tracker %0d lost %0d cycles in one wait", e, lost_now + 1);

      // longest wait, on request
      final begin
        if ($test$plusargs("trk_wait") && (lost_max_q > 0)) begin
          $display("issue: %m longest wait %0d cycles", lost_max_q);
        end
      end

      a_req_bound :
      assert property (@(posedge clk) disable iff (!rst_n) head_req |-> wait_req < REQ_BOUND)
      else $error("issue: request of tracker %0d waited %0d enabled cycles", e, wait_req);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Forced maintenance gap
  // ---------------------------------------------------------------------------

  int since_force;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_force <= STARVE + 1;
    end else if (mnt_force) begin
      since_force <= 1;
    end else if (since_force <= STARVE) begin
      since_force <= since_force + 1;
    end
  end

  a_force_gap :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_force |-> since_force > STARVE)
  else $error("issue: forced maintenance cycle %0d cycles after the last one", since_force);

  // ---------------------------------------------------------------------------
  // Set spacing
  // ---------------------------------------------------------------------------

  a_set_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      tk_iss_valid && tp_t1_valid |-> tk_iss_set != tp_t1_set)
  else $error("issue: pass to set %0d right behind a pass to the same set", tp_t1_set);

endmodule

bind shn_llc_trk_iss shn_llc_trk_iss_chk #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .SET_W       (SET_W),
    .TS_W        (TS_W),
    .TS_NEW      (TS_NEW),
    .TS_PARK     (TS_PARK),
    .TS_COMMIT   (TS_COMMIT),
    .STARVE      (MAINT_STARVE)
) u_trk_iss_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .enable      (enable),
    .rs_dat_room (rs_dat_room),
    .tp_t1_valid (tp_t1_valid),
    .tp_t1_set   (tp_t1_set),
    .valid_vec   (valid_vec),
    .inst_now    (inst_now),
    .replay_ok   (replay_ok),
    .order_ok    (order_ok),
    .op_all      (op_all),
    .mnt_vec     (mnt_vec),
    .st_all      (st_all),
    .older       (u_age.older_q),
    .iss_sel     (iss_sel),
    .tk_iss_valid(tk_iss_valid),
    .tk_iss_set  (tk_iss_laddr[SET_W-1:0]),
    .alloc       (alloc),
    .alloc_idx   (alloc_idx),
    .mnt_force   (mnt_force)
);
