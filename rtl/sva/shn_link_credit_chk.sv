// ============================================================================
// shn_link_credit_chk.sv : link level and credit assertions
// ============================================================================

module shn_link_credit_chk #(
    parameter NUM_TX    = 3,
    parameter NUM_RX    = 3,
    parameter CRD_W     = 5,
    parameter RX_DEPTHS = {NUM_RX{5'd4}}
) (
    input wire                    clk,
    input wire                    rst_n,
    input wire                    lnk_rdy_o,
    input wire                    lnk_rdy_i,
    input wire                    link_now,
    input wire                    link_q,
    input wire [      NUM_TX-1:0] tx_crd_in,
    input wire [      NUM_TX-1:0] tx_take,
    input wire [NUM_TX*CRD_W-1:0] tx_credits,
    input wire [      NUM_RX-1:0] rx_push,
    input wire [NUM_RX*CRD_W-1:0] rx_occupancy,
    input wire [      NUM_RX-1:0] rx_crd,
    input wire [NUM_RX*CRD_W-1:0] rx_held
);

  localparam CRD_MAX = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Levels
  // ---------------------------------------------------------------------------

  // the peer level is seen through one register
  reg peer_seen_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_seen_q <= 1'b0;
    end else begin
      peer_seen_q <= lnk_rdy_i;
    end
  end

  a_up_def :
  assert property (link_now == (lnk_rdy_o && peer_seen_q));

  a_up_late :
  assert property (link_q == $past(link_now));

  // ---------------------------------------------------------------------------
  // Send counters
  // ---------------------------------------------------------------------------

  genvar c;
  generate
    for (c = 0; c < NUM_TX; c = c + 1) begin : g_tx
      wire [CRD_W-1:0] credits = tx_credits[c*CRD_W+:CRD_W];

      a_take_with_credit :
      assert property (tx_take[c] |-> credits != '0)
      else $error("link: channel %0d sent without a credit", c);

      a_credit_max :
      assert property (credits <= CRD_MAX)
      else $error("link: channel %0d holds %0d credits", c, credits);

      a_cleared_down :
      assert property (!link_now |=> credits == '0)
      else $error("link: channel %0d kept credits across a link drop", c);

      reg [CRD_W-1:0] expect_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          expect_q <= '0;
        end else begin
          expect_q <= credits + {{(CRD_W - 1) {1'b0}}, tx_crd_in[c]} - {{(CRD_W - 1) {1'b0}}, tx_take[c]};
        end
      end

      a_count_step :
      assert property (link_now |=> credits == expect_q)
      else $error("link: channel %0d counter %0d, expected %0d", c, credits, expect_q);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Receive credits
  // ---------------------------------------------------------------------------
  // A buffer never has more entries in use or promised than it holds, and a
  // credit leaves only while both levels are high.

  genvar q;
  generate
    for (q = 0; q < NUM_RX; q = q + 1) begin : g_rx
      wire [CRD_W-1:0] depth = RX_DEPTHS[q*CRD_W+:CRD_W];
      wire [CRD_W-1:0] held = rx_held[q*CRD_W+:CRD_W];
      wire [CRD_W-1:0] occupancy = rx_occupancy[q*CRD_W+:CRD_W];

      a_committed_bound :
      assert property ({1'b0, occupancy} + {1'b0, held} <= {1'b0, depth})
      else
        $error(
            "link: buffer %0d has %0d in use and %0d promised of %0d", q, occupancy, held, depth
        );

      a_crd_only_up :
      assert property (rx_crd[q] |-> link_now && link_q)
      else $error("link: buffer %0d returned a credit while the link is down", q);

      a_held_cleared :
      assert property (!link_now |=> held == '0)
      else $error("link: buffer %0d kept promised credits across a link drop", q);

      a_push_promised :
      assert property (link_now && rx_push[q] && !rx_crd[q] |-> held != '0)
      else $error("link: buffer %0d took a flit that had no credit", q);
    end
  endgenerate

endmodule
