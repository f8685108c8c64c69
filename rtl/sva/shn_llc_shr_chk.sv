// ============================================================================
// shn_llc_shr_chk.sv : sharer reads against a shadow array
// ============================================================================

module shn_llc_shr_chk #(
    parameter int NUM_SETS   = 512,
    parameter int SET_W      = 9,
    parameter int SHR_ROW_W  = 512,
    parameter int SHARERS_EN = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 sd_rd_en,
    input logic [    SET_W-1:0] sd_rd_set,
    input logic [SHR_ROW_W-1:0] sd_rd_row,
    input logic                 sd_wr_en,
    input logic [    SET_W-1:0] sd_wr_set,
    input logic [SHR_ROW_W-1:0] sd_wr_row
);

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Shadow rows
  // ---------------------------------------------------------------------------
  // The shadow takes each write in the cycle it is presented. A read is made
  // in the cycle after it is presented and returns its row one cycle later,
  // which must hold every write presented before the read was made.
  logic [SHR_ROW_W-1:0] shadow     [NUM_SETS];
  logic                 written    [NUM_SETS];
  logic                 read_q;
  logic [    SET_W-1:0] read_set_q;
  logic                 check_q;
  logic [SHR_ROW_W-1:0] expect_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SETS; s++) written[s] <= 1'b0;
      read_q  <= 1'b0;
      check_q <= 1'b0;
    end else begin
      if (sd_wr_en) begin
        shadow[sd_wr_set]  <= sd_wr_row;
        written[sd_wr_set] <= 1'b1;
      end
      read_q     <= sd_rd_en;
      read_set_q <= sd_rd_set;
      check_q    <= read_q && written[read_set_q];
      expect_q   <= shadow[read_set_q];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  a_read_row :
  assert property (@(posedge clk) check_q && (SHARERS_EN != 0) |-> sd_rd_row == expect_q)
  else $error("sharer row read differs from the last write");

endmodule

bind shn_llc_shr shn_llc_shr_chk #(
    .NUM_SETS  (NUM_SETS),
    .SET_W     (SET_W),
    .SHR_ROW_W (SHR_ROW_W),
    .SHARERS_EN(SHARERS_EN)
) u_shr_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .sd_rd_en (sd_rd_en),
    .sd_rd_set(sd_rd_set),
    .sd_rd_row(sd_rd_row),
    .sd_wr_en (sd_wr_en),
    .sd_wr_set(sd_wr_set),
    .sd_wr_row(sd_wr_row)
);
