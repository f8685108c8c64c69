// ============================================================================
// shn_llc_trk_rsp.v : tracker response and victim release arbitration
// ============================================================================

module shn_llc_trk_rsp #(
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter NUM_VBUFS    = 8
) (
    clk,
    rst_n,
    rsp_req,
    drsp_req,
    vdone_req,
    vpz_req,
    st_all,
    op_all,
    wmask_all,
    src_all,
    txn_all,
    rsp_op_all,
    rsp_err_all,
    notown_all,
    fpois_all,
    dpois_all,
    apois_all,
    vmiss_all,
    vb_id_all,
    vb_write_all,
    rsp_take,
    drsp_take,
    vdone_gnt,
    vpz_take,
    tk_rsp_valid,
    tk_rsp_ready,
    tk_rsp_op,
    tk_rsp_err,
    tk_rsp_trk,
    tk_rsp_src,
    tk_rsp_txn,
    tk_rsp_wmask,
    tk_drsp_valid,
    tk_drsp_ready,
    tk_drsp_trk,
    tk_drsp_op,
    tk_drsp_src,
    tk_drsp_txn,
    tk_drsp_wmask,
    tk_drsp_poison,
    tk_vpz_valid,
    tk_vpz_gnt,
    tk_vpz_id,
    tk_vpz_words,
    ms_vb_done_valid,
    ms_vb_done_id,
    ms_vb_done_write
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam VB_W = (NUM_VBUFS > 1) ? $clog2(NUM_VBUFS) : 1;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire [NT-1:0] rsp_req;
  input wire [NT-1:0] drsp_req;
  input wire [NT-1:0] vdone_req;
  input wire [NT-1:0] vpz_req;
  input wire [NT*TS_W-1:0] st_all;
  input wire [NT*3-1:0] op_all;
  input wire [NT*WORDS-1:0] wmask_all;
  input wire [NT*CLIENT_W-1:0] src_all;
  input wire [NT*8-1:0] txn_all;
  input wire [NT*4-1:0] rsp_op_all;
  input wire [NT*4-1:0] rsp_err_all;
  input wire [NT*WORDS-1:0] notown_all;
  input wire [NT*GRANULES-1:0] fpois_all;
  input wire [NT*GRANULES-1:0] dpois_all;
  input wire [NT*GRANULES-1:0] apois_all;
  input wire [NT*WORDS-1:0] vmiss_all;
  input wire [NT*VB_W-1:0] vb_id_all;
  input wire [NT-1:0] vb_write_all;
  output wire [NT-1:0] rsp_take;
  output wire [NT-1:0] drsp_take;
  output wire [NT-1:0] vdone_gnt;
  output wire [NT-1:0] vpz_take;

  output wire tk_rsp_valid;
  input wire tk_rsp_ready;
  output reg [3:0] tk_rsp_op;
  output reg [3:0] tk_rsp_err;
  output wire [TRK_W-1:0] tk_rsp_trk;
  output reg [CLIENT_W-1:0] tk_rsp_src;
  output reg [7:0] tk_rsp_txn;
  output reg [WORDS-1:0] tk_rsp_wmask;

  output wire tk_drsp_valid;
  input wire tk_drsp_ready;
  output wire [TRK_W-1:0] tk_drsp_trk;
  output reg [2:0] tk_drsp_op;
  output reg [CLIENT_W-1:0] tk_drsp_src;
  output reg [7:0] tk_drsp_txn;
  output reg [WORDS-1:0] tk_drsp_wmask;
  output reg [GRANULES-1:0] tk_drsp_poison;

  output wire tk_vpz_valid;
  input wire tk_vpz_gnt;
  output wire [VB_W-1:0] tk_vpz_id;
  output wire [WORDS-1:0] tk_vpz_words;
  output wire ms_vb_done_valid;
  output wire [VB_W-1:0] ms_vb_done_id;
  output wire ms_vb_done_write;

  `include "shn_gran.vh"

  function automatic [2:0] dat_op_of;
    input [2:0] op;
    begin
      case (op)
        REQ_S:      dat_op_of = DAT_RSPS;
        REQ_ODATA:  dat_op_of = DAT_RSPODATA;
        REQ_WTDATA: dat_op_of = DAT_RSPWTDATA;
        default:    dat_op_of = DAT_RSPV;
      endcase
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Arbiters
  // ---------------------------------------------------------------------------
  wire [NT-1:0] rsp_gnt;
  wire [TRK_W-1:0] rsp_idx;
  wire [NT-1:0] rsp_arb_req;
  wire [NT-1:0] drsp_gnt;
  wire [TRK_W-1:0] drsp_idx;
  wire [TRK_W-1:0] vdone_idx;

  shn_rr_arb #(
      .N(NT)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_arb_req),
      .advance(tk_rsp_ready),
      .gnt    (rsp_gnt),
      .gnt_idx(rsp_idx)
  );

  shn_rr_arb #(
      .N(NT)
  ) u_drsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (drsp_req),
      .advance(tk_drsp_ready),
      .gnt    (drsp_gnt),
      .gnt_idx(drsp_idx)
  );

  shn_rr_arb #(
      .N(NT)
  ) u_vdone_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (vdone_req),
      .advance(1'b1),
      .gnt    (vdone_gnt),
      .gnt_idx(vdone_idx)
  );

  // ---------------------------------------------------------------------------
  // RSP responses
  // ---------------------------------------------------------------------------
  assign tk_rsp_valid = (rsp_req != {NT{1'b0}});
  assign tk_rsp_trk   = rsp_idx;
  wire rsp_fire = tk_rsp_valid && tk_rsp_ready;
  assign rsp_take = rsp_fire ? rsp_gnt : {NT{1'b0}};

  // A response that waited for ready stays granted, so a newer request
  // cannot replace the flit on the RSP output.
  reg rsp_wait_q;
  reg [NT-1:0] rsp_held_q;
  assign rsp_arb_req = rsp_wait_q ? (rsp_req & rsp_held_q) : rsp_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_wait_q <= 1'b0;
      rsp_held_q <= {NT{1'b0}};
    end else begin
      rsp_wait_q <= tk_rsp_valid && !tk_rsp_ready;
      rsp_held_q <= rsp_gnt;
    end
  end

  always @(*) begin
    tk_rsp_src   = src_all[rsp_idx*CLIENT_W+:CLIENT_W];
    tk_rsp_txn   = txn_all[rsp_idx*8+:8];
    tk_rsp_wmask = wmask_all[rsp_idx*WORDS+:WORDS];
    if (st_all[rsp_idx*TS_W+:TS_W] == TS_PULL) begin
      tk_rsp_op  = RSP_PULL;
      tk_rsp_err = ERR_NONE;
    end else begin
      tk_rsp_op  = rsp_op_all[rsp_idx*4+:4];
      tk_rsp_err = rsp_err_all[rsp_idx*4+:4];
    end
  end

  // ---------------------------------------------------------------------------
  // DAT responses from the line buffer
  // ---------------------------------------------------------------------------
  assign tk_drsp_valid = (drsp_req != {NT{1'b0}});
  assign tk_drsp_trk   = drsp_idx;
  wire drsp_fire = tk_drsp_valid && tk_drsp_ready;
  assign drsp_take = drsp_fire ? drsp_gnt : {NT{1'b0}};

  wire [2:0] drsp_op = op_all[drsp_idx*3+:3];

  always @(*) begin
    tk_drsp_op = dat_op_of(drsp_op);
    tk_drsp_src = src_all[drsp_idx*CLIENT_W+:CLIENT_W];
    tk_drsp_txn = txn_all[drsp_idx*8+:8];
    tk_drsp_wmask = (drsp_op == REQ_S) ? {WORDS{1'b1}} : wmask_all[drsp_idx*WORDS+:WORDS];
    tk_drsp_poison = fpois_all[drsp_idx*GRANULES+:GRANULES] |
        dpois_all[drsp_idx*GRANULES+:GRANULES] | apois_all[drsp_idx*GRANULES+:GRANULES] |
        word_gran(notown_all[drsp_idx*WORDS+:WORDS]);
  end

  // ---------------------------------------------------------------------------
  // Victim buffer release
  // ---------------------------------------------------------------------------
  // Owned victim words that no answer carried are written poisoned into the
  // victim buffer before it is released.
  wire [NT-1:0] vpz_pick = vpz_req & (~vpz_req + 1'b1);
  reg [TRK_W-1:0] vpz_idx;
  integer v;
  always @(*) begin
    vpz_idx = {TRK_W{1'b0}};
    for (v = 0; v < NT; v = v + 1) begin
      if (vpz_pick[v]) begin
        vpz_idx = vpz_idx | v[TRK_W-1:0];
      end
    end
  end

  assign vpz_take         = tk_vpz_gnt ? vpz_pick : {NT{1'b0}};
  assign tk_vpz_valid     = (vpz_req != {NT{1'b0}});
  assign tk_vpz_id        = vb_id_all[vpz_idx*VB_W+:VB_W];
  assign tk_vpz_words     = vmiss_all[vpz_idx*WORDS+:WORDS];

  assign ms_vb_done_valid = (vdone_req != {NT{1'b0}});
  assign ms_vb_done_id    = vb_id_all[vdone_idx*VB_W+:VB_W];
  assign ms_vb_done_write = vb_write_all[vdone_idx];

endmodule
