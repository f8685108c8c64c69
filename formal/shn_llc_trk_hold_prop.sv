// ============================================================================
// shn_llc_trk_hold_prop.sv : tracker hold lookup proof
// ============================================================================

module shn_llc_trk_hold_prop #(
    parameter NUM_SETS     = 4,
    parameter NUM_WAYS     = 4,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 2,
    parameter NUM_TRACKERS = 8,
    parameter PADDR_WIDTH  = 12
) (
    clk,
    tp_t2_valid,
    tp_t2_trk,
    tp_t2_laddr,
    tp_t2_wmask,
    t2_older,
    t2_waits,
    laddr_all,
    op_all,
    hold_all,
    hpark_all,
    hvic_all,
    vladdr_all,
    way_valid_all,
    way_all
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire tp_t2_valid;
  input wire [TRK_W-1:0] tp_t2_trk;
  input wire [LADDR_W-1:0] tp_t2_laddr;
  input wire [WORDS-1:0] tp_t2_wmask;
  input wire [NT-1:0] t2_older;
  input wire [NT-1:0] t2_waits;
  input wire [NT*LADDR_W-1:0] laddr_all;
  input wire [NT*3-1:0] op_all;
  input wire [NT*WORDS-1:0] hold_all;
  input wire [NT-1:0] hpark_all;
  input wire [NT-1:0] hvic_all;
  input wire [NT*LADDR_W-1:0] vladdr_all;
  input wire [NT-1:0] way_valid_all;
  input wire [NT*WAY_W-1:0] way_all;

  wire [      NT-1:0] tk_t2_dep;
  wire [      NT-1:0] tk_t2_dep_line;
  wire                tk_t2_wb_line;
  wire [NUM_WAYS-1:0] tk_t2_held_ways;

  shn_llc_trk_hold #(
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH)
  ) u_dut (
      .tp_t2_valid    (tp_t2_valid),
      .tp_t2_trk      (tp_t2_trk),
      .tp_t2_laddr    (tp_t2_laddr),
      .tp_t2_wmask    (tp_t2_wmask),
      .t2_older       (t2_older),
      .t2_waits       (t2_waits),
      .laddr_all      (laddr_all),
      .op_all         (op_all),
      .hold_all       (hold_all),
      .hpark_all      (hpark_all),
      .hvic_all       (hvic_all),
      .vladdr_all     (vladdr_all),
      .way_valid_all  (way_valid_all),
      .way_all        (way_all),
      .tk_t2_dep      (tk_t2_dep),
      .tk_t2_dep_line (tk_t2_dep_line),
      .tk_t2_wb_line  (tk_t2_wb_line),
      .tk_t2_held_ways(tk_t2_held_ways)
  );

  // ---------------------------------------------------------------------------
  // Holds that order the looking pass
  // ---------------------------------------------------------------------------
  // An acting hold orders every pass. A park hold orders only a pass that is
  // younger than its tracker and not named in its dependency vector. A victim
  // hold orders every pass to the victim line.

  reg     [NT-1:0] counted;
  reg     [NT-1:0] word_meet;
  reg     [NT-1:0] line_meet;
  reg     [NT-1:0] wb_meet;
  reg     [NT-1:0] vic_meet;
  reg     [NT-1:0] way_meet  [NUM_WAYS];
  integer          i;
  integer          w;

  always @(*) begin
    for (i = 0; i < NT; i = i + 1) begin
      counted[i] = tp_t2_valid && (i != tp_t2_trk) &&
                   (!hpark_all[i] || (t2_older[i] && !t2_waits[i]));
      line_meet[i] = counted[i] && (laddr_all[i*LADDR_W+:LADDR_W] == tp_t2_laddr) &&
                     (hold_all[i*WORDS+:WORDS] != {WORDS{1'b0}});
      word_meet[i] = line_meet[i] && ((hold_all[i*WORDS+:WORDS] & tp_t2_wmask) != {WORDS{1'b0}});
      wb_meet[i] = line_meet[i] && !hpark_all[i] && (op_all[i*3+:3] == REQ_WB);
      vic_meet[i] = tp_t2_valid && (i != tp_t2_trk) && hvic_all[i] &&
                    (vladdr_all[i*LADDR_W+:LADDR_W] == tp_t2_laddr);
    end
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      for (i = 0; i < NT; i = i + 1) begin
        way_meet[w][i] = tp_t2_valid && (i != tp_t2_trk) && way_valid_all[i] &&
                         (laddr_all[i*LADDR_W+:SET_W] == tp_t2_laddr[SET_W-1:0]) &&
                         (way_all[i*WAY_W+:WAY_W] == w);
      end
    end
  end

  reg     ways_ok;
  integer k;

  always @(*) begin
    ways_ok = 1'b1;
    for (k = 0; k < NUM_WAYS; k = k + 1) begin
      ways_ok = ways_ok && (tk_t2_held_ways[k] == (way_meet[k] != {NT{1'b0}}));
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_word_seen :
  assert property (@(posedge clk) ((word_meet | vic_meet) & ~tk_t2_dep) == {NT{1'b0}});

  a_word_cause :
  assert property (@(posedge clk) (tk_t2_dep & ~(word_meet | vic_meet)) == {NT{1'b0}});

  a_line_exact :
  assert property (@(posedge clk) tk_t2_dep_line == (line_meet | vic_meet));

  a_wb_line :
  assert property (@(posedge clk) tk_t2_wb_line == (wb_meet != {NT{1'b0}}));

  a_held_ways :
  assert property (@(posedge clk) ways_ok);

endmodule
