// ============================================================================
// shn_llc_trk_hold_chk.sv : tracker hold lookup checks
// ============================================================================

module shn_llc_trk_hold_chk #(
    parameter NUM_WAYS     = 16,
    parameter NUM_TRACKERS = 48,
    parameter LADDR_W      = 42,
    parameter WORDS        = 16,
    parameter SET_W        = 9,
    parameter WAY_W        = 4,
    parameter TRK_W        = 6,
    parameter OP_WB        = 3'd6
) (
    input wire                            clk,
    input wire                            rst_n,
    input wire                            tp_t2_valid,
    input wire [               TRK_W-1:0] tp_t2_trk,
    input wire [             LADDR_W-1:0] tp_t2_laddr,
    input wire [               WORDS-1:0] tp_t2_wmask,
    input wire [        NUM_TRACKERS-1:0] t2_older,
    input wire [        NUM_TRACKERS-1:0] t2_waits,
    input wire [NUM_TRACKERS*LADDR_W-1:0] laddr_all,
    input wire [      NUM_TRACKERS*3-1:0] op_all,
    input wire [  NUM_TRACKERS*WORDS-1:0] hold_all,
    input wire [        NUM_TRACKERS-1:0] hpark_all,
    input wire [        NUM_TRACKERS-1:0] hvic_all,
    input wire [NUM_TRACKERS*LADDR_W-1:0] vladdr_all,
    input wire [        NUM_TRACKERS-1:0] way_valid_all,
    input wire [  NUM_TRACKERS*WAY_W-1:0] way_all,
    input wire [        NUM_TRACKERS-1:0] tk_t2_dep,
    input wire [        NUM_TRACKERS-1:0] tk_t2_dep_line,
    input wire                            tk_t2_wb_line,
    input wire [            NUM_WAYS-1:0] tk_t2_held_ways
);

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Holds that order the looking pass
  // ---------------------------------------------------------------------------
  // An acting hold orders every pass, a park hold only a younger pass that
  // its tracker does not wait for, and a victim hold every pass to the
  // victim line.

  logic [      NT-1:0] word_meet;
  logic [      NT-1:0] line_meet;
  logic [      NT-1:0] vic_meet;
  logic                wb_meet;
  logic [NUM_WAYS-1:0] way_meet;

  always_comb begin
    wb_meet  = 1'b0;
    way_meet = '0;
    for (int i = 0; i < NT; i++) begin
      logic other;
      logic counted;
      other = tp_t2_valid && (i != 32'(tp_t2_trk));
      counted = other && (!hpark_all[i] || (t2_older[i] && !t2_waits[i]));
      line_meet[i] = counted && (laddr_all[i*LADDR_W+:LADDR_W] == tp_t2_laddr) &&
                     (hold_all[i*WORDS+:WORDS] != '0);
      word_meet[i] = line_meet[i] && ((hold_all[i*WORDS+:WORDS] & tp_t2_wmask) != '0);
      vic_meet[i] = other && hvic_all[i] && (vladdr_all[i*LADDR_W+:LADDR_W] == tp_t2_laddr);
      if (line_meet[i] && !hpark_all[i] && (op_all[i*3+:3] == OP_WB)) begin
        wb_meet = 1'b1;
      end
      if (other && way_valid_all[i] &&
          (laddr_all[i*LADDR_W+:SET_W] == tp_t2_laddr[SET_W-1:0])) begin
        way_meet[way_all[i*WAY_W+:WAY_W]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_word_seen :
  assert property (@(posedge clk) disable iff (!rst_n) ((word_meet | vic_meet) & ~tk_t2_dep) == '0)
  else $error("hold lookup: tracker %0d pass missed an overlapping hold", tp_t2_trk);

  a_word_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (tk_t2_dep & ~(word_meet | vic_meet)) == '0)
  else
    $error("hold lookup: tracker %0d pass waits for a tracker that holds nothing of it", tp_t2_trk);

  a_line_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tk_t2_dep_line == (line_meet | vic_meet))
  else $error("hold lookup: line dependencies of tracker %0d pass differ", tp_t2_trk);

  a_wb_line :
  assert property (@(posedge clk) disable iff (!rst_n) tk_t2_wb_line == wb_meet)
  else $error("hold lookup: acting ReqWB on the line of tracker %0d pass missed", tp_t2_trk);

  a_held_ways :
  assert property (@(posedge clk) disable iff (!rst_n) tk_t2_held_ways == way_meet)
  else $error("hold lookup: held ways of tracker %0d pass differ", tp_t2_trk);

endmodule

bind shn_llc_trk shn_llc_trk_hold_chk #(
    .NUM_WAYS    (NUM_WAYS),
    .NUM_TRACKERS(NUM_TRACKERS),
    .LADDR_W     (LADDR_W),
    .WORDS       (WORDS),
    .SET_W       (SET_W),
    .WAY_W       (WAY_W),
    .TRK_W       (TRK_W),
    .OP_WB       (REQ_WB)
) u_trk_hold_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tp_t2_valid    (u_hold.tp_t2_valid),
    .tp_t2_trk      (u_hold.tp_t2_trk),
    .tp_t2_laddr    (u_hold.tp_t2_laddr),
    .tp_t2_wmask    (u_hold.tp_t2_wmask),
    .t2_older       (u_hold.t2_older),
    .t2_waits       (u_hold.t2_waits),
    .laddr_all      (u_hold.laddr_all),
    .op_all         (u_hold.op_all),
    .hold_all       (u_hold.hold_all),
    .hpark_all      (u_hold.hpark_all),
    .hvic_all       (u_hold.hvic_all),
    .vladdr_all     (u_hold.vladdr_all),
    .way_valid_all  (u_hold.way_valid_all),
    .way_all        (u_hold.way_all),
    .tk_t2_dep      (u_hold.tk_t2_dep),
    .tk_t2_dep_line (u_hold.tk_t2_dep_line),
    .tk_t2_wb_line  (u_hold.tk_t2_wb_line),
    .tk_t2_held_ways(u_hold.tk_t2_held_ways)
);
