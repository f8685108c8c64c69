// ============================================================================
// shn_llc_trk_hold.v : tracker hold lookup for T2
// ============================================================================

module shn_llc_trk_hold #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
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
    way_all,
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_wb_line,
    tk_t2_held_ways
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"

  localparam NT = NUM_TRACKERS;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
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
  output reg [NT-1:0] tk_t2_dep;
  output reg [NT-1:0] tk_t2_dep_line;
  output wire tk_t2_wb_line;
  output wire [NUM_WAYS-1:0] tk_t2_held_ways;

  // ---------------------------------------------------------------------------
  // Hold lookup
  // ---------------------------------------------------------------------------
  // Park holds count only for older parked requests. Counting a younger one
  // lets two parked requests wait for each other when a replay finds a
  // smaller footprint than the one it parked with. The park hold of a request
  // that waits for the looking tracker does not count either, because the
  // looker was ordered first. An atomic that parks after its revocation
  // commit or its fill install would otherwise deadlock with an older
  // request, such as a ReqWB that pulled its payload, parked behind it.

  reg [LADDR_W-1:0] ent_laddr;
  reg [WORDS-1:0] ent_hold;
  reg [NT-1:0] wb_hit;
  integer i;

  always @(*) begin
    tk_t2_dep = {NT{1'b0}};
    tk_t2_dep_line = {NT{1'b0}};
    wb_hit = {NT{1'b0}};
    for (i = 0; i < NT; i = i + 1) begin
      ent_laddr = laddr_all[i*LADDR_W+:LADDR_W];
      ent_hold  = hold_all[i*WORDS+:WORDS];
      if (tp_t2_valid && (i[TRK_W-1:0] != tp_t2_trk)) begin
        if ((ent_laddr == tp_t2_laddr) && (ent_hold != {WORDS{1'b0}}) &&
            (!hpark_all[i] || (t2_older[i] && !t2_waits[i]))) begin
          tk_t2_dep_line[i] = 1'b1;
          wb_hit[i] = !hpark_all[i] && (op_all[i*3+:3] == REQ_WB);
          if ((ent_hold & tp_t2_wmask) != {WORDS{1'b0}}) begin
            tk_t2_dep[i] = 1'b1;
          end
        end
        if (hvic_all[i] && (vladdr_all[i*LADDR_W+:LADDR_W] == tp_t2_laddr)) begin
          tk_t2_dep[i] = 1'b1;
          tk_t2_dep_line[i] = 1'b1;
        end
      end
    end
  end

  assign tk_t2_wb_line = |wb_hit;

  // ---------------------------------------------------------------------------
  // Held ways
  // ---------------------------------------------------------------------------
  // Each way is the OR of one column of entry matches, so the reduction is a
  // tree. Setting the way bit entry by entry chains all the entries in series.

  reg [NUM_WAYS*NT-1:0] way_hit;
  integer e;
  integer w;

  always @(*) begin
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      for (e = 0; e < NT; e = e + 1) begin
        way_hit[w*NT+e] = tp_t2_valid && (e[TRK_W-1:0] != tp_t2_trk) && way_valid_all[e] &&
                        (laddr_all[e*LADDR_W+:SET_W] == tp_t2_laddr[SET_W-1:0]) &&
                        (way_all[e*WAY_W+:WAY_W] == w[WAY_W-1:0]);
      end
    end
  end

  genvar way_gen;
  generate
    for (way_gen = 0; way_gen < NUM_WAYS; way_gen = way_gen + 1) begin : g_held
      assign tk_t2_held_ways[way_gen] = |way_hit[way_gen*NT+:NT];
    end
  endgenerate

endmodule
