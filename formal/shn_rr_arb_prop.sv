// ============================================================================
// shn_rr_arb_prop.sv : round-robin grant and progress proof
// ============================================================================

module shn_rr_arb_prop #(
    parameter N = 4
) (
    input wire         clk,
    input wire         rst_n,
    input wire [N-1:0] req,
    input wire         advance
);

  localparam IDX_W = (N > 1) ? $clog2(N) : 1;
  localparam WAIT_W = $clog2(N + 1);

  wire [N-1:0] gnt;
  wire [IDX_W-1:0] gnt_idx;

  shn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .gnt    (gnt),
      .gnt_idx(gnt_idx)
  );

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Grant shape
  // ---------------------------------------------------------------------------

  a_one_hot :
  assert property (@(posedge clk) !rst_n || (gnt & (gnt - 1'b1)) == {N{1'b0}});

  a_granted_requests :
  assert property (@(posedge clk) !rst_n || ((gnt & ~req) == {N{1'b0}} && ((gnt != 0) == (req != 0))));

  a_index :
  assert property (@(posedge clk) !rst_n || gnt == 0 || gnt[gnt_idx]);

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // Each requester counts the grants taken by others while it waits. With its
  // request held it is granted before that count passes N - 1.

  genvar r;
  generate
    for (r = 0; r < N; r = r + 1) begin : g_wait
      reg [WAIT_W-1:0] passed_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          passed_q <= {WAIT_W{1'b0}};
        end else if (!req[r] || gnt[r]) begin
          passed_q <= {WAIT_W{1'b0}};
        end else if (advance) begin
          passed_q <= passed_q + 1'b1;
        end
      end

      a_bound :
      assert property (@(posedge clk) !rst_n || passed_q < N);

      a_granted_in_time :
      assert property (@(posedge clk) !rst_n || !req[r] || passed_q != N - 1 || gnt[r]);
    end
  endgenerate

endmodule
