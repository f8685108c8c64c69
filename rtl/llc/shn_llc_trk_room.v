// ============================================================================
// shn_llc_trk_room.v : tracker waiters for engine and buffer room
// ============================================================================

module shn_llc_trk_room #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    alloc,
    alloc_idx,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_retry_vb,
    tp_up_retry_own,
    tp_up_retry_inv,
    ms_vb_free,
    ms_vb_freed,
    oe_room,
    oe_done_valid,
    sd_room,
    sd_done_valid,
    older_all,
    st_all,
    replay_ok,
    room_wait,
    room_open
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;

  `include "shn_age.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;

  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire tp_up_retry_vb;
  input wire tp_up_retry_own;
  input wire tp_up_retry_inv;

  input wire ms_vb_free;
  input wire ms_vb_freed;
  input wire oe_room;
  input wire oe_done_valid;
  input wire sd_room;
  input wire sd_done_valid;

  input wire [NT*NT-1:0] older_all;
  input wire [NT*TS_W-1:0] st_all;
  input wire [NT-1:0] replay_ok;
  output wire [NT-1:0] room_wait;
  output wire [2:0] room_open;

  // ---------------------------------------------------------------------------
  // Room waiters
  // ---------------------------------------------------------------------------
  // Kind 0 waits for owner-engine room, kind 1 for Inv fan-out room and kind
  // 2 for a victim buffer. A freed slot wakes only the oldest sleeper of its
  // kind, because every woken sleeper replays ahead of new requests and all
  // but one would park again. While sleepers remain, T3 sees the room only
  // for a woken waiter, so a pass issued ahead of the woken one cannot take
  // its slot. While room is free, sleepers remain and no woken waiter of the
  // kind can reach T3, the oldest is woken as well, so a woken waiter that
  // parks for another reason leaves no room unused.
  wire [2:0] room_free = {ms_vb_free, sd_room, oe_room};
  wire [2:0] room_done = {ms_vb_freed, sd_done_valid, oe_done_valid};
  wire [2:0] room_park = {tp_up_retry_vb, tp_up_retry_inv, tp_up_retry_own};
  wire [3*NT-1:0] sleep_all;
  reg [NT-1:0] up_vec;
  reg [NT-1:0] t3_vec;
  reg [NT-1:0] alloc_vec;
  reg [NT-1:0] room_live;
  integer u;

  always @(*) begin
    for (u = 0; u < NT; u = u + 1) begin
      t3_vec[u] = (tp_up_trk == u[TRK_W-1:0]);
      up_vec[u] = tp_up_valid && t3_vec[u];
      alloc_vec[u] = alloc && (alloc_idx == u[TRK_W-1:0]);
      room_live[u] = (st_all[u*TS_W+:TS_W] == TS_PIPE) ||
                     ((st_all[u*TS_W+:TS_W] == TS_PARK) && replay_ok[u]);
    end
  end

  genvar kind;
  generate
    for (kind = 0; kind < 3; kind = kind + 1) begin : g_room
      reg [NT-1:0] sleep_q;
      reg [NT-1:0] woke_q;
      wire [NT-1:0] oldest = shn_age_oldest(sleep_q, older_all);

      // A request that parks in the cycle a slot is freed takes that slot.
      wire park = tp_up_valid && (tp_up_next == NX_PARK) && room_park[kind];
      wire take = park && room_done[kind];
      wire wake = (room_done[kind] && !take) ||
                  (room_free[kind] && ((woke_q & room_live) == {NT{1'b0}}));
      wire [NT-1:0] wake_vec = wake ? oldest : {NT{1'b0}};

      assign sleep_all[kind*NT+:NT] = sleep_q;
      // The T3 tracker is taken without its update valid, which comes late
      // out of the T3 decode. A pass without an update makes no forward.
      assign room_open[kind] = room_free[kind] &&
                               ((sleep_q == {NT{1'b0}}) || ((woke_q & t3_vec) != {NT{1'b0}}));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sleep_q <= {NT{1'b0}};
          woke_q  <= {NT{1'b0}};
        end else begin
          sleep_q <= (sleep_q & ~wake_vec & ~alloc_vec) | ((park && !take) ? up_vec : {NT{1'b0}});
          woke_q  <= ((woke_q | wake_vec) & ~up_vec & ~alloc_vec) | (take ? up_vec : {NT{1'b0}});
        end
      end
    end
  endgenerate

  assign room_wait = sleep_all[NT-1:0] | sleep_all[2*NT-1:NT] | sleep_all[3*NT-1:2*NT];

endmodule
