// ============================================================================
// shn_link_credit.v : link-ready levels and credit counters
// ============================================================================

module shn_link_credit #(
    parameter NUM_TX    = 3,
    parameter NUM_RX    = 3,
    parameter CRD_W     = 5,
    parameter RX_DEPTHS = {NUM_RX{5'd4}}
) (
    clk,
    rst_n,
    rdy_in,
    lnk_rdy_o,
    lnk_rdy_i,
    link_now,
    link_q,
    tx_crd_in,
    tx_take,
    tx_nonzero,
    tx_credits,
    rx_push,
    rx_occupancy,
    rx_crd,
    rx_held
);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  // link-ready levels
  input wire rdy_in;
  output wire lnk_rdy_o;
  input wire lnk_rdy_i;
  output wire link_now;
  output wire link_q;

  // send side, one counter per channel or pool
  input wire [NUM_TX-1:0] tx_crd_in;
  input wire [NUM_TX-1:0] tx_take;
  output wire [NUM_TX-1:0] tx_nonzero;
  output wire [NUM_TX*CRD_W-1:0] tx_credits;

  // receive side, one credit wire per buffer
  input wire [NUM_RX-1:0] rx_push;
  input wire [NUM_RX*CRD_W-1:0] rx_occupancy;
  output wire [NUM_RX-1:0] rx_crd;
  output wire [NUM_RX*CRD_W-1:0] rx_held;

  // ---------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------
  // The peer level is registered before it reaches any credit or counter, so
  // no path runs from lnk_rdy_i to an output. A fall is seen one cycle late,
  // and in that cycle this end can still take a flit or return a credit. The
  // flit has a reserved entry at the peer, and the peer drops the credit
  // because its own level is low. Credits leave from the second cycle with
  // both levels high, so a peer that sees the rise a cycle late misses none.

  reg rdy_o_q;
  reg peer_q;
  reg up_q;

  assign link_now = rdy_o_q && peer_q;
  assign link_q   = up_q;

  wire link_steady = link_now && up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdy_o_q <= 1'b0;
      peer_q  <= 1'b0;
      up_q    <= 1'b0;
    end else begin
      rdy_o_q <= rdy_in;
      peer_q  <= lnk_rdy_i;
      up_q    <= link_now;
    end
  end

  assign lnk_rdy_o = rdy_o_q;

  // ---------------------------------------------------------------------------
  // Receive credits
  // ---------------------------------------------------------------------------
  // held counts the credits the peer holds. A credit leaves whenever the
  // occupancy plus held is below the depth, so a link-up returns one credit
  // per free entry, one pulse per cycle, and then one per freed entry. While
  // the link is down the peer has cleared its counter and held is zero.

  genvar q;
  generate
    for (q = 0; q < NUM_RX; q = q + 1) begin : g_rx
      reg  [CRD_W-1:0] held_q;
      wire [  CRD_W:0] committed = {1'b0, rx_occupancy[q*CRD_W+:CRD_W]} + {1'b0, held_q};

      assign rx_crd[q] = link_steady && (committed < {1'b0, RX_DEPTHS[q*CRD_W+:CRD_W]});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_q <= {CRD_W{1'b0}};
        end else if (!link_now) begin
          held_q <= {CRD_W{1'b0}};
        end else if (rx_crd[q] && !rx_push[q]) begin
          held_q <= held_q + 1'b1;
        end else if (!rx_crd[q] && rx_push[q] && (held_q != {CRD_W{1'b0}})) begin
          held_q <= held_q - 1'b1;
        end
      end

      assign rx_held[q*CRD_W+:CRD_W] = held_q;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Send credits
  // ---------------------------------------------------------------------------

  genvar c;
  generate
    for (c = 0; c < NUM_TX; c = c + 1) begin : g_tx
      reg [CRD_W-1:0] count_q;

      assign tx_nonzero[c] = (count_q != {CRD_W{1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= {CRD_W{1'b0}};
        end else if (!link_now) begin
          count_q <= {CRD_W{1'b0}};
        end else if (tx_crd_in[c] && !tx_take[c]) begin
          count_q <= count_q + 1'b1;
        end else if (!tx_crd_in[c] && tx_take[c]) begin
          count_q <= count_q - 1'b1;
        end
      end

      assign tx_credits[c*CRD_W+:CRD_W] = count_q;
    end
  endgenerate

endmodule
