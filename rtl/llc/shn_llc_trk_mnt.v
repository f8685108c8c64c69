// ============================================================================
// shn_llc_trk_mnt.v : tracker state of maintenance line operations
// ============================================================================

module shn_llc_trk_mnt #(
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
    alloc,
    alloc_idx,
    alloc_mnt,
    alloc_inv,
    alloc_setway,
    tp_up_valid,
    tp_up_trk,
    tp_up_next,
    tp_up_vb_write,
    tp_up_resolve,
    tp_up_park_hold,
    ms_vb_alloc_entry,
    ms_wpt_done_valid,
    ms_wpt_done_entry,
    ms_wpt_done_err,
    dp_res_valid,
    dp_res_trk,
    dp_res_ue,
    st_all,
    rsp_op_all,
    mnt_vec,
    minv_vec,
    msw_vec,
    mheld_vec,
    w_b_vec,
    mdone_take,
    tk_mnt_done_valid,
    tk_mnt_done_err
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_core.vh"

  localparam NT = NUM_TRACKERS;
  localparam WPT_W = $clog2(NUM_VBUFS + NUM_TRACKERS);

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------
  input wire clk;
  input wire rst_n;
  input wire alloc;
  input wire [TRK_W-1:0] alloc_idx;
  input wire alloc_mnt;
  input wire alloc_inv;
  input wire alloc_setway;
  input wire tp_up_valid;
  input wire [TRK_W-1:0] tp_up_trk;
  input wire [NX_W-1:0] tp_up_next;
  input wire tp_up_vb_write;
  input wire tp_up_resolve;
  input wire tp_up_park_hold;
  input wire [WPT_W-1:0] ms_vb_alloc_entry;
  input wire ms_wpt_done_valid;
  input wire [WPT_W-1:0] ms_wpt_done_entry;
  input wire ms_wpt_done_err;
  input wire dp_res_valid;
  input wire [TRK_W-1:0] dp_res_trk;
  input wire dp_res_ue;
  input wire [NT*TS_W-1:0] st_all;
  input wire [NT*4-1:0] rsp_op_all;

  output reg [NT-1:0] mnt_vec;
  output reg [NT-1:0] minv_vec;
  output reg [NT-1:0] msw_vec;
  output reg [NT-1:0] mheld_vec;
  output reg [NT-1:0] w_b_vec;
  output wire [NT-1:0] mdone_take;
  output wire tk_mnt_done_valid;
  output wire tk_mnt_done_err;

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  reg [NT-1:0] merr_q;
  reg [WPT_W-1:0] wpt_idx_q[0:NT-1];

  // A written-back line keeps its hold until the B of its own table entry.
  // After the commit of a clean's revocation the operation still holds its
  // line, so its replays must not wait for requests parked behind it.
  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_vec <= {NT{1'b0}};
      minv_vec <= {NT{1'b0}};
      msw_vec <= {NT{1'b0}};
      mheld_vec <= {NT{1'b0}};
      w_b_vec <= {NT{1'b0}};
      merr_q <= {NT{1'b0}};
      for (i = 0; i < NT; i = i + 1) begin
        wpt_idx_q[i] <= {WPT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NT; i = i + 1) begin
        // A pass that parks with an acting hold (a revocation or install
        // before an atomic or a line operation) replays waiting for nobody.
        // Requests that met that hold wait for it, so waiting for their park
        // holds in turn would deadlock.
        if (tp_up_valid && (tp_up_trk == i[TRK_W-1:0])) begin
          if (tp_up_next == NX_PARK) begin
            mheld_vec[i] <= mheld_vec[i] || (!tp_up_park_hold && !tp_up_resolve);
          end else begin
            mheld_vec[i] <= 1'b0;
          end
        end
        if (tp_up_valid && (tp_up_trk == i[TRK_W-1:0]) && mnt_vec[i]) begin
          if (tp_up_resolve) begin
            msw_vec[i] <= 1'b0;
          end
          if ((tp_up_next == NX_WAIT) && tp_up_vb_write) begin
            w_b_vec[i]   <= 1'b1;
            wpt_idx_q[i] <= ms_vb_alloc_entry;
          end
        end
        if (ms_wpt_done_valid && w_b_vec[i] && (wpt_idx_q[i] == ms_wpt_done_entry)) begin
          w_b_vec[i] <= 1'b0;
          if (ms_wpt_done_err) begin
            merr_q[i] <= 1'b1;
          end
        end
        if (dp_res_valid && (dp_res_trk == i[TRK_W-1:0]) && dp_res_ue && mnt_vec[i]) begin
          merr_q[i] <= 1'b1;
        end
        if (mdone_take[i]) begin
          mnt_vec[i] <= 1'b0;
        end
      end

      if (alloc) begin
        mnt_vec[alloc_idx] <= alloc_mnt;
        minv_vec[alloc_idx] <= alloc_mnt && alloc_inv;
        msw_vec[alloc_idx] <= alloc_mnt && alloc_setway;
        mheld_vec[alloc_idx] <= 1'b0;
        w_b_vec[alloc_idx] <= 1'b0;
        merr_q[alloc_idx] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Completions, one per cycle
  // ---------------------------------------------------------------------------
  reg [NT-1:0] mdone_req;
  integer r;
  always @(*) begin
    for (r = 0; r < NT; r = r + 1) begin
      mdone_req[r] = mnt_vec[r] && (st_all[r*TS_W+:TS_W] == TS_RSP);
    end
  end

  wire [TRK_W-1:0] mdone_idx;

  shn_rr_arb #(
      .N(NT)
  ) u_mdone_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (mdone_req),
      .advance(1'b1),
      .gnt    (mdone_take),
      .gnt_idx(mdone_idx)
  );

  // a tag parity error comes back as an error response code
  assign tk_mnt_done_valid = (mdone_req != {NT{1'b0}});
  assign tk_mnt_done_err   = merr_q[mdone_idx] || (rsp_op_all[mdone_idx*4+:4] == RSP_ERR);

endmodule
