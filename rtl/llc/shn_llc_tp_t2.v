// ============================================================================
// shn_llc_tp_t2.v : tag pipeline T2 compare and victim choice
// ============================================================================

module shn_llc_tp_t2 #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48
) (
    clk,
    rst_n,
    t2_valid,
    t2_trk,
    t2_pass,
    t2_op,
    t2_laddr,
    t2_wmask,
    tag_rrow,
    plru_rrow,
    shr_rrow,
    b1_valid,
    b1_set,
    b1_tag,
    b1_plru,
    b1_shr,
    tp_t2_valid,
    tp_t2_trk,
    tp_t2_laddr,
    tp_t2_wmask,
    tk_t2_dep,
    tk_t2_dep_line,
    tk_t2_wb_line,
    tk_t2_held_ways,
    ms_wpt_laddr,
    ms_wpt_hit,
    t3_hit_q,
    t3_match_way_q,
    t3_perr_q,
    t3_perr_way_q,
    t3_vic_way_q,
    t3_vic_found_q,
    t3_dep_q,
    t3_dep_line_q,
    t3_wb_line_q,
    t3_wpt_q,
    t3_tag_row_q,
    t3_plru_row_q,
    t3_shr_row_q
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_state.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam PLRU_W = NUM_WAYS - 1;
  localparam SHR_ROW_W = NUM_WAYS * NUM_CLIENTS;
  localparam TE_OWN_LSB = TAG_W;
  localparam TE_ST_LSB = TAG_W + WORDS;
  localparam TE_W = TAG_W + WORDS + LS_W + 2;
  localparam TAG_ROW_W = NUM_WAYS * TE_W;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire t2_valid;
  input wire [TRK_W-1:0] t2_trk;
  input wire [PASS_W-1:0] t2_pass;
  input wire [2:0] t2_op;
  input wire [LADDR_W-1:0] t2_laddr;
  input wire [WORDS-1:0] t2_wmask;
  input wire [TAG_ROW_W-1:0] tag_rrow;
  input wire [PLRU_W-1:0] plru_rrow;
  input wire [SHR_ROW_W-1:0] shr_rrow;
  input wire b1_valid;
  input wire [SET_W-1:0] b1_set;
  input wire [TAG_ROW_W-1:0] b1_tag;
  input wire [PLRU_W-1:0] b1_plru;
  input wire [SHR_ROW_W-1:0] b1_shr;

  output wire tp_t2_valid;
  output wire [TRK_W-1:0] tp_t2_trk;
  output wire [LADDR_W-1:0] tp_t2_laddr;
  output wire [WORDS-1:0] tp_t2_wmask;
  input wire [NT-1:0] tk_t2_dep;
  input wire [NT-1:0] tk_t2_dep_line;
  input wire tk_t2_wb_line;
  input wire [NUM_WAYS-1:0] tk_t2_held_ways;
  output wire [LADDR_W-1:0] ms_wpt_laddr;
  input wire ms_wpt_hit;

  output reg t3_hit_q;
  output reg [WAY_W-1:0] t3_match_way_q;
  output reg t3_perr_q;
  output reg [WAY_W-1:0] t3_perr_way_q;
  output reg [WAY_W-1:0] t3_vic_way_q;
  output reg t3_vic_found_q;
  output reg [NT-1:0] t3_dep_q;
  output reg [NT-1:0] t3_dep_line_q;
  output reg t3_wb_line_q;
  output reg t3_wpt_q;
  output reg [TAG_ROW_W-1:0] t3_tag_row_q;
  output reg [PLRU_W-1:0] t3_plru_row_q;
  output reg [SHR_ROW_W-1:0] t3_shr_row_q;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Tree PLRU: node n has children 2n+1 and 2n+2, and a set bit points the
  // victim search to the upper half.
  function automatic [WAY_W-1:0] plru_pick;
    input [PLRU_W-1:0] bits;
    input [NUM_WAYS-1:0] mask;
    integer lvl;
    integer w;
    integer node;
    integer lo;
    integer size;
    reg low_any;
    reg high_any;
    reg go_high;
    begin
      node = 0;
      lo   = 0;
      size = NUM_WAYS;
      for (lvl = 0; lvl < WAY_W; lvl = lvl + 1) begin
        low_any  = 1'b0;
        high_any = 1'b0;
        for (w = 0; w < NUM_WAYS; w = w + 1) begin
          if ((w >= lo) && (w < lo + size / 2) && mask[w]) begin
            low_any = 1'b1;
          end
          if ((w >= lo + size / 2) && (w < lo + size) && mask[w]) begin
            high_any = 1'b1;
          end
        end
        go_high = (bits[node] && high_any) || !low_any;
        node = 2 * node + (go_high ? 2 : 1);
        lo = go_high ? lo + size / 2 : lo;
        size = size / 2;
      end
      plru_pick = lo[WAY_W-1:0];
    end
  endfunction

  function automatic [NUM_WAYS-1:0] first_one;
    input [NUM_WAYS-1:0] vec;
    begin
      first_one = vec & (~vec + 1'b1);
    end
  endfunction

  function automatic [WAY_W-1:0] way_index;
    input [NUM_WAYS-1:0] onehot;
    integer w;
    begin
      way_index = {WAY_W{1'b0}};
      for (w = 0; w < NUM_WAYS; w = w + 1) begin
        if (onehot[w]) begin
          way_index = way_index | w[WAY_W-1:0];
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Bypass
  // ---------------------------------------------------------------------------
  // B1: a request whose read fell in the cycle of a T3 write of its set takes
  // the registered write instead of the stale RAM row. The write reaches the
  // tag and PLRU RAMs from that register one cycle later, so B2 keeps it one
  // more cycle for a request whose read fell in the cycle the write landed.
  // The sharer directory covers its own late write.

  wire [SET_W-1:0] t2_set = t2_laddr[SET_W-1:0];
  wire [TAG_W-1:0] t2_tag = t2_laddr[LADDR_W-1:SET_W];

  reg b2_valid_q;
  reg [SET_W-1:0] b2_set_q;
  reg [TAG_ROW_W-1:0] b2_tag_q;
  reg [PLRU_W-1:0] b2_plru_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b2_valid_q <= 1'b0;
      b2_set_q   <= {SET_W{1'b0}};
      b2_tag_q   <= {TAG_ROW_W{1'b0}};
      b2_plru_q  <= {PLRU_W{1'b0}};
    end else begin
      b2_valid_q <= b1_valid;
      if (b1_valid) begin
        b2_set_q  <= b1_set;
        b2_tag_q  <= b1_tag;
        b2_plru_q <= b1_plru;
      end
    end
  end

  wire b1_hit = b1_valid && (b1_set == t2_set);
  wire b2_hit = b2_valid_q && (b2_set_q == t2_set);
  wire [TAG_ROW_W-1:0] t2_tag_row = b1_hit ? b1_tag : (b2_hit ? b2_tag_q : tag_rrow);
  wire [PLRU_W-1:0] t2_plru_row = b1_hit ? b1_plru : (b2_hit ? b2_plru_q : plru_rrow);
  wire [SHR_ROW_W-1:0] t2_shr_row = b1_hit ? b1_shr : shr_rrow;

  // ---------------------------------------------------------------------------
  // Tag compare
  // ---------------------------------------------------------------------------
  reg [NUM_WAYS-1:0] t2_match;
  reg [NUM_WAYS-1:0] t2_inval;
  reg [NUM_WAYS-1:0] t2_fill;
  reg [NUM_WAYS-1:0] t2_owned;
  reg [NUM_WAYS-1:0] t2_perr;
  integer w;

  always @(*) begin
    for (w = 0; w < NUM_WAYS; w = w + 1) begin
      t2_inval[w] = (t2_tag_row[w*TE_W+TE_ST_LSB+:LS_W] == LS_I);
      t2_fill[w]  = (t2_tag_row[w*TE_W+TE_ST_LSB+:LS_W] == LS_FILL);
      t2_match[w] = !t2_inval[w] && (t2_tag_row[w*TE_W+:TAG_W] == t2_tag);
      t2_owned[w] = (t2_tag_row[w*TE_W+TE_OWN_LSB+:WORDS] != {WORDS{1'b0}});
      t2_perr[w]  = ^t2_tag_row[w*TE_W+:TE_W];
    end
  end

  // ---------------------------------------------------------------------------
  // Victim choice
  // ---------------------------------------------------------------------------
  wire [NUM_WAYS-1:0] t2_free_ways = ~tk_t2_held_ways & ~t2_fill;
  wire [NUM_WAYS-1:0] t2_inv_pick = t2_inval & ~tk_t2_held_ways;
  wire [NUM_WAYS-1:0] t2_clean_pick = t2_free_ways & ~t2_inval & ~t2_owned;
  wire [NUM_WAYS-1:0] t2_any_pick = t2_free_ways & ~t2_inval;

  reg [WAY_W-1:0] t2_vic_way;
  reg t2_vic_found;
  always @(*) begin
    t2_vic_found = 1'b1;
    if (t2_inv_pick != {NUM_WAYS{1'b0}}) begin
      t2_vic_way = way_index(first_one(t2_inv_pick));
    end else if (t2_clean_pick != {NUM_WAYS{1'b0}}) begin
      t2_vic_way = plru_pick(t2_plru_row, t2_clean_pick);
    end else begin
      t2_vic_way   = plru_pick(t2_plru_row, t2_any_pick);
      t2_vic_found = (t2_any_pick != {NUM_WAYS{1'b0}});
    end
  end

  // ---------------------------------------------------------------------------
  // Hold lookup
  // ---------------------------------------------------------------------------
  wire t2_req = t2_valid && (t2_pass == PASS_REQ);
  assign tp_t2_valid  = t2_req;
  assign tp_t2_trk    = t2_trk;
  assign tp_t2_laddr  = t2_laddr;
  assign tp_t2_wmask  = (t2_op == REQ_S) ? {WORDS{1'b1}} : t2_wmask;
  assign ms_wpt_laddr = t2_laddr;

  // ---------------------------------------------------------------------------
  // T2 to T3 registers
  // ---------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t3_hit_q       <= 1'b0;
      t3_match_way_q <= {WAY_W{1'b0}};
      t3_perr_q      <= 1'b0;
      t3_perr_way_q  <= {WAY_W{1'b0}};
      t3_vic_way_q   <= {WAY_W{1'b0}};
      t3_vic_found_q <= 1'b0;
      t3_dep_q       <= {NT{1'b0}};
      t3_dep_line_q  <= {NT{1'b0}};
      t3_wb_line_q   <= 1'b0;
      t3_wpt_q       <= 1'b0;
      t3_tag_row_q   <= {TAG_ROW_W{1'b0}};
      t3_plru_row_q  <= {PLRU_W{1'b0}};
      t3_shr_row_q   <= {SHR_ROW_W{1'b0}};
    end else if (t2_valid) begin
      t3_hit_q       <= (t2_match != {NUM_WAYS{1'b0}});
      t3_match_way_q <= way_index(t2_match);
      t3_perr_q      <= (t2_perr != {NUM_WAYS{1'b0}});
      t3_perr_way_q  <= way_index(first_one(t2_perr));
      t3_vic_way_q   <= t2_vic_way;
      t3_vic_found_q <= t2_vic_found;
      t3_dep_q       <= t2_req ? tk_t2_dep : {NT{1'b0}};
      t3_dep_line_q  <= t2_req ? tk_t2_dep_line : {NT{1'b0}};
      t3_wb_line_q   <= t2_req && tk_t2_wb_line;
      t3_wpt_q       <= ms_wpt_hit;
      t3_tag_row_q   <= t2_tag_row;
      t3_plru_row_q  <= t2_plru_row;
      t3_shr_row_q   <= t2_shr_row;
    end
  end

endmodule
