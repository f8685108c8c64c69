// ============================================================================
// shn_llc_link_rx_prop.sv : link to receive queue delivery proof
// ============================================================================

module shn_llc_link_rx_prop #(
    parameter TRACK         = 4'b0000,
    parameter REQ_GEN_DEPTH = 3,
    parameter REQ_WB_DEPTH  = 2,
    parameter RSP_IN_DEPTH  = 2,
    parameter DAT_IN_DEPTH  = 2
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
    np_reqg_pop,
    np_reqw_pop,
    np_rspi_pop,
    np_dati_pop
);

  `include "shn_msg.vh"

  localparam NUM_RXQ = 4;
  localparam CRD_W = 5;
  localparam CNT_W = 4;
  localparam OP_KEEP = REQ_OP_LSB + REQ_OP_W;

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
  input wire [NUM_RXQ-1:0] mark;
  input wire [REQ_W-1:0] req_flit;
  input wire [RSP_W-1:0] rspi_flit;
  input wire [DAT_W-1:0] dati_flit;
  input wire np_reqg_pop;
  input wire np_reqw_pop;
  input wire np_rspi_pop;
  input wire np_dati_pop;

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
  // Reset and levels
  // ---------------------------------------------------------------------------
  // init_done rises once per reset and the peer level is free.

  reg started_q = 1'b0;
  reg init_seen_q;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
    end else if (init_done) begin
      init_seen_q <= 1'b1;
    end
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
    assume (rst_n || !init_done);
    assume (!init_seen_q || init_done);
    assume ((req_flit[REQ_OP_LSB+:REQ_OP_W] == REQ_WB) == want_wb);
  end

  // ---------------------------------------------------------------------------
  // Slice
  // ---------------------------------------------------------------------------
  // Output traffic is left out. The peer sees the slice level and its own
  // level without a register stage.

  wire               lnk_rdy_o;
  wire               np_link_up;
  wire               lnk_req_crd_gen;
  wire               lnk_req_crd_wb;
  wire               lnk_rspi_crd;
  wire               lnk_dati_crd;
  wire               np_reqg_valid;
  wire [  REQ_W-1:0] np_reqg_flit;
  wire               np_reqw_valid;
  wire [  REQ_W-1:0] np_reqw_flit;
  wire               np_rspi_valid;
  wire [  RSP_W-1:0] np_rspi_flit;
  wire               np_dati_valid;
  wire [  DAT_W-1:0] np_dati_flit;
  wire [NUM_RXQ-1:0] peer_send;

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
      .lnk_rdy_i      (peer_rdy),
      .np_link_up     (np_link_up),
      .lnk_req_valid  (peer_send[0] || peer_send[1]),
      .lnk_req_flit   (req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (peer_send[2]),
      .lnk_rspi_flit  (rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (peer_send[3]),
      .lnk_dati_flit  (dati_flit),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (),
      .lnk_fwd_flit   (),
      .lnk_fwd_crd    (1'b0),
      .lnk_rspo_valid (),
      .lnk_rspo_flit  (),
      .lnk_rspo_crd   (1'b0),
      .lnk_dato_valid (),
      .lnk_dato_flit  (),
      .lnk_dato_crd   (1'b0),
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
      .np_fwdo_valid  (1'b0),
      .np_fwdo_ready  (),
      .np_fwdo_flit   ({FWD_W{1'b0}}),
      .np_rspo_valid  (1'b0),
      .np_rspo_ready  (),
      .np_rspo_flit   ({RSP_W{1'b0}}),
      .np_erro_valid  (1'b0),
      .np_erro_ready  (),
      .np_erro_flit   ({RSP_W{1'b0}}),
      .np_dato_valid  (1'b0),
      .np_dato_ready  (),
      .np_dato_flit   ({DAT_W{1'b0}})
  );

  // ---------------------------------------------------------------------------
  // Queue views
  // ---------------------------------------------------------------------------

  wire peer_up = peer_rdy && lnk_rdy_o;
  wire [NUM_RXQ-1:0] want = {want_dat, want_rsp, want_wb, want_req && !want_wb};
  wire [NUM_RXQ-1:0] dut_crd = {lnk_dati_crd, lnk_rspi_crd, lnk_req_crd_wb, lnk_req_crd_gen};
  wire [NUM_RXQ*CRD_W-1:0] dut_count_all = {
    u_dut.u_dati_q.count, u_dut.u_rspi_q.count, u_dut.u_reqw_q.count, u_dut.u_reqg_q.count
  };
  wire [NUM_RXQ-1:0] dut_pop = {
    np_dati_pop && np_dati_valid,
    np_rspi_pop && np_rspi_valid,
    np_reqw_pop && np_reqw_valid,
    np_reqg_pop && np_reqg_valid
  };
  wire [NUM_RXQ-1:0] head_valid = {np_dati_valid, np_rspi_valid, np_reqw_valid, np_reqg_valid};
  wire [NUM_RXQ*DAT_W-1:0] flit_in = {
    dati_flit,
    {(DAT_W - RSP_W) {1'b0}},
    rspi_flit,
    {(DAT_W - REQ_W) {1'b0}},
    req_flit,
    {(DAT_W - REQ_W) {1'b0}},
    req_flit
  };
  wire [NUM_RXQ*DAT_W-1:0] flit_head = {
    np_dati_flit,
    {(DAT_W - RSP_W) {1'b0}},
    np_rspi_flit,
    {(DAT_W - REQ_W) {1'b0}},
    np_reqw_flit,
    {(DAT_W - REQ_W) {1'b0}},
    np_reqg_flit
  };

  // ---------------------------------------------------------------------------
  // Peer senders and delivery
  // ---------------------------------------------------------------------------
  // The peer sends only on a credit it holds and drops its credits whenever
  // its view of the link is down. Sent counts every flit the peer has sent
  // and the slice has not yet popped, so it must equal the queue count. One
  // sent flit per queue, chosen by mark, is followed from the peer to its pop
  // on its low bits, which hold the REQ opcode, and on its top bit. The
  // queues store every bit alike, and leaving the others out keeps the wide
  // flits out of the proof. Each task follows the queues set in TRACK.

  genvar q;
  generate
    for (q = 0; q < NUM_RXQ; q = q + 1) begin : g_queue
      localparam [CRD_W-1:0] DEPTH = RX_DEPTHS[q*CRD_W+:CRD_W];
      localparam TOP = (q == 3) ? DAT_W - 1 : ((q == 2) ? RSP_W - 1 : REQ_W - 1);

      reg  [  CRD_W-1:0] credits_q = {CRD_W{1'b0}};
      reg  [  CNT_W-1:0] sent_q;
      reg                track_q;
      reg  [  CRD_W-1:0] ahead_q;
      reg  [OP_KEEP-1:0] op_q;
      reg                top_q;
      wire [  CRD_W-1:0] dut_count = dut_count_all[q*CRD_W+:CRD_W];
      wire [  DAT_W-1:0] in_flit = flit_in[q*DAT_W+:DAT_W];
      wire [  DAT_W-1:0] head_flit = flit_head[q*DAT_W+:DAT_W];

      assign peer_send[q] = want[q] && peer_up && (credits_q != {CRD_W{1'b0}});

      always @(posedge clk) begin
        if (!peer_up) begin
          credits_q <= {CRD_W{1'b0}};
        end else begin
          credits_q <= credits_q + dut_crd[q] - peer_send[q];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sent_q <= {CNT_W{1'b0}};
        end else begin
          sent_q <= sent_q + peer_send[q] - dut_pop[q];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          track_q <= 1'b0;
          ahead_q <= {CRD_W{1'b0}};
          op_q    <= {OP_KEEP{1'b0}};
          top_q   <= 1'b0;
        end else if (!track_q) begin
          if (peer_send[q] && mark[q]) begin
            track_q <= 1'b1;
            ahead_q <= dut_count - dut_pop[q];
            op_q    <= in_flit[OP_KEEP-1:0];
            top_q   <= in_flit[TOP];
          end
        end else if (dut_pop[q]) begin
          if (ahead_q == {CRD_W{1'b0}}) begin
            track_q <= 1'b0;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end
      end

      a_sent_held :
      assert property (@(posedge clk) !rst_n || sent_q == dut_count);

      a_credit_bound :
      assert property (@(posedge clk) !rst_n || credits_q + dut_count <= DEPTH);

      a_tracked_inside :
      assert property (@(posedge clk) !rst_n || !TRACK[q] || !track_q || ahead_q < dut_count);

      a_tracked_intact :
      assert property (@(posedge clk) !rst_n || !TRACK[q] || !track_q || ahead_q != 0 ||
          (head_valid[q] && head_flit[OP_KEEP-1:0] == op_q && head_flit[TOP] == top_q));
    end
  endgenerate

endmodule
