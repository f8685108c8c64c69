// ============================================================================
// shn_llc_tp_dec_chk.sv : sharer row written with each Inv job
// ============================================================================

module shn_llc_tp_dec_chk #(
    parameter NUM_CLIENTS = 32,
    parameter WAY_W       = 4,
    parameter LADDR_W     = 42
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   t3_valid,
    input wire                   wr_en,
    input wire [      WAY_W-1:0] wr_way,
    input wire [NUM_CLIENTS-1:0] wr_shr,
    input wire [      WAY_W-1:0] t3_hit_way,
    input wire [      WAY_W-1:0] t3_vic_way,
    input wire [    LADDR_W-1:0] t3_laddr,
    input wire [NUM_CLIENTS-1:0] hit_shr,
    input wire [NUM_CLIENTS-1:0] vic_shr,
    input wire                   sd_job_valid,
    input wire [    LADDR_W-1:0] sd_job_laddr,
    input wire [NUM_CLIENTS-1:0] sd_job_vec
);

  logic hit_row;
  logic vic_row;

  assign hit_row = (wr_way == t3_hit_way) && (sd_job_laddr == t3_laddr) &&
                   ((sd_job_vec & ~hit_shr) == '0);
  assign vic_row = (wr_way == t3_vic_way) && ((sd_job_vec & ~vic_shr) == '0);

  // A pass that sends Inv writes the row of its line in the same cycle, with
  // none of the invalidated clients left in it.
  a_inv_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      t3_valid && sd_job_valid |-> wr_en && (wr_shr & sd_job_vec) == '0 && (hit_row || vic_row))
  else $error("T3: Inv job without clearing its clients from the sharer row");

endmodule

bind shn_llc_tp_t3 shn_llc_tp_dec_chk #(
    .NUM_CLIENTS(NUM_CLIENTS),
    .WAY_W      (WAY_W),
    .LADDR_W    (LADDR_W)
) u_tp_dec_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .t3_valid    (u_dec.t3_valid),
    .wr_en       (u_dec.wr_en),
    .wr_way      (u_dec.wr_way),
    .wr_shr      (u_dec.wr_shr),
    .t3_hit_way  (u_dec.t3_hit_way),
    .t3_vic_way  (u_dec.t3_vic_way),
    .t3_laddr    (u_dec.t3_laddr),
    .hit_shr     (u_dec.hit_shr),
    .vic_shr     (u_dec.vic_shr),
    .sd_job_valid(u_dec.sd_job_valid),
    .sd_job_laddr(u_dec.sd_job_laddr),
    .sd_job_vec  (u_dec.sd_job_vec)
);
