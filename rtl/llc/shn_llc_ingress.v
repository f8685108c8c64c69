// ============================================================================
// shn_llc_ingress.v : slice request decode and check
// ============================================================================

module shn_llc_ingress #(
    parameter NUM_SLICES   = 8,
    parameter NUM_SETS     = 512,
    parameter NUM_WAYS     = 16,
    parameter LINE_BYTES   = 64,
    parameter NUM_CLIENTS  = 32,
    parameter NUM_TRACKERS = 48,
    parameter PADDR_WIDTH  = 48,
    parameter SHARERS_EN   = 1
) (
    clk,
    rst_n,
    slice_id,
    np_reqg_valid,
    np_reqg_flit,
    np_reqg_pop,
    np_reqw_valid,
    np_reqw_flit,
    np_reqw_pop,
    ig_gen_valid,
    ig_gen_ready,
    ig_gen_op,
    ig_gen_gran,
    ig_gen_wmask,
    ig_gen_laddr,
    ig_gen_src,
    ig_gen_txn,
    ig_gen_amo_op,
    ig_gen_amo_size,
    ig_wb_valid,
    ig_wb_ready,
    ig_wb_wmask,
    ig_wb_laddr,
    ig_wb_src,
    ig_wb_txn,
    np_erro_valid,
    np_erro_ready,
    np_erro_flit,
    ig_rej_pulse
);

  `include "shn_msg.vh"
  `include "shn_cfg.vh"
  `include "shn_home.vh"

  // ---------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------

  input wire clk;
  input wire rst_n;
  input wire [MSG_SLICE_W-1:0] slice_id;

  input wire np_reqg_valid;
  input wire [REQ_W-1:0] np_reqg_flit;
  output wire np_reqg_pop;
  input wire np_reqw_valid;
  input wire [REQ_W-1:0] np_reqw_flit;
  output wire np_reqw_pop;

  output wire ig_gen_valid;
  input wire ig_gen_ready;
  output reg [REQ_OP_W-1:0] ig_gen_op;
  output reg ig_gen_gran;
  output wire [WORDS-1:0] ig_gen_wmask;
  output reg [LADDR_W-1:0] ig_gen_laddr;
  output wire [CLIENT_W-1:0] ig_gen_src;
  output reg [MSG_TXN_W-1:0] ig_gen_txn;
  output reg [MSG_AMO_OP_W-1:0] ig_gen_amo_op;
  output reg ig_gen_amo_size;

  output wire ig_wb_valid;
  input wire ig_wb_ready;
  output wire [WORDS-1:0] ig_wb_wmask;
  output reg [LADDR_W-1:0] ig_wb_laddr;
  output wire [CLIENT_W-1:0] ig_wb_src;
  output reg [MSG_TXN_W-1:0] ig_wb_txn;

  output wire np_erro_valid;
  input wire np_erro_ready;
  output wire [RSP_W-1:0] np_erro_flit;
  output reg ig_rej_pulse;

  // ---------------------------------------------------------------------------
  // Check constants
  // ---------------------------------------------------------------------------

  localparam integer NUM_CLIENTS_I = NUM_CLIENTS;
  localparam [MSG_CLIENT_W:0] CLIENT_LIMIT = NUM_CLIENTS_I[MSG_CLIENT_W:0];
  localparam [REQ_OP_W-1:0] OP_RESERVED = 3'd7;
  localparam [MSG_AMO_OP_W-1:0] AMO_RESERVED = 3'd7;

  function automatic [MSG_LADDR_W-1:0] high_bits_mask;
    input integer low_bits;
    integer i;
    begin
      for (i = 0; i < MSG_LADDR_W; i = i + 1) begin
        high_bits_mask[i] = (i >= low_bits);
      end
    end
  endfunction

  localparam [MSG_LADDR_W-1:0] LADDR_HIGH = high_bits_mask(LADDR_W);
  localparam [MSG_LADDR_W-1:0] WORD_HIGH = high_bits_mask(WORDS);
  localparam [MSG_WMASK_W-1:0] WMASK_HIGH = WORD_HIGH[MSG_WMASK_W-1:0];

  // ---------------------------------------------------------------------------
  // Request check
  // ---------------------------------------------------------------------------
  // The first failing check in this order gives the error code.

  function automatic [MSG_ERR_W-1:0] check_code;
    input [REQ_W-1:0] flit;
    input [MSG_SLICE_W-1:0] slice;
    reg [REQ_OP_W-1:0] op;
    reg gran;
    reg [MSG_WMASK_W-1:0] wmask;
    reg [WORDS-1:0] line_mask;
    reg [MSG_LADDR_W-1:0] laddr;
    reg [MSG_CLIENT_W-1:0] src;
    reg [MSG_AMO_OP_W-1:0] amo_op;
    reg amo_size;
    reg [GRANULES-1:0] pair_any;
    reg [GRANULES-1:0] pair_all;
    reg amo_mask_ok;
    integer g;
    begin
      op        = flit[REQ_OP_LSB+:REQ_OP_W];
      gran      = flit[REQ_GRAN_LSB];
      wmask     = flit[REQ_WMASK_LSB+:MSG_WMASK_W];
      line_mask = wmask[WORDS-1:0];
      laddr     = flit[REQ_LADDR_LSB+:MSG_LADDR_W];
      src       = flit[REQ_SRC_LSB+:MSG_CLIENT_W];
      amo_op    = flit[REQ_AMO_LSB+:MSG_AMO_OP_W];
      amo_size  = flit[REQ_AMOSZ_LSB];

      for (g = 0; g < GRANULES; g = g + 1) begin
        pair_any[g] = line_mask[2*g] | line_mask[2*g+1];
        pair_all[g] = line_mask[2*g] & line_mask[2*g+1];
      end
      if (amo_size == AMO_SIZE_64) begin
        amo_mask_ok = (pair_any == pair_all) && ((pair_all & (pair_all - 1'b1)) == {GRANULES{1'b0}});
      end else begin
        amo_mask_ok = ((line_mask & (line_mask - 1'b1)) == {WORDS{1'b0}});
      end

      if (op == OP_RESERVED) begin
        check_code = ERR_OPCODE;
      end else if ({1'b0, src} >= CLIENT_LIMIT) begin
        check_code = ERR_SRC;
      end else if ((laddr & LADDR_HIGH) != {MSG_LADDR_W{1'b0}}) begin
        check_code = ERR_ADDR;
      end else if (shn_home_slice(laddr) != slice) begin
        check_code = ERR_SLICE;
      end else if (wmask == {MSG_WMASK_W{1'b0}}) begin
        check_code = ERR_ZERO_MASK;
      end else if ((wmask & WMASK_HIGH) != {MSG_WMASK_W{1'b0}}) begin
        check_code = ERR_MASK_RANGE;
      end else if ((gran == GRAN_LINE) && (line_mask != {WORDS{1'b1}})) begin
        check_code = ERR_GRAN_MASK;
      end else if ((op == REQ_S) && (SHARERS_EN == 0)) begin
        check_code = ERR_REQS_OFF;
      end else if ((op == REQ_S) && (gran == GRAN_WORD)) begin
        check_code = ERR_REQS_WORD;
      end else if ((op == REQ_WTDATA) && (amo_op == AMO_RESERVED)) begin
        check_code = ERR_AMO_OP;
      end else if ((op == REQ_WTDATA) && !amo_mask_ok) begin
        check_code = ERR_AMO_MASK;
      end else begin
        check_code = ERR_NONE;
      end
    end
  endfunction

  wire [   MSG_ERR_W-1:0] gen_code_s0 = check_code(np_reqg_flit, slice_id);
  wire [   MSG_ERR_W-1:0] wb_code_s0 = check_code(np_reqw_flit, slice_id);

  // ---------------------------------------------------------------------------
  // Decode stage, general queue
  // ---------------------------------------------------------------------------

  reg                     gen_valid_s1;
  reg                     gen_err_s1;
  reg  [   MSG_ERR_W-1:0] gen_code_s1;
  reg  [MSG_CLIENT_W-1:0] gen_src_s1;
  reg  [ MSG_WMASK_W-1:0] gen_wmask_s1;

  wire                    gen_err_take;
  wire                    gen_leave = gen_valid_s1 && (gen_err_s1 ? gen_err_take : ig_gen_ready);
  wire                    gen_load = np_reqg_valid && (!gen_valid_s1 || gen_leave);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_valid_s1 <= 1'b0;
    end else if (gen_load) begin
      gen_valid_s1 <= 1'b1;
    end else if (gen_leave) begin
      gen_valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gen_load) begin
      gen_err_s1      <= (gen_code_s0 != ERR_NONE);
      gen_code_s1     <= gen_code_s0;
      gen_src_s1      <= np_reqg_flit[REQ_SRC_LSB+:MSG_CLIENT_W];
      gen_wmask_s1    <= np_reqg_flit[REQ_WMASK_LSB+:MSG_WMASK_W];
      ig_gen_op       <= np_reqg_flit[REQ_OP_LSB+:REQ_OP_W];
      ig_gen_gran     <= np_reqg_flit[REQ_GRAN_LSB];
      ig_gen_laddr    <= np_reqg_flit[REQ_LADDR_LSB+:LADDR_W];
      ig_gen_txn      <= np_reqg_flit[REQ_TXN_LSB+:MSG_TXN_W];
      ig_gen_amo_op   <= np_reqg_flit[REQ_AMO_LSB+:MSG_AMO_OP_W];
      ig_gen_amo_size <= np_reqg_flit[REQ_AMOSZ_LSB];
    end
  end

  assign np_reqg_pop  = gen_load;
  assign ig_gen_valid = gen_valid_s1 && !gen_err_s1;
  assign ig_gen_src   = gen_src_s1[CLIENT_W-1:0];
  assign ig_gen_wmask = gen_wmask_s1[WORDS-1:0];

  // ---------------------------------------------------------------------------
  // Decode stage, writeback queue
  // ---------------------------------------------------------------------------

  reg                     wb_valid_s1;
  reg                     wb_err_s1;
  reg  [   MSG_ERR_W-1:0] wb_code_s1;
  reg  [MSG_CLIENT_W-1:0] wb_src_s1;
  reg  [ MSG_WMASK_W-1:0] wb_wmask_s1;

  wire                    wb_err_take;
  wire                    wb_leave = wb_valid_s1 && (wb_err_s1 ? wb_err_take : ig_wb_ready);
  wire                    wb_load = np_reqw_valid && (!wb_valid_s1 || wb_leave);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_valid_s1 <= 1'b0;
    end else if (wb_load) begin
      wb_valid_s1 <= 1'b1;
    end else if (wb_leave) begin
      wb_valid_s1 <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (wb_load) begin
      wb_err_s1   <= (wb_code_s0 != ERR_NONE);
      wb_code_s1  <= wb_code_s0;
      wb_src_s1   <= np_reqw_flit[REQ_SRC_LSB+:MSG_CLIENT_W];
      wb_wmask_s1 <= np_reqw_flit[REQ_WMASK_LSB+:MSG_WMASK_W];
      ig_wb_laddr <= np_reqw_flit[REQ_LADDR_LSB+:LADDR_W];
      ig_wb_txn   <= np_reqw_flit[REQ_TXN_LSB+:MSG_TXN_W];
    end
  end

  assign np_reqw_pop = wb_load;
  assign ig_wb_valid = wb_valid_s1 && !wb_err_s1;
  assign ig_wb_src   = wb_src_s1[CLIENT_W-1:0];
  assign ig_wb_wmask = wb_wmask_s1[WORDS-1:0];

  // ---------------------------------------------------------------------------
  // Error responses
  // ---------------------------------------------------------------------------

  // Both queues share the error port in turn. An error that was offered
  // and not taken keeps the port, so the flit stays stable until the
  // netport accepts it.
  wire [1:0] err_req = {wb_valid_s1 && wb_err_s1, gen_valid_s1 && gen_err_s1};
  wire       err_take = np_erro_valid && np_erro_ready;
  reg        err_hold_q;
  reg        err_sel_q;
  reg        wb_first_q;

  wire       err_sel = err_hold_q ? err_sel_q : (err_req[1] && (wb_first_q || !err_req[0]));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_hold_q <= 1'b0;
      err_sel_q  <= 1'b0;
      wb_first_q <= 1'b0;
    end else begin
      err_hold_q <= np_erro_valid && !np_erro_ready;
      err_sel_q  <= err_sel;
      if (err_take) begin
        wb_first_q <= !err_sel;
      end
    end
  end

  assign gen_err_take = err_take && !err_sel;
  assign wb_err_take  = err_take && err_sel;

  wire [MSG_CLIENT_W-1:0] err_src = err_sel ? wb_src_s1 : gen_src_s1;
  wire [   MSG_TXN_W-1:0] err_txn = err_sel ? ig_wb_txn : ig_gen_txn;
  wire [   MSG_ERR_W-1:0] err_code = err_sel ? wb_code_s1 : gen_code_s1;
  wire [ MSG_WMASK_W-1:0] err_wmask = err_sel ? wb_wmask_s1 : gen_wmask_s1;

  assign np_erro_valid                              = (err_req != 2'b00);

  assign np_erro_flit[RSP_OP_LSB+:RSP_OP_W]         = RSP_ERR;
  assign np_erro_flit[RSP_CLIENT_LSB+:MSG_CLIENT_W] = err_src;
  assign np_erro_flit[RSP_SLICE_LSB+:MSG_SLICE_W]   = slice_id;
  assign np_erro_flit[RSP_TXN_LSB+:MSG_TXN_W]       = err_txn;
  assign np_erro_flit[RSP_TRK_LSB+:MSG_TRK_W]       = {MSG_TRK_W{1'b0}};
  assign np_erro_flit[RSP_WMASK_LSB+:MSG_WMASK_W]   = err_wmask;
  assign np_erro_flit[RSP_ERR_LSB+:MSG_ERR_W]       = err_code;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ig_rej_pulse <= 1'b0;
    end else begin
      ig_rej_pulse <= err_take;
    end
  end

endmodule
