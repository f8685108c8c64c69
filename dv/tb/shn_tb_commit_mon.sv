// ============================================================================
// shn_tb_commit_mon.sv : commit report monitor bound into each slice
// ============================================================================

module shn_tb_commit_mon #(
    parameter int LADDR_W  = 42,
    parameter int TRK_W    = 6,
    parameter int CLIENT_W = 5,
    parameter int WORDS    = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic [         3:0] slice_id,
    input logic                cm_valid_t3,
    input logic [   TRK_W-1:0] cm_trk_t3,
    input logic [CLIENT_W-1:0] cm_src_t3,
    input logic [         7:0] cm_txn_t3,
    input logic [         2:0] cm_op_t3,
    input logic [ LADDR_W-1:0] cm_laddr_t3,
    input logic [   WORDS-1:0] cm_wmask_t3
);

  always @(posedge clk) begin
    if (rst_n && cm_valid_t3) begin
      shn_tb_pkg::commit(int'(slice_id), int'(cm_trk_t3), int'(cm_src_t3), int'(cm_txn_t3),
                         cm_op_t3, 46'(cm_laddr_t3), 32'(cm_wmask_t3));
    end
  end

  // report signals are known whenever a report is made
  a_cm_known :
  assert property (@(posedge clk) disable iff (!rst_n) cm_valid_t3 |-> !$isunknown(
      {cm_trk_t3, cm_src_t3, cm_txn_t3, cm_op_t3, cm_laddr_t3, cm_wmask_t3}
  ));
  a_cm_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(cm_valid_t3));

endmodule

bind shn_llc_slice shn_tb_commit_mon #(
    .LADDR_W (LADDR_W),
    .TRK_W   (TRK_W),
    .CLIENT_W(CLIENT_W),
    .WORDS   (WORDS)
) u_tb_commit_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .slice_id   (slice_id),
    .cm_valid_t3(cm_valid_t3),
    .cm_trk_t3  (cm_trk_t3),
    .cm_src_t3  (cm_src_t3),
    .cm_txn_t3  (cm_txn_t3),
    .cm_op_t3   (cm_op_t3),
    .cm_laddr_t3(cm_laddr_t3),
    .cm_wmask_t3(cm_wmask_t3)
);
