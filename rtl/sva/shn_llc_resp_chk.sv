// ============================================================================
// shn_llc_resp_chk.sv : DAT queue order and stage checks
// ============================================================================

module shn_llc_resp_chk #(
    parameter ENT_W = 558,
    parameter CNT_W = 4,
    parameter DEPTH = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire             q_push,
    input wire [ENT_W-1:0] q_in,
    input wire             q_pop,
    input wire [ENT_W-1:0] q_head,
    input wire             q_empty,
    input wire [CNT_W-1:0] q_count_q,
    input wire [CNT_W-1:0] q_unread_q,
    input wire             q_a_valid_q,
    input wire             q_b_valid_q,
    input wire             q_re,
    input wire             q_bypass
);

  // ---------------------------------------------------------------------------
  // Reference queue
  // ---------------------------------------------------------------------------

  logic [ENT_W-1:0] expect_q     [$];
  logic [ENT_W-1:0] expect_head;
  logic             expect_any;
  int               expect_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q.delete();
    end else begin
      if (q_pop && expect_q.size() != 0) begin
        void'(expect_q.pop_front());
      end
      if (q_push) begin
        expect_q.push_back(q_in);
      end
    end
  end

  always_comb begin
    expect_count = expect_q.size();
    expect_any   = (expect_count != 0);
    expect_head  = expect_any ? expect_q[0] : {ENT_W{1'b0}};
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------

  a_pop_order :
  assert property (@(posedge clk) disable iff (!rst_n) q_pop |-> (expect_any && q_head == expect_head))
  else $error("resp: DAT queue popped an entry out of order or from an empty queue");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(q_count_q) == expect_count)
  else $error("resp: DAT queue holds %0d entries, %0d expected", q_count_q, expect_count);

  a_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(q_count_q) == int'(q_unread_q) + int'(q_a_valid_q) + int'(q_b_valid_q))
  else $error("resp: DAT queue stages do not add up to its count");

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(q_count_q) <= DEPTH)
  else $error("resp: DAT queue over %0d entries", DEPTH);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) q_re |-> !(q_a_valid_q && q_b_valid_q))
  else $error("resp: DAT queue read with both head stages full");

  a_bypass_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      q_bypass |-> (q_unread_q == {CNT_W{1'b0}} && !q_a_valid_q))
  else $error("resp: DAT queue bypass past an older entry");

  a_refill :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q_empty && q_unread_q != {CNT_W{1'b0}}) |=> !q_empty)
  else $error("resp: DAT queue head not refilled from the RAM");

endmodule

bind shn_llc_resp shn_llc_resp_chk #(
    .ENT_W(ENT_W),
    .CNT_W(CNT_W),
    .DEPTH(RS_DAT_DEPTH)
) u_resp_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .q_push     (q_push),
    .q_in       (q_in),
    .q_pop      (q_pop),
    .q_head     (q_head),
    .q_empty    (q_empty),
    .q_count_q  (q_count_q),
    .q_unread_q (q_unread_q),
    .q_a_valid_q(q_a_valid_q),
    .q_b_valid_q(q_b_valid_q),
    .q_re       (q_re),
    .q_bypass   (q_bypass)
);
