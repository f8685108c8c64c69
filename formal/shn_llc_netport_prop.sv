// ============================================================================
// shn_llc_netport_prop.sv : netport credit and link-level proof
// ============================================================================

module shn_llc_netport_prop #(
    parameter DELAY          = 0,
    parameter MIN_LOW        = 1,
    parameter TRACK          = 4'b0000,
    parameter TRACK_W        = 8,
    parameter REQ_GEN_DEPTH  = 16,
    parameter REQ_WB_DEPTH   = 1,
    parameter RSP_IN_DEPTH   = 3,
    parameter DAT_IN_DEPTH   = 8,
    parameter PEER_FWD_DEPTH = 16,
    parameter PEER_RSP_DEPTH = 5,
    parameter PEER_DAT_DEPTH = 1
) (
    clk,
    rst_n,
    init_done,
    peer_rdy,
    want_req,
    want_wb,
    want_rsp,
    want_dat,
    mark,
    req_flit,
    rspi_flit,
    dati_flit,
    peer_pop,
    np_reqg_pop,
    np_reqw_pop,
    np_rspi_pop,
    np_dati_pop,
    np_fwdo_valid,
    np_fwdo_flit,
    np_rspo_valid,
    np_rspo_flit,
    np_erro_valid,
    np_erro_flit,
    np_dato_valid,
    np_dato_flit
);

  `include "shn_msg.vh"

  localparam NUM_TXC = 3;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire init_done;
  input wire peer_rdy;
  input wire want_req;
  input wire want_wb;
  input wire want_rsp;
  input wire want_dat;
  input wire [3:0] mark;
  input wire [REQ_W-1:0] req_flit;
  input wire [RSP_W-1:0] rspi_flit;
  input wire [DAT_W-1:0] dati_flit;
  input wire [NUM_TXC-1:0] peer_pop;
  input wire np_reqg_pop;
  input wire np_reqw_pop;
  input wire np_rspi_pop;
  input wire np_dati_pop;
  input wire np_fwdo_valid;
  input wire [FWD_W-1:0] np_fwdo_flit;
  input wire np_rspo_valid;
  input wire [RSP_W-1:0] np_rspo_flit;
  input wire np_erro_valid;
  input wire [RSP_W-1:0] np_erro_flit;
  input wire np_dato_valid;
  input wire [DAT_W-1:0] np_dato_flit;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam CRD_W = 5;
  localparam CRD_MAX = 16;
  localparam NUM_RXQ = 4;
  localparam QUIET_W = 6;

  localparam integer REQG_DEPTH_I = REQ_GEN_DEPTH;
  localparam integer REQW_DEPTH_I = REQ_WB_DEPTH;
  localparam integer RSPI_DEPTH_I = RSP_IN_DEPTH;
  localparam integer DATI_DEPTH_I = DAT_IN_DEPTH;
  localparam integer PFWD_DEPTH_I = PEER_FWD_DEPTH;
  localparam integer PRSP_DEPTH_I = PEER_RSP_DEPTH;
  localparam integer PDAT_DEPTH_I = PEER_DAT_DEPTH;
  localparam [NUM_RXQ*CRD_W-1:0] RX_DEPTHS = {
    DATI_DEPTH_I[CRD_W-1:0],
    RSPI_DEPTH_I[CRD_W-1:0],
    REQW_DEPTH_I[CRD_W-1:0],
    REQG_DEPTH_I[CRD_W-1:0]
  };
  localparam [NUM_TXC*CRD_W-1:0] PEER_DEPTHS = {
    PDAT_DEPTH_I[CRD_W-1:0], PRSP_DEPTH_I[CRD_W-1:0], PFWD_DEPTH_I[CRD_W-1:0]
  };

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
  // Link levels
  // ---------------------------------------------------------------------------
  // The tag walk raises init_done once per reset. The peer keeps its level low
  // for at least MIN_LOW cycles each time it drops it.

  reg       init_seen_q;
  reg [1:0] peer_low_q = 2'd0;
  reg       peer_rdy_last_q = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (init_done) begin
      init_seen_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    peer_rdy_last_q <= peer_rdy;
    if (peer_rdy) begin
      peer_low_q <= 2'd0;
    end else if (peer_low_q != 2'd3) begin
      peer_low_q <= peer_low_q + 1'b1;
    end
  end

  always @(*) begin
    assume (rst_n || !init_done);
    assume (!init_seen_q || init_done);
    assume (!peer_rdy || peer_rdy_last_q || peer_low_q >= MIN_LOW);
  end

  // ---------------------------------------------------------------------------
  // Link wires
  // ---------------------------------------------------------------------------
  // With DELAY set, levels, flits and credits each pass one register stage in
  // both directions. The stage belongs to the network and is not reset.

  wire               lnk_rdy_o;
  wire               np_link_up;
  wire               lnk_req_crd_gen;
  wire               lnk_req_crd_wb;
  wire               lnk_rspi_crd;
  wire               lnk_dati_crd;
  wire               lnk_fwd_valid;
  wire [  FWD_W-1:0] lnk_fwd_flit;
  wire               lnk_rspo_valid;
  wire [  RSP_W-1:0] lnk_rspo_flit;
  wire               lnk_dato_valid;
  wire [  DAT_W-1:0] lnk_dato_flit;
  wire               np_reqg_valid;
  wire [  REQ_W-1:0] np_reqg_flit;
  wire               np_reqw_valid;
  wire [  REQ_W-1:0] np_reqw_flit;
  wire               np_rspi_valid;
  wire [  RSP_W-1:0] np_rspi_flit;
  wire               np_dati_valid;
  wire [  DAT_W-1:0] np_dati_flit;
  wire               np_fwdo_ready;
  wire               np_rspo_ready;
  wire               np_erro_ready;
  wire               np_dato_ready;

  // peer side of each wire
  wire [NUM_RXQ-1:0] peer_send;
  wire [NUM_TXC-1:0] peer_crd;
  wire [NUM_RXQ-1:0] dut_crd = {lnk_dati_crd, lnk_rspi_crd, lnk_req_crd_wb, lnk_req_crd_gen};
  wire [NUM_TXC-1:0] dut_sent = {lnk_dato_valid, lnk_rspo_valid, lnk_fwd_valid};

  reg                rdy_o_q = 1'b0;
  reg                peer_rdy_q = 1'b0;
  reg  [NUM_RXQ-1:0] send_q = {NUM_RXQ{1'b0}};
  reg  [NUM_RXQ-1:0] dut_crd_q = {NUM_RXQ{1'b0}};
  reg  [NUM_TXC-1:0] dut_sent_q = {NUM_TXC{1'b0}};
  reg  [NUM_TXC-1:0] peer_crd_q = {NUM_TXC{1'b0}};
  reg  [  REQ_W-1:0] req_flit_q;
  reg  [  RSP_W-1:0] rspi_flit_q;
  reg  [  DAT_W-1:0] dati_flit_q;

  always @(posedge clk) begin
    rdy_o_q     <= lnk_rdy_o;
    peer_rdy_q  <= peer_rdy;
    send_q      <= peer_send;
    dut_crd_q   <= dut_crd;
    dut_sent_q  <= dut_sent;
    peer_crd_q  <= peer_crd;
    req_flit_q  <= req_flit;
    rspi_flit_q <= rspi_flit;
    dati_flit_q <= dati_flit;
  end

  wire               far_rdy_o = (DELAY != 0) ? rdy_o_q : lnk_rdy_o;
  wire               lnk_rdy_i = (DELAY != 0) ? peer_rdy_q : peer_rdy;
  wire [NUM_RXQ-1:0] dut_rx = (DELAY != 0) ? send_q : peer_send;
  wire [NUM_RXQ-1:0] far_crd = (DELAY != 0) ? dut_crd_q : dut_crd;
  wire [NUM_TXC-1:0] far_sent = (DELAY != 0) ? dut_sent_q : dut_sent;
  wire [NUM_TXC-1:0] dut_crd_in = (DELAY != 0) ? peer_crd_q : peer_crd;

  wire               lnk_req_valid = dut_rx[0] || dut_rx[1];
  wire [  REQ_W-1:0] lnk_req_flit = (DELAY != 0) ? req_flit_q : req_flit;
  wire [  RSP_W-1:0] lnk_rspi_flit = (DELAY != 0) ? rspi_flit_q : rspi_flit;
  wire [  DAT_W-1:0] lnk_dati_flit = (DELAY != 0) ? dati_flit_q : dati_flit;

  shn_llc_netport #(
      .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
      .REQ_WB_DEPTH (REQ_WB_DEPTH),
      .RSP_IN_DEPTH (RSP_IN_DEPTH),
      .DAT_IN_DEPTH (DAT_IN_DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (lnk_rdy_i),
      .np_link_up     (np_link_up),
      .lnk_req_valid  (lnk_req_valid),
      .lnk_req_flit   (lnk_req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (dut_rx[2]),
      .lnk_rspi_flit  (lnk_rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (dut_rx[3]),
      .lnk_dati_flit  (lnk_dati_flit),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (dut_crd_in[0]),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (dut_crd_in[1]),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (dut_crd_in[2]),
      .np_reqg_valid  (np_reqg_valid),
      .np_reqg_flit   (np_reqg_flit),
      .np_reqg_pop    (np_reqg_pop),
      .np_reqw_valid  (np_reqw_valid),
      .np_reqw_flit   (np_reqw_flit),
      .np_reqw_pop    (np_reqw_pop),
      .np_rspi_valid  (np_rspi_valid),
      .np_rspi_flit   (np_rspi_flit),
      .np_rspi_pop    (np_rspi_pop),
      .np_dati_valid  (np_dati_valid),
      .np_dati_flit   (np_dati_flit),
      .np_dati_pop    (np_dati_pop),
      .np_fwdo_valid  (np_fwdo_valid),
      .np_fwdo_ready  (np_fwdo_ready),
      .np_fwdo_flit   (np_fwdo_flit),
      .np_rspo_valid  (np_rspo_valid),
      .np_rspo_ready  (np_rspo_ready),
      .np_rspo_flit   (np_rspo_flit),
      .np_erro_valid  (np_erro_valid),
      .np_erro_ready  (np_erro_ready),
      .np_erro_flit   (np_erro_flit),
      .np_dato_valid  (np_dato_valid),
      .np_dato_ready  (np_dato_ready),
      .np_dato_flit   (np_dato_flit)
  );

  // ---------------------------------------------------------------------------
  // Link views
  // ---------------------------------------------------------------------------

  // The unit registers the peer level, so its own view of the link is one
  // cycle behind lnk_rdy_i. The peer model sees both levels at its pins.

  reg  peer_seen_q;
  reg  dut_up_q;
  reg  peer_up_q = 1'b0;
  wire dut_up = lnk_rdy_o && peer_seen_q;
  wire dut_steady = dut_up && dut_up_q;
  wire peer_up = peer_rdy && far_rdy_o;
  wire peer_steady = peer_up && peer_up_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peer_seen_q <= 1'b0;
      dut_up_q    <= 1'b0;
    end else begin
      peer_seen_q <= lnk_rdy_i;
      dut_up_q    <= dut_up;
    end
  end

  always @(posedge clk) begin
    peer_up_q <= peer_up;
  end

  // ---------------------------------------------------------------------------
  // Peer senders, one counter per input queue
  // ---------------------------------------------------------------------------
  // REQ has two pools on one flit bus, and the opcode picks the pool.

  wire [NUM_RXQ-1:0] want = {want_dat, want_rsp, want_wb, want_req && !want_wb};
  wire [NUM_RXQ*CRD_W-1:0] dut_rx_count = {
    u_dut.u_dati_q.count, u_dut.u_rspi_q.count, u_dut.u_reqw_q.count, u_dut.u_reqg_q.count
  };
  wire [NUM_RXQ-1:0] dut_rx_pop = {
    np_dati_pop && np_dati_valid,
    np_rspi_pop && np_rspi_valid,
    np_reqw_pop && np_reqw_valid,
    np_reqg_pop && np_reqg_valid
  };

  always @(*) begin
    assume ((req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_WB) == want_wb);
  end

  genvar q;
  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_sender
      localparam [CRD_W-1:0] DEPTH = RX_DEPTHS[q*CRD_W+:CRD_W];

      reg  [  CRD_W-1:0] credits_q = {CRD_W{1'b0}};
      reg  [QUIET_W-1:0] quiet_q;
      wire [  CRD_W-1:0] dut_count = dut_rx_count[q*CRD_W+:CRD_W];
      wire [  CRD_W-1:0] dut_held = u_dut.rx_held[q*CRD_W+:CRD_W];

      assign peer_send[q] = want[q] && peer_up && (credits_q != {CRD_W{1'b0}});

      always @(posedge clk) begin
        if (!peer_up) begin
          credits_q <= {CRD_W{1'b0}};
        end else begin
          credits_q <= credits_q + far_crd[q] - peer_send[q];
        end
      end

      // credits and flits still on the wire
      wire [CRD_W+1:0] in_flight = ((DELAY != 0) ? (dut_crd_q[q] + send_q[q]) : 2'd0);
      wire [CRD_W+1:0] committed = credits_q + dut_count + in_flight;

      // cycles in which both ends see the link up and the queue is not popped
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quiet_q <= {QUIET_W{1'b0}};
        end else if (!dut_steady || !peer_steady || dut_rx_pop[q]) begin
          quiet_q <= {QUIET_W{1'b0}};
        end else if (quiet_q != {QUIET_W{1'b1}}) begin
          quiet_q <= quiet_q + 1'b1;
        end
      end

      a_sender_max :
      assert property (@(posedge clk) !rst_n || credits_q <= DEPTH);

      a_no_overcredit :
      assert property (@(posedge clk) !rst_n || committed <= DEPTH);

      a_no_drop :
      assert property (@(posedge clk) !rst_n || !dut_rx[q] || dut_count < DEPTH);

      a_held_matches :
      assert property (@(posedge clk) !rst_n || DELAY != 0 || !dut_up || dut_held == credits_q);

      a_all_returned :
      assert property (@(posedge clk) !rst_n || quiet_q <= DEPTH || committed == DEPTH);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Peer receivers, one buffer per output class
  // ---------------------------------------------------------------------------
  // The peer returns credits by the same rules as the slice.

  genvar c;
  generate
    for (c = 0; c < NUM_TXC; c = c + 1) begin : g_receiver
      localparam [CRD_W-1:0] DEPTH = PEER_DEPTHS[c*CRD_W+:CRD_W];

      reg  [CRD_W-1:0] occupancy_q = {CRD_W{1'b0}};
      reg  [CRD_W-1:0] held_q = {CRD_W{1'b0}};
      wire [CRD_W-1:0] dut_credits = u_dut.tx_credits[c*CRD_W+:CRD_W];
      wire             take = peer_pop[c] && (occupancy_q != {CRD_W{1'b0}});
      wire             arrive = far_sent[c] && (occupancy_q != DEPTH);

      assign peer_crd[c] = peer_steady && ({1'b0, occupancy_q} + {1'b0, held_q} < {1'b0, DEPTH});

      always @(posedge clk) begin
        occupancy_q <= occupancy_q + arrive - take;
        if (!peer_up) begin
          held_q <= {CRD_W{1'b0}};
        end else if (peer_crd[c] && !far_sent[c]) begin
          held_q <= held_q + 1'b1;
        end else if (!peer_crd[c] && far_sent[c] && (held_q != {CRD_W{1'b0}})) begin
          held_q <= held_q - 1'b1;
        end
      end

      // the flit in the output register has used its credit already
      wire [CRD_W+1:0] in_flight = dut_sent[c] + ((DELAY != 0) ? (peer_crd_q[c] + dut_sent_q[c]) : 2'd0);

      a_counter_max :
      assert property (@(posedge clk) !rst_n || dut_credits <= CRD_MAX);

      a_counter_bound :
      assert property (@(posedge clk) !rst_n || dut_credits + occupancy_q + in_flight <= DEPTH);

      a_sent_with_credit :
      assert property (@(posedge clk) !rst_n || !far_sent[c] || occupancy_q < DEPTH);

      a_counter_matches :
      assert property (@(posedge clk) !rst_n || DELAY != 0 || !peer_steady || held_q == dut_credits + dut_sent[c]);
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Delivery order
  // ---------------------------------------------------------------------------
  // In each input queue one flit, chosen by mark, is followed with the number
  // of flits ahead of it. It must reach the head unchanged and leave with the
  // pop that finds nothing ahead of it. Only the low TRACK_W bits are
  // compared, which holds the REQ opcode. The queues treat every bit alike,
  // and leaving the rest out keeps the wide flits out of the proof.

  wire [NUM_RXQ*DAT_W-1:0] rx_flit_in = {
    lnk_dati_flit,
    {(DAT_W - RSP_W) {1'b0}},
    lnk_rspi_flit,
    {(DAT_W - REQ_W) {1'b0}},
    lnk_req_flit,
    {(DAT_W - REQ_W) {1'b0}},
    lnk_req_flit
  };
  wire [NUM_RXQ*DAT_W-1:0] rx_flit_head = {
    np_dati_flit,
    {(DAT_W - RSP_W) {1'b0}},
    np_rspi_flit,
    {(DAT_W - REQ_W) {1'b0}},
    np_reqw_flit,
    {(DAT_W - REQ_W) {1'b0}},
    np_reqg_flit
  };
  wire [NUM_RXQ-1:0] rx_head_valid = {np_dati_valid, np_rspi_valid, np_reqw_valid, np_reqg_valid};

  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_track
      if (TRACK[q]) begin : g_queue
        wire [  CRD_W-1:0] dut_count = dut_rx_count[q*CRD_W+:CRD_W];

        reg                track_q;
        reg  [  CRD_W-1:0] ahead_q;
        reg  [TRACK_W-1:0] value_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            track_q <= 1'b0;
            ahead_q <= {CRD_W{1'b0}};
          end else if (!track_q) begin
            if (dut_rx[q] && mark[q]) begin
              track_q <= 1'b1;
              ahead_q <= dut_count - dut_rx_pop[q];
              value_q <= rx_flit_in[q*DAT_W+:TRACK_W];
            end
          end else if (dut_rx_pop[q]) begin
            if (ahead_q == {CRD_W{1'b0}}) begin
              track_q <= 1'b0;
            end else begin
              ahead_q <= ahead_q - 1'b1;
            end
          end
        end

        a_tracked_inside :
        assert property (@(posedge clk) !rst_n || !track_q || ahead_q < dut_count);

        a_tracked_order :
        assert property (@(posedge clk) !rst_n || !track_q || ahead_q != 0 ||
            (rx_head_valid[q] && rx_flit_head[q*DAT_W+:TRACK_W] == value_q));
      end
    end
  endgenerate

endmodule
