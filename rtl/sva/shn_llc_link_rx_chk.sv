// ============================================================================
// shn_llc_link_rx_chk.sv : link to receive queue delivery checks
// ============================================================================

module shn_llc_link_rx_chk #(
    parameter REQ_W = 99,
    parameter RSP_W = 63,
    parameter DAT_W = 330
) (
    input wire             clk,
    input wire             rst_n,
    input wire             lnk_req_valid,
    input wire             req_is_wb,
    input wire [REQ_W-1:0] lnk_req_flit,
    input wire             lnk_rspi_valid,
    input wire [RSP_W-1:0] lnk_rspi_flit,
    input wire             lnk_dati_valid,
    input wire [DAT_W-1:0] lnk_dati_flit,
    input wire [      3:0] rx_pop,
    input wire [     19:0] rx_count,
    input wire [REQ_W-1:0] np_reqg_flit,
    input wire [REQ_W-1:0] np_reqw_flit,
    input wire [RSP_W-1:0] np_rspi_flit,
    input wire [DAT_W-1:0] np_dati_flit
);

  localparam CRD_W = 5;
  localparam NUM_RXQ = 4;

  // ---------------------------------------------------------------------------
  // Flits sent by the peer
  // ---------------------------------------------------------------------------
  // Every flit on the link is kept in a reference queue until the slice pops
  // it. A flit that the netport drops for lack of room stays in the reference
  // queue and is reported as lost.

  wire [NUM_RXQ-1:0] arrive = {
    lnk_dati_valid, lnk_rspi_valid, lnk_req_valid && req_is_wb, lnk_req_valid && !req_is_wb
  };
  wire [NUM_RXQ*DAT_W-1:0] flit_in = {
    lnk_dati_flit, DAT_W'(lnk_rspi_flit), DAT_W'(lnk_req_flit), DAT_W'(lnk_req_flit)
  };
  wire [NUM_RXQ*DAT_W-1:0] flit_head = {
    np_dati_flit, DAT_W'(np_rspi_flit), DAT_W'(np_reqw_flit), DAT_W'(np_reqg_flit)
  };

  genvar q;
  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_rx
      logic [DAT_W-1:0] sent_q[$];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q.delete();
        end else begin
          if (rx_pop[q] && sent_q.size() != 0) begin
            void'(sent_q.pop_front());
          end
          if (arrive[q]) begin
            sent_q.push_back(flit_in[q*DAT_W+:DAT_W]);
          end
        end
      end

      a_sent_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(rx_count[q*CRD_W+:CRD_W]) == sent_q.size())
      else
        $error(
            "link rx: queue %0d holds %0d flits, %0d sent and not popped",
            q,
            rx_count[q*CRD_W+:CRD_W],
            sent_q.size()
        );

      a_tracked_intact :
      assert property (@(posedge clk) disable iff (!rst_n)
          rx_pop[q] && sent_q.size() != 0 |-> flit_head[q*DAT_W+:DAT_W] == sent_q[0])
      else $error("link rx: queue %0d popped a flit that was not the oldest sent", q);
    end
  endgenerate

endmodule

bind shn_llc_netport shn_llc_link_rx_chk #(
    .REQ_W(REQ_W),
    .RSP_W(RSP_W),
    .DAT_W(DAT_W)
) u_link_rx_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lnk_req_valid (lnk_req_valid),
    .req_is_wb     (req_is_wb),
    .lnk_req_flit  (lnk_req_flit),
    .lnk_rspi_valid(lnk_rspi_valid),
    .lnk_rspi_flit (lnk_rspi_flit),
    .lnk_dati_valid(lnk_dati_valid),
    .lnk_dati_flit (lnk_dati_flit),
    .rx_pop        (rx_pop),
    .rx_count      (rx_count),
    .np_reqg_flit  (np_reqg_flit),
    .np_reqw_flit  (np_reqw_flit),
    .np_rspi_flit  (np_rspi_flit),
    .np_dati_flit  (np_dati_flit)
);
