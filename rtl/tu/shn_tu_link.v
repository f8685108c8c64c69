// ============================================================================
// shn_tu_link.v : translation unit receive queues and link credits
// ============================================================================

module shn_tu_link #(
    parameter NUM_TX    = 3,
    parameter FWD_DEPTH = 4,
    parameter RSP_DEPTH = 4,
    parameter DAT_DEPTH = 8
) (
    clk,
    rst_n,
    quiesce,
    fwd_closed,
    lnk_rdy_o,
    lnk_rdy_i,
    link_up,
    tx_crd_in,
    tx_take,
    tx_nonzero,
    lnk_fwd_valid,
    lnk_fwd_flit,
    lnk_fwd_crd,
    lnk_rspi_valid,
    lnk_rspi_flit,
    lnk_rspi_crd,
    lnk_dati_valid,
    lnk_dati_flit,
    lnk_dati_crd,
    fwd_head,
    fwd_empty,
    fwd_pop,
    fwd_outside,
    rspi_head,
    rspi_empty,
    rspi_pop,
    dati_head,
    dati_empty,
    dati_pop
);

  `include "shn_msg.vh"

  localparam CRD_W = 5;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  // quiesce request, and the FWD channel closed behind it
  input wire quiesce;
  output wire fwd_closed;

  // levels and send credits
  output wire lnk_rdy_o;
  input wire lnk_rdy_i;
  output wire link_up;
  input wire [NUM_TX-1:0] tx_crd_in;
  input wire [NUM_TX-1:0] tx_take;
  output wire [NUM_TX-1:0] tx_nonzero;

  // receive channels
  input wire lnk_fwd_valid;
  input wire [FWD_W-1:0] lnk_fwd_flit;
  output wire lnk_fwd_crd;
  input wire lnk_rspi_valid;
  input wire [RSP_W-1:0] lnk_rspi_flit;
  output wire lnk_rspi_crd;
  input wire lnk_dati_valid;
  input wire [DAT_W-1:0] lnk_dati_flit;
  output wire lnk_dati_crd;

  // queue heads; fwd_outside counts forwards popped but not yet answered
  output wire [FWD_W-1:0] fwd_head;
  output wire fwd_empty;
  input wire fwd_pop;
  input wire [CRD_W-1:0] fwd_outside;
  output wire [RSP_W-1:0] rspi_head;
  output wire rspi_empty;
  input wire rspi_pop;
  output wire [DAT_W-1:0] dati_head;
  output wire dati_empty;
  input wire dati_pop;

  // ---------------------------------------------------------------------------
  // Receive queues
  // ---------------------------------------------------------------------------

  localparam integer FWD_DEPTH_NUM = FWD_DEPTH;
  localparam integer RSP_DEPTH_NUM = RSP_DEPTH;
  localparam integer DAT_DEPTH_NUM = DAT_DEPTH;

  wire fwd_full_unused;
  wire rspi_full_unused;
  wire dati_full_unused;
  wire [CRD_W-1:0] fwd_count;
  wire [CRD_W-1:0] rspi_count;
  wire [CRD_W-1:0] dati_count;

  shn_fifo #(
      .DEPTH(FWD_DEPTH),
      .CNT_W(CRD_W),
      .WIDTH(FWD_W)
  ) u_fwd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lnk_fwd_valid),
      .push_data(lnk_fwd_flit),
      .pop      (fwd_pop),
      .pop_data (fwd_head),
      .full     (fwd_full_unused),
      .empty    (fwd_empty),
      .count    (fwd_count)
  );

  shn_fifo #(
      .DEPTH(RSP_DEPTH),
      .CNT_W(CRD_W),
      .WIDTH(RSP_W)
  ) u_rspi_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lnk_rspi_valid),
      .push_data(lnk_rspi_flit),
      .pop      (rspi_pop),
      .pop_data (rspi_head),
      .full     (rspi_full_unused),
      .empty    (rspi_empty),
      .count    (rspi_count)
  );

  shn_fifo #(
      .DEPTH(DAT_DEPTH),
      .CNT_W(CRD_W),
      .WIDTH(DAT_W)
  ) u_dati_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (lnk_dati_valid),
      .push_data(lnk_dati_flit),
      .pop      (dati_pop),
      .pop_data (dati_head),
      .full     (dati_full_unused),
      .empty    (dati_empty),
      .count    (dati_count)
  );

  // ---------------------------------------------------------------------------
  // Quiesce
  // ---------------------------------------------------------------------------
  // A quiesce request holds the level low for three cycles, the first one
  // and the two of QS_DROP, so the peer clears its FWD credits. The level
  // then rises with no FWD credit returned until the request falls. A FWD
  // sent before the peer saw the fall keeps its entry.

  localparam [1:0] QS_OPEN = 2'd0;
  localparam [1:0] QS_DROP = 2'd1;
  localparam [1:0] QS_SHUT = 2'd2;

  reg  [1:0] qs_state_q;
  reg        qs_wait_q;
  reg        qs_closed_q;
  wire       link_now;

  wire       qs_start = (qs_state_q == QS_OPEN) && quiesce;
  wire       qs_rdy = !qs_start && (qs_state_q != QS_DROP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qs_state_q  <= QS_OPEN;
      qs_wait_q   <= 1'b0;
      qs_closed_q <= 1'b0;
    end else begin
      case (qs_state_q)
        QS_OPEN: begin
          if (quiesce) begin
            qs_state_q <= QS_DROP;
            qs_wait_q  <= 1'b1;
          end
        end
        QS_DROP: begin
          qs_wait_q <= 1'b0;
          if (!qs_wait_q) begin
            qs_state_q <= quiesce ? QS_SHUT : QS_OPEN;
          end
        end
        default: begin
          if (!quiesce) begin
            qs_state_q <= QS_OPEN;
          end
        end
      endcase
      qs_closed_q <= (qs_state_q == QS_SHUT) && quiesce && (qs_closed_q || link_now);
    end
  end

  assign fwd_closed = qs_closed_q;

  // ---------------------------------------------------------------------------
  // Levels and credits
  // ---------------------------------------------------------------------------
  // Outside QS_OPEN the FWD buffer is shown to the credit block as full up
  // to the credits the peer holds, so no FWD credit leaves.

  localparam [3*CRD_W-1:0] RX_DEPTHS = {
    DAT_DEPTH_NUM[CRD_W-1:0], RSP_DEPTH_NUM[CRD_W-1:0], FWD_DEPTH_NUM[CRD_W-1:0]
  };

  wire link_q_unused;
  wire [NUM_TX*CRD_W-1:0] tx_credits_unused;
  wire [2*CRD_W-1:0] rx_held_unused;
  wire [CRD_W-1:0] fwd_held;
  wire [CRD_W-1:0] fwd_in_use = (qs_state_q != QS_OPEN) ? (FWD_DEPTH_NUM[CRD_W-1:0] - fwd_held)
                                                        : (fwd_count + fwd_outside);

  shn_link_credit #(
      .NUM_TX   (NUM_TX),
      .NUM_RX   (3),
      .CRD_W    (CRD_W),
      .RX_DEPTHS(RX_DEPTHS)
  ) u_link (
      .clk         (clk),
      .rst_n       (rst_n),
      .rdy_in      (qs_rdy),
      .lnk_rdy_o   (lnk_rdy_o),
      .lnk_rdy_i   (lnk_rdy_i),
      .link_now    (link_now),
      .link_q      (link_q_unused),
      .tx_crd_in   (tx_crd_in),
      .tx_take     (tx_take),
      .tx_nonzero  (tx_nonzero),
      .tx_credits  (tx_credits_unused),
      .rx_push     ({lnk_dati_valid, lnk_rspi_valid, lnk_fwd_valid}),
      .rx_occupancy({dati_count, rspi_count, fwd_in_use}),
      .rx_crd      ({lnk_dati_crd, lnk_rspi_crd, lnk_fwd_crd}),
      .rx_held     ({rx_held_unused, fwd_held})
  );

  assign link_up = link_now;

endmodule
