// ============================================================================
// shn_llc_gls_tb.v : netlist leaves reset with known control outputs
// ============================================================================

`timescale 1ns / 10ps

module shn_llc_gls_tb;

  parameter NUM_SETS = 64;
  parameter PADDR_WIDTH = 48;
  parameter RESET_CYCLES = 16;
  parameter CHECK_CYCLES = 400;

  `include "shn_msg.vh"

  localparam CONTROL_W = 16;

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

  integer                   cycle;
  integer                   unknown_cycles;
  integer                   link_up_cycle;

  // ---------------------------------------------------------------------------
  // Netlist
  // ---------------------------------------------------------------------------
  // Every input is held at a known idle value, and the peer link-ready level
  // is high, so the slice raises its own level once its tag walk is done.

  shn_llc u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lnk_rdy_o      (lnk_rdy_o),
      .lnk_rdy_i      (1'b1),
      .lnk_req_valid  (1'b0),
      .lnk_req_flit   ({REQ_W{1'b0}}),
      .lnk_req_crd_gen(lnk_req_crd_gen),
      .lnk_req_crd_wb (lnk_req_crd_wb),
      .lnk_rspi_valid (1'b0),
      .lnk_rspi_flit  ({RSP_W{1'b0}}),
      .lnk_rspi_crd   (lnk_rspi_crd),
      .lnk_dati_valid (1'b0),
      .lnk_dati_flit  ({DAT_W{1'b0}}),
      .lnk_dati_crd   (lnk_dati_crd),
      .lnk_fwd_valid  (lnk_fwd_valid),
      .lnk_fwd_flit   (lnk_fwd_flit),
      .lnk_fwd_crd    (1'b0),
      .lnk_rspo_valid (lnk_rspo_valid),
      .lnk_rspo_flit  (lnk_rspo_flit),
      .lnk_rspo_crd   (1'b0),
      .lnk_dato_valid (lnk_dato_valid),
      .lnk_dato_flit  (lnk_dato_flit),
      .lnk_dato_crd   (1'b0),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (1'b0),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (1'b0),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wuser      (axi_wuser),
      .axi_bvalid     (1'b0),
      .axi_bready     (axi_bready),
      .axi_bid        ({AXI_ID_W{1'b0}}),
      .axi_bresp      (2'b00),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (1'b0),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_rvalid     (1'b0),
      .axi_rready     (axi_rready),
      .axi_rid        ({AXI_ID_W{1'b0}}),
      .axi_rdata      ({AXI_DATA_W{1'b0}}),
      .axi_rresp      (2'b00),
      .axi_rlast      (1'b0),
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
  // Clock, reset and checks
  // ---------------------------------------------------------------------------
  always #1.25 clk = !clk;

  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    unknown_cycles = 0;
    link_up_cycle  = -1;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < NUM_SETS + CHECK_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        unknown_cycles = unknown_cycles + 1;
        if (unknown_cycles <= 5) begin
          $display("cycle %0d after reset: unknown control output %b", cycle, control);
        end
      end
      if (link_up_cycle < 0 && lnk_rdy_o === 1'b1) begin
        link_up_cycle = cycle;
      end
    end

    if (unknown_cycles == 0 && link_up_cycle >= 0) begin
      $display("PASS: control outputs known for %0d cycles after reset, lnk_rdy_o high at %0d",
               NUM_SETS + CHECK_CYCLES, link_up_cycle);
    end else if (unknown_cycles != 0) begin
      $display("FAIL: control outputs unknown in %0d cycles after reset", unknown_cycles);
    end else begin
      $display("FAIL: lnk_rdy_o never rose after reset");
    end
    $finish;
  end

endmodule
