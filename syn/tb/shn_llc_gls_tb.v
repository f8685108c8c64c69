// ============================================================================
// shn_llc_gls_tb.v : netlist reset and three-client smoke exchange
// ============================================================================

`timescale 1ns / 10ps

module shn_llc_gls_tb;

  parameter NUM_SETS = 64;
  parameter PADDR_WIDTH = 48;
  parameter RESET_CYCLES = 16;
  parameter CHECK_CYCLES = 400;
  parameter REQUEST_CYCLES = 4000;

  `include "shn_msg.vh"

  localparam CONTROL_W = 16;

  localparam WORDS = 16;
  localparam CHUNKS = 2;
  localparam LINE_W = WORDS * 32;
  localparam SET_W = $clog2(NUM_SETS);
  localparam NUM_LINES = 8;
  localparam QUEUE_DEPTH = 16;

  // Client roles, matching LINE_OWNERS = 1 in the netlist build
  localparam CLIENT_MESI = 0;
  localparam CLIENT_GPU = 1;
  localparam CLIENT_ACC = 2;
  localparam NUM_CLIENTS = 3;

  localparam [31:0] LINE_MASK = 32'h0000_FFFF;

  // Every line of the exchange maps to one set, so five of them overflow the
  // four ways of the reduced slice and force a victim write.
  localparam [SET_W-1:0] TEST_SET = 6'h23;
  localparam [45:0] LADDR_BASE = 46'h0000_0005_0000;

  reg                       clk;
  reg                       rst_n;

  wire                      lnk_rdy_o;
  wire                      lnk_req_crd_gen;
  wire                      lnk_req_crd_wb;
  wire                      lnk_rspi_crd;
  wire                      lnk_dati_crd;
  wire                      lnk_fwd_valid;
  wire    [      FWD_W-1:0] lnk_fwd_flit;
  wire                      lnk_rspo_valid;
  wire    [      RSP_W-1:0] lnk_rspo_flit;
  wire                      lnk_dato_valid;
  wire    [      DAT_W-1:0] lnk_dato_flit;
  wire                      axi_awvalid;
  wire    [   AXI_ID_W-1:0] axi_awid;
  wire    [PADDR_WIDTH-1:0] axi_awaddr;
  wire    [            7:0] axi_awlen;
  wire    [            2:0] axi_awsize;
  wire    [            1:0] axi_awburst;
  wire                      axi_wvalid;
  wire    [ AXI_DATA_W-1:0] axi_wdata;
  wire    [ AXI_STRB_W-1:0] axi_wstrb;
  wire                      axi_wlast;
  wire    [ AXI_USER_W-1:0] axi_wuser;
  wire                      axi_bready;
  wire                      axi_arvalid;
  wire    [   AXI_ID_W-1:0] axi_arid;
  wire    [PADDR_WIDTH-1:0] axi_araddr;
  wire    [            7:0] axi_arlen;
  wire    [            2:0] axi_arsize;
  wire    [            1:0] axi_arburst;
  wire                      axi_rready;
  wire    [           31:0] apb_prdata;
  wire                      apb_pready;
  wire                      apb_pslverr;
  wire                      irq;

  wire    [  CONTROL_W-1:0] control;

  // Driven by the testbench, changed 0.25 ns after each rising edge
  reg                       link_up;
  reg                       req_valid;
  reg     [      REQ_W-1:0] req_flit;
  reg                       rspi_valid;
  reg     [      RSP_W-1:0] rspi_flit;
  reg                       dati_valid;
  reg     [      DAT_W-1:0] dati_flit;
  reg                       fwd_crd;
  reg                       rspo_crd;
  reg                       dato_crd;
  reg                       awready;
  reg                       wready;
  reg                       bvalid;
  reg     [   AXI_ID_W-1:0] bid;
  reg                       arready;
  reg                       rvalid;
  reg     [   AXI_ID_W-1:0] rid;
  reg     [ AXI_DATA_W-1:0] rdata;
  reg                       rlast;

  integer                   cycle;
  integer                   unknown_cycles;
  integer                   link_up_cycle;
  integer                   errors;
  integer                   checks;
  reg                       smoke_phase;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  // SHN_GLS_RTL builds the same bench around the RTL, which checks the bench
  // itself in a few seconds before the netlist run. The netlist has no
  // parameters, so the RTL is set with defparam.

`ifdef SHN_GLS_RTL
  defparam u_dut.NUM_SLICES = 1;
  defparam u_dut.NUM_SETS = NUM_SETS;
  defparam u_dut.NUM_WAYS = 4;
  defparam u_dut.LINE_BYTES = 64;
  defparam u_dut.NUM_CLIENTS = 4;
  defparam u_dut.NUM_TRACKERS = 8;
  defparam u_dut.PADDR_WIDTH = PADDR_WIDTH;
  defparam u_dut.SHARERS_EN = 1;
  defparam u_dut.LINE_OWNERS = 32'h1;
`endif

  shn_llc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (link_up),
      .lnk_req_valid  (req_valid),
      .lnk_req_flit   (req_flit),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (rspi_valid),
      .lnk_rspi_flit  (rspi_flit),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (dati_valid),
      .lnk_dati_flit  (dati_flit),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (fwd_crd),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (rspo_crd),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (dato_crd),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wuser      (axi_wuser),
      .axi_bvalid     (bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (bid),
      .axi_bresp      (AXI_RESP_OKAY),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_rvalid     (rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (rid),
      .axi_rdata      (rdata),
      .axi_rresp      (AXI_RESP_OKAY),
      .axi_rlast      (rlast),
      .axi_ruser      ({AXI_USER_W{1'b0}}),
      .apb_psel       (1'b0),
      .apb_penable    (1'b0),
      .apb_pwrite     (1'b0),
      .apb_paddr      (12'd0),
      .apb_pwdata     (32'd0),
      .apb_pstrb      (4'd0),
      .apb_pprot      (3'd0),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq)
  );

  assign control = {
    lnk_rdy_o,
    lnk_req_crd_gen,
    lnk_req_crd_wb,
    lnk_rspi_crd,
    lnk_dati_crd,
    lnk_fwd_valid,
    lnk_rspo_valid,
    lnk_dato_valid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    irq,
    1'b0
  };

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  // One value per word, the latest in the serialized order of the exchange,
  // and its owner (-1 for none). The memory holds what the AXI port wrote.

  reg     [31:0] current    [0:NUM_LINES*WORDS-1];
  integer        owner      [0:NUM_LINES*WORDS-1];
  reg     [31:0] memory     [0:NUM_LINES*WORDS-1];

  integer        fwd_count  [                0:7];
  integer        axi_reads;
  integer        axi_writes;

  function [45:0] line_addr;
    input integer index;
    begin
      line_addr = LADDR_BASE | (index << SET_W) | TEST_SET;
    end
  endfunction

  function integer line_index;
    input [45:0] laddr;
    begin
      line_index = (laddr[SET_W-1:0] == TEST_SET && (laddr & ~46'h1FF) == LADDR_BASE)
                 ? ((laddr >> SET_W) & 7) : -1;
    end
  endfunction

  function [31:0] memory_pattern;
    input integer index;
    input integer word;
    begin
      memory_pattern = 32'hA500_0000 | (index << 8) | word;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Flit builders
  // ---------------------------------------------------------------------------
  function [REQ_W-1:0] req_build;
    input [2:0] op;
    input gran;
    input [31:0] wmask;
    input [45:0] laddr;
    input [4:0] src;
    input [7:0] txn;
    input [2:0] amo;
    input amosz;
    begin
      req_build = {REQ_W{1'b0}};
      req_build[REQ_OP_LSB+:3] = op;
      req_build[REQ_GRAN_LSB] = gran;
      req_build[REQ_WMASK_LSB+:32] = wmask;
      req_build[REQ_LADDR_LSB+:46] = laddr;
      req_build[REQ_SRC_LSB+:5] = src;
      req_build[REQ_TXN_LSB+:8] = txn;
      req_build[REQ_AMO_LSB+:3] = amo;
      req_build[REQ_AMOSZ_LSB] = amosz;
    end
  endfunction

  function [RSP_W-1:0] rsp_build;
    input [3:0] op;
    input [4:0] client;
    input [3:0] slice;
    input [5:0] trk;
    input [31:0] wmask;
    begin
      rsp_build = {RSP_W{1'b0}};
      rsp_build[RSP_OP_LSB+:4] = op;
      rsp_build[RSP_CLIENT_LSB+:5] = client;
      rsp_build[RSP_SLICE_LSB+:4] = slice;
      rsp_build[RSP_TRK_LSB+:6] = trk;
      rsp_build[RSP_WMASK_LSB+:32] = wmask;
    end
  endfunction

  function [DAT_W-1:0] dat_build;
    input [2:0] op;
    input [4:0] client;
    input [3:0] slice;
    input [7:0] txn;
    input [5:0] trk;
    input [1:0] chunk;
    input [7:0] wval;
    input [31:0] be;
    input last;
    input [255:0] data;
    begin
      dat_build = {DAT_W{1'b0}};
      dat_build[DAT_OP_LSB+:3] = op;
      dat_build[DAT_CLIENT_LSB+:5] = client;
      dat_build[DAT_SLICE_LSB+:4] = slice;
      dat_build[DAT_TXN_LSB+:8] = txn;
      dat_build[DAT_TRK_LSB+:6] = trk;
      dat_build[DAT_CHUNK_LSB+:2] = chunk;
      dat_build[DAT_WVAL_LSB+:8] = wval;
      dat_build[DAT_BE_LSB+:32] = be;
      dat_build[DAT_LAST_LSB] = last;
      dat_build[DAT_DATA_LSB+:256] = data;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Outbound queues
  // ---------------------------------------------------------------------------
  // The request queue is filled by the test sequence and the RSP and DAT
  // queues by the client agent. Each side moves only its own pointer.

  reg     [REQ_W-1:0] req_queue[0:QUEUE_DEPTH-1];
  reg     [RSP_W-1:0] rsp_queue[0:QUEUE_DEPTH-1];
  reg     [DAT_W-1:0] dat_queue[0:QUEUE_DEPTH-1];
  integer             req_head;
  integer             req_tail;
  integer             rsp_head;
  integer             rsp_tail;
  integer             dat_head;
  integer             dat_tail;

  task rsp_push;
    input [RSP_W-1:0] flit;
    begin
      rsp_queue[rsp_tail%QUEUE_DEPTH] = flit;
      rsp_tail = rsp_tail + 1;
    end
  endtask

  task dat_push;
    input [DAT_W-1:0] flit;
    begin
      dat_queue[dat_tail%QUEUE_DEPTH] = flit;
      dat_tail = dat_tail + 1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Per-client request state
  // ---------------------------------------------------------------------------
  reg     [            7:0] client_txn      [0:NUM_CLIENTS-1];
  reg                       client_busy     [0:NUM_CLIENTS-1];
  reg                       client_done     [0:NUM_CLIENTS-1];
  reg     [            3:0] client_rsp_op   [0:NUM_CLIENTS-1];
  reg     [            2:0] client_dat_op   [0:NUM_CLIENTS-1];
  reg     [            3:0] client_err      [0:NUM_CLIENTS-1];
  reg     [           31:0] client_wval     [0:NUM_CLIENTS-1];
  reg     [     LINE_W-1:0] client_data     [0:NUM_CLIENTS-1];
  reg     [     LINE_W-1:0] payload_data    [0:NUM_CLIENTS-1];
  reg     [           63:0] payload_be      [0:NUM_CLIENTS-1];
  integer                   client_pulls    [0:NUM_CLIENTS-1];

  // ---------------------------------------------------------------------------
  // Link, client agent and memory
  // ---------------------------------------------------------------------------
  // Every output of the netlist is sampled at the falling edge, where it is
  // settled, and every input is changed just after the rising edge. A
  // handshake seen at a falling edge therefore completes at the next rising
  // edge.

  integer                   req_credits_gen;
  integer                   req_credits_wb;
  integer                   rspi_credits;
  integer                   dati_credits;
  integer                   fwd_owed;
  integer                   rspo_owed;
  integer                   dato_owed;
  integer                   link_cycles;

  reg     [PADDR_WIDTH-1:0] ar_addr         [0:QUEUE_DEPTH-1];
  reg     [   AXI_ID_W-1:0] ar_id           [0:QUEUE_DEPTH-1];
  integer                   ar_head;
  integer                   ar_tail;
  integer                   r_beat;
  reg     [PADDR_WIDTH-1:0] aw_addr         [0:QUEUE_DEPTH-1];
  reg     [   AXI_ID_W-1:0] aw_id           [0:QUEUE_DEPTH-1];
  integer                   aw_head;
  integer                   aw_tail;
  integer                   w_beat;
  reg     [   AXI_ID_W-1:0] b_pending       [0:QUEUE_DEPTH-1];
  integer                   b_head;
  integer                   b_tail;

  reg     [      REQ_W-1:0] next_req;
  integer                   index;
  integer                   word;
  integer                   client;
  integer                   chunk;
  reg     [            7:0] wval;
  reg     [          255:0] chunk_data;
  reg     [            2:0] op;
  reg     [           31:0] mask;

  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("ERROR at %0t: %0s", $time, message);
      end
    end
  endtask

  // Answer one forward from the reference state
  task answer_forward;
    input [FWD_W-1:0] flit;
    reg [2:0] fwd_op;
    reg [4:0] dst;
    reg [3:0] slice;
    reg [5:0] trk;
    reg [31:0] fwd_mask;
    integer line;
    integer last_chunk;
    integer c;
    integer w;
    begin
      fwd_op = flit[FWD_OP_LSB+:3];
      dst = flit[FWD_DST_LSB+:5];
      slice = flit[FWD_SLICE_LSB+:4];
      trk = flit[FWD_TRK_LSB+:6];
      fwd_mask = flit[FWD_WMASK_LSB+:32];
      line = line_index(flit[FWD_LADDR_LSB+:46]);
      fwd_count[fwd_op] = fwd_count[fwd_op] + 1;

      if (fwd_op == FWD_INV) begin
        rsp_push(rsp_build(RSP_INVACK, dst, slice, trk, 32'd0));
      end else if (line < 0) begin
        fail("forward to a line outside the exchange");
      end else begin
        for (w = 0; w < WORDS; w = w + 1) begin
          if (fwd_mask[w] && owner[line*WORDS+w] != dst) begin
            fail("forward names a word the client does not own");
          end
        end
        if (fwd_op == FWD_REQO) begin
          rsp_push(rsp_build(RSP_FWDACK, dst, slice, trk, fwd_mask));
        end else begin
          last_chunk = 0;
          for (c = 0; c < CHUNKS; c = c + 1) begin
            if (fwd_mask[c*8+:8] != 8'd0) begin
              last_chunk = c;
            end
          end
          for (c = 0; c < CHUNKS; c = c + 1) begin
            if (fwd_mask[c*8+:8] != 8'd0) begin
              for (w = 0; w < 8; w = w + 1) begin
                chunk_data[w*32+:32] = current[line*WORDS+c*8+w];
              end
              dat_push(dat_build(
                       DAT_FWDDATA,
                       dst,
                       slice,
                       8'd0,
                       trk,
                       c[1:0],
                       fwd_mask[c*8+:8],
                       32'd0,
                       c == last_chunk,
                       chunk_data
                       ));
            end
          end
        end
        if (fwd_op != FWD_REQV) begin
          for (w = 0; w < WORDS; w = w + 1) begin
            if (fwd_mask[w]) begin
              owner[line*WORDS+w] = -1;
            end
          end
        end
      end
    end
  endtask

  // Send the payload of the client's request after a DataPull
  task answer_pull;
    input [RSP_W-1:0] flit;
    reg [4:0] dst;
    reg [31:0] pull_mask;
    integer last_chunk;
    integer c;
    integer w;
    begin
      dst = flit[RSP_CLIENT_LSB+:5];
      pull_mask = flit[RSP_WMASK_LSB+:32];
      client_pulls[dst] = client_pulls[dst] + 1;
      last_chunk = 0;
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (pull_mask[c*8+:8] != 8'd0) begin
          last_chunk = c;
        end
      end
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (pull_mask[c*8+:8] != 8'd0) begin
          dat_push(dat_build(
                   DAT_PAYLOAD,
                   dst,
                   flit[RSP_SLICE_LSB+:4],
                   flit[RSP_TXN_LSB+:8],
                   flit[RSP_TRK_LSB+:6],
                   c[1:0],
                   pull_mask[c*8+:8],
                   payload_be[dst][c*32+:32],
                   c == last_chunk,
                   payload_data[dst][c*256+:256]
                   ));
        end
      end
    end
  endtask

  // Store home-to-client data until the last flit
  task take_data;
    input [DAT_W-1:0] flit;
    reg [4:0] dst;
    integer c;
    begin
      dst = flit[DAT_CLIENT_LSB+:5];
      c   = flit[DAT_CHUNK_LSB+:2];
      if (dst >= NUM_CLIENTS || !client_busy[dst]) begin
        fail("data response for a client with no request");
      end else begin
        if (flit[DAT_TXN_LSB+:8] != client_txn[dst]) begin
          fail("data response carries the wrong txn");
        end
        if (flit[DAT_POISON_LSB+:4] != 4'd0) begin
          fail("data response is poisoned");
        end
        client_dat_op[dst] = flit[DAT_OP_LSB+:3];
        client_wval[dst][c*8+:8] = flit[DAT_WVAL_LSB+:8];
        client_data[dst][c*256+:256] = flit[DAT_DATA_LSB+:256];
        if (flit[DAT_LAST_LSB]) begin
          client_done[dst] = 1'b1;
        end
      end
    end
  endtask

  task take_response;
    input [RSP_W-1:0] flit;
    reg [4:0] dst;
    begin
      dst = flit[RSP_CLIENT_LSB+:5];
      if (flit[RSP_OP_LSB+:4] == RSP_PULL) begin
        answer_pull(flit);
      end else if (dst >= NUM_CLIENTS || !client_busy[dst]) begin
        fail("response for a client with no request");
      end else begin
        if (flit[RSP_TXN_LSB+:8] != client_txn[dst]) begin
          fail("response carries the wrong txn");
        end
        client_rsp_op[dst] = flit[RSP_OP_LSB+:4];
        client_err[dst] = flit[RSP_ERR_LSB+:4];
        client_done[dst] = 1'b1;
      end
    end
  endtask

  // Check an AXI write beat against the reference state
  task take_write_beat;
    input [PADDR_WIDTH-1:0] addr;
    input integer beat;
    integer line;
    integer w;
    begin
      line = line_index(addr[PADDR_WIDTH-1:6]);
      if (line < 0) begin
        fail("AXI write outside the exchange");
      end else begin
        if (axi_wstrb !== {AXI_STRB_W{1'b1}} || axi_wuser !== {AXI_USER_W{1'b0}}) begin
          fail("AXI write beat with a partial strobe or poison");
        end
        for (w = 0; w < 8; w = w + 1) begin
          memory[line*WORDS+beat*8+w] = axi_wdata[w*32+:32];
          if (owner[line*WORDS+beat*8+w] < 0 && axi_wdata[w*32+:32] !== current[line*WORDS+beat*8+w]) begin
            fail("AXI write carries a stale word");
          end
        end
      end
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      req_credits_gen = 0;
      req_credits_wb = 0;
      rspi_credits = 0;
      dati_credits = 0;
      link_cycles = 0;
    end else begin

      // link level and credits
      if (lnk_rdy_o === 1'b1 && link_up) begin
        link_cycles = link_cycles + 1;
      end else begin
        link_cycles = 0;
        req_credits_gen = 0;
        req_credits_wb = 0;
        rspi_credits = 0;
        dati_credits = 0;
      end
      if (link_cycles == 2) begin
        fwd_owed  = fwd_owed + 8;
        rspo_owed = rspo_owed + 8;
        dato_owed = dato_owed + 8;
      end
      if (link_cycles > 0) begin
        req_credits_gen = req_credits_gen + (lnk_req_crd_gen === 1'b1);
        req_credits_wb = req_credits_wb + (lnk_req_crd_wb === 1'b1);
        rspi_credits = rspi_credits + (lnk_rspi_crd === 1'b1);
        dati_credits = dati_credits + (lnk_dati_crd === 1'b1);
      end

      // home-to-client flits
      if (lnk_fwd_valid === 1'b1) begin
        answer_forward(lnk_fwd_flit);
        fwd_owed = fwd_owed + 1;
      end
      if (lnk_rspo_valid === 1'b1) begin
        take_response(lnk_rspo_flit);
        rspo_owed = rspo_owed + 1;
      end
      if (lnk_dato_valid === 1'b1) begin
        take_data(lnk_dato_flit);
        dato_owed = dato_owed + 1;
      end
      fwd_crd  <= #1.5 (fwd_owed > 0 && link_cycles >= 2);
      rspo_crd <= #1.5 (rspo_owed > 0 && link_cycles >= 2);
      dato_crd <= #1.5 (dato_owed > 0 && link_cycles >= 2);
      if (fwd_owed > 0 && link_cycles >= 2) fwd_owed = fwd_owed - 1;
      if (rspo_owed > 0 && link_cycles >= 2) rspo_owed = rspo_owed - 1;
      if (dato_owed > 0 && link_cycles >= 2) dato_owed = dato_owed - 1;

      // client-to-home flits
      next_req = req_queue[req_head%QUEUE_DEPTH];
      if (req_head != req_tail && (next_req[REQ_OP_LSB+:3] == REQ_WB ? req_credits_wb
                                                                      : req_credits_gen) > 0) begin
        if (next_req[REQ_OP_LSB+:3] == REQ_WB) begin
          req_credits_wb = req_credits_wb - 1;
        end else begin
          req_credits_gen = req_credits_gen - 1;
        end
        req_head = req_head + 1;
        req_valid <= #1.5 1'b1;
        req_flit  <= #1.5 next_req;
      end else begin
        req_valid <= #1.5 1'b0;
      end
      if (rsp_head != rsp_tail && rspi_credits > 0) begin
        rspi_credits = rspi_credits - 1;
        rspi_valid <= #1.5 1'b1;
        rspi_flit  <= #1.5 rsp_queue[rsp_head%QUEUE_DEPTH];
        rsp_head = rsp_head + 1;
      end else begin
        rspi_valid <= #1.5 1'b0;
      end
      if (dat_head != dat_tail && dati_credits > 0) begin
        dati_credits = dati_credits - 1;
        dati_valid <= #1.5 1'b1;
        dati_flit  <= #1.5 dat_queue[dat_head%QUEUE_DEPTH];
        dat_head = dat_head + 1;
      end else begin
        dati_valid <= #1.5 1'b0;
      end

      // AXI read address and data
      if (axi_arvalid === 1'b1 && arready) begin
        ar_addr[ar_tail%QUEUE_DEPTH] = axi_araddr;
        ar_id[ar_tail%QUEUE_DEPTH] = axi_arid;
        ar_tail = ar_tail + 1;
        axi_reads = axi_reads + 1;
        if (axi_arlen !== CHUNKS - 1 || axi_arsize !== AXI_SIZE_32B || axi_arburst !== AXI_BURST_INCR) begin
          fail("AXI read burst shape");
        end
        if (line_index(axi_araddr[PADDR_WIDTH-1:6]) < 0) begin
          fail("AXI read outside the exchange");
        end
      end
      arready <= #1.5 (ar_tail - ar_head < QUEUE_DEPTH - 1);
      if (rvalid && axi_rready === 1'b1) begin
        if (rlast) begin
          ar_head = ar_head + 1;
          r_beat  = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end
      if (ar_head != ar_tail) begin
        index = line_index(ar_addr[ar_head%QUEUE_DEPTH][PADDR_WIDTH-1:6]);
        for (word = 0; word < 8; word = word + 1) begin
          chunk_data[word*32+:32] = (index < 0) ? 32'd0 : memory[index*WORDS+r_beat*8+word];
        end
        rvalid <= #1.5 1'b1;
        rid    <= #1.5 ar_id[ar_head%QUEUE_DEPTH];
        rdata  <= #1.5 chunk_data;
        rlast  <= #1.5 (r_beat == CHUNKS - 1);
      end else begin
        rvalid <= #1.5 1'b0;
      end

      // AXI write address, data and response
      if (axi_awvalid === 1'b1 && awready) begin
        aw_addr[aw_tail%QUEUE_DEPTH] = axi_awaddr;
        aw_id[aw_tail%QUEUE_DEPTH] = axi_awid;
        aw_tail = aw_tail + 1;
        axi_writes = axi_writes + 1;
        if (axi_awlen !== CHUNKS - 1 || axi_awsize !== AXI_SIZE_32B || axi_awburst !== AXI_BURST_INCR) begin
          fail("AXI write burst shape");
        end
      end
      awready <= #1.5 (aw_tail - aw_head < QUEUE_DEPTH - 1);
      if (axi_wvalid === 1'b1 && wready) begin
        take_write_beat(aw_addr[aw_head%QUEUE_DEPTH], w_beat);
        if (axi_wlast !== (w_beat == CHUNKS - 1)) begin
          fail("AXI wlast on the wrong beat");
        end
        if (w_beat == CHUNKS - 1) begin
          b_pending[b_tail%QUEUE_DEPTH] = aw_id[aw_head%QUEUE_DEPTH];
          b_tail = b_tail + 1;
          aw_head = aw_head + 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end
      wready <= #1.5 (aw_head != aw_tail);
      if (bvalid && axi_bready === 1'b1) begin
        b_head = b_head + 1;
      end
      if (b_head != b_tail) begin
        bvalid <= #1.5 1'b1;
        bid    <= #1.5 b_pending[b_head%QUEUE_DEPTH];
      end else begin
        bvalid <= #1.5 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  // One request at a time, from the test sequence. The expected data of a
  // read is taken from the reference state when it is issued.

  reg [LINE_W-1:0] expect_data;

  task request;
    input integer src;
    input [2:0] req_op;
    input integer line;
    input [31:0] wmask;
    input [2:0] amo;
    integer waited;
    integer w;
    reg gran;
    begin
      gran = (wmask == LINE_MASK) && (req_op == REQ_S || src == CLIENT_MESI);
      for (w = 0; w < WORDS; w = w + 1) begin
        expect_data[w*32+:32] = current[line*WORDS+w];
      end
      client_txn[src] = client_txn[src] + 1;
      client_busy[src] = 1'b1;
      client_done[src] = 1'b0;
      client_wval[src] = 32'd0;
      client_dat_op[src] = 3'd7;
      client_rsp_op[src] = 4'd15;
      @(negedge clk);
      req_queue[req_tail%QUEUE_DEPTH] = req_build(req_op, gran, wmask, line_addr(line), src[4:0],
                                                  client_txn[src], amo, AMO_SIZE_32);
      req_tail = req_tail + 1;
      waited = 0;
      while (!client_done[src] && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      client_busy[src] = 1'b0;
      checks = checks + 1;
      if (!client_done[src]) begin
        $display("ERROR: client %0d op %0d to line %0d got no response in %0d cycles", src, req_op,
                 line, REQUEST_CYCLES);
        errors = errors + 1;
      end
    end
  endtask

  task check_data;
    input integer src;
    input [2:0] dat_op;
    input [31:0] wmask;
    integer w;
    begin
      if (client_dat_op[src] != dat_op) begin
        $display("ERROR: client %0d response %0d, expected DAT %0d", src, client_dat_op[src],
                 dat_op);
        errors = errors + 1;
      end
      if (client_wval[src] != wmask) begin
        $display("ERROR: client %0d words %h, expected %h", src, client_wval[src], wmask);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w] && client_data[src][w*32+:32] !== expect_data[w*32+:32]) begin
          $display("ERROR: client %0d word %0d read %h, expected %h", src, w,
                   client_data[src][w*32+:32], expect_data[w*32+:32]);
          errors = errors + 1;
        end
      end
    end
  endtask

  task check_response;
    input integer src;
    input [3:0] rsp_op;
    begin
      if (client_rsp_op[src] != rsp_op || client_err[src] != ERR_NONE) begin
        $display("ERROR: client %0d response %0d error %0d, expected RSP %0d", src,
                 client_rsp_op[src], client_err[src], rsp_op);
        errors = errors + 1;
      end
    end
  endtask

  task read_words;
    input integer src;
    input integer line;
    input [31:0] wmask;
    begin
      request(src, REQ_V, line, wmask, 3'd0);
      check_data(src, DAT_RSPV, wmask);
    end
  endtask

  task take_line_shared;
    input integer src;
    input integer line;
    begin
      request(src, REQ_S, line, LINE_MASK, 3'd0);
      check_data(src, DAT_RSPS, LINE_MASK);
    end
  endtask

  task take_ownership;
    input integer src;
    input integer line;
    input [31:0] wmask;
    integer w;
    begin
      request(src, REQ_ODATA, line, wmask, 3'd0);
      check_data(src, DAT_RSPODATA, wmask);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          owner[line*WORDS+w] = src;
        end
      end
    end
  endtask

  // A store into words the client owns stays in its own copy
  task store_owned;
    input integer src;
    input integer line;
    input [31:0] wmask;
    input [31:0] seed;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          if (owner[line*WORDS+w] != src) begin
            $display("ERROR: sequence stores to word %0d not owned by client %0d", w, src);
            errors = errors + 1;
          end
          current[line*WORDS+w] = seed ^ (w * 32'h0101_0101);
        end
      end
    end
  endtask

  task write_through;
    input integer src;
    input integer line;
    input [31:0] wmask;
    input [31:0] seed;
    integer w;
    begin
      payload_be[src] = 64'd0;
      for (w = 0; w < WORDS; w = w + 1) begin
        payload_data[src][w*32+:32] = seed ^ (w * 32'h0101_0101);
        if (wmask[w]) begin
          payload_be[src][w*4+:4] = 4'hF;
        end
      end
      request(src, REQ_WT, line, wmask, 3'd0);
      check_response(src, RSP_RSPWT);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          current[line*WORDS+w] = payload_data[src][w*32+:32];
        end
      end
    end
  endtask

  task write_back;
    input integer src;
    input integer line;
    input [31:0] wmask;
    integer w;
    begin
      payload_be[src] = 64'd0;
      for (w = 0; w < WORDS; w = w + 1) begin
        payload_data[src][w*32+:32] = current[line*WORDS+w];
        if (wmask[w]) begin
          payload_be[src][w*4+:4] = 4'hF;
        end
      end
      request(src, REQ_WB, line, wmask, 3'd0);
      check_response(src, RSP_RSPWB);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          owner[line*WORDS+w] = -1;
        end
      end
    end
  endtask

  task atomic_add;
    input integer src;
    input integer line;
    input integer w;
    input [31:0] operand;
    begin
      payload_be[src] = 64'd0;
      payload_be[src][w*4+:4] = 4'hF;
      payload_data[src][w*32+:32] = operand;
      request(src, REQ_WTDATA, line, 32'd1 << w, AMO_ADD);
      check_data(src, DAT_RSPWTDATA, 32'd1 << w);
      current[line*WORDS+w] = current[line*WORDS+w] + operand;
    end
  endtask

  task expect_forwards;
    input [8*24-1:0] step;
    input integer reqv;
    input integer rvko;
    input integer total;
    integer k;
    integer sum;
    begin
      sum = 0;
      for (k = 0; k < 8; k = k + 1) begin
        sum = sum + fwd_count[k];
      end
      if (fwd_count[FWD_REQV] != reqv || fwd_count[FWD_RVKO] != rvko || sum != total) begin
        $display("ERROR: %0s: %0d forwarded ReqV, %0d RvkO, %0d forwards; expected %0d, %0d, %0d",
                 step, fwd_count[FWD_REQV], fwd_count[FWD_RVKO], sum, reqv, rvko, total);
        errors = errors + 1;
      end
      for (k = 0; k < 8; k = k + 1) begin
        fwd_count[k] = 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock, reset and sequence
  // ---------------------------------------------------------------------------
  always #1.25 clk = !clk;

  always @(negedge clk) begin
    if (rst_n && (smoke_phase || cycle < NUM_SETS + CHECK_CYCLES) && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      if (unknown_cycles <= 5) begin
        $display("cycle %0d after reset: unknown control output %b", cycle, control);
      end
    end
  end

  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    unknown_cycles = 0;
    link_up_cycle  = -1;
    errors         = 0;
    checks         = 0;
    smoke_phase    = 1'b0;
    cycle          = 0;
    link_up        = 1'b1;
    req_valid      = 1'b0;
    req_flit       = {REQ_W{1'b0}};
    rspi_valid     = 1'b0;
    rspi_flit      = {RSP_W{1'b0}};
    dati_valid     = 1'b0;
    dati_flit      = {DAT_W{1'b0}};
    fwd_crd        = 1'b0;
    rspo_crd       = 1'b0;
    dato_crd       = 1'b0;
    awready        = 1'b0;
    wready         = 1'b0;
    bvalid         = 1'b0;
    bid            = {AXI_ID_W{1'b0}};
    arready        = 1'b0;
    rvalid         = 1'b0;
    rid            = {AXI_ID_W{1'b0}};
    rdata          = {AXI_DATA_W{1'b0}};
    rlast          = 1'b0;
    req_head       = 0;
    req_tail       = 0;
    rsp_head       = 0;
    rsp_tail       = 0;
    dat_head       = 0;
    dat_tail       = 0;
    ar_head        = 0;
    ar_tail        = 0;
    r_beat         = 0;
    aw_head        = 0;
    aw_tail        = 0;
    w_beat         = 0;
    b_head         = 0;
    b_tail         = 0;
    fwd_owed       = 0;
    rspo_owed      = 0;
    dato_owed      = 0;
    axi_reads      = 0;
    axi_writes     = 0;
    for (index = 0; index < NUM_LINES * WORDS; index = index + 1) begin
      current[index] = memory_pattern(index / WORDS, index % WORDS);
      memory[index]  = current[index];
      owner[index]   = -1;
    end
    for (index = 0; index < 8; index = index + 1) begin
      fwd_count[index] = 0;
    end
    for (client = 0; client < NUM_CLIENTS; client = client + 1) begin
      client_txn[client]   = 8'd0;
      client_busy[client]  = 1'b0;
      client_done[client]  = 1'b0;
      client_pulls[client] = 0;
    end

    // reset from unknown state, inputs idle
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_SETS + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (link_up_cycle < 0 && lnk_rdy_o === 1'b1) begin
        link_up_cycle = cycle;
      end
    end
    if (unknown_cycles == 0 && link_up_cycle >= 0) begin
      $display("reset: control outputs known for %0d cycles after reset, lnk_rdy_o high at %0d",
               NUM_SETS + CHECK_CYCLES, link_up_cycle);
    end else if (unknown_cycles != 0) begin
      $display("ERROR: control outputs unknown in %0d cycles after reset", unknown_cycles);
      errors = errors + 1;
    end else begin
      $display("ERROR: lnk_rdy_o never rose after reset");
      errors = errors + 1;
    end

    // smoke exchange through one slice
    smoke_phase = 1'b1;
    if (errors == 0) begin
      take_ownership(CLIENT_ACC, 0, 32'h0000_000F);
      expect_forwards("accelerator ReqO+data", 0, 0, 0);
      store_owned(CLIENT_ACC, 0, 32'h0000_000F, 32'hACC0_0001);

      read_words(CLIENT_GPU, 0, 32'h0000_00FF);
      expect_forwards("GPU ReqV", 1, 0, 1);
      write_through(CLIENT_GPU, 0, 32'h0000_0300, 32'h6B00_0002);
      expect_forwards("GPU ReqWT", 0, 0, 0);

      take_line_shared(CLIENT_MESI, 0);
      expect_forwards("MESI ReqS", 0, 1, 1);
      read_words(CLIENT_ACC, 0, LINE_MASK);
      expect_forwards("accelerator ReqV", 0, 0, 0);

      take_ownership(CLIENT_MESI, 0, LINE_MASK);
      store_owned(CLIENT_MESI, 0, LINE_MASK, 32'h3E51_0003);
      read_words(CLIENT_GPU, 0, 32'h0000_F000);
      expect_forwards("MESI upgrade, GPU ReqV", 1, 0, 1);
      write_back(CLIENT_MESI, 0, LINE_MASK);
      read_words(CLIENT_ACC, 0, LINE_MASK);
      expect_forwards("MESI ReqWB", 0, 0, 0);

      atomic_add(CLIENT_ACC, 0, 5, 32'h0000_0100);
      read_words(CLIENT_GPU, 0, 32'h0000_0020);

      // Four more lines of the set push line 0 out through the AXI port
      for (index = 1; index <= 4; index = index + 1) begin
        read_words(CLIENT_ACC, index, LINE_MASK);
      end
      read_words(CLIENT_GPU, 0, LINE_MASK);
      expect_forwards("victim traffic", 0, 0, 0);

      repeat (50) @(negedge clk);
    end

    if (client_pulls[CLIENT_GPU] != 1 || client_pulls[CLIENT_MESI] != 1 || client_pulls[CLIENT_ACC] != 1) begin
      $display("ERROR: DataPull count per client %0d %0d %0d, expected one each",
               client_pulls[CLIENT_MESI], client_pulls[CLIENT_GPU], client_pulls[CLIENT_ACC]);
      errors = errors + 1;
    end
    if (unknown_cycles != 0) begin
      $display("ERROR: control outputs unknown in %0d cycles", unknown_cycles);
      errors = errors + 1;
    end

    if (errors == 0) begin
      $display("PASS: %0d requests checked, %0d AXI reads, %0d AXI writes, control outputs known",
               checks, axi_reads, axi_writes);
    end else begin
      $display("FAIL: %0d errors in %0d requests", errors, checks);
    end
    $finish;
  end

endmodule
