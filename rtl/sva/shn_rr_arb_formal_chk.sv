// ============================================================================
// shn_rr_arb_formal_chk.sv : round-robin grant and progress checks
// ============================================================================

module shn_rr_arb_formal_chk #(
    parameter N = 4
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                        N-1:0] req,
    input wire                                 advance,
    input wire [                        N-1:0] gnt,
    input wire [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx
);

  // ---------------------------------------------------------------------------
  // Grant shape
  // ---------------------------------------------------------------------------

  a_one_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt))
  else $error("shn_rr_arb: more than one grant");

  a_granted_requests :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~req) == '0 && ((gnt != '0) == (req != '0)))
  else $error("shn_rr_arb: grant without request or request without grant");

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) gnt != '0 |-> gnt[gnt_idx])
  else $error("shn_rr_arb: grant index disagrees with grant");

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // A held request sees at most N - 1 grants to others before its own.

  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_wait
      int passed;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed <= 0;
        end else if (!req[r] || gnt[r]) begin
          passed <= 0;
        end else if (advance) begin
          passed <= passed + 1;
        end
      end

      a_granted_in_time :
      assert property (@(posedge clk) disable iff (!rst_n) req[r] && passed >= N - 1 |-> gnt[r])
      else $error("shn_rr_arb: requester %0d passed over %0d times", r, passed);
    end
  endgenerate

endmodule

bind shn_rr_arb shn_rr_arb_formal_chk #(
    .N(N)
) u_rr_arb_formal_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .advance(advance),
    .gnt    (gnt),
    .gnt_idx(gnt_idx)
);
