// ============================================================================
// shn_llc_tp_ram_chk.sv : tag pipeline rows against a shadow array
// ============================================================================

module shn_llc_tp_ram_chk #(
    parameter int NUM_SETS   = 512,
    parameter int NUM_WAYS   = 16,
    parameter int SET_W      = 9,
    parameter int TE_W       = 48,
    parameter int PLRU_W     = 15,
    parameter int SHR_ROW_W  = 512,
    parameter int SHARERS_EN = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     t3_write,
    input logic                     tag_we,
    input logic [        SET_W-1:0] wset,
    input logic [NUM_WAYS*TE_W-1:0] n_tag_row,
    input logic [       PLRU_W-1:0] n_plru_row,
    input logic [    SHR_ROW_W-1:0] sd_wr_row,
    input logic [NUM_WAYS*TE_W-1:0] b1_tag,
    input logic [       PLRU_W-1:0] b1_plru,
    input logic                     t2_valid,
    input logic [        SET_W-1:0] t2_set,
    input logic [NUM_WAYS*TE_W-1:0] t2_tag_row,
    input logic [       PLRU_W-1:0] t2_plru_row,
    input logic [    SHR_ROW_W-1:0] t2_shr_row
);

  localparam int TAG_ROW_W = NUM_WAYS * TE_W;

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Shadow rows
  // ---------------------------------------------------------------------------
  // Each row takes the T3 write in the cycle it is presented, as if the RAMs
  // were written at once. A pass in T2 must see in its rows, through the RAM
  // read and the B1, B2 and sharer bypasses, every write presented up to the
  // cycle before.
  logic [TAG_ROW_W-1:0] tag_shadow [NUM_SETS];
  logic [   PLRU_W-1:0] plru_shadow[NUM_SETS];
  logic [SHR_ROW_W-1:0] shr_shadow [NUM_SETS];

  always_ff @(posedge clk) begin
    if (tag_we) begin
      tag_shadow[wset]  <= init_done ? n_tag_row : '0;
      plru_shadow[wset] <= init_done ? n_plru_row : '0;
      shr_shadow[wset]  <= sd_wr_row;
    end
  end

  // A way read with bad parity is left out, because the testbench flips tag
  // bits in the RAM to test the parity check.
  logic [TAG_ROW_W-1:0] tag_care;
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      tag_care[w*TE_W+:TE_W] = {TE_W{~^t2_tag_row[w*TE_W+:TE_W]}};
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_tag_row :
  assert property (@(posedge clk) t2_valid |-> ((t2_tag_row ^ tag_shadow[t2_set]) & tag_care) == '0)
  else $error("T2 tag row of set %0d differs from the last write", t2_set);

  a_plru_row :
  assert property (@(posedge clk) t2_valid |-> t2_plru_row == plru_shadow[t2_set])
  else $error("T2 PLRU row of set %0d differs from the last write", t2_set);

  a_shr_row :
  assert property (@(posedge clk) t2_valid && (SHARERS_EN != 0) |->
      t2_shr_row == shr_shadow[t2_set])
  else $error("T2 sharer row of set %0d differs from the last write", t2_set);

  // The registered write rows drive the RAMs through the walk, so they must
  // stay at their reset value of zero until it ends.
  a_walk_no_t3 :
  assert property (@(posedge clk) t3_write |-> init_done)
  else $error("T3 write before the tag walk ended");

  a_walk_rows_zero :
  assert property (@(posedge clk) !init_done |-> (b1_tag == '0) && (b1_plru == '0))
  else $error("write row not zero during the tag walk");

endmodule

bind shn_llc_tp shn_llc_tp_ram_chk #(
    .NUM_SETS  (NUM_SETS),
    .NUM_WAYS  (NUM_WAYS),
    .SET_W     (SET_W),
    .TE_W      (TE_W),
    .PLRU_W    (PLRU_W),
    .SHR_ROW_W (SHR_ROW_W),
    .SHARERS_EN(SHARERS_EN)
) u_tp_ram_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .init_done  (init_done),
    .t3_write   (t3_write),
    .tag_we     (tag_we),
    .wset       (wset_t3),
    .n_tag_row  (u_t3.n_tag_row),
    .n_plru_row (u_t3.n_plru_row),
    .sd_wr_row  (sd_wr_row),
    .b1_tag     (b1_tag),
    .b1_plru    (b1_plru),
    .t2_valid   (t2_valid),
    .t2_set     (t2_laddr[SET_W-1:0]),
    .t2_tag_row (u_t2.t2_tag_row),
    .t2_plru_row(u_t2.t2_plru_row),
    .t2_shr_row (u_t2.t2_shr_row)
);
