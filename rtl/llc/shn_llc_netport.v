// ============================================================================
// shn_llc_netport.v : slice network port, queues and credits
// ============================================================================

module shn_llc_netport #(
    parameter REQ_GEN_DEPTH = 8,
    parameter REQ_WB_DEPTH  = 4,
    parameter RSP_IN_DEPTH  = 8,
    parameter DAT_IN_DEPTH  = 8
) (
    clk,
    rst_n,
    init_done,
    lnk_rdy_o,
    lnk_rdy_i,
    np_link_up,
    lnk_req_valid,
    lnk_req_flit,
    lnk_req_crd_gen,
    lnk_req_crd_wb,
    lnk_rspi_valid,
    lnk_rspi_flit,
    lnk_rspi_crd,
    lnk_dati_valid,
    lnk_dati_flit,
    lnk_dati_crd,
    lnk_fwd_valid,
    lnk_fwd_flit,
    lnk_fwd_crd,
    lnk_rspo_valid,
    lnk_rspo_flit,
    lnk_rspo_crd,
    lnk_dato_valid,
    lnk_dato_flit,
    lnk_dato_crd,
    np_reqg_valid,
    np_reqg_flit,
    np_reqg_pop,
    np_reqw_valid,
    np_reqw_flit,
    np_reqw_pop,
    np_rspi_valid,
    np_rspi_flit,
    np_rspi_pop,
    np_dati_valid,
    np_dati_flit,
    np_dati_pop,
    np_fwdo_valid,
    np_fwdo_ready,
    np_fwdo_flit,
    np_rspo_valid,
    np_rspo_ready,
    np_rspo_flit,
    np_erro_valid,
    np_erro_ready,
    np_erro_flit,
    np_dato_valid,
    np_dato_ready,
    np_dato_flit
);

  `include "shn_msg.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire init_done;

  output wire lnk_rdy_o;
  input wire lnk_rdy_i;
  output wire np_link_up;

  input wire lnk_req_valid;
  input wire [REQ_W-1:0] lnk_req_flit;
  output wire lnk_req_crd_gen;
  output wire lnk_req_crd_wb;
  input wire lnk_rspi_valid;
  input wire [RSP_W-1:0] lnk_rspi_flit;
  output wire lnk_rspi_crd;
  input wire lnk_dati_valid;
  input wire [DAT_W-1:0] lnk_dati_flit;
  output wire lnk_dati_crd;

  output reg lnk_fwd_valid;
  output reg [FWD_W-1:0] lnk_fwd_flit;
  input wire lnk_fwd_crd;
  output reg lnk_rspo_valid;
  output reg [RSP_W-1:0] lnk_rspo_flit;
  input wire lnk_rspo_crd;
  output reg lnk_dato_valid;
  output reg [DAT_W-1:0] lnk_dato_flit;
  input wire lnk_dato_crd;

  output wire np_reqg_valid;
  output wire [REQ_W-1:0] np_reqg_flit;
  input wire np_reqg_pop;
  output wire np_reqw_valid;
  output wire [REQ_W-1:0] np_reqw_flit;
  input wire np_reqw_pop;
  output wire np_rspi_valid;
  output wire [RSP_W-1:0] np_rspi_flit;
  input wire np_rspi_pop;
  output wire np_dati_valid;
  output wire [DAT_W-1:0] np_dati_flit;
  input wire np_dati_pop;

  input wire np_fwdo_valid;
  output wire np_fwdo_ready;
  input wire [FWD_W-1:0] np_fwdo_flit;
  input wire np_rspo_valid;
  output wire np_rspo_ready;
  input wire [RSP_W-1:0] np_rspo_flit;
  input wire np_erro_valid;
  output wire np_erro_ready;
  input wire [RSP_W-1:0] np_erro_flit;
  input wire np_dato_valid;
  output wire np_dato_ready;
  input wire [DAT_W-1:0] np_dato_flit;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  // credit counts run 0 to 16
  localparam CRD_W = 5;

  localparam NUM_RXQ = 4;
  localparam RXQ_REQG = 0;
  localparam RXQ_REQW = 1;
  localparam RXQ_RSPI = 2;
  localparam RXQ_DATI = 3;

  localparam NUM_TXC = 3;
  localparam TXC_FWD = 0;
  localparam TXC_RSP = 1;
  localparam TXC_DAT = 2;

  localparam integer REQG_DEPTH_I = REQ_GEN_DEPTH;
  localparam integer REQW_DEPTH_I = REQ_WB_DEPTH;
  localparam integer RSPI_DEPTH_I = RSP_IN_DEPTH;
  localparam integer DATI_DEPTH_I = DAT_IN_DEPTH;
  localparam [NUM_RXQ*CRD_W-1:0] RX_DEPTHS = {
    DATI_DEPTH_I[CRD_W-1:0],
    RSPI_DEPTH_I[CRD_W-1:0],
    REQW_DEPTH_I[CRD_W-1:0],
    REQG_DEPTH_I[CRD_W-1:0]
  };

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------
  // A flit that finds its queue full arrived without a credit. It is dropped
  // here and flagged by the bound checker.

  wire req_is_wb = (lnk_req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_WB);

  wire [NUM_RXQ-1:0] rx_full;
  wire [NUM_RXQ-1:0] rx_empty;
  wire [NUM_RXQ-1:0] rx_push;
  wire [NUM_RXQ-1:0] rx_pop;
  wire [NUM_RXQ*CRD_W-1:0] rx_count;

  assign rx_push[RXQ_REQG] = lnk_req_valid && !req_is_wb && !rx_full[RXQ_REQG];
  assign rx_push[RXQ_REQW] = lnk_req_valid && req_is_wb && !rx_full[RXQ_REQW];
  assign rx_push[RXQ_RSPI] = lnk_rspi_valid && !rx_full[RXQ_RSPI];
  assign rx_push[RXQ_DATI] = lnk_dati_valid && !rx_full[RXQ_DATI];

  assign rx_pop[RXQ_REQG]  = np_reqg_pop && !rx_empty[RXQ_REQG];
  assign rx_pop[RXQ_REQW]  = np_reqw_pop && !rx_empty[RXQ_REQW];
  assign rx_pop[RXQ_RSPI]  = np_rspi_pop && !rx_empty[RXQ_RSPI];
  assign rx_pop[RXQ_DATI]  = np_dati_pop && !rx_empty[RXQ_DATI];

  shn_fifo #(
      .DEPTH(REQ_GEN_DEPTH),
      .WIDTH(REQ_W),
      .CNT_W(CRD_W)
  ) u_reqg_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push[RXQ_REQG]),
      .push_data(lnk_req_flit),
      .pop      (rx_pop[RXQ_REQG]),
      .pop_data (np_reqg_flit),
      .full     (rx_full[RXQ_REQG]),
      .empty    (rx_empty[RXQ_REQG]),
      .count    (rx_count[RXQ_REQG*CRD_W+:CRD_W])
  );

  shn_fifo #(
      .DEPTH(REQ_WB_DEPTH),
      .WIDTH(REQ_W),
      .CNT_W(CRD_W)
  ) u_reqw_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push[RXQ_REQW]),
      .push_data(lnk_req_flit),
      .pop      (rx_pop[RXQ_REQW]),
      .pop_data (np_reqw_flit),
      .full     (rx_full[RXQ_REQW]),
      .empty    (rx_empty[RXQ_REQW]),
      .count    (rx_count[RXQ_REQW*CRD_W+:CRD_W])
  );

  shn_fifo #(
      .DEPTH(RSP_IN_DEPTH),
      .WIDTH(RSP_W),
      .CNT_W(CRD_W)
  ) u_rspi_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push[RXQ_RSPI]),
      .push_data(lnk_rspi_flit),
      .pop      (rx_pop[RXQ_RSPI]),
      .pop_data (np_rspi_flit),
      .full     (rx_full[RXQ_RSPI]),
      .empty    (rx_empty[RXQ_RSPI]),
      .count    (rx_count[RXQ_RSPI*CRD_W+:CRD_W])
  );

  shn_fifo #(
      .DEPTH(DAT_IN_DEPTH),
      .WIDTH(DAT_W),
      .CNT_W(CRD_W)
  ) u_dati_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rx_push[RXQ_DATI]),
      .push_data(lnk_dati_flit),
      .pop      (rx_pop[RXQ_DATI]),
      .pop_data (np_dati_flit),
      .full     (rx_full[RXQ_DATI]),
      .empty    (rx_empty[RXQ_DATI]),
      .count    (rx_count[RXQ_DATI*CRD_W+:CRD_W])
  );

  assign np_reqg_valid = !rx_empty[RXQ_REQG];
  assign np_reqw_valid = !rx_empty[RXQ_REQW];
  assign np_rspi_valid = !rx_empty[RXQ_RSPI];
  assign np_dati_valid = !rx_empty[RXQ_DATI];

  // ---------------------------------------------------------------------------
  // Link levels and credits
  // ---------------------------------------------------------------------------

  wire [NUM_TXC-1:0] tx_nonzero;
  wire [NUM_TXC-1:0] tx_can;
  wire [NUM_TXC-1:0] tx_take;
  wire [NUM_RXQ-1:0] rx_crd;
  wire link_now;
  wire link_q;

  // read only by the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_RXQ*CRD_W-1:0] rx_held;
  wire [NUM_TXC*CRD_W-1:0] tx_credits;
  /* verilator lint_on UNUSEDSIGNAL */

  shn_link_credit #(
      .NUM_TX   (NUM_TXC),
      .NUM_RX   (NUM_RXQ),
      .CRD_W    (CRD_W),
      .RX_DEPTHS(RX_DEPTHS)
  ) u_link (
      .clk         (clk),
      .rst_n       (rst_n),
      .rdy_in      (init_done),
      .lnk_rdy_o   (lnk_rdy_o),
      .lnk_rdy_i   (lnk_rdy_i),
      .link_now    (link_now),
      .link_q      (link_q),
      .tx_crd_in   ({lnk_dato_crd, lnk_rspo_crd, lnk_fwd_crd}),
      .tx_take     (tx_take),
      .tx_nonzero  (tx_nonzero),
      .tx_credits  (tx_credits),
      .rx_push     (rx_push),
      .rx_occupancy(rx_count),
      .rx_crd      (rx_crd),
      .rx_held     (rx_held)
  );

  assign np_link_up      = link_q;
  assign tx_can          = {NUM_TXC{link_now}} & tx_nonzero;
  assign lnk_req_crd_gen = rx_crd[RXQ_REQG];
  assign lnk_req_crd_wb  = rx_crd[RXQ_REQW];
  assign lnk_rspi_crd    = rx_crd[RXQ_RSPI];
  assign lnk_dati_crd    = rx_crd[RXQ_DATI];

  // ---------------------------------------------------------------------------
  // Output arbitration
  // ---------------------------------------------------------------------------
  // RSP alternates between the core and the ingress error source. Ready
  // follows the grant, so a source must not wait for ready to raise valid.

  wire [1:0] rsp_gnt;
  wire       rsp_gnt_idx;

  shn_rr_arb #(
      .N(2)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    ({np_erro_valid, np_rspo_valid}),
      .advance(tx_take[TXC_RSP]),
      .gnt    (rsp_gnt),
      .gnt_idx(rsp_gnt_idx)
  );

  assign np_fwdo_ready = tx_can[TXC_FWD];
  assign np_rspo_ready = tx_can[TXC_RSP] && rsp_gnt[0];
  assign np_erro_ready = tx_can[TXC_RSP] && rsp_gnt[1];
  assign np_dato_ready = tx_can[TXC_DAT];

  assign tx_take[TXC_FWD] = np_fwdo_valid && np_fwdo_ready;
  assign tx_take[TXC_RSP] = (np_rspo_valid && np_rspo_ready) || (np_erro_valid && np_erro_ready);
  assign tx_take[TXC_DAT] = np_dato_valid && np_dato_ready;

  // ---------------------------------------------------------------------------
  // Output registers
  // ---------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lnk_fwd_valid  <= 1'b0;
      lnk_rspo_valid <= 1'b0;
      lnk_dato_valid <= 1'b0;
    end else begin
      lnk_fwd_valid  <= tx_take[TXC_FWD];
      lnk_rspo_valid <= tx_take[TXC_RSP];
      lnk_dato_valid <= tx_take[TXC_DAT];
    end
  end

  always @(posedge clk) begin
    if (tx_take[TXC_FWD]) begin
      lnk_fwd_flit <= np_fwdo_flit;
    end
    if (tx_take[TXC_RSP]) begin
      lnk_rspo_flit <= rsp_gnt_idx ? np_erro_flit : np_rspo_flit;
    end
    if (tx_take[TXC_DAT]) begin
      lnk_dato_flit <= np_dato_flit;
    end
  end

endmodule
