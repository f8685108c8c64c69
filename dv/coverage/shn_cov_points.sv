// ============================================================================
// shn_cov_points.sv : home action cover points bound into each slice
// ============================================================================

// Only some fields of each flit are looked at.
// verilator lint_off UNUSEDSIGNAL
module shn_cov_points #(
    parameter int NUM_TRACKERS = 48,
    parameter int NUM_CLIENTS  = 32,
    parameter int PADDR_WIDTH  = 48,
    parameter int LINE_SHIFT   = 6,
    parameter int LADDR_W      = 42,
    parameter int TRK_W        = 6,
    parameter int CLIENT_W     = 5,
    parameter int WORDS        = 16
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cm_valid_t3,
    input logic [      TRK_W-1:0] cm_trk_t3,
    input logic [   CLIENT_W-1:0] cm_src_t3,
    input logic [            7:0] cm_txn_t3,
    input logic [            2:0] cm_op_t3,
    input logic [    LADDR_W-1:0] cm_laddr_t3,
    input logic [      WORDS-1:0] cm_wmask_t3,
    input logic                   lnk_req_valid,
    input logic [           98:0] lnk_req_flit,
    input logic                   lnk_dati_valid,
    input logic [          329:0] lnk_dati_flit,
    input logic                   lnk_fwd_valid,
    input logic [           95:0] lnk_fwd_flit,
    input logic                   lnk_rspo_valid,
    input logic [           62:0] lnk_rspo_flit,
    input logic                   lnk_dato_valid,
    input logic [          329:0] lnk_dato_flit,
    input logic                   axi_arvalid,
    input logic                   axi_arready,
    input logic [PADDR_WIDTH-1:0] axi_araddr
);

  `include "shn_msg.vh"

  localparam int NT = NUM_TRACKERS;

  // ==========================================================================
  // Link fields
  // ==========================================================================
  wire [         2:0] req_op = lnk_req_flit[REQ_OP_LSB+:3];
  wire [   WORDS-1:0] req_wmask = lnk_req_flit[REQ_WMASK_LSB+:WORDS];
  wire [ LADDR_W-1:0] req_laddr = lnk_req_flit[REQ_LADDR_LSB+:LADDR_W];
  wire [CLIENT_W-1:0] req_src = lnk_req_flit[REQ_SRC_LSB+:CLIENT_W];
  wire [         7:0] req_txn = lnk_req_flit[REQ_TXN_LSB+:8];

  wire [         2:0] fwd_op = lnk_fwd_flit[FWD_OP_LSB+:3];
  wire [CLIENT_W-1:0] fwd_dst = lnk_fwd_flit[FWD_DST_LSB+:CLIENT_W];
  wire [ LADDR_W-1:0] fwd_laddr = lnk_fwd_flit[FWD_LADDR_LSB+:LADDR_W];
  wire [   WORDS-1:0] fwd_wmask = lnk_fwd_flit[FWD_WMASK_LSB+:WORDS];
  wire [         5:0] fwd_trk = lnk_fwd_flit[FWD_TRK_LSB+:6];

  wire [         3:0] rspo_op = lnk_rspo_flit[RSP_OP_LSB+:4];
  wire [         4:0] rspo_client = lnk_rspo_flit[RSP_CLIENT_LSB+:5];
  wire [         7:0] rspo_txn = lnk_rspo_flit[RSP_TXN_LSB+:8];
  wire [         3:0] rspo_err = lnk_rspo_flit[RSP_ERR_LSB+:4];

  wire [         2:0] dato_op = lnk_dato_flit[DAT_OP_LSB+:3];
  wire [         4:0] dato_client = lnk_dato_flit[DAT_CLIENT_LSB+:5];
  wire [         7:0] dato_txn = lnk_dato_flit[DAT_TXN_LSB+:8];
  wire                dato_last = lnk_dato_flit[DAT_LAST_LSB];

  wire [         2:0] dati_op = lnk_dati_flit[DAT_OP_LSB+:3];
  wire [         5:0] dati_trk = lnk_dati_flit[DAT_TRK_LSB+:6];
  wire                dati_keeps = lnk_dati_flit[DAT_KEEPS_LSB];
  wire [CLIENT_W-1:0] dati_client = lnk_dati_flit[DAT_CLIENT_LSB+:CLIENT_W];

  wire [ LADDR_W-1:0] ar_laddr = axi_araddr[PADDR_WIDTH-1:LINE_SHIFT];

  // DataPull is the only home-to-client RSP that is not a final response.
  wire                rspo_final = lnk_rspo_valid && (rspo_op != RSP_PULL);
  wire                dato_final = lnk_dato_valid && dato_last && (dato_op <= DAT_RSPWTDATA);

  // ==========================================================================
  // Request arrivals
  // ==========================================================================
  // Each arrival is looked up against the open trackers of its line, and the
  // result is kept by requester and txn until the request is reported.
  localparam int ARRIVALS = 256 << CLIENT_W;

  logic                   arr_fill       [ARRIVALS];
  logic                   arr_held       [ARRIVALS];
  logic                   arr_crossed    [ARRIVALS];

  logic [         NT-1:0] open_q;
  logic [            2:0] op_q           [      NT];
  logic [   CLIENT_W-1:0] src_q          [      NT];
  logic [            7:0] txn_q          [      NT];
  logic [    LADDR_W-1:0] laddr_q        [      NT];
  logic [      WORDS-1:0] wmask_q        [      NT];
  logic [         NT-1:0] miss_q;
  logic [            7:0] fwd_q          [      NT];
  logic [         NT-1:0] victim_rvk_q;
  logic [         NT-1:0] victim_inv_q;
  logic [            1:0] rvk_count_q    [      NT];
  logic [         NT-1:0] keep_shared_q;
  logic [         NT-1:0] fill_q;
  logic [         NT-1:0] held_q;
  logic [         NT-1:0] crossed_q;
  logic [NUM_CLIENTS-1:0] fwd_dst_q      [      NT];
  logic [      WORDS-1:0] fwd_wmask_q    [      NT];

  logic                   arrive_fill;
  logic                   arrive_held;
  logic                   arrive_crossed;

  always_comb begin
    arrive_fill    = 1'b0;
    arrive_held    = 1'b0;
    arrive_crossed = 1'b0;
    for (int t = 0; t < NT; t++) begin
      if (open_q[t] && laddr_q[t] == req_laddr) begin
        if (miss_q[t]) arrive_fill = 1'b1;
        if (miss_q[t] || op_q[t] == REQ_S || (wmask_q[t] & req_wmask) != '0) arrive_held = 1'b1;
        if (req_op == REQ_WB && fwd_dst_q[t][req_src] && (fwd_wmask_q[t] & req_wmask) != '0)
          arrive_crossed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (lnk_req_valid) begin
      arr_fill[{req_src, req_txn}]    <= arrive_fill;
      arr_held[{req_src, req_txn}]    <= arrive_held;
      arr_crossed[{req_src, req_txn}] <= arrive_crossed;
    end
  end

  // ==========================================================================
  // Final responses
  // ==========================================================================
  logic [NT-1:0] close;
  logic [NT-1:0] close_err_owned;

  always_comb begin
    close           = '0;
    close_err_owned = '0;
    for (int t = 0; t < NT; t++) begin
      if (open_q[t] && rspo_final && rspo_client == 5'(src_q[t]) && rspo_txn == txn_q[t]) begin
        close[t]           = 1'b1;
        close_err_owned[t] = (rspo_op == RSP_ERR) && (rspo_err == ERR_OWNED);
      end
      if (open_q[t] && dato_final && dato_client == 5'(src_q[t]) && dato_txn == txn_q[t])
        close[t] = 1'b1;
    end
  end

  // ==========================================================================
  // Tracker records
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q        <= '0;
      miss_q        <= '0;
      victim_rvk_q  <= '0;
      victim_inv_q  <= '0;
      keep_shared_q <= '0;
      fill_q        <= '0;
      held_q        <= '0;
      crossed_q     <= '0;
      for (int t = 0; t < NT; t++) begin
        fwd_q[t]       <= '0;
        rvk_count_q[t] <= '0;
        fwd_dst_q[t]   <= '0;
        fwd_wmask_q[t] <= '0;
      end
    end else begin
      open_q <= open_q & ~close;

      // report opens a record
      if (cm_valid_t3) begin
        open_q[cm_trk_t3]        <= 1'b1;
        op_q[cm_trk_t3]          <= cm_op_t3;
        src_q[cm_trk_t3]         <= cm_src_t3;
        txn_q[cm_trk_t3]         <= cm_txn_t3;
        laddr_q[cm_trk_t3]       <= cm_laddr_t3;
        wmask_q[cm_trk_t3]       <= cm_wmask_t3;
        miss_q[cm_trk_t3]        <= 1'b0;
        fwd_q[cm_trk_t3]         <= '0;
        victim_rvk_q[cm_trk_t3]  <= 1'b0;
        victim_inv_q[cm_trk_t3]  <= 1'b0;
        rvk_count_q[cm_trk_t3]   <= '0;
        keep_shared_q[cm_trk_t3] <= 1'b0;
        fwd_dst_q[cm_trk_t3]     <= '0;
        fwd_wmask_q[cm_trk_t3]   <= '0;
        fill_q[cm_trk_t3]        <= arr_fill[{cm_src_t3, cm_txn_t3}];
        held_q[cm_trk_t3]        <= arr_held[{cm_src_t3, cm_txn_t3}];
        crossed_q[cm_trk_t3]     <= arr_crossed[{cm_src_t3, cm_txn_t3}];
      end

      // fill read of the reported line
      for (int t = 0; t < NT; t++) begin
        if (open_q[t] && axi_arvalid && axi_arready && ar_laddr == laddr_q[t]) miss_q[t] <= 1'b1;
      end

      // forwards, revocations and Inv, own line or victim
      if (lnk_fwd_valid && open_q[fwd_trk[TRK_W-1:0]]) begin
        if (fwd_laddr == laddr_q[fwd_trk[TRK_W-1:0]]) begin
          fwd_q[fwd_trk[TRK_W-1:0]][fwd_op]      <= 1'b1;
          fwd_dst_q[fwd_trk[TRK_W-1:0]][fwd_dst] <= 1'b1;
          fwd_wmask_q[fwd_trk[TRK_W-1:0]]        <= fwd_wmask_q[fwd_trk[TRK_W-1:0]] | fwd_wmask;
          if (fwd_op == FWD_RVKO && rvk_count_q[fwd_trk[TRK_W-1:0]] != 2'd2)
            rvk_count_q[fwd_trk[TRK_W-1:0]] <= rvk_count_q[fwd_trk[TRK_W-1:0]] + 2'd1;
        end else if (fwd_op == FWD_RVKO) begin
          victim_rvk_q[fwd_trk[TRK_W-1:0]] <= 1'b1;
        end else if (fwd_op == FWD_INV) begin
          victim_inv_q[fwd_trk[TRK_W-1:0]] <= 1'b1;
        end
      end

      // owner kept S on a forwarded ReqS
      if (lnk_dati_valid && dati_op == DAT_FWDDATA && dati_keeps && open_q[dati_trk[TRK_W-1:0]])
        keep_shared_q[dati_trk[TRK_W-1:0]] <= 1'b1;
    end
  end

  // ==========================================================================
  // Rows completed in this cycle
  // ==========================================================================
  typedef enum int {
    ROW_MISS,
    ROW_HIT,
    ROW_FWD_REQV,
    ROW_FWD_REQO,
    ROW_FWD_REQODATA,
    ROW_FWD_REQS,
    ROW_KEEP_SHARED,
    ROW_RVKO,
    ROW_RVKO_TWO,
    ROW_INV,
    ROW_FILL,
    ROW_HELD,
    ROW_ERR_OWNED,
    ROW_CROSSED,
    ROW_VICTIM_RVKO,
    ROW_VICTIM_INV,
    ROWS
  } row_e;

  logic [ROWS-1:0] row[8];

  always_comb begin
    for (int o = 0; o < 8; o++) row[o] = '0;
    for (int t = 0; t < NT; t++) begin
      if (close[t]) begin
        row[op_q[t]][ROW_MISS] |= miss_q[t];
        row[op_q[t]][ROW_HIT] |= !miss_q[t] && fwd_q[t] == '0 && !close_err_owned[t];
        row[op_q[t]][ROW_FWD_REQV] |= fwd_q[t][FWD_REQV];
        row[op_q[t]][ROW_FWD_REQO] |= fwd_q[t][FWD_REQO];
        row[op_q[t]][ROW_FWD_REQODATA] |= fwd_q[t][FWD_REQODATA];
        row[op_q[t]][ROW_FWD_REQS] |= fwd_q[t][FWD_REQS];
        row[op_q[t]][ROW_KEEP_SHARED] |= fwd_q[t][FWD_REQS] && keep_shared_q[t];
        row[op_q[t]][ROW_RVKO] |= fwd_q[t][FWD_RVKO];
        row[op_q[t]][ROW_RVKO_TWO] |= rvk_count_q[t] == 2'd2 && $countones(fwd_dst_q[t]) > 1;
        row[op_q[t]][ROW_INV] |= fwd_q[t][FWD_INV];
        row[op_q[t]][ROW_FILL] |= fill_q[t];
        row[op_q[t]][ROW_HELD] |= held_q[t];
        row[op_q[t]][ROW_ERR_OWNED] |= close_err_owned[t];
        row[op_q[t]][ROW_CROSSED] |= crossed_q[t];
        row[op_q[t]][ROW_VICTIM_RVKO] |= victim_rvk_q[t];
        row[op_q[t]][ROW_VICTIM_INV] |= victim_inv_q[t];
      end
    end
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================
  // ReqV
  c_reqv_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_MISS]);
  c_reqv_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_HIT]);
  c_reqv_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_FWD_REQV]);
  c_reqv_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_FILL]);
  c_reqv_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_HELD]);
  c_reqv_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_V][ROW_ERR_OWNED]);

  // ReqS
  c_reqs_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_MISS]);
  c_reqs_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_HIT]);
  c_reqs_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_FWD_REQS]);
  c_reqs_keep_shared :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_KEEP_SHARED]);
  c_reqs_rvko :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_RVKO]);
  c_reqs_rvko_two :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_RVKO_TWO]);
  c_reqs_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_FILL]);
  c_reqs_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_HELD]);
  c_reqs_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_S][ROW_ERR_OWNED]);

  // ReqWT
  c_reqwt_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_MISS]);
  c_reqwt_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_HIT]);
  c_reqwt_inv :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_INV]);
  c_reqwt_rvko :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_RVKO]);
  c_reqwt_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_FILL]);
  c_reqwt_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_HELD]);
  c_reqwt_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WT][ROW_ERR_OWNED]);

  // ReqO
  c_reqo_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_MISS]);
  c_reqo_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_HIT]);
  c_reqo_inv :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_INV]);
  c_reqo_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_FWD_REQO]);
  c_reqo_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_FILL]);
  c_reqo_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_HELD]);
  c_reqo_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_O][ROW_ERR_OWNED]);

  // ReqWT+data
  c_reqwtdata_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_MISS]);
  c_reqwtdata_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_HIT]);
  c_reqwtdata_inv :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_INV]);
  c_reqwtdata_rvko :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_RVKO]);
  c_reqwtdata_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_FILL]);
  c_reqwtdata_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_HELD]);
  c_reqwtdata_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WTDATA][ROW_ERR_OWNED]);

  // ReqO+data
  c_reqodata_miss :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_MISS]);
  c_reqodata_hit :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_HIT]);
  c_reqodata_inv :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_INV]);
  c_reqodata_fwd :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_FWD_REQODATA]);
  c_reqodata_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_FILL]);
  c_reqodata_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_HELD]);
  c_reqodata_err_owned :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_ODATA][ROW_ERR_OWNED]);

  // ReqWB
  c_reqwb_done :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WB][ROW_HIT]);
  c_reqwb_fill :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WB][ROW_FILL]);
  c_reqwb_held :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WB][ROW_HELD]);
  c_reqwb_crossed :
  cover property (@(posedge clk) disable iff (!rst_n) row[REQ_WB][ROW_CROSSED]);

  // evictions, any request
  c_victim_rvko :
  cover property (@(posedge clk) disable iff (!rst_n)
      row[REQ_V][ROW_VICTIM_RVKO] || row[REQ_S][ROW_VICTIM_RVKO] || row[REQ_WT][ROW_VICTIM_RVKO] ||
      row[REQ_O][ROW_VICTIM_RVKO] || row[REQ_WTDATA][ROW_VICTIM_RVKO] || row[REQ_ODATA][ROW_VICTIM_RVKO]);
  c_victim_inv :
  cover property (@(posedge clk) disable iff (!rst_n)
      row[REQ_V][ROW_VICTIM_INV] || row[REQ_S][ROW_VICTIM_INV] || row[REQ_WT][ROW_VICTIM_INV] ||
      row[REQ_O][ROW_VICTIM_INV] || row[REQ_WTDATA][ROW_VICTIM_INV] || row[REQ_ODATA][ROW_VICTIM_INV]);

  // ==========================================================================
  // Maintenance
  // ==========================================================================
  // Every request forward follows its report, so a forward from a tracker
  // with no open record comes from a maintenance line operation. Its
  // revocations are kept from the RvkO until the owner's FwdData.
  wire                    fwd_maint = lnk_fwd_valid && !open_q[fwd_trk[TRK_W-1:0]];

  logic [NUM_CLIENTS-1:0] mnt_dst_q                                                [NT];
  logic [    LADDR_W-1:0] mnt_laddr_q                                              [NT];
  logic [      WORDS-1:0] mnt_wmask_q                                              [NT];

  logic                   mnt_crossed;
  logic                   mnt_held;

  always_comb begin
    mnt_crossed = 1'b0;
    mnt_held    = 1'b0;
    for (int t = 0; t < NT; t++) begin
      if (mnt_dst_q[t] != '0 && mnt_laddr_q[t] == req_laddr) begin
        mnt_held = 1'b1;
        if (req_op == REQ_WB && mnt_dst_q[t][req_src] && (mnt_wmask_q[t] & req_wmask) != '0)
          mnt_crossed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NT; t++) mnt_dst_q[t] <= '0;
    end else begin
      if (fwd_maint && fwd_op == FWD_RVKO) begin
        mnt_dst_q[fwd_trk[TRK_W-1:0]][fwd_dst] <= 1'b1;
        mnt_laddr_q[fwd_trk[TRK_W-1:0]]        <= fwd_laddr;
        mnt_wmask_q[fwd_trk[TRK_W-1:0]]        <= fwd_wmask;
      end
      if (lnk_dati_valid && dati_op == DAT_FWDDATA && lnk_dati_flit[DAT_LAST_LSB])
        mnt_dst_q[dati_trk[TRK_W-1:0]][dati_client] <= 1'b0;
    end
  end

  c_maint_rvko :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_maint && fwd_op == FWD_RVKO);
  c_maint_inv :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_maint && fwd_op == FWD_INV);
  c_maint_held :
  cover property (@(posedge clk) disable iff (!rst_n) lnk_req_valid && mnt_held);
  c_maint_crossed :
  cover property (@(posedge clk) disable iff (!rst_n) lnk_req_valid && mnt_crossed);

endmodule
// verilator lint_on UNUSEDSIGNAL

bind shn_llc_slice shn_cov_points #(
    .NUM_TRACKERS(NUM_TRACKERS),
    .NUM_CLIENTS (NUM_CLIENTS),
    .PADDR_WIDTH (PADDR_WIDTH),
    .LINE_SHIFT  (LINE_SHIFT),
    .LADDR_W     (LADDR_W),
    .TRK_W       (TRK_W),
    .CLIENT_W    (CLIENT_W),
    .WORDS       (WORDS)
) u_cov_points (
    .clk           (clk),
    .rst_n         (rst_n),
    .cm_valid_t3   (cm_valid_t3),
    .cm_trk_t3     (cm_trk_t3),
    .cm_src_t3     (cm_src_t3),
    .cm_txn_t3     (cm_txn_t3),
    .cm_op_t3      (cm_op_t3),
    .cm_laddr_t3   (cm_laddr_t3),
    .cm_wmask_t3   (cm_wmask_t3),
    .lnk_req_valid (lnk_req_valid),
    .lnk_req_flit  (lnk_req_flit),
    .lnk_dati_valid(lnk_dati_valid),
    .lnk_dati_flit (lnk_dati_flit),
    .lnk_fwd_valid (lnk_fwd_valid),
    .lnk_fwd_flit  (lnk_fwd_flit),
    .lnk_rspo_valid(lnk_rspo_valid),
    .lnk_rspo_flit (lnk_rspo_flit),
    .lnk_dato_valid(lnk_dato_valid),
    .lnk_dato_flit (lnk_dato_flit),
    .axi_arvalid   (axi_arvalid),
    .axi_arready   (axi_arready),
    .axi_araddr    (axi_araddr)
);
