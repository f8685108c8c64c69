// ============================================================================
// shn_rr_arb.v : round-robin arbiter
// ============================================================================

module shn_rr_arb #(
    parameter N = 4
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                        N-1:0] req,
    input  wire                                 advance,
    output wire [                        N-1:0] gnt,
    output reg  [((N > 1) ? $clog2(N) : 1)-1:0] gnt_idx
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;

  // ---------------------------------------------------------------------------
  // Priority mask
  // ---------------------------------------------------------------------------
  // mask_q has the bits above the last grant set. Requests under the mask
  // win first; with none there, the lowest request wins. advance moves the
  // priority past the current grant and is ignored when nothing is granted.

  reg  [N-1:0] mask_q;

  wire [N-1:0] req_masked = req & mask_q;
  wire [N-1:0] gnt_masked = req_masked & (~req_masked + 1'b1);
  wire [N-1:0] gnt_plain = req & (~req + 1'b1);

  assign gnt = (req_masked != {N{1'b0}}) ? gnt_masked : gnt_plain;

  reg     [N-1:0] mask_next;
  reg             granted_below;
  integer         m;

  always @(*) begin
    granted_below = 1'b0;
    for (m = 0; m < N; m = m + 1) begin
      mask_next[m]  = granted_below;
      granted_below = granted_below | gnt[m];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= {N{1'b1}};
    end else if (advance && (req != {N{1'b0}})) begin
      mask_q <= mask_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Grant index
  // ---------------------------------------------------------------------------

  integer i;
  always @(*) begin
    gnt_idx = {IDX_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (gnt[i]) begin
        gnt_idx = gnt_idx | i[IDX_W-1:0];
      end
    end
  end

endmodule
