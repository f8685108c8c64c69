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
    idle,
    drained,
    stop_new,
    quiet,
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

  // quiesce before a reset of the unit alone
  input wire quiesce;
  input wire idle;
  input wire drained;
  output wire stop_new;
  output wire quiet;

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
  // While quiesce is high and the unit is busy the link works as usual, so a
  // request parked at the home behind a forward to this unit can complete.
  // Once idle, QS_DROP holds the level low for three cycles so the peer
  // clears its FWD credits, and QS_SHUT raises it again with the FWD credits
  // withheld. A request taken in QS_SHUT (a PutM) reopens the FWD channel.

  localparam [1:0] QS_OPEN = 2'd0;
  localparam [1:0] QS_DROP = 2'd1;
  localparam [1:0] QS_SHUT = 2'd2;

  reg  [1:0] qs_state_q;
  reg  [2:0] qs_count_q;
  reg        stop_new_q;
  reg        quiet_q;

  wire       qs_drop_end = (qs_state_q == QS_DROP) && (qs_count_q == 3'd2);
  wire       qs_settled = (qs_state_q == QS_SHUT) && (qs_count_q == 3'd4);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qs_state_q <= QS_OPEN;
      qs_count_q <= 3'd0;
      stop_new_q <= 1'b0;
      quiet_q    <= 1'b0;
    end else begin
      stop_new_q <= quiesce;
      quiet_q    <= quiesce && idle && drained && qs_settled;
      case (qs_state_q)
        QS_OPEN: begin
          if (quiesce && idle) begin
            qs_state_q <= QS_DROP;
            qs_count_q <= 3'd0;
          end
        end
        QS_DROP: begin
          qs_count_q <= qs_count_q + 3'd1;
          if (qs_drop_end) begin
            qs_state_q <= quiesce ? QS_SHUT : QS_OPEN;
            qs_count_q <= 3'd0;
          end
        end
        default: begin
          if (!quiesce || !idle) begin
            qs_state_q <= QS_OPEN;
          end else if (!qs_settled) begin
            qs_count_q <= qs_count_q + 3'd1;
          end
        end
      endcase
    end
  end

  assign stop_new = stop_new_q;
  assign quiet    = quiet_q;

  // Out of reset the level stays low for three cycles, so a short reset
  // still gives the peer the minimum low time.
  reg wake_0_q;
  reg wake_1_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_0_q <= 1'b0;
      wake_1_q <= 1'b0;
    end else begin
      wake_0_q <= 1'b1;
      wake_1_q <= wake_0_q;
    end
  end

  wire rdy_next = wake_1_q && (qs_state_q != QS_DROP);

  // ---------------------------------------------------------------------------
  // Levels and credits
  // ---------------------------------------------------------------------------
  // Outside QS_OPEN the FWD buffer is shown to the credit block as full up
  // to the credits the peer holds, so no FWD credit leaves. Back in QS_OPEN
  // every free entry is owed a credit, because the peer cleared its count.

  localparam [3*CRD_W-1:0] RX_DEPTHS = {
    DAT_DEPTH_NUM[CRD_W-1:0], RSP_DEPTH_NUM[CRD_W-1:0], FWD_DEPTH_NUM[CRD_W-1:0]
  };

  wire link_now;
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
      .rdy_in      (rdy_next),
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
