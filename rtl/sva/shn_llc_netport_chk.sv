// ============================================================================
// shn_llc_netport_chk.sv : link credit and handshake checks
// ============================================================================

module shn_llc_netport_chk #(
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
    lnk_req_valid,
    lnk_req_op,
    lnk_req_crd_gen,
    lnk_req_crd_wb,
    lnk_rspi_valid,
    lnk_rspi_crd,
    lnk_dati_valid,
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
    np_reqg_pop,
    np_reqw_valid,
    np_reqw_pop,
    np_rspi_valid,
    np_rspi_pop,
    np_dati_valid,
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
    np_dato_flit,
    rx_full,
    rx_count,
    rx_held,
    tx_credits,
    tx_take
);

  `include "shn_msg.vh"

  localparam CRD_W = 5;
  localparam NUM_RXQ = 4;
  localparam NUM_TXC = 3;
  localparam CRD_MAX = 16;
  localparam TXC_FWD = 0;
  localparam TXC_RSP = 1;
  localparam TXC_DAT = 2;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire lnk_rdy_o;
  input wire lnk_rdy_i;
  input wire lnk_req_valid;
  input wire [REQ_OP_W-1:0] lnk_req_op;
  input wire lnk_req_crd_gen;
  input wire lnk_req_crd_wb;
  input wire lnk_rspi_valid;
  input wire lnk_rspi_crd;
  input wire lnk_dati_valid;
  input wire lnk_dati_crd;
  input wire lnk_fwd_valid;
  input wire [FWD_W-1:0] lnk_fwd_flit;
  input wire lnk_fwd_crd;
  input wire lnk_rspo_valid;
  input wire [RSP_W-1:0] lnk_rspo_flit;
  input wire lnk_rspo_crd;
  input wire lnk_dato_valid;
  input wire [DAT_W-1:0] lnk_dato_flit;
  input wire lnk_dato_crd;
  input wire np_reqg_valid;
  input wire np_reqg_pop;
  input wire np_reqw_valid;
  input wire np_reqw_pop;
  input wire np_rspi_valid;
  input wire np_rspi_pop;
  input wire np_dati_valid;
  input wire np_dati_pop;
  input wire np_fwdo_valid;
  input wire np_fwdo_ready;
  input wire [FWD_W-1:0] np_fwdo_flit;
  input wire np_rspo_valid;
  input wire np_rspo_ready;
  input wire [RSP_W-1:0] np_rspo_flit;
  input wire np_erro_valid;
  input wire np_erro_ready;
  input wire [RSP_W-1:0] np_erro_flit;
  input wire np_dato_valid;
  input wire np_dato_ready;
  input wire [DAT_W-1:0] np_dato_flit;
  input wire [NUM_RXQ-1:0] rx_full;
  input wire [NUM_RXQ*CRD_W-1:0] rx_count;
  input wire [NUM_RXQ*CRD_W-1:0] rx_held;
  input wire [NUM_TXC*CRD_W-1:0] tx_credits;
  input wire [NUM_TXC-1:0] tx_take;

  // ---------------------------------------------------------------------------
  // Parameters
  // ---------------------------------------------------------------------------

  initial begin
    if (REQ_GEN_DEPTH < 1 || REQ_GEN_DEPTH > CRD_MAX || REQ_WB_DEPTH < 1 ||
        REQ_WB_DEPTH > CRD_MAX || RSP_IN_DEPTH < 1 || RSP_IN_DEPTH > CRD_MAX ||
        DAT_IN_DEPTH < 1 || DAT_IN_DEPTH > CRD_MAX) begin
      $error("shn_llc_netport: queue depths must be 1 to %0d", CRD_MAX);
    end
  end

  reg armed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
    end else begin
      armed_q <= 1'b1;
    end
  end

  wire req_is_wb = (lnk_req_op == REQ_WB);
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
  // Link levels
  // ---------------------------------------------------------------------------

  // The port sees lnk_rdy_i through one register, and credits leave only from
  // the second cycle in which that view and lnk_rdy_o are both high.
  reg  peer_q;
  reg  up_q;
  wire up_now = lnk_rdy_o && peer_q;
  wire link_steady = up_now && up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_q <= 1'b0;
      up_q   <= 1'b0;
    end else begin
      peer_q <= lnk_rdy_i;
      up_q   <= up_now;
    end
  end

  a_rdy_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_rdy_o |-> $past(init_done))
  else $error("netport: link ready before init done");

  a_crd_gen_linked :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_req_crd_gen |-> link_steady)
  else $error("netport: REQ general credit outside a steady link");

  a_crd_wb_linked :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_req_crd_wb |-> link_steady)
  else $error("netport: REQ writeback credit outside a steady link");

  a_crd_rspi_linked :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_rspi_crd |-> link_steady)
  else $error("netport: RSP credit outside a steady link");

  a_crd_dati_linked :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_dati_crd |-> link_steady)
  else $error("netport: DAT credit outside a steady link");

  // ---------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------

  a_reqg_room :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_req_valid && !req_is_wb |-> !rx_full[0])
  else $error("netport: REQ flit without a general credit, dropped");

  a_reqw_room :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_req_valid && req_is_wb |-> !rx_full[1])
  else $error("netport: ReqWB flit without a writeback credit, dropped");

  a_rspi_room :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_rspi_valid |-> !rx_full[2])
  else $error("netport: RSP flit without a credit, dropped");

  a_dati_room :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_dati_valid |-> !rx_full[3])
  else $error("netport: DAT flit without a credit, dropped");

  a_reqg_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqg_pop |-> np_reqg_valid)
  else $error("netport: pop of the empty REQ general queue");

  a_reqw_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_reqw_pop |-> np_reqw_valid)
  else $error("netport: pop of the empty REQ writeback queue");

  a_rspi_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_rspi_pop |-> np_rspi_valid)
  else $error("netport: pop of the empty RSP queue");

  a_dati_pop :
  assert property (@(posedge clk) disable iff (!rst_n) np_dati_pop |-> np_dati_valid)
  else $error("netport: pop of the empty DAT queue");

  genvar q;
  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_rx
      a_held_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          {1'b0, rx_count[q*CRD_W+:CRD_W]} + {1'b0, rx_held[q*CRD_W+:CRD_W]} <=
          {1'b0, RX_DEPTHS[q*CRD_W+:CRD_W]})
      else $error("netport: queue %0d has more credits out than free entries", q);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Output credits
  // ---------------------------------------------------------------------------

  wire [NUM_TXC-1:0] tx_crd_in = {lnk_dato_crd, lnk_rspo_crd, lnk_fwd_crd};

  genvar c;
  generate
    for (c = 0; c < NUM_TXC; c = c + 1) begin : g_tx
      wire [CRD_W-1:0] credits = tx_credits[c*CRD_W+:CRD_W];

      a_counter_max :
      assert property (@(posedge clk) disable iff (!rst_n) credits <= CRD_MAX)
      else $error("netport: class %0d credit counter above %0d", c, CRD_MAX);

      a_take_with_credit :
      assert property (@(posedge clk) disable iff (!rst_n) tx_take[c] |-> credits != 0)
      else $error("netport: class %0d credit counter decremented at zero", c);

      a_credit_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
          tx_crd_in[c] && up_now |-> credits < CRD_MAX || tx_take[c])
      else $error("netport: class %0d credit beyond %0d", c, CRD_MAX);

      a_clear_unlinked :
      assert property (@(posedge clk) disable iff (!rst_n) armed_q && !$past(
          up_now
      ) |-> credits == 0)
      else $error("netport: class %0d kept credits across a link drop", c);
    end
  endgenerate

  // a flit leaves only in the cycle after it was taken with a credit
  a_fwd_sent :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> lnk_fwd_valid == $past(
      tx_take[TXC_FWD]
  ))
  else $error("netport: FWD flit without a credit");

  a_rspo_sent :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> lnk_rspo_valid == $past(
      tx_take[TXC_RSP]
  ))
  else $error("netport: RSP flit without a credit");

  a_dato_sent :
  assert property (@(posedge clk) disable iff (!rst_n) armed_q |-> lnk_dato_valid == $past(
      tx_take[TXC_DAT]
  ))
  else $error("netport: DAT flit without a credit");

  a_fwd_flit :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_fwd_valid |-> lnk_fwd_flit == $past(
      np_fwdo_flit
  ))
  else $error("netport: FWD flit changed in the output register");

  a_rspo_flit :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_rspo_valid |-> lnk_rspo_flit == ($past(
      np_erro_valid && np_erro_ready
  ) ? $past(
      np_erro_flit
  ) : $past(
      np_rspo_flit
  )))
  else $error("netport: RSP flit changed in the output register");

  a_dato_flit :
  assert property (@(posedge clk) disable iff (!rst_n) lnk_dato_valid |-> lnk_dato_flit == $past(
      np_dato_flit
  ))
  else $error("netport: DAT flit changed in the output register");

  // ---------------------------------------------------------------------------
  // Source handshakes
  // ---------------------------------------------------------------------------

  a_fwdo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_fwdo_valid && !np_fwdo_ready |=> np_fwdo_valid && $stable(
      np_fwdo_flit
  ))
  else $error("netport: FWD source withdrew or changed a waiting flit");

  a_rspo_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_rspo_valid && !np_rspo_ready |=> np_rspo_valid && $stable(
      np_rspo_flit
  ))
  else $error("netport: RSP source withdrew or changed a waiting flit");

  a_erro_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_erro_valid && !np_erro_ready |=> np_erro_valid && $stable(
      np_erro_flit
  ))
  else $error("netport: error source withdrew or changed a waiting flit");

  a_dato_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      np_dato_valid && !np_dato_ready |=> np_dato_valid && $stable(
      np_dato_flit
  ))
  else $error("netport: DAT source withdrew or changed a waiting flit");

  a_rsp_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) !(np_rspo_ready && np_erro_ready))
  else $error("netport: both RSP sources granted");

endmodule
