// ============================================================================
// shn_mesi_tu_fwd.v : MESI forward and Inv engine
// ============================================================================

module shn_mesi_tu_fwd #(
    parameter CLIENT_ID       = 0,
    parameter NUM_SLICES      = 8,
    parameter LINE_BYTES      = 64,
    parameter PADDR_WIDTH     = 48,
    parameter LINES_IN_FLIGHT = 4,
    parameter WB_DEPTH        = 2,
    parameter FWD_DEPTH       = 4
) (
    clk,
    rst_n,
    fe_fwd_valid,
    fe_fwd_flit,
    fe_fwd_pop,
    fe_occupancy,
    slot_valid,
    slot_own,
    slot_laddr,
    slot_release,
    fe_noinst,
    wb_valid,
    wb_laddr,
    wb_data,
    wb_poison,
    fe_wb_given,
    l1_snp_valid,
    l1_snp_ready,
    l1_snp_op,
    l1_snp_laddr,
    l1_sna_valid,
    l1_sna_had,
    l1_sna_data,
    l1_sna_poison,
    fe_rsp_valid,
    fe_rsp_ready,
    fe_rsp_flit,
    fe_dat_valid,
    fe_dat_ready,
    fe_dat_flit,
    fe_line_valid,
    fe_line,
    fe_proto
);

  `include "shn_msg.vh"
  `include "shn_home.vh"
  `include "shn_tu.vh"

  localparam SLOT_W = (LINES_IN_FLIGHT > 1) ? $clog2(LINES_IN_FLIGHT) : 1;
  localparam HB_N = FWD_DEPTH;
  localparam HB_W = (HB_N > 1) ? $clog2(HB_N) : 1;
  localparam OCC_W = 5;

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;

  // forward queue head
  input wire fe_fwd_valid;
  input wire [FWD_W-1:0] fe_fwd_flit;
  output wire fe_fwd_pop;
  output wire [OCC_W-1:0] fe_occupancy;

  // request slots
  input wire [LINES_IN_FLIGHT-1:0] slot_valid;
  input wire [LINES_IN_FLIGHT-1:0] slot_own;
  input wire [LINES_IN_FLIGHT*TU_LADDR_W-1:0] slot_laddr;
  input wire [LINES_IN_FLIGHT-1:0] slot_release;
  output reg [LINES_IN_FLIGHT-1:0] fe_noinst;

  // writeback buffers
  input wire [WB_DEPTH-1:0] wb_valid;
  input wire [WB_DEPTH*TU_LADDR_W-1:0] wb_laddr;
  input wire [WB_DEPTH*TU_LINE_W-1:0] wb_data;
  input wire [WB_DEPTH*TU_GRANULES-1:0] wb_poison;
  output wire [WB_DEPTH-1:0] fe_wb_given;

  // L1 snoops
  output reg l1_snp_valid;
  input wire l1_snp_ready;
  output reg [1:0] l1_snp_op;
  output wire [TU_LADDR_W-1:0] l1_snp_laddr;
  input wire l1_sna_valid;
  input wire l1_sna_had;
  input wire [TU_LINE_W-1:0] l1_sna_data;
  input wire [TU_GRANULES-1:0] l1_sna_poison;

  // answers to the home
  output wire fe_rsp_valid;
  input wire fe_rsp_ready;
  output reg [RSP_W-1:0] fe_rsp_flit;
  output wire fe_dat_valid;
  input wire fe_dat_ready;
  output reg [DAT_W-1:0] fe_dat_flit;

  output wire fe_line_valid;
  output wire [TU_LADDR_W-1:0] fe_line;
  output reg fe_proto;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------

  localparam integer CLIENT_NUM = CLIENT_ID;
  localparam [MSG_CLIENT_W-1:0] CLIENT = CLIENT_NUM[MSG_CLIENT_W-1:0];
  localparam [TU_WORDS-1:0] ALL_WORDS = {TU_WORDS{1'b1}};

  localparam [2:0] FE_IDLE = 3'd0;
  localparam [2:0] FE_CLASS = 3'd1;
  localparam [2:0] FE_SNOOP = 3'd2;
  localparam [2:0] FE_WAIT = 3'd3;
  localparam [2:0] FE_ANSWER = 3'd4;

  // ---------------------------------------------------------------------------
  // Forward being worked on
  // ---------------------------------------------------------------------------

  reg [2:0] fe_state_q;
  reg [FWD_W-1:0] fe_flit_q;

  wire [2:0] fwd_op = fe_flit_q[FWD_OP_LSB+:FWD_OP_W];
  wire [MSG_CLIENT_W-1:0] fwd_dst = fe_flit_q[FWD_DST_LSB+:MSG_CLIENT_W];
  wire [MSG_SLICE_W-1:0] fwd_slice = fe_flit_q[FWD_SLICE_LSB+:MSG_SLICE_W];
  wire [TU_LADDR_W-1:0] fwd_laddr = fe_flit_q[FWD_LADDR_LSB+:TU_LADDR_W];
  wire [MSG_LADDR_W-1:0] fwd_laddr_full = fe_flit_q[FWD_LADDR_LSB+:MSG_LADDR_W];
  wire [MSG_WMASK_W-1:0] fwd_wmask = fe_flit_q[FWD_WMASK_LSB+:MSG_WMASK_W];
  wire [TU_WORDS-1:0] fwd_mask = fwd_wmask[TU_WORDS-1:0];
  wire [MSG_TRK_W-1:0] fwd_trk = fe_flit_q[FWD_TRK_LSB+:MSG_TRK_W];

  wire fwd_is_inv = (fwd_op == FWD_INV);
  wire fwd_moves = (fwd_op == FWD_REQO) || (fwd_op == FWD_REQODATA) || (fwd_op == FWD_RVKO) || (fwd_op == FWD_REQS);

  // The home takes a line-granular owner's words only whole, so a forward
  // that moves part of the line is malformed. It is answered NotOwner and
  // flagged like any other malformed forward.
  wire fwd_partial = fwd_moves && (fwd_mask != ALL_WORDS);
  wire fwd_bad = (fwd_op > FWD_INV) || (fwd_dst != CLIENT) || (fwd_laddr_full != tu_laddr_ext(
      fwd_laddr
  )) || (fwd_slice != shn_home_slice(
      fwd_laddr_full
  )) || (fwd_mask == {TU_WORDS{1'b0}}) || (fwd_wmask != tu_wmask_ext(
      fwd_mask
  )) || fwd_partial;

  assign fe_line_valid = (fe_state_q != FE_IDLE);
  assign fe_line       = fwd_laddr;
  assign l1_snp_laddr  = fwd_laddr;

  // ---------------------------------------------------------------------------
  // Line lookup
  // ---------------------------------------------------------------------------

  reg [LINES_IN_FLIGHT-1:0] hit_slot_own;
  reg [LINES_IN_FLIGHT-1:0] hit_slot_shared;
  reg [WB_DEPTH-1:0] hit_wb;
  reg [SLOT_W-1:0] hit_slot_idx;
  reg [TU_LINE_W-1:0] hit_wb_data;
  reg [TU_GRANULES-1:0] hit_wb_poison;
  integer s;
  integer w;

  always @(*) begin
    hit_slot_own = {LINES_IN_FLIGHT{1'b0}};
    hit_slot_shared = {LINES_IN_FLIGHT{1'b0}};
    hit_slot_idx = {SLOT_W{1'b0}};
    for (s = 0; s < LINES_IN_FLIGHT; s = s + 1) begin
      if (slot_valid[s] && (slot_laddr[s*TU_LADDR_W+:TU_LADDR_W] == fwd_laddr)) begin
        hit_slot_own[s] = slot_own[s];
        hit_slot_shared[s] = !slot_own[s];
        if (slot_own[s]) begin
          hit_slot_idx = s[SLOT_W-1:0];
        end
      end
    end
  end

  always @(*) begin
    hit_wb = {WB_DEPTH{1'b0}};
    hit_wb_data = {TU_LINE_W{1'b0}};
    hit_wb_poison = {TU_GRANULES{1'b0}};
    for (w = 0; w < WB_DEPTH; w = w + 1) begin
      if (wb_valid[w] && (wb_laddr[w*TU_LADDR_W+:TU_LADDR_W] == fwd_laddr)) begin
        hit_wb[w] = 1'b1;
        hit_wb_data = wb_data[w*TU_LINE_W+:TU_LINE_W];
        hit_wb_poison = wb_poison[w*TU_GRANULES+:TU_GRANULES];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Classification
  // ---------------------------------------------------------------------------

  wire class_go = (fe_state_q == FE_CLASS);
  wire class_hold = class_go && !fwd_bad && !fwd_is_inv && (hit_slot_own != {LINES_IN_FLIGHT{1'b0}});
  wire class_wb = class_go && !fwd_bad && !fwd_is_inv && !class_hold && (hit_wb != {WB_DEPTH{1'b0}});
  wire class_l1 = class_go && !fwd_bad && !class_hold && !class_wb;

  // The writeback copy loses the line when a forward that moves ownership is
  // answered from it, so a refused PutM must not return the line to the L1.
  assign fe_wb_given = (class_wb && fwd_moves) ? hit_wb : {WB_DEPTH{1'b0}};

  // ---------------------------------------------------------------------------
  // Held forwards
  // ---------------------------------------------------------------------------
  // A forward for a line whose ReqO+data is outstanding waits here for the
  // response. It keeps its FWD credit, because that response never waits for
  // a forward, so the store needs no more entries than there are credits.

  reg     [  HB_N-1:0] hb_valid_q;
  reg     [  HB_N-1:0] hb_ready_q;
  reg     [SLOT_W-1:0] hb_slot_q    [0:HB_N-1];
  reg     [ FWD_W-1:0] hb_flit_q    [0:HB_N-1];

  reg     [  HB_W-1:0] hb_free_idx;
  reg                  hb_ready_any;
  reg     [  HB_W-1:0] hb_ready_idx;
  reg     [ OCC_W-1:0] hb_count;
  integer              h;

  always @(*) begin
    hb_free_idx  = {HB_W{1'b0}};
    hb_ready_any = 1'b0;
    hb_ready_idx = {HB_W{1'b0}};
    hb_count     = {OCC_W{1'b0}};
    for (h = HB_N - 1; h >= 0; h = h - 1) begin
      if (!hb_valid_q[h]) begin
        hb_free_idx = h[HB_W-1:0];
      end
      if (hb_valid_q[h] && hb_ready_q[h]) begin
        hb_ready_any = 1'b1;
        hb_ready_idx = h[HB_W-1:0];
      end
      hb_count = hb_count + {{(OCC_W - 1) {1'b0}}, hb_valid_q[h]};
    end
  end

  wire idle_take_hold = (fe_state_q == FE_IDLE) && hb_ready_any;
  wire idle_take_fwd = (fe_state_q == FE_IDLE) && !hb_ready_any && fe_fwd_valid;

  assign fe_fwd_pop   = idle_take_fwd;
  assign fe_occupancy = hb_count + {{(OCC_W - 1) {1'b0}}, fe_line_valid};

  integer r;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hb_valid_q <= {HB_N{1'b0}};
      hb_ready_q <= {HB_N{1'b0}};
    end else begin
      for (r = 0; r < HB_N; r = r + 1) begin
        if (hb_valid_q[r] && slot_release[hb_slot_q[r]]) begin
          hb_ready_q[r] <= 1'b1;
        end
      end
      if (idle_take_hold) begin
        hb_valid_q[hb_ready_idx] <= 1'b0;
        hb_ready_q[hb_ready_idx] <= 1'b0;
      end
      // the slot can complete in the cycle the forward is parked
      if (class_hold) begin
        hb_valid_q[hb_free_idx] <= 1'b1;
        hb_ready_q[hb_free_idx] <= slot_release[hit_slot_idx];
      end
    end
  end

  always @(posedge clk) begin
    if (class_hold) begin
      hb_slot_q[hb_free_idx] <= hit_slot_idx;
      hb_flit_q[hb_free_idx] <= fe_flit_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Engine
  // ---------------------------------------------------------------------------

  reg                    ans_rsp_q;
  reg  [   RSP_OP_W-1:0] ans_op_q;
  reg                    ans_keeps_q;
  reg  [  TU_CHUNKS-1:0] ans_chunks_q;
  reg  [   TU_WORDS-1:0] ans_mask_q;
  reg  [  TU_LINE_W-1:0] ans_data_q;
  reg  [TU_GRANULES-1:0] ans_poison_q;

  wire [  TU_CHUNKS-1:0] fwd_chunks;
  genvar gc;
  generate
    for (gc = 0; gc < TU_CHUNKS; gc = gc + 1) begin : g_chunks
      assign fwd_chunks[gc] = (fwd_mask[gc*MSG_CWORDS+:MSG_CWORDS] != {MSG_CWORDS{1'b0}});
    end
  endgenerate

  reg [TU_CHUNKS-1:0] dat_pick;
  wire answer_go = (fe_state_q == FE_ANSWER);
  wire dat_last = answer_go && !ans_rsp_q && ((ans_chunks_q & ~dat_pick) == {TU_CHUNKS{1'b0}});
  wire rsp_done = answer_go && ans_rsp_q && fe_rsp_ready;
  wire dat_done = fe_dat_valid && fe_dat_ready && dat_last;

  assign fe_rsp_valid = answer_go && ans_rsp_q;
  assign fe_dat_valid = answer_go && !ans_rsp_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_state_q   <= FE_IDLE;
      l1_snp_valid <= 1'b0;
      l1_snp_op    <= MTU_SNP_INV;
      ans_rsp_q    <= 1'b0;
      ans_op_q     <= RSP_NOTOWNER;
      ans_keeps_q  <= 1'b0;
      ans_chunks_q <= {TU_CHUNKS{1'b0}};
      ans_mask_q   <= {TU_WORDS{1'b0}};
    end else begin
      case (fe_state_q)
        FE_IDLE: begin
          if (idle_take_hold || idle_take_fwd) begin
            fe_state_q <= FE_CLASS;
          end
        end

        FE_CLASS: begin
          ans_chunks_q <= fwd_chunks;
          ans_mask_q   <= fwd_mask;
          ans_keeps_q  <= 1'b0;
          if (fwd_bad) begin
            ans_rsp_q  <= 1'b1;
            ans_op_q   <= RSP_NOTOWNER;
            fe_state_q <= FE_ANSWER;
          end else if (class_hold) begin
            fe_state_q <= FE_IDLE;
          end else if (class_wb) begin
            // answered from the copy kept for an unacknowledged ReqWB
            ans_rsp_q  <= (fwd_op == FWD_REQO);
            ans_op_q   <= RSP_FWDACK;
            fe_state_q <= FE_ANSWER;
          end else begin
            l1_snp_valid <= 1'b1;
            l1_snp_op <= fwd_is_inv ? MTU_SNP_INV :
                         (fwd_op == FWD_REQV) ? MTU_SNP_READ :
                         (fwd_op == FWD_REQS) ? MTU_SNP_DOWN : MTU_SNP_TAKE;
            fe_state_q <= FE_SNOOP;
          end
        end

        FE_SNOOP: begin
          if (l1_snp_ready) begin
            l1_snp_valid <= 1'b0;
            fe_state_q   <= FE_WAIT;
          end
        end

        FE_WAIT: begin
          if (l1_sna_valid) begin
            fe_state_q <= FE_ANSWER;
            if (fwd_is_inv) begin
              ans_rsp_q <= 1'b1;
              ans_op_q  <= RSP_INVACK;
            end else if (!l1_sna_had) begin
              ans_rsp_q <= 1'b1;
              ans_op_q  <= RSP_NOTOWNER;
            end else begin
              ans_rsp_q   <= (fwd_op == FWD_REQO);
              ans_op_q    <= RSP_FWDACK;
              ans_keeps_q <= (fwd_op == FWD_REQS);
            end
          end
        end

        FE_ANSWER: begin
          if (fe_dat_valid && fe_dat_ready) begin
            ans_chunks_q <= ans_chunks_q & ~dat_pick;
          end
          if (rsp_done || dat_done) begin
            fe_state_q <= FE_IDLE;
          end
        end

        default: fe_state_q <= FE_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (idle_take_hold) begin
      fe_flit_q <= hb_flit_q[hb_ready_idx];
    end else if (idle_take_fwd) begin
      fe_flit_q <= fe_fwd_flit;
    end
    if (class_wb) begin
      ans_data_q   <= hit_wb_data;
      ans_poison_q <= hit_wb_poison;
    end else if ((fe_state_q == FE_WAIT) && l1_sna_valid) begin
      ans_data_q   <= l1_sna_data;
      ans_poison_q <= l1_sna_poison;
    end
  end

  // ---------------------------------------------------------------------------
  // Side effects of a decision
  // ---------------------------------------------------------------------------

  always @(*) begin
    fe_noinst = {LINES_IN_FLIGHT{1'b0}};
    if (class_l1 && fwd_is_inv) begin
      fe_noinst = hit_slot_shared;
    end
    fe_proto = class_go && fwd_bad;
  end

  // ---------------------------------------------------------------------------
  // Answer flits
  // ---------------------------------------------------------------------------

  reg [TU_CHUNK_IDX_W-1:0] dat_chunk;
  reg [MSG_CWORDS-1:0] dat_wval;
  reg [MSG_CBYTES-1:0] dat_be;
  reg [MSG_CGRAN-1:0] dat_poison;
  integer c;
  integer b;
  integer g;

  always @(*) begin
    dat_pick  = {TU_CHUNKS{1'b0}};
    dat_chunk = {TU_CHUNK_IDX_W{1'b0}};
    for (c = TU_CHUNKS - 1; c >= 0; c = c - 1) begin
      if (ans_chunks_q[c]) begin
        dat_pick = {TU_CHUNKS{1'b0}};
        dat_pick[c] = 1'b1;
        dat_chunk = c[TU_CHUNK_IDX_W-1:0];
      end
    end
    dat_wval = ans_mask_q[dat_chunk*MSG_CWORDS+:MSG_CWORDS];
    for (b = 0; b < MSG_CBYTES; b = b + 1) begin
      dat_be[b] = dat_wval[b/4];
    end
    for (g = 0; g < MSG_CGRAN; g = g + 1) begin
      dat_poison[g] = ans_poison_q[dat_chunk*MSG_CGRAN+g] && (dat_wval[2*g] || dat_wval[2*g+1]);
    end

    fe_dat_flit = {DAT_W{1'b0}};
    fe_dat_flit[DAT_OP_LSB+:DAT_OP_W] = DAT_FWDDATA;
    fe_dat_flit[DAT_CLIENT_LSB+:MSG_CLIENT_W] = CLIENT;
    fe_dat_flit[DAT_SLICE_LSB+:MSG_SLICE_W] = fwd_slice;
    fe_dat_flit[DAT_TRK_LSB+:MSG_TRK_W] = fwd_trk;
    fe_dat_flit[DAT_CHUNK_LSB+:MSG_CHUNK_W] = tu_chunk_ext(dat_chunk);
    fe_dat_flit[DAT_WVAL_LSB+:MSG_CWORDS] = dat_wval;
    fe_dat_flit[DAT_BE_LSB+:MSG_CBYTES] = dat_be;
    fe_dat_flit[DAT_LAST_LSB] = dat_last;
    fe_dat_flit[DAT_POISON_LSB+:MSG_CGRAN] = dat_poison;
    fe_dat_flit[DAT_KEEPS_LSB] = ans_keeps_q;
    fe_dat_flit[DAT_DATA_LSB+:MSG_CDATA_W] = ans_data_q[dat_chunk*MSG_CDATA_W+:MSG_CDATA_W];

    fe_rsp_flit = {RSP_W{1'b0}};
    fe_rsp_flit[RSP_OP_LSB+:RSP_OP_W] = ans_op_q;
    fe_rsp_flit[RSP_CLIENT_LSB+:MSG_CLIENT_W] = CLIENT;
    fe_rsp_flit[RSP_SLICE_LSB+:MSG_SLICE_W] = fwd_slice;
    fe_rsp_flit[RSP_TRK_LSB+:MSG_TRK_W] = fwd_trk;
    fe_rsp_flit[RSP_WMASK_LSB+:MSG_WMASK_W] = (ans_op_q == RSP_INVACK) ? {MSG_WMASK_W{1'b0}} : fwd_wmask;
  end

endmodule
