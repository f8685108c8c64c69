// ============================================================================
// shn_bind_link.sv : checker binding for the link credit block
// ============================================================================

bind shn_link_credit shn_link_credit_chk #(
    .NUM_TX   (NUM_TX),
    .NUM_RX   (NUM_RX),
    .CRD_W    (CRD_W),
    .RX_DEPTHS(RX_DEPTHS)
) u_link_credit_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .lnk_rdy_o   (lnk_rdy_o),
    .lnk_rdy_i   (lnk_rdy_i),
    .link_now    (link_now),
    .link_q      (link_q),
    .tx_crd_in   (tx_crd_in),
    .tx_take     (tx_take),
    .tx_credits  (tx_credits),
    .rx_push     (rx_push),
    .rx_occupancy(rx_occupancy),
    .rx_crd      (rx_crd),
    .rx_held     (rx_held)
);
