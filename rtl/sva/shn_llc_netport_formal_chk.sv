// ============================================================================
// shn_llc_netport_formal_chk.sv : netport credit return checks
// ============================================================================

module shn_llc_netport_formal_chk #(
    parameter REQ_GEN_DEPTH = 8,
    parameter REQ_WB_DEPTH  = 4,
    parameter RSP_IN_DEPTH  = 8,
    parameter DAT_IN_DEPTH  = 8
) (
    input wire        clk,
    input wire        rst_n,
    input wire        lnk_rdy_o,
    input wire        lnk_rdy_i,
    input wire [ 3:0] rx_pop,
    input wire [ 3:0] rx_push,
    input wire [ 3:0] rx_crd,
    input wire [19:0] rx_count,
    input wire [19:0] rx_held
);

  localparam CRD_W = 5;
  localparam NUM_RXQ = 4;
  localparam int DEPTHS[NUM_RXQ] = '{REQ_GEN_DEPTH, REQ_WB_DEPTH, RSP_IN_DEPTH, DAT_IN_DEPTH};

  // ---------------------------------------------------------------------------
  // Link level
  // ---------------------------------------------------------------------------

  // the peer level as the port sees it, one register late
  logic peer_q;
  logic up_q;
  wire  up_now = lnk_rdy_o && peer_q;
  wire  steady = up_now && up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_q <= 1'b0;
      up_q   <= 1'b0;
    end else begin
      peer_q <= lnk_rdy_i;
      up_q   <= up_now;
    end
  end

  // ---------------------------------------------------------------------------
  // Credit return
  // ---------------------------------------------------------------------------
  // After DEPTH steady cycles without a pop every free entry has had its
  // credit returned, once.

  genvar q;
  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_rx
      int quiet;
      wire [CRD_W:0] committed = rx_count[q*CRD_W+:CRD_W] + rx_held[q*CRD_W+:CRD_W];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quiet <= 0;
        end else if (!steady || rx_pop[q]) begin
          quiet <= 0;
        end else if (quiet < 64) begin
          quiet <= quiet + 1;
        end
      end

      a_all_returned :
      assert property (@(posedge clk) disable iff (!rst_n) quiet >= DEPTHS[q] |-> 32'(committed) == DEPTHS[q])
      else
        $error(
            "netport: queue %0d has %0d of %0d credits out after a quiet link",
            q,
            committed,
            DEPTHS[q]
        );

      a_return_while_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          steady && 32'(committed) < DEPTHS[q] |-> rx_crd[q])
      else $error("netport: queue %0d holds back a credit for a free entry", q);

      a_held_cleared :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          up_now
      ) |-> rx_held[q*CRD_W+:CRD_W] == '0)
      else $error("netport: queue %0d kept credits across a link drop", q);
    end
  endgenerate

endmodule

bind shn_llc_netport shn_llc_netport_formal_chk #(
    .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
    .REQ_WB_DEPTH (REQ_WB_DEPTH),
    .RSP_IN_DEPTH (RSP_IN_DEPTH),
    .DAT_IN_DEPTH (DAT_IN_DEPTH)
) u_netport_formal_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .lnk_rdy_o(lnk_rdy_o),
    .lnk_rdy_i(lnk_rdy_i),
    .rx_pop   (rx_pop),
    .rx_push  (rx_push),
    .rx_crd   (rx_crd),
    .rx_count (rx_count),
    .rx_held  (rx_held)
);
