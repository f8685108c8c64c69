// ============================================================================
// shn_llc_gls_tb.v : netlist reset and exchange through both translation units
// ============================================================================

`timescale 1ns / 10ps

module shn_llc_gls_tb;

  parameter NUM_SETS = 64;
  parameter PADDR_WIDTH = 48;
  parameter RESET_CYCLES = 16;
  parameter CHECK_CYCLES = 400;
  parameter REQUEST_CYCLES = 4000;

  localparam LINE_BYTES = 64;

  `include "shn_msg.vh"
  `include "shn_tu.vh"

  localparam HOME_CONTROL_W = 15;
  localparam UNIT_CONTROL_W = 12;
  localparam CONTROL_W = HOME_CONTROL_W + 2 * UNIT_CONTROL_W;

  localparam WORDS = 16;
  localparam CHUNKS = 2;
  localparam LINE_W = WORDS * 32;
  localparam SET_W = $clog2(NUM_SETS);
  localparam NUM_LINES = 8;
  localparam QUEUE_DEPTH = 16;
  localparam L1_ID_W = 8;

  // Client roles, matching LINE_OWNERS = 1 in the netlist build. The MESI
  // and GPU clients sit behind their translation units, and the accelerator
  // is played at the link by the testbench.
  localparam CLIENT_MESI = 0;
  localparam CLIENT_GPU = 1;
  localparam CLIENT_ACC = 2;
  localparam NUM_CLIENTS = 3;
  localparam NUM_UNITS = 2;

  // Receive buffers of the network toward the home, per unit
  localparam UNIT_GEN_CREDITS = 4;
  localparam UNIT_WB_CREDITS = 2;
  localparam UNIT_RSP_CREDITS = 4;
  localparam UNIT_DAT_CREDITS = 4;

  localparam [31:0] LINE_MASK = 32'h0000_FFFF;

  // Every line of the exchange maps to one set, so five of them overflow the
  // four ways of the reduced slice and force a victim write.
  localparam [SET_W-1:0] TEST_SET = 6'h23;
  localparam [45:0] LADDR_BASE = 46'h0000_0005_0000;

  reg                           clk;
  reg                           rst_n;

  // ---------------------------------------------------------------------------
  // Home ports
  // ---------------------------------------------------------------------------
  wire                          lnk_rdy_o;
  wire                          lnk_req_crd_gen;
  wire                          lnk_req_crd_wb;
  wire                          lnk_rspi_crd;
  wire                          lnk_dati_crd;
  wire                          lnk_fwd_valid;
  wire    [          FWD_W-1:0] lnk_fwd_flit;
  wire                          lnk_rspo_valid;
  wire    [          RSP_W-1:0] lnk_rspo_flit;
  wire                          lnk_dato_valid;
  wire    [          DAT_W-1:0] lnk_dato_flit;
  wire                          axi_awvalid;
  wire    [       AXI_ID_W-1:0] axi_awid;
  wire    [    PADDR_WIDTH-1:0] axi_awaddr;
  wire    [                7:0] axi_awlen;
  wire    [                2:0] axi_awsize;
  wire    [                1:0] axi_awburst;
  wire                          axi_wvalid;
  wire    [     AXI_DATA_W-1:0] axi_wdata;
  wire    [     AXI_STRB_W-1:0] axi_wstrb;
  wire                          axi_wlast;
  wire    [     AXI_USER_W-1:0] axi_wuser;
  wire                          axi_bready;
  wire                          axi_arvalid;
  wire    [       AXI_ID_W-1:0] axi_arid;
  wire    [    PADDR_WIDTH-1:0] axi_araddr;
  wire    [                7:0] axi_arlen;
  wire    [                2:0] axi_arsize;
  wire    [                1:0] axi_arburst;
  wire                          axi_rready;
  wire    [               31:0] apb_prdata;
  wire                          apb_pready;
  wire                          apb_pslverr;
  wire                          irq;

  wire    [      CONTROL_W-1:0] control;

  // Driven by the testbench, changed 0.25 ns after each rising edge
  reg                           link_up;
  reg                           req_valid;
  reg     [          REQ_W-1:0] req_flit;
  reg                           rspi_valid;
  reg     [          RSP_W-1:0] rspi_flit;
  reg                           dati_valid;
  reg     [          DAT_W-1:0] dati_flit;
  reg                           fwd_crd;
  reg                           rspo_crd;
  reg                           dato_crd;
  reg                           awready;
  reg                           wready;
  reg                           bvalid;
  reg     [       AXI_ID_W-1:0] bid;
  reg                           arready;
  reg                           rvalid;
  reg     [       AXI_ID_W-1:0] rid;
  reg     [     AXI_DATA_W-1:0] rdata;
  reg                           rlast;

  // ---------------------------------------------------------------------------
  // Client links of the translation units, MESI unit in the low slice
  // ---------------------------------------------------------------------------
  wire    [      NUM_UNITS-1:0] unit_rdy_o;
  wire    [      NUM_UNITS-1:0] unit_req_valid;
  wire    [NUM_UNITS*REQ_W-1:0] unit_req_flit;
  wire    [      NUM_UNITS-1:0] unit_rspo_valid;
  wire    [NUM_UNITS*RSP_W-1:0] unit_rspo_flit;
  wire    [      NUM_UNITS-1:0] unit_dato_valid;
  wire    [NUM_UNITS*DAT_W-1:0] unit_dato_flit;
  wire    [      NUM_UNITS-1:0] unit_fwd_crd;
  wire    [      NUM_UNITS-1:0] unit_rspi_crd;
  wire    [      NUM_UNITS-1:0] unit_dati_crd;
  wire    [      NUM_UNITS-1:0] unit_proto_err;
  wire    [      NUM_UNITS-1:0] unit_quiet;

  reg     [      NUM_UNITS-1:0] unit_rdy_i;
  reg     [      NUM_UNITS-1:0] unit_req_crd_gen;
  reg     [      NUM_UNITS-1:0] unit_req_crd_wb;
  reg     [      NUM_UNITS-1:0] unit_rspo_crd;
  reg     [      NUM_UNITS-1:0] unit_dato_crd;
  reg     [      NUM_UNITS-1:0] unit_fwd_valid;
  reg     [NUM_UNITS*FWD_W-1:0] unit_fwd_flit;
  reg     [      NUM_UNITS-1:0] unit_rspi_valid;
  reg     [NUM_UNITS*RSP_W-1:0] unit_rspi_flit;
  reg     [      NUM_UNITS-1:0] unit_dati_valid;
  reg     [NUM_UNITS*DAT_W-1:0] unit_dati_flit;

  // ---------------------------------------------------------------------------
  // L1 ports
  // ---------------------------------------------------------------------------
  reg                           mesi_req_valid;
  wire                          mesi_req_ready;
  reg     [       MTU_OP_W-1:0] mesi_req_op;
  reg     [     TU_LADDR_W-1:0] mesi_req_laddr;
  reg     [        L1_ID_W-1:0] mesi_req_id;
  reg     [      TU_LINE_W-1:0] mesi_req_data;
  wire                          mesi_rsp_valid;
  wire    [        L1_ID_W-1:0] mesi_rsp_id;
  wire    [                1:0] mesi_rsp_op;
  wire    [      TU_LINE_W-1:0] mesi_rsp_data;
  wire                          mesi_rsp_install;
  wire                          mesi_rsp_err;
  wire    [    TU_GRANULES-1:0] mesi_rsp_poison;
  wire                          mesi_snp_valid;
  reg                           mesi_snp_ready;
  wire    [                1:0] mesi_snp_op;
  wire    [     TU_LADDR_W-1:0] mesi_snp_laddr;
  reg                           mesi_sna_valid;
  reg                           mesi_sna_had;
  reg     [      TU_LINE_W-1:0] mesi_sna_data;

  reg                           gpu_acc_valid;
  wire                          gpu_acc_ready;
  reg     [       GTU_OP_W-1:0] gpu_acc_op;
  reg     [     TU_LADDR_W-1:0] gpu_acc_laddr;
  reg     [       TU_WORDS-1:0] gpu_acc_wmask;
  reg     [     LINE_BYTES-1:0] gpu_acc_be;
  reg     [      TU_LINE_W-1:0] gpu_acc_data;
  reg     [   MSG_AMO_OP_W-1:0] gpu_acc_amo_op;
  reg     [        L1_ID_W-1:0] gpu_acc_id;
  wire                          gpu_rsp_valid;
  wire    [        L1_ID_W-1:0] gpu_rsp_id;
  wire    [       GTU_OP_W-1:0] gpu_rsp_op;
  wire    [      TU_LINE_W-1:0] gpu_rsp_data;
  wire    [       TU_WORDS-1:0] gpu_rsp_wmask;
  wire                          gpu_rsp_install;
  wire                          gpu_rsp_err;
  wire                          gpu_rsp_poison;
  wire                          gpu_inv_valid;
  reg                           gpu_inv_ready;

  integer                       cycle;
  integer                       unknown_cycles;
  integer                       link_up_cycle;
  integer                       unit_up_cycle    [0:NUM_UNITS-1];
  integer                       errors;
  integer                       checks;
  reg                           smoke_phase;

  // ---------------------------------------------------------------------------
  // Designs under test
  // ---------------------------------------------------------------------------
  // SHN_GLS_RTL builds the same bench around the RTL, which checks the bench
  // itself in a few seconds before the netlist run. The netlists have no
  // parameters, so the RTL is set with defparam.

`ifdef SHN_GLS_RTL
  defparam u_dut.NUM_SLICES = 1;
  defparam u_dut.NUM_SETS = NUM_SETS;
  defparam u_dut.NUM_WAYS = 4;
  defparam u_dut.LINE_BYTES = LINE_BYTES;
  defparam u_dut.NUM_CLIENTS = 4;
  defparam u_dut.NUM_TRACKERS = 8;
  defparam u_dut.PADDR_WIDTH = PADDR_WIDTH;
  defparam u_dut.SHARERS_EN = 1;
  defparam u_dut.LINE_OWNERS = 32'h1;
  defparam u_mesi.CLIENT_ID = CLIENT_MESI;
  defparam u_mesi.NUM_SLICES = 1;
  defparam u_mesi.LINE_BYTES = LINE_BYTES;
  defparam u_mesi.PADDR_WIDTH = PADDR_WIDTH;
  defparam u_gpu.CLIENT_ID = CLIENT_GPU;
  defparam u_gpu.NUM_SLICES = 1;
  defparam u_gpu.LINE_BYTES = LINE_BYTES;
  defparam u_gpu.PADDR_WIDTH = PADDR_WIDTH;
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

  shn_mesi_tu u_mesi (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_req_valid   (mesi_req_valid),
      .l1_req_ready   (mesi_req_ready),
      .l1_req_op      (mesi_req_op),
      .l1_req_laddr   (mesi_req_laddr),
      .l1_req_id      (mesi_req_id),
      .l1_req_data    (mesi_req_data),
      .l1_req_poison  ({TU_GRANULES{1'b0}}),
      .l1_rsp_valid   (mesi_rsp_valid),
      .l1_rsp_id      (mesi_rsp_id),
      .l1_rsp_op      (mesi_rsp_op),
      .l1_rsp_data    (mesi_rsp_data),
      .l1_rsp_install (mesi_rsp_install),
      .l1_rsp_err     (mesi_rsp_err),
      .l1_rsp_poison  (mesi_rsp_poison),
      .l1_snp_valid   (mesi_snp_valid),
      .l1_snp_ready   (mesi_snp_ready),
      .l1_snp_op      (mesi_snp_op),
      .l1_snp_laddr   (mesi_snp_laddr),
      .l1_sna_valid   (mesi_sna_valid),
      .l1_sna_had     (mesi_sna_had),
      .l1_sna_data    (mesi_sna_data),
      .l1_sna_poison  ({TU_GRANULES{1'b0}}),
      .mtu_proto_err  (unit_proto_err[0]),
      .mtu_quiesce    (1'b0),
      .mtu_quiet      (unit_quiet[0]),
      .lnk_rdy_o      (unit_rdy_o[0]),
      .lnk_rdy_i      (unit_rdy_i[0]),
      .lnk_req_valid  (unit_req_valid[0]),
      .lnk_req_flit   (unit_req_flit[0+:REQ_W]),
      .lnk_req_crd_gen(unit_req_crd_gen[0]),
      .lnk_req_crd_wb (unit_req_crd_wb[0]),
      .lnk_rspo_valid (unit_rspo_valid[0]),
      .lnk_rspo_flit  (unit_rspo_flit[0+:RSP_W]),
      .lnk_rspo_crd   (unit_rspo_crd[0]),
      .lnk_dato_valid (unit_dato_valid[0]),
      .lnk_dato_flit  (unit_dato_flit[0+:DAT_W]),
      .lnk_dato_crd   (unit_dato_crd[0]),
      .lnk_fwd_valid  (unit_fwd_valid[0]),
      .lnk_fwd_flit   (unit_fwd_flit[0+:FWD_W]),
      .lnk_fwd_crd    (unit_fwd_crd[0]),
      .lnk_rspi_valid (unit_rspi_valid[0]),
      .lnk_rspi_flit  (unit_rspi_flit[0+:RSP_W]),
      .lnk_rspi_crd   (unit_rspi_crd[0]),
      .lnk_dati_valid (unit_dati_valid[0]),
      .lnk_dati_flit  (unit_dati_flit[0+:DAT_W]),
      .lnk_dati_crd   (unit_dati_crd[0])
  );

  shn_gpu_tu u_gpu (
      .clk            (clk),
      .rst_n          (rst_n),
      .l1_acc_valid   (gpu_acc_valid),
      .l1_acc_ready   (gpu_acc_ready),
      .l1_acc_op      (gpu_acc_op),
      .l1_acc_laddr   (gpu_acc_laddr),
      .l1_acc_wmask   (gpu_acc_wmask),
      .l1_acc_be      (gpu_acc_be),
      .l1_acc_data    (gpu_acc_data),
      .l1_acc_amo_op  (gpu_acc_amo_op),
      .l1_acc_amo_size(AMO_SIZE_32),
      .l1_acc_id      (gpu_acc_id),
      .l1_rsp_valid   (gpu_rsp_valid),
      .l1_rsp_id      (gpu_rsp_id),
      .l1_rsp_op      (gpu_rsp_op),
      .l1_rsp_data    (gpu_rsp_data),
      .l1_rsp_wmask   (gpu_rsp_wmask),
      .l1_rsp_install (gpu_rsp_install),
      .l1_rsp_err     (gpu_rsp_err),
      .l1_rsp_poison  (gpu_rsp_poison),
      .l1_inv_valid   (gpu_inv_valid),
      .l1_inv_ready   (gpu_inv_ready),
      .gtu_proto_err  (unit_proto_err[1]),
      .gtu_quiesce    (1'b0),
      .gtu_quiet      (unit_quiet[1]),
      .lnk_rdy_o      (unit_rdy_o[1]),
      .lnk_rdy_i      (unit_rdy_i[1]),
      .lnk_req_valid  (unit_req_valid[1]),
      .lnk_req_flit   (unit_req_flit[REQ_W+:REQ_W]),
      .lnk_req_crd_gen(unit_req_crd_gen[1]),
      .lnk_req_crd_wb (unit_req_crd_wb[1]),
      .lnk_rspo_valid (unit_rspo_valid[1]),
      .lnk_rspo_flit  (unit_rspo_flit[RSP_W+:RSP_W]),
      .lnk_rspo_crd   (unit_rspo_crd[1]),
      .lnk_dato_valid (unit_dato_valid[1]),
      .lnk_dato_flit  (unit_dato_flit[DAT_W+:DAT_W]),
      .lnk_dato_crd   (unit_dato_crd[1]),
      .lnk_fwd_valid  (unit_fwd_valid[1]),
      .lnk_fwd_flit   (unit_fwd_flit[FWD_W+:FWD_W]),
      .lnk_fwd_crd    (unit_fwd_crd[1]),
      .lnk_rspi_valid (unit_rspi_valid[1]),
      .lnk_rspi_flit  (unit_rspi_flit[RSP_W+:RSP_W]),
      .lnk_rspi_crd   (unit_rspi_crd[1]),
      .lnk_dati_valid (unit_dati_valid[1]),
      .lnk_dati_flit  (unit_dati_flit[DAT_W+:DAT_W]),
      .lnk_dati_crd   (unit_dati_crd[1])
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
    mesi_req_ready,
    mesi_rsp_valid,
    mesi_snp_valid,
    gpu_acc_ready,
    gpu_rsp_valid,
    gpu_inv_valid,
    unit_proto_err,
    unit_quiet,
    unit_rdy_o,
    unit_req_valid,
    unit_rspo_valid,
    unit_dato_valid,
    unit_fwd_crd,
    unit_rspi_crd,
    unit_dati_crd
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

  function [LINE_W-1:0] current_line;
    input integer line;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        current_line[w*32+:32] = current[line*WORDS+w];
      end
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
  // Network queues
  // ---------------------------------------------------------------------------
  // Toward the home, one queue per source (the two units and the
  // accelerator) and class, with ReqWB apart from the general requests.
  // Toward the units, one queue per unit and class. The accelerator's
  // request queue is filled by the test sequence and every other queue by
  // the network process, and each side moves only its own pointer.

  reg     [REQ_W-1:0] gen_queue   [0:NUM_CLIENTS*QUEUE_DEPTH-1];
  reg     [REQ_W-1:0] wb_queue    [0:NUM_CLIENTS*QUEUE_DEPTH-1];
  reg     [RSP_W-1:0] rsp_queue   [0:NUM_CLIENTS*QUEUE_DEPTH-1];
  reg     [DAT_W-1:0] dat_queue   [0:NUM_CLIENTS*QUEUE_DEPTH-1];
  integer             gen_head    [            0:NUM_CLIENTS-1];
  integer             gen_tail    [            0:NUM_CLIENTS-1];
  integer             wb_head     [            0:NUM_CLIENTS-1];
  integer             wb_tail     [            0:NUM_CLIENTS-1];
  integer             rsp_head    [            0:NUM_CLIENTS-1];
  integer             rsp_tail    [            0:NUM_CLIENTS-1];
  integer             dat_head    [            0:NUM_CLIENTS-1];
  integer             dat_tail    [            0:NUM_CLIENTS-1];

  reg     [FWD_W-1:0] fwd_out     [  0:NUM_UNITS*QUEUE_DEPTH-1];
  reg     [RSP_W-1:0] rsp_out     [  0:NUM_UNITS*QUEUE_DEPTH-1];
  reg     [DAT_W-1:0] dat_out     [  0:NUM_UNITS*QUEUE_DEPTH-1];
  integer             fwd_out_head[              0:NUM_UNITS-1];
  integer             fwd_out_tail[              0:NUM_UNITS-1];
  integer             rsp_out_head[              0:NUM_UNITS-1];
  integer             rsp_out_tail[              0:NUM_UNITS-1];
  integer             dat_out_head[              0:NUM_UNITS-1];
  integer             dat_out_tail[              0:NUM_UNITS-1];

  task rsp_push;
    input integer src;
    input [RSP_W-1:0] flit;
    begin
      if (rsp_tail[src] - rsp_head[src] >= QUEUE_DEPTH) begin
        fail("RSP toward the home sent without a credit");
      end
      rsp_queue[src*QUEUE_DEPTH+rsp_tail[src]%QUEUE_DEPTH] = flit;
      rsp_tail[src] = rsp_tail[src] + 1;
    end
  endtask

  task dat_push;
    input integer src;
    input [DAT_W-1:0] flit;
    begin
      if (dat_tail[src] - dat_head[src] >= QUEUE_DEPTH) begin
        fail("DAT toward the home sent without a credit");
      end
      dat_queue[src*QUEUE_DEPTH+dat_tail[src]%QUEUE_DEPTH] = flit;
      dat_tail[src] = dat_tail[src] + 1;
    end
  endtask

  task req_push;
    input integer src;
    input [REQ_W-1:0] flit;
    begin
      if (flit[REQ_OP_LSB+:3] == REQ_WB) begin
        if (wb_tail[src] - wb_head[src] >= QUEUE_DEPTH) begin
          fail("ReqWB sent without a credit");
        end
        wb_queue[src*QUEUE_DEPTH+wb_tail[src]%QUEUE_DEPTH] = flit;
        wb_tail[src] = wb_tail[src] + 1;
      end else begin
        if (gen_tail[src] - gen_head[src] >= QUEUE_DEPTH) begin
          fail("REQ sent without a credit");
        end
        gen_queue[src*QUEUE_DEPTH+gen_tail[src]%QUEUE_DEPTH] = flit;
        gen_tail[src] = gen_tail[src] + 1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Accelerator request state
  // ---------------------------------------------------------------------------
  reg     [            7:0] acc_txn;
  reg                       acc_busy;
  reg                       acc_done;
  reg     [            3:0] acc_rsp_op;
  reg     [            2:0] acc_dat_op;
  reg     [            3:0] acc_err;
  reg     [           31:0] acc_wval;
  reg     [     LINE_W-1:0] acc_data;
  reg     [     LINE_W-1:0] acc_payload_data;
  reg     [           63:0] acc_payload_be;
  integer                   client_pulls     [0:NUM_CLIENTS-1];

  // ---------------------------------------------------------------------------
  // Network, accelerator link and memory
  // ---------------------------------------------------------------------------
  // Every output of the netlists is sampled at the falling edge, where it is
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

  integer                   unit_link_cycles [  0:NUM_UNITS-1];
  integer                   unit_fwd_credits [  0:NUM_UNITS-1];
  integer                   unit_rspi_credits[  0:NUM_UNITS-1];
  integer                   unit_dati_credits[  0:NUM_UNITS-1];
  integer                   unit_gen_owed    [  0:NUM_UNITS-1];
  integer                   unit_wb_owed     [  0:NUM_UNITS-1];
  integer                   unit_rspo_owed   [  0:NUM_UNITS-1];
  integer                   unit_dato_owed   [  0:NUM_UNITS-1];
  integer                   req_turn;
  integer                   rsp_turn;
  integer                   dat_turn;

  reg     [PADDR_WIDTH-1:0] ar_addr          [0:QUEUE_DEPTH-1];
  reg     [   AXI_ID_W-1:0] ar_id            [0:QUEUE_DEPTH-1];
  integer                   ar_head;
  integer                   ar_tail;
  integer                   r_beat;
  reg     [PADDR_WIDTH-1:0] aw_addr          [0:QUEUE_DEPTH-1];
  reg     [   AXI_ID_W-1:0] aw_id            [0:QUEUE_DEPTH-1];
  integer                   aw_head;
  integer                   aw_tail;
  integer                   w_beat;
  reg     [   AXI_ID_W-1:0] b_pending        [0:QUEUE_DEPTH-1];
  integer                   b_head;
  integer                   b_tail;

  integer                   index;
  integer                   read_line;
  integer                   word;
  integer                   unit;
  integer                   source;
  integer                   pick;
  integer                   slot;
  reg                       sent;
  reg     [          255:0] chunk_data;

  task fail;
    input [8*96-1:0] message;
    begin
      errors = errors + 1;
      if (errors <= 20) begin
        $display("ERROR at %0t: %0s", $time, message);
      end
    end
  endtask

  // A forward that moves ownership clears the owner of its words
  task note_forward;
    input [FWD_W-1:0] flit;
    integer line;
    integer w;
    begin
      line = line_index(flit[FWD_LADDR_LSB+:46]);
      fwd_count[flit[FWD_OP_LSB+:3]] = fwd_count[flit[FWD_OP_LSB+:3]] + 1;
      if (line < 0) begin
        fail("forward to a line outside the exchange");
      end else if (flit[FWD_OP_LSB+:3] != FWD_INV) begin
        for (w = 0; w < WORDS; w = w + 1) begin
          if (flit[FWD_WMASK_LSB+w] && owner[line*WORDS+w] != flit[FWD_DST_LSB+:5]) begin
            fail("forward names a word the client does not own");
          end
          if (flit[FWD_WMASK_LSB+w] && flit[FWD_OP_LSB+:3] != FWD_REQV) begin
            owner[line*WORDS+w] = -1;
          end
        end
      end
    end
  endtask

  // Answer one accelerator forward from the reference state
  task answer_forward;
    input [FWD_W-1:0] flit;
    reg [2:0] fwd_op;
    reg [3:0] slice;
    reg [5:0] trk;
    reg [31:0] fwd_mask;
    integer line;
    integer last_chunk;
    integer c;
    integer w;
    begin
      fwd_op = flit[FWD_OP_LSB+:3];
      slice = flit[FWD_SLICE_LSB+:4];
      trk = flit[FWD_TRK_LSB+:6];
      fwd_mask = flit[FWD_WMASK_LSB+:32];
      line = line_index(flit[FWD_LADDR_LSB+:46]);
      if (fwd_op == FWD_INV) begin
        rsp_push(CLIENT_ACC, rsp_build(RSP_INVACK, CLIENT_ACC, slice, trk, 32'd0));
      end else if (line >= 0 && fwd_op == FWD_REQO) begin
        rsp_push(CLIENT_ACC, rsp_build(RSP_FWDACK, CLIENT_ACC, slice, trk, fwd_mask));
      end else if (line >= 0) begin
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
            dat_push(CLIENT_ACC, dat_build(
                     DAT_FWDDATA,
                     CLIENT_ACC,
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
    end
  endtask

  // Send the payload of the accelerator's request after a DataPull
  task answer_pull;
    input [RSP_W-1:0] flit;
    reg [31:0] pull_mask;
    integer last_chunk;
    integer c;
    begin
      pull_mask  = flit[RSP_WMASK_LSB+:32];
      last_chunk = 0;
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (pull_mask[c*8+:8] != 8'd0) begin
          last_chunk = c;
        end
      end
      for (c = 0; c < CHUNKS; c = c + 1) begin
        if (pull_mask[c*8+:8] != 8'd0) begin
          dat_push(CLIENT_ACC, dat_build(
                   DAT_PAYLOAD,
                   CLIENT_ACC,
                   flit[RSP_SLICE_LSB+:4],
                   flit[RSP_TXN_LSB+:8],
                   flit[RSP_TRK_LSB+:6],
                   c[1:0],
                   pull_mask[c*8+:8],
                   acc_payload_be[c*32+:32],
                   c == last_chunk,
                   acc_payload_data[c*256+:256]
                   ));
        end
      end
    end
  endtask

  // Store home-to-accelerator data until the last flit
  task take_data;
    input [DAT_W-1:0] flit;
    integer c;
    begin
      c = flit[DAT_CHUNK_LSB+:2];
      if (!acc_busy) begin
        fail("data response for the accelerator with no request");
      end else begin
        if (flit[DAT_TXN_LSB+:8] != acc_txn) begin
          fail("data response carries the wrong txn");
        end
        if (flit[DAT_POISON_LSB+:4] != 4'd0) begin
          fail("data response is poisoned");
        end
        acc_dat_op = flit[DAT_OP_LSB+:3];
        acc_wval[c*8+:8] = flit[DAT_WVAL_LSB+:8];
        acc_data[c*256+:256] = flit[DAT_DATA_LSB+:256];
        if (flit[DAT_LAST_LSB]) begin
          acc_done = 1'b1;
        end
      end
    end
  endtask

  task take_response;
    input [RSP_W-1:0] flit;
    begin
      if (flit[RSP_OP_LSB+:4] == RSP_PULL) begin
        answer_pull(flit);
      end else if (!acc_busy) begin
        fail("response for the accelerator with no request");
      end else begin
        if (flit[RSP_TXN_LSB+:8] != acc_txn) begin
          fail("response carries the wrong txn");
        end
        acc_rsp_op = flit[RSP_OP_LSB+:4];
        acc_err = flit[RSP_ERR_LSB+:4];
        acc_done = 1'b1;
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
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        unit_link_cycles[unit]  = 0;
        unit_fwd_credits[unit]  = 0;
        unit_rspi_credits[unit] = 0;
        unit_dati_credits[unit] = 0;
        unit_gen_owed[unit]     = 0;
        unit_wb_owed[unit]      = 0;
        unit_rspo_owed[unit]    = 0;
        unit_dato_owed[unit]    = 0;
      end
    end else begin

      // home link level and credits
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

      // unit link levels and credits, the network holding its own level high
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        if (unit_rdy_o[unit] === 1'b1) begin
          unit_link_cycles[unit] = unit_link_cycles[unit] + 1;
        end else begin
          unit_link_cycles[unit]  = 0;
          unit_fwd_credits[unit]  = 0;
          unit_rspi_credits[unit] = 0;
          unit_dati_credits[unit] = 0;
          unit_gen_owed[unit]     = 0;
          unit_wb_owed[unit]      = 0;
          unit_rspo_owed[unit]    = 0;
          unit_dato_owed[unit]    = 0;
        end
        if (unit_link_cycles[unit] == 2) begin
          unit_gen_owed[unit]  = UNIT_GEN_CREDITS - (gen_tail[unit] - gen_head[unit]);
          unit_wb_owed[unit]   = UNIT_WB_CREDITS - (wb_tail[unit] - wb_head[unit]);
          unit_rspo_owed[unit] = UNIT_RSP_CREDITS - (rsp_tail[unit] - rsp_head[unit]);
          unit_dato_owed[unit] = UNIT_DAT_CREDITS - (dat_tail[unit] - dat_head[unit]);
        end
        if (unit_link_cycles[unit] > 0) begin
          unit_fwd_credits[unit]  = unit_fwd_credits[unit] + (unit_fwd_crd[unit] === 1'b1);
          unit_rspi_credits[unit] = unit_rspi_credits[unit] + (unit_rspi_crd[unit] === 1'b1);
          unit_dati_credits[unit] = unit_dati_credits[unit] + (unit_dati_crd[unit] === 1'b1);
        end
      end

      // home-to-client flits, the accelerator's answered at once
      if (lnk_fwd_valid === 1'b1) begin
        note_forward(lnk_fwd_flit);
        unit = lnk_fwd_flit[FWD_DST_LSB+:5];
        if (unit == CLIENT_ACC) begin
          answer_forward(lnk_fwd_flit);
          fwd_owed = fwd_owed + 1;
        end else if (unit < NUM_UNITS) begin
          fwd_out[unit*QUEUE_DEPTH+fwd_out_tail[unit]%QUEUE_DEPTH] = lnk_fwd_flit;
          fwd_out_tail[unit] = fwd_out_tail[unit] + 1;
        end else begin
          fail("forward to a client outside the exchange");
        end
      end
      if (lnk_rspo_valid === 1'b1) begin
        unit = lnk_rspo_flit[RSP_CLIENT_LSB+:5];
        if (lnk_rspo_flit[RSP_OP_LSB+:4] == RSP_PULL && unit < NUM_CLIENTS) begin
          client_pulls[unit] = client_pulls[unit] + 1;
        end
        if (unit == CLIENT_ACC) begin
          take_response(lnk_rspo_flit);
          rspo_owed = rspo_owed + 1;
        end else if (unit < NUM_UNITS) begin
          rsp_out[unit*QUEUE_DEPTH+rsp_out_tail[unit]%QUEUE_DEPTH] = lnk_rspo_flit;
          rsp_out_tail[unit] = rsp_out_tail[unit] + 1;
        end else begin
          fail("response to a client outside the exchange");
        end
      end
      if (lnk_dato_valid === 1'b1) begin
        unit = lnk_dato_flit[DAT_CLIENT_LSB+:5];
        if (unit == CLIENT_ACC) begin
          take_data(lnk_dato_flit);
          dato_owed = dato_owed + 1;
        end else if (unit < NUM_UNITS) begin
          dat_out[unit*QUEUE_DEPTH+dat_out_tail[unit]%QUEUE_DEPTH] = lnk_dato_flit;
          dat_out_tail[unit] = dat_out_tail[unit] + 1;
        end else begin
          fail("data to a client outside the exchange");
        end
      end

      // home-to-unit delivery, each flit returning its home credit
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        if (fwd_out_head[unit] != fwd_out_tail[unit] && unit_fwd_credits[unit] > 0) begin
          unit_fwd_credits[unit] = unit_fwd_credits[unit] - 1;
          unit_fwd_valid[unit] <= #1.5 1'b1;
          unit_fwd_flit[unit*FWD_W+:FWD_W] <= #1.5 fwd_out[unit*QUEUE_DEPTH+fwd_out_head[unit]%QUEUE_DEPTH];
          fwd_out_head[unit] = fwd_out_head[unit] + 1;
          fwd_owed = fwd_owed + 1;
        end else begin
          unit_fwd_valid[unit] <= #1.5 1'b0;
        end
        if (rsp_out_head[unit] != rsp_out_tail[unit] && unit_rspi_credits[unit] > 0) begin
          unit_rspi_credits[unit] = unit_rspi_credits[unit] - 1;
          unit_rspi_valid[unit] <= #1.5 1'b1;
          unit_rspi_flit[unit*RSP_W+:RSP_W] <= #1.5 rsp_out[unit*QUEUE_DEPTH+rsp_out_head[unit]%QUEUE_DEPTH];
          rsp_out_head[unit] = rsp_out_head[unit] + 1;
          rspo_owed = rspo_owed + 1;
        end else begin
          unit_rspi_valid[unit] <= #1.5 1'b0;
        end
        if (dat_out_head[unit] != dat_out_tail[unit] && unit_dati_credits[unit] > 0) begin
          unit_dati_credits[unit] = unit_dati_credits[unit] - 1;
          unit_dati_valid[unit] <= #1.5 1'b1;
          unit_dati_flit[unit*DAT_W+:DAT_W] <= #1.5 dat_out[unit*QUEUE_DEPTH+dat_out_head[unit]%QUEUE_DEPTH];
          dat_out_head[unit] = dat_out_head[unit] + 1;
          dato_owed = dato_owed + 1;
        end else begin
          unit_dati_valid[unit] <= #1.5 1'b0;
        end
      end

      fwd_crd  <= #1.5 (fwd_owed > 0 && link_cycles >= 2);
      rspo_crd <= #1.5 (rspo_owed > 0 && link_cycles >= 2);
      dato_crd <= #1.5 (dato_owed > 0 && link_cycles >= 2);
      if (fwd_owed > 0 && link_cycles >= 2) fwd_owed = fwd_owed - 1;
      if (rspo_owed > 0 && link_cycles >= 2) rspo_owed = rspo_owed - 1;
      if (dato_owed > 0 && link_cycles >= 2) dato_owed = dato_owed - 1;

      // unit-to-home flits into the network
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        if (unit_req_valid[unit] === 1'b1) begin
          req_push(unit, unit_req_flit[unit*REQ_W+:REQ_W]);
        end
        if (unit_rspo_valid[unit] === 1'b1) begin
          rsp_push(unit, unit_rspo_flit[unit*RSP_W+:RSP_W]);
        end
        if (unit_dato_valid[unit] === 1'b1) begin
          dat_push(unit, unit_dato_flit[unit*DAT_W+:DAT_W]);
        end
      end

      // client-to-home flits, the sources taken in turn
      sent = 1'b0;
      for (pick = 0; pick < 2 * NUM_CLIENTS; pick = pick + 1) begin
        source = (req_turn + pick) % NUM_CLIENTS;
        slot   = source * QUEUE_DEPTH;
        if (!sent && pick < NUM_CLIENTS && wb_head[source] != wb_tail[source] && req_credits_wb > 0) begin
          req_credits_wb = req_credits_wb - 1;
          req_valid <= #1.5 1'b1;
          req_flit  <= #1.5 wb_queue[slot+wb_head[source]%QUEUE_DEPTH];
          wb_head[source] = wb_head[source] + 1;
          if (source < NUM_UNITS) unit_wb_owed[source] = unit_wb_owed[source] + 1;
          sent = 1'b1;
        end else if (!sent && pick >= NUM_CLIENTS && gen_head[source] != gen_tail[source]
                     && req_credits_gen > 0) begin
          req_credits_gen = req_credits_gen - 1;
          req_valid <= #1.5 1'b1;
          req_flit  <= #1.5 gen_queue[slot+gen_head[source]%QUEUE_DEPTH];
          gen_head[source] = gen_head[source] + 1;
          if (source < NUM_UNITS) unit_gen_owed[source] = unit_gen_owed[source] + 1;
          sent = 1'b1;
        end
      end
      if (!sent) begin
        req_valid <= #1.5 1'b0;
      end
      req_turn = (req_turn + 1) % NUM_CLIENTS;

      sent = 1'b0;
      for (pick = 0; pick < NUM_CLIENTS; pick = pick + 1) begin
        source = (rsp_turn + pick) % NUM_CLIENTS;
        if (!sent && rsp_head[source] != rsp_tail[source] && rspi_credits > 0) begin
          rspi_credits = rspi_credits - 1;
          rspi_valid <= #1.5 1'b1;
          rspi_flit  <= #1.5 rsp_queue[source*QUEUE_DEPTH+rsp_head[source]%QUEUE_DEPTH];
          rsp_head[source] = rsp_head[source] + 1;
          if (source < NUM_UNITS) unit_rspo_owed[source] = unit_rspo_owed[source] + 1;
          sent = 1'b1;
        end
      end
      if (!sent) begin
        rspi_valid <= #1.5 1'b0;
      end
      rsp_turn = (rsp_turn + 1) % NUM_CLIENTS;

      // The flits of one DAT message stay together, so the turn moves only
      // after a last flit.
      sent = 1'b0;
      for (pick = 0; pick < NUM_CLIENTS; pick = pick + 1) begin
        source = (dat_turn + pick) % NUM_CLIENTS;
        slot   = source * QUEUE_DEPTH + dat_head[source] % QUEUE_DEPTH;
        if (!sent && dat_head[source] != dat_tail[source] && dati_credits > 0) begin
          dati_credits = dati_credits - 1;
          dati_valid <= #1.5 1'b1;
          dati_flit  <= #1.5 dat_queue[slot];
          dat_head[source] = dat_head[source] + 1;
          if (source < NUM_UNITS) unit_dato_owed[source] = unit_dato_owed[source] + 1;
          dat_turn = dat_queue[slot][DAT_LAST_LSB] ? (source + 1) % NUM_CLIENTS : source;
          sent = 1'b1;
        end
      end
      if (!sent) begin
        dati_valid <= #1.5 1'b0;
      end

      // credits returned to the units
      for (unit = 0; unit < NUM_UNITS; unit = unit + 1) begin
        unit_req_crd_gen[unit] <= #1.5 (unit_gen_owed[unit] > 0 && unit_link_cycles[unit] >= 2);
        unit_req_crd_wb[unit]  <= #1.5 (unit_wb_owed[unit] > 0 && unit_link_cycles[unit] >= 2);
        unit_rspo_crd[unit]    <= #1.5 (unit_rspo_owed[unit] > 0 && unit_link_cycles[unit] >= 2);
        unit_dato_crd[unit]    <= #1.5 (unit_dato_owed[unit] > 0 && unit_link_cycles[unit] >= 2);
        if (unit_link_cycles[unit] >= 2) begin
          if (unit_gen_owed[unit] > 0) unit_gen_owed[unit] = unit_gen_owed[unit] - 1;
          if (unit_wb_owed[unit] > 0) unit_wb_owed[unit] = unit_wb_owed[unit] - 1;
          if (unit_rspo_owed[unit] > 0) unit_rspo_owed[unit] = unit_rspo_owed[unit] - 1;
          if (unit_dato_owed[unit] > 0) unit_dato_owed[unit] = unit_dato_owed[unit] - 1;
        end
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
        read_line = line_index(ar_addr[ar_head%QUEUE_DEPTH][PADDR_WIDTH-1:6]);
        for (word = 0; word < 8; word = word + 1) begin
          chunk_data[word*32+:32] = (read_line < 0) ? 32'd0 : memory[read_line*WORDS+r_beat*8+word];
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
  // MESI L1
  // ---------------------------------------------------------------------------
  // One state (0 I, 1 S, 2 M) and copy per line of the exchange. Snoops are
  // always taken and answered in the next cycle, and the data of an M line is
  // also the reference value of its words.

  localparam ST_I = 0;
  localparam ST_S = 1;
  localparam ST_M = 2;

  integer                   mesi_state       [0:NUM_LINES-1];
  reg     [     LINE_W-1:0] mesi_line        [0:NUM_LINES-1];
  reg                       mesi_done;
  reg     [    L1_ID_W-1:0] mesi_got_id;
  reg     [            1:0] mesi_got_op;
  reg     [     LINE_W-1:0] mesi_got_data;
  reg                       mesi_got_install;
  reg                       mesi_got_err;
  reg     [TU_GRANULES-1:0] mesi_got_poison;
  integer                   mesi_snoops;
  integer                   mesi_snoop_line;

  always @(negedge clk) begin
    if (rst_n) begin
      if (mesi_rsp_valid === 1'b1) begin
        mesi_got_id      = mesi_rsp_id;
        mesi_got_op      = mesi_rsp_op;
        mesi_got_data    = mesi_rsp_data;
        mesi_got_install = mesi_rsp_install;
        mesi_got_err     = mesi_rsp_err;
        mesi_got_poison  = mesi_rsp_poison;
        mesi_done        = 1'b1;
      end
      mesi_snoop_line = -1;
      if (mesi_snp_valid === 1'b1 && mesi_snp_ready) begin
        mesi_snoops = mesi_snoops + 1;
        mesi_snoop_line = line_index(tu_laddr_ext(mesi_snp_laddr));
        if (mesi_snoop_line < 0) begin
          fail("MESI snoop of a line outside the exchange");
        end
      end
      if (mesi_snoop_line < 0) begin
        mesi_sna_valid <= #1.5 1'b0;
      end else begin
        mesi_sna_valid <= #1.5 1'b1;
        mesi_sna_had   <= #1.5 (mesi_state[mesi_snoop_line] != ST_I);
        mesi_sna_data  <= #1.5 mesi_line[mesi_snoop_line];
        if (mesi_snp_op == MTU_SNP_INV || mesi_snp_op == MTU_SNP_TAKE) begin
          mesi_state[mesi_snoop_line] = ST_I;
        end else if (mesi_snp_op == MTU_SNP_DOWN && mesi_state[mesi_snoop_line] == ST_M) begin
          mesi_state[mesi_snoop_line] = ST_S;
        end
      end
    end
  end

  task mesi_request;
    input [MTU_OP_W-1:0] op;
    input integer line;
    integer waited;
    begin
      mesi_done = 1'b0;
      @(negedge clk);
      mesi_req_valid <= #1.5 1'b1;
      mesi_req_op    <= #1.5 op;
      mesi_req_laddr <= #1.5 line_addr(line);
      mesi_req_id    <= #1.5 mesi_req_id + 1;
      mesi_req_data  <= #1.5 mesi_line[line];
      waited = 0;
      @(negedge clk);
      while (mesi_req_ready !== 1'b1 && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      mesi_req_valid <= #1.5 1'b0;
      // the line leaves the L1 once the unit holds the writeback copy
      if (op == MTU_OP_PUTM) begin
        mesi_state[line] = ST_I;
      end
      while (!mesi_done && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      checks = checks + 1;
      if (!mesi_done) begin
        $display("ERROR: MESI L1 op %0d to line %0d got no response in %0d cycles", op, line,
                 REQUEST_CYCLES);
        errors = errors + 1;
      end else if (mesi_got_id !== mesi_req_id || mesi_got_err !== 1'b0) begin
        $display("ERROR: MESI L1 response id %0d err %b to request %0d", mesi_got_id, mesi_got_err,
                 mesi_req_id);
        errors = errors + 1;
      end
    end
  endtask

  task mesi_check_line;
    input [1:0] rsp_op;
    input integer line;
    integer w;
    begin
      if (mesi_got_op !== rsp_op || mesi_got_install !== 1'b1 || mesi_got_poison !== 0) begin
        $display("ERROR: MESI L1 response op %0d install %b poison %b, expected op %0d",
                 mesi_got_op, mesi_got_install, mesi_got_poison, rsp_op);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        if (mesi_got_data[w*32+:32] !== current[line*WORDS+w]) begin
          $display("ERROR: MESI L1 word %0d read %h, expected %h", w, mesi_got_data[w*32+:32],
                   current[line*WORDS+w]);
          errors = errors + 1;
        end
      end
      mesi_line[line] = mesi_got_data;
    end
  endtask

  task mesi_get_shared;
    input integer line;
    begin
      mesi_request(MTU_OP_GETS, line);
      mesi_check_line(MTU_RSP_S, line);
      mesi_state[line] = ST_S;
    end
  endtask

  task mesi_get_modified;
    input integer line;
    integer w;
    begin
      mesi_request(mesi_state[line] == ST_S ? MTU_OP_UPGRADE : MTU_OP_GETM, line);
      mesi_check_line(MTU_RSP_M, line);
      mesi_state[line] = ST_M;
      for (w = 0; w < WORDS; w = w + 1) begin
        owner[line*WORDS+w] = CLIENT_MESI;
      end
    end
  endtask

  task mesi_store;
    input integer line;
    input [31:0] seed;
    integer w;
    begin
      if (mesi_state[line] != ST_M) begin
        $display("ERROR: sequence stores to MESI line %0d not held in M", line);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        current[line*WORDS+w] = seed ^ (w * 32'h0101_0101);
      end
      mesi_line[line] = current_line(line);
    end
  endtask

  task mesi_put;
    input integer line;
    integer w;
    begin
      mesi_request(MTU_OP_PUTM, line);
      if (mesi_got_op !== MTU_RSP_PUT) begin
        $display("ERROR: MESI L1 response op %0d to PutM", mesi_got_op);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        owner[line*WORDS+w] = -1;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // GPU L1
  // ---------------------------------------------------------------------------
  // The L1 keeps no copy, so every load goes to the unit.

  reg                gpu_done;
  reg [ L1_ID_W-1:0] gpu_got_id;
  reg [GTU_OP_W-1:0] gpu_got_op;
  reg [  LINE_W-1:0] gpu_got_data;
  reg [TU_WORDS-1:0] gpu_got_wmask;
  reg                gpu_got_err;
  reg                gpu_got_poison;

  always @(negedge clk) begin
    if (rst_n && gpu_rsp_valid === 1'b1) begin
      gpu_got_id     = gpu_rsp_id;
      gpu_got_op     = gpu_rsp_op;
      gpu_got_data   = gpu_rsp_data;
      gpu_got_wmask  = gpu_rsp_wmask;
      gpu_got_err    = gpu_rsp_err;
      gpu_got_poison = gpu_rsp_poison;
      gpu_done       = 1'b1;
    end
  end

  task gpu_access;
    input [GTU_OP_W-1:0] op;
    input integer line;
    input [TU_WORDS-1:0] wmask;
    input [LINE_W-1:0] data;
    integer waited;
    integer w;
    reg [LINE_BYTES-1:0] be;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        be[w*4+:4] = {4{wmask[w]}};
      end
      gpu_done = 1'b0;
      @(negedge clk);
      gpu_acc_valid  <= #1.5 1'b1;
      gpu_acc_op     <= #1.5 op;
      gpu_acc_laddr  <= #1.5 line_addr(line);
      gpu_acc_wmask  <= #1.5 wmask;
      gpu_acc_be     <= #1.5 (op == GTU_OP_LOAD) ? {LINE_BYTES{1'b0}} : be;
      gpu_acc_data   <= #1.5 data;
      gpu_acc_amo_op <= #1.5 AMO_ADD;
      gpu_acc_id     <= #1.5 gpu_acc_id + 1;
      waited = 0;
      @(negedge clk);
      while (gpu_acc_ready !== 1'b1 && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      gpu_acc_valid <= #1.5 1'b0;
      while (!gpu_done && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      checks = checks + 1;
      if (!gpu_done) begin
        $display("ERROR: GPU L1 op %0d to line %0d got no response in %0d cycles", op, line,
                 REQUEST_CYCLES);
        errors = errors + 1;
      end else if (gpu_got_id !== gpu_acc_id || gpu_got_op !== op || gpu_got_err !== 1'b0) begin
        $display("ERROR: GPU L1 response id %0d op %0d err %b to access %0d op %0d", gpu_got_id,
                 gpu_got_op, gpu_got_err, gpu_acc_id, op);
        errors = errors + 1;
      end
    end
  endtask

  task gpu_check_words;
    input integer line;
    input [TU_WORDS-1:0] wmask;
    input [LINE_W-1:0] expect_data;
    integer w;
    begin
      if ((gpu_got_wmask & wmask) !== wmask || gpu_got_poison !== 1'b0) begin
        $display("ERROR: GPU L1 response words %h poison %b, expected %h", gpu_got_wmask,
                 gpu_got_poison, wmask);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w] && gpu_got_data[w*32+:32] !== expect_data[w*32+:32]) begin
          $display("ERROR: GPU L1 line %0d word %0d read %h, expected %h", line, w,
                   gpu_got_data[w*32+:32], expect_data[w*32+:32]);
          errors = errors + 1;
        end
      end
    end
  endtask

  task gpu_load;
    input integer line;
    input [TU_WORDS-1:0] wmask;
    reg [LINE_W-1:0] expect_data;
    begin
      expect_data = current_line(line);
      gpu_access(GTU_OP_LOAD, line, wmask, {LINE_W{1'b0}});
      gpu_check_words(line, wmask, expect_data);
    end
  endtask

  task gpu_store;
    input integer line;
    input [TU_WORDS-1:0] wmask;
    input [31:0] seed;
    reg [LINE_W-1:0] data;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        data[w*32+:32] = seed ^ (w * 32'h0101_0101);
      end
      gpu_access(GTU_OP_STORE, line, wmask, data);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          current[line*WORDS+w] = data[w*32+:32];
        end
      end
    end
  endtask

  task gpu_add;
    input integer line;
    input integer w;
    input [31:0] operand;
    reg [LINE_W-1:0] expect_data;
    reg [LINE_W-1:0] data;
    begin
      expect_data = current_line(line);
      data = {LINE_W{1'b0}};
      data[w*32+:32] = operand;
      gpu_access(GTU_OP_ATOMIC, line, 16'd1 << w, data);
      gpu_check_words(line, 16'd1 << w, expect_data);
      current[line*WORDS+w] = current[line*WORDS+w] + operand;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Accelerator requests
  // ---------------------------------------------------------------------------
  // One request at a time, from the test sequence. The expected data of a
  // read is taken from the reference state when it is issued.

  reg [LINE_W-1:0] expect_data;

  task request;
    input [2:0] req_op;
    input integer line;
    input [31:0] wmask;
    input [2:0] amo;
    integer waited;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        expect_data[w*32+:32] = current[line*WORDS+w];
      end
      acc_txn = acc_txn + 1;
      acc_busy = 1'b1;
      acc_done = 1'b0;
      acc_wval = 32'd0;
      acc_dat_op = 3'd7;
      acc_rsp_op = 4'd15;
      @(negedge clk);
      gen_queue[CLIENT_ACC*QUEUE_DEPTH+gen_tail[CLIENT_ACC]%QUEUE_DEPTH] = req_build(
          req_op, GRAN_WORD, wmask, line_addr(line), CLIENT_ACC, acc_txn, amo, AMO_SIZE_32);
      gen_tail[CLIENT_ACC] = gen_tail[CLIENT_ACC] + 1;
      waited = 0;
      while (!acc_done && waited < REQUEST_CYCLES) begin
        @(negedge clk);
        waited = waited + 1;
      end
      acc_busy = 1'b0;
      checks   = checks + 1;
      if (!acc_done) begin
        $display("ERROR: accelerator op %0d to line %0d got no response in %0d cycles", req_op,
                 line, REQUEST_CYCLES);
        errors = errors + 1;
      end
    end
  endtask

  task check_data;
    input [2:0] dat_op;
    input [31:0] wmask;
    integer w;
    begin
      if (acc_dat_op != dat_op) begin
        $display("ERROR: accelerator response %0d, expected DAT %0d", acc_dat_op, dat_op);
        errors = errors + 1;
      end
      if (acc_wval != wmask) begin
        $display("ERROR: accelerator words %h, expected %h", acc_wval, wmask);
        errors = errors + 1;
      end
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w] && acc_data[w*32+:32] !== expect_data[w*32+:32]) begin
          $display("ERROR: accelerator word %0d read %h, expected %h", w, acc_data[w*32+:32],
                   expect_data[w*32+:32]);
          errors = errors + 1;
        end
      end
    end
  endtask

  task read_words;
    input integer line;
    input [31:0] wmask;
    begin
      request(REQ_V, line, wmask, 3'd0);
      check_data(DAT_RSPV, wmask);
    end
  endtask

  task take_ownership;
    input integer line;
    input [31:0] wmask;
    integer w;
    begin
      request(REQ_ODATA, line, wmask, 3'd0);
      check_data(DAT_RSPODATA, wmask);
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          owner[line*WORDS+w] = CLIENT_ACC;
        end
      end
    end
  endtask

  // A store into words the accelerator owns stays in its own copy
  task store_owned;
    input integer line;
    input [31:0] wmask;
    input [31:0] seed;
    integer w;
    begin
      for (w = 0; w < WORDS; w = w + 1) begin
        if (wmask[w]) begin
          if (owner[line*WORDS+w] != CLIENT_ACC) begin
            $display("ERROR: sequence stores to word %0d not owned by the accelerator", w);
            errors = errors + 1;
          end
          current[line*WORDS+w] = seed ^ (w * 32'h0101_0101);
        end
      end
    end
  endtask

  task atomic_add;
    input integer line;
    input integer w;
    input [31:0] operand;
    begin
      acc_payload_be = 64'd0;
      acc_payload_be[w*4+:4] = 4'hF;
      acc_payload_data[w*32+:32] = operand;
      request(REQ_WTDATA, line, 32'd1 << w, AMO_ADD);
      check_data(DAT_RSPWTDATA, 32'd1 << w);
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
    clk              = 1'b0;
    rst_n            = 1'b0;
    unknown_cycles   = 0;
    link_up_cycle    = -1;
    errors           = 0;
    checks           = 0;
    smoke_phase      = 1'b0;
    cycle            = 0;
    link_up          = 1'b1;
    req_valid        = 1'b0;
    req_flit         = {REQ_W{1'b0}};
    rspi_valid       = 1'b0;
    rspi_flit        = {RSP_W{1'b0}};
    dati_valid       = 1'b0;
    dati_flit        = {DAT_W{1'b0}};
    fwd_crd          = 1'b0;
    rspo_crd         = 1'b0;
    dato_crd         = 1'b0;
    awready          = 1'b0;
    wready           = 1'b0;
    bvalid           = 1'b0;
    bid              = {AXI_ID_W{1'b0}};
    arready          = 1'b0;
    rvalid           = 1'b0;
    rid              = {AXI_ID_W{1'b0}};
    rdata            = {AXI_DATA_W{1'b0}};
    rlast            = 1'b0;
    ar_head          = 0;
    ar_tail          = 0;
    r_beat           = 0;
    aw_head          = 0;
    aw_tail          = 0;
    w_beat           = 0;
    b_head           = 0;
    b_tail           = 0;
    fwd_owed         = 0;
    rspo_owed        = 0;
    dato_owed        = 0;
    req_turn         = 0;
    rsp_turn         = 0;
    dat_turn         = 0;
    axi_reads        = 0;
    axi_writes       = 0;
    acc_txn          = 8'd0;
    acc_busy         = 1'b0;
    acc_done         = 1'b0;
    acc_payload_data = {LINE_W{1'b0}};
    acc_payload_be   = 64'd0;

    unit_rdy_i       = {NUM_UNITS{1'b1}};
    unit_req_crd_gen = {NUM_UNITS{1'b0}};
    unit_req_crd_wb  = {NUM_UNITS{1'b0}};
    unit_rspo_crd    = {NUM_UNITS{1'b0}};
    unit_dato_crd    = {NUM_UNITS{1'b0}};
    unit_fwd_valid   = {NUM_UNITS{1'b0}};
    unit_fwd_flit    = {NUM_UNITS * FWD_W{1'b0}};
    unit_rspi_valid  = {NUM_UNITS{1'b0}};
    unit_rspi_flit   = {NUM_UNITS * RSP_W{1'b0}};
    unit_dati_valid  = {NUM_UNITS{1'b0}};
    unit_dati_flit   = {NUM_UNITS * DAT_W{1'b0}};

    mesi_req_valid   = 1'b0;
    mesi_req_op      = MTU_OP_GETS;
    mesi_req_laddr   = {TU_LADDR_W{1'b0}};
    mesi_req_id      = {L1_ID_W{1'b0}};
    mesi_req_data    = {TU_LINE_W{1'b0}};
    mesi_snp_ready   = 1'b1;
    mesi_sna_valid   = 1'b0;
    mesi_sna_had     = 1'b0;
    mesi_sna_data    = {TU_LINE_W{1'b0}};
    mesi_done        = 1'b0;
    mesi_snoops      = 0;

    gpu_acc_valid    = 1'b0;
    gpu_acc_op       = GTU_OP_LOAD;
    gpu_acc_laddr    = {TU_LADDR_W{1'b0}};
    gpu_acc_wmask    = {TU_WORDS{1'b0}};
    gpu_acc_be       = {LINE_BYTES{1'b0}};
    gpu_acc_data     = {TU_LINE_W{1'b0}};
    gpu_acc_amo_op   = AMO_ADD;
    gpu_acc_id       = {L1_ID_W{1'b0}};
    gpu_inv_ready    = 1'b1;
    gpu_done         = 1'b0;

    for (index = 0; index < NUM_LINES * WORDS; index = index + 1) begin
      current[index] = memory_pattern(index / WORDS, index % WORDS);
      memory[index]  = current[index];
      owner[index]   = -1;
    end
    for (index = 0; index < NUM_LINES; index = index + 1) begin
      mesi_state[index] = ST_I;
      mesi_line[index]  = {LINE_W{1'b0}};
    end
    for (index = 0; index < 8; index = index + 1) begin
      fwd_count[index] = 0;
    end
    for (index = 0; index < NUM_CLIENTS; index = index + 1) begin
      client_pulls[index] = 0;
      gen_head[index] = 0;
      gen_tail[index] = 0;
      wb_head[index] = 0;
      wb_tail[index] = 0;
      rsp_head[index] = 0;
      rsp_tail[index] = 0;
      dat_head[index] = 0;
      dat_tail[index] = 0;
    end
    for (index = 0; index < NUM_UNITS; index = index + 1) begin
      unit_up_cycle[index] = -1;
      fwd_out_head[index]  = 0;
      fwd_out_tail[index]  = 0;
      rsp_out_head[index]  = 0;
      rsp_out_tail[index]  = 0;
      dat_out_head[index]  = 0;
      dat_out_tail[index]  = 0;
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
      for (index = 0; index < NUM_UNITS; index = index + 1) begin
        if (unit_up_cycle[index] < 0 && unit_rdy_o[index] === 1'b1) begin
          unit_up_cycle[index] = cycle;
        end
      end
    end
    if (unknown_cycles != 0) begin
      $display("ERROR: control outputs unknown in %0d cycles after reset", unknown_cycles);
      errors = errors + 1;
    end else if (link_up_cycle < 0 || unit_up_cycle[0] < 0 || unit_up_cycle[1] < 0) begin
      $display(
          "ERROR: a link-ready level never rose after reset (home %0d, MESI unit %0d, GPU unit %0d)",
          link_up_cycle, unit_up_cycle[0], unit_up_cycle[1]);
      errors = errors + 1;
    end else begin
      $display(
          "reset: %0d control outputs known for %0d cycles after reset, lnk_rdy_o high at %0d (home), %0d (MESI unit), %0d (GPU unit)",
          CONTROL_W, NUM_SETS + CHECK_CYCLES, link_up_cycle, unit_up_cycle[0], unit_up_cycle[1]);
    end

    // exchange through one slice
    smoke_phase = 1'b1;
    if (errors == 0) begin
      take_ownership(0, 32'h0000_000F);
      expect_forwards("accelerator ReqO+data", 0, 0, 0);
      store_owned(0, 32'h0000_000F, 32'hACC0_0001);

      gpu_load(0, 16'h00FF);
      expect_forwards("GPU load", 1, 0, 1);
      gpu_store(0, 16'h0300, 32'h6B00_0002);
      expect_forwards("GPU store", 0, 0, 0);

      mesi_get_shared(0);
      expect_forwards("MESI GetS", 0, 1, 1);
      read_words(0, LINE_MASK);
      expect_forwards("accelerator ReqV", 0, 0, 0);

      mesi_get_modified(0);
      mesi_store(0, 32'h3E51_0003);
      gpu_load(0, 16'hF000);
      expect_forwards("MESI upgrade, GPU load", 1, 0, 1);
      mesi_put(0);
      read_words(0, LINE_MASK);
      expect_forwards("MESI PutM", 0, 0, 0);

      atomic_add(0, 5, 32'h0000_0100);
      gpu_add(0, 6, 32'h0000_0200);
      gpu_load(0, 16'h0060);

      // Four more lines of the set push line 0 out through the AXI port
      for (index = 1; index <= 4; index = index + 1) begin
        read_words(index, LINE_MASK);
      end
      gpu_load(0, LINE_MASK[15:0]);
      expect_forwards("victim traffic", 0, 0, 0);

      repeat (50) @(negedge clk);
    end

    if (client_pulls[CLIENT_MESI] != 1 || client_pulls[CLIENT_GPU] != 2 || client_pulls[CLIENT_ACC] != 1) begin
      $display("ERROR: DataPull count per client %0d %0d %0d, expected 1 2 1",
               client_pulls[CLIENT_MESI], client_pulls[CLIENT_GPU], client_pulls[CLIENT_ACC]);
      errors = errors + 1;
    end
    if (mesi_snoops != 1) begin
      $display("ERROR: %0d MESI snoops, expected 1", mesi_snoops);
      errors = errors + 1;
    end
    if (unit_proto_err !== {NUM_UNITS{1'b0}} || unit_quiet !== {NUM_UNITS{1'b0}}) begin
      $display("ERROR: protocol error flags %b and quiet outputs %b of the units", unit_proto_err,
               unit_quiet);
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
