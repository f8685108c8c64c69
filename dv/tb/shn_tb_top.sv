// ============================================================================
// shn_tb_top.sv : top-level testbench of shn_llc
// ============================================================================

module shn_tb_top #(
    parameter int NUM_SLICES   = 2,
    parameter int NUM_SETS     = 64,
    parameter int NUM_WAYS     = 16,
    parameter int LINE_BYTES   = 64,
    parameter int NUM_CLIENTS  = 8,
    parameter int NUM_TRACKERS = 48,
    parameter int SHARERS_EN   = 1,
    parameter int NUM_MESI     = 2,
    parameter int NUM_GPU      = 2,
    parameter int LINE_ACCS    = 0,
    parameter int PADDR_WIDTH  = 48
);

  import shn_tb_pkg::*;

  localparam int NS = NUM_SLICES;
  localparam int NC = NUM_CLIENTS;
  localparam int WORDS = LINE_BYTES / 4;
  localparam int LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam int SET_W = $clog2(NUM_SETS);
  // The MESI translation units are the line-granular owners, with the last
  // LINE_ACCS accelerator IDs beside them. SHN_TB_SHIPPED_LINE_OWNERS leaves
  // LINE_OWNERS at the default of shn_llc, as an integrator without MESI
  // clients would, and the reference model reads it from the instance.
  localparam bit [31:0] LINE_OWNERS =
      ((32'd1 << NUM_MESI) - 32'd1) | (((32'd1 << LINE_ACCS) - 32'd1) << (NC - LINE_ACCS));

  // slice input buffers, the credits of each link class after link-up
  localparam int REQ_GEN_DEPTH = 8;
  localparam int REQ_WB_DEPTH = 4;
  localparam int RSP_IN_DEPTH = 8;
  localparam int DAT_IN_DEPTH = 8;

  // ---------------------------------------------------------------------------
  // Clock and reset
  // ---------------------------------------------------------------------------
  // rst_n starts high and falls at time 1, so every flop with an
  // asynchronous reset sees the edge, whatever its random start value.
  logic clk = 0;
  logic rst_n = 1;
  logic [NC-1:0] cli_rst_n;
  bit cli_reset[NC];

  // quiesce request and quiet report of each client before a reset alone,
  // and the L1 requests its translation unit or link end has taken
  bit cli_quiesce[NC];
  logic [NC-1:0] cli_quiet;
  int cli_taken[NC];

  always #5 clk = ~clk;
  always @(negedge clk) shn_tb_pkg::cycle++;

  always_comb for (int c = 0; c < NC; c++) cli_rst_n[c] = rst_n && !cli_reset[c];

  // Assertions start after the first clock edge. The slice reset comes
  // through a synchronizer, and when its random start value is already low
  // no edge reaches the flops behind it until that clock edge.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // ---------------------------------------------------------------------------
  // Slice links
  // ---------------------------------------------------------------------------
  logic [NS-1:0] s_rdy_o, s_rdy_i;
  logic [NS-1:0] s_req_valid, s_req_crd_gen, s_req_crd_wb;
  logic [NS*99-1:0] s_req_flit;
  logic [NS-1:0] s_rspi_valid, s_rspi_crd;
  logic [NS*63-1:0] s_rspi_flit;
  logic [NS-1:0] s_dati_valid, s_dati_crd;
  logic [NS*330-1:0] s_dati_flit;
  logic [NS-1:0] s_fwd_valid, s_fwd_crd;
  logic [NS*96-1:0] s_fwd_flit;
  logic [NS-1:0] s_rspo_valid, s_rspo_crd;
  logic [NS*63-1:0] s_rspo_flit;
  logic [NS-1:0] s_dato_valid, s_dato_crd;
  logic [NS*330-1:0] s_dato_flit;

  // ---------------------------------------------------------------------------
  // Client links
  // ---------------------------------------------------------------------------
  logic [NC-1:0] c_rdy_o, c_rdy_i;
  logic [NC-1:0] c_req_valid, c_req_crd_gen, c_req_crd_wb;
  logic [NC*99-1:0] c_req_flit;
  logic [NC-1:0] c_rspo_valid, c_rspo_crd;
  logic [NC*63-1:0] c_rspo_flit;
  logic [NC-1:0] c_dato_valid, c_dato_crd;
  logic [NC*330-1:0] c_dato_flit;
  logic [NC-1:0] c_fwd_valid, c_fwd_crd;
  logic [NC*96-1:0] c_fwd_flit;
  logic [NC-1:0] c_rspi_valid, c_rspi_crd;
  logic [NC*63-1:0] c_rspi_flit;
  logic [NC-1:0] c_dati_valid, c_dati_crd;
  logic [NC*330-1:0] c_dati_flit;
  logic [    NC-1:0] c_proto_err;

  // ---------------------------------------------------------------------------
  // AXI4 and APB
  // ---------------------------------------------------------------------------
  logic [NS-1:0]
      axi_awvalid, axi_awready, axi_wvalid, axi_wready, axi_wlast, axi_bvalid, axi_bready;
  logic [NS*6-1:0] axi_awid, axi_bid, axi_arid, axi_rid;
  logic [NS*PADDR_WIDTH-1:0] axi_awaddr, axi_araddr;
  logic [NS*8-1:0] axi_awlen, axi_arlen;
  logic [NS*3-1:0] axi_awsize, axi_arsize;
  logic [NS*2-1:0] axi_awburst, axi_arburst, axi_bresp, axi_rresp;
  logic [NS*256-1:0] axi_wdata, axi_rdata;
  logic [NS*32-1:0] axi_wstrb;
  logic [NS*4-1:0] axi_wuser, axi_ruser;
  logic [NS-1:0] axi_arvalid, axi_arready, axi_rvalid, axi_rready, axi_rlast;

  logic apb_psel, apb_penable, apb_pwrite, apb_pready, apb_pslverr, irq;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata, apb_prdata;
  logic [3:0] apb_pstrb;
  logic [2:0] apb_pprot;

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  shn_llc #(
      .NUM_SLICES   (NUM_SLICES),
      .NUM_SETS     (NUM_SETS),
      .NUM_WAYS     (NUM_WAYS),
      .LINE_BYTES   (LINE_BYTES),
      .NUM_CLIENTS  (NUM_CLIENTS),
      .NUM_TRACKERS (NUM_TRACKERS),
      .PADDR_WIDTH  (PADDR_WIDTH),
      .SHARERS_EN   (SHARERS_EN),
`ifndef SHN_TB_SHIPPED_LINE_OWNERS
      .LINE_OWNERS  (LINE_OWNERS),
`endif
      .REQ_GEN_DEPTH(REQ_GEN_DEPTH),
      .REQ_WB_DEPTH (REQ_WB_DEPTH),
      .RSP_IN_DEPTH (RSP_IN_DEPTH),
      .DAT_IN_DEPTH (DAT_IN_DEPTH)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .lnk_rdy_o      (s_rdy_o),
      .lnk_rdy_i      (s_rdy_i),
      .lnk_req_valid  (s_req_valid),
      .lnk_req_flit   (s_req_flit),
      .lnk_req_crd_gen(s_req_crd_gen),
      .lnk_req_crd_wb (s_req_crd_wb),
      .lnk_rspi_valid (s_rspi_valid),
      .lnk_rspi_flit  (s_rspi_flit),
      .lnk_rspi_crd   (s_rspi_crd),
      .lnk_dati_valid (s_dati_valid),
      .lnk_dati_flit  (s_dati_flit),
      .lnk_dati_crd   (s_dati_crd),
      .lnk_fwd_valid  (s_fwd_valid),
      .lnk_fwd_flit   (s_fwd_flit),
      .lnk_fwd_crd    (s_fwd_crd),
      .lnk_rspo_valid (s_rspo_valid),
      .lnk_rspo_flit  (s_rspo_flit),
      .lnk_rspo_crd   (s_rspo_crd),
      .lnk_dato_valid (s_dato_valid),
      .lnk_dato_flit  (s_dato_flit),
      .lnk_dato_crd   (s_dato_crd),
      .axi_awvalid    (axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_awid       (axi_awid),
      .axi_awaddr     (axi_awaddr),
      .axi_awlen      (axi_awlen),
      .axi_awsize     (axi_awsize),
      .axi_awburst    (axi_awburst),
      .axi_wvalid     (axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_wdata      (axi_wdata),
      .axi_wstrb      (axi_wstrb),
      .axi_wlast      (axi_wlast),
      .axi_wuser      (axi_wuser),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (axi_bready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_arvalid    (axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_arid       (axi_arid),
      .axi_araddr     (axi_araddr),
      .axi_arlen      (axi_arlen),
      .axi_arsize     (axi_arsize),
      .axi_arburst    (axi_arburst),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (axi_rready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_ruser      (axi_ruser),
      .apb_psel       (apb_psel),
      .apb_penable    (apb_penable),
      .apb_pwrite     (apb_pwrite),
      .apb_paddr      (apb_paddr),
      .apb_pwdata     (apb_pwdata),
      .apb_pstrb      (apb_pstrb),
      .apb_pprot      (apb_pprot),
      .apb_prdata     (apb_prdata),
      .apb_pready     (apb_pready),
      .apb_pslverr    (apb_pslverr),
      .irq            (irq)
  );

  // ---------------------------------------------------------------------------
  // Port trace
  // ---------------------------------------------------------------------------
  // With +port_trace every cycle prints a hash of what the block receives and
  // one of what it drives, sampled at the falling edge, and the same for the
  // client links. Two runs of one seed are compared line by line to find the
  // first cycle at which they part.
  localparam int TRACE_W = 32768;

  function automatic bit [63:0] fold(logic [TRACE_W-1:0] x);
    bit [63:0] h = 0;
    for (int i = 0; i < TRACE_W / 64; i++) h = mix64(h ^ 64'(x[64*i+:64]));
    return h;
  endfunction

  bit port_trace = 0;

  initial port_trace = $test$plusargs("port_trace");

  always @(negedge clk) begin
    if (port_trace) begin
      $display("[%0d] block in %016h out %016h links in %016h out %016h", cycle, fold(
               TRACE_W'({s_rdy_i, s_req_valid, s_req_flit, s_rspi_valid, s_rspi_flit, s_dati_valid,
                         s_dati_flit, s_fwd_crd, s_rspo_crd, s_dato_crd, axi_awready, axi_wready,
                         axi_bvalid, axi_bid, axi_bresp, axi_arready, axi_rvalid, axi_rid,
                         axi_rdata, axi_rresp, axi_rlast, axi_ruser, apb_psel, apb_penable,
                         apb_pwrite, apb_paddr, apb_pwdata, apb_pstrb, rst_n})), fold(
               TRACE_W'({s_rdy_o, s_req_crd_gen, s_req_crd_wb, s_rspi_crd, s_dati_crd, s_fwd_valid,
                         s_fwd_flit, s_rspo_valid, s_rspo_flit, s_dato_valid, s_dato_flit,
                         axi_awvalid, axi_awid, axi_awaddr, axi_wvalid, axi_wdata, axi_wstrb,
                         axi_wlast, axi_wuser, axi_bready, axi_arvalid, axi_arid, axi_araddr,
                         axi_rready, apb_prdata, apb_pready, irq})), fold(
               TRACE_W'({c_rdy_i, c_req_crd_gen, c_req_crd_wb, c_rspo_crd, c_dato_crd, c_fwd_valid,
                         c_fwd_flit, c_rspi_valid, c_rspi_flit, c_dati_valid, c_dati_flit})), fold(
               TRACE_W'({c_rdy_o, c_req_valid, c_req_flit, c_rspo_valid, c_rspo_flit, c_dato_valid,
                         c_dato_flit, c_fwd_crd, c_rspi_crd, c_dati_crd, c_proto_err})));
    end
  end

  // ---------------------------------------------------------------------------
  // Network
  // ---------------------------------------------------------------------------
  shn_tb_net #(
      .NUM_SLICES (NUM_SLICES),
      .NUM_CLIENTS(NUM_CLIENTS)
  ) u_net (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_rdy_o      (s_rdy_o),
      .s_rdy_i      (s_rdy_i),
      .s_req_valid  (s_req_valid),
      .s_req_flit   (s_req_flit),
      .s_req_crd_gen(s_req_crd_gen),
      .s_req_crd_wb (s_req_crd_wb),
      .s_rspi_valid (s_rspi_valid),
      .s_rspi_flit  (s_rspi_flit),
      .s_rspi_crd   (s_rspi_crd),
      .s_dati_valid (s_dati_valid),
      .s_dati_flit  (s_dati_flit),
      .s_dati_crd   (s_dati_crd),
      .s_fwd_valid  (s_fwd_valid),
      .s_fwd_flit   (s_fwd_flit),
      .s_fwd_crd    (s_fwd_crd),
      .s_rspo_valid (s_rspo_valid),
      .s_rspo_flit  (s_rspo_flit),
      .s_rspo_crd   (s_rspo_crd),
      .s_dato_valid (s_dato_valid),
      .s_dato_flit  (s_dato_flit),
      .s_dato_crd   (s_dato_crd),
      .c_rdy_o      (c_rdy_o),
      .c_rdy_i      (c_rdy_i),
      .c_req_valid  (c_req_valid),
      .c_req_flit   (c_req_flit),
      .c_req_crd_gen(c_req_crd_gen),
      .c_req_crd_wb (c_req_crd_wb),
      .c_rspo_valid (c_rspo_valid),
      .c_rspo_flit  (c_rspo_flit),
      .c_rspo_crd   (c_rspo_crd),
      .c_dato_valid (c_dato_valid),
      .c_dato_flit  (c_dato_flit),
      .c_dato_crd   (c_dato_crd),
      .c_fwd_valid  (c_fwd_valid),
      .c_fwd_flit   (c_fwd_flit),
      .c_fwd_crd    (c_fwd_crd),
      .c_rspi_valid (c_rspi_valid),
      .c_rspi_flit  (c_rspi_flit),
      .c_rspi_crd   (c_rspi_crd),
      .c_dati_valid (c_dati_valid),
      .c_dati_flit  (c_dati_flit),
      .c_dati_crd   (c_dati_crd)
  );

  // ---------------------------------------------------------------------------
  // Memories, one per slice
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NS; s++) begin : g_mem
    shn_tb_axi_mem #(
        .SLICE      (s),
        .PADDR_WIDTH(PADDR_WIDTH),
        .LINE_BYTES (LINE_BYTES)
    ) u_mem (
        .clk    (clk),
        .rst_n  (rst_n),
        .awvalid(axi_awvalid[s]),
        .awready(axi_awready[s]),
        .awid   (axi_awid[s*6+:6]),
        .awaddr (axi_awaddr[s*PADDR_WIDTH+:PADDR_WIDTH]),
        .awlen  (axi_awlen[s*8+:8]),
        .awsize (axi_awsize[s*3+:3]),
        .awburst(axi_awburst[s*2+:2]),
        .wvalid (axi_wvalid[s]),
        .wready (axi_wready[s]),
        .wdata  (axi_wdata[s*256+:256]),
        .wstrb  (axi_wstrb[s*32+:32]),
        .wlast  (axi_wlast[s]),
        .wuser  (axi_wuser[s*4+:4]),
        .bvalid (axi_bvalid[s]),
        .bready (axi_bready[s]),
        .bid    (axi_bid[s*6+:6]),
        .bresp  (axi_bresp[s*2+:2]),
        .arvalid(axi_arvalid[s]),
        .arready(axi_arready[s]),
        .arid   (axi_arid[s*6+:6]),
        .araddr (axi_araddr[s*PADDR_WIDTH+:PADDR_WIDTH]),
        .arlen  (axi_arlen[s*8+:8]),
        .arsize (axi_arsize[s*3+:3]),
        .arburst(axi_arburst[s*2+:2]),
        .rvalid (axi_rvalid[s]),
        .rready (axi_rready[s]),
        .rid    (axi_rid[s*6+:6]),
        .rdata  (axi_rdata[s*256+:256]),
        .rresp  (axi_rresp[s*2+:2]),
        .rlast  (axi_rlast[s]),
        .ruser  (axi_ruser[s*4+:4])
    );
  end

  shn_tb_apb u_apb (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_psel),
      .penable(apb_penable),
      .pwrite (apb_pwrite),
      .paddr  (apb_paddr),
      .pwdata (apb_pwdata),
      .pstrb  (apb_pstrb),
      .pprot  (apb_pprot),
      .prdata (apb_prdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Clients: MESI first, then GPU, then accelerators
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < NC; c++) begin : g_cli
    if (c < NUM_MESI) begin : g_mesi
`ifndef SHN_TB_NO_MESI
      shn_tb_mesi #(
          .CLIENT     (c),
          .NUM_SLICES (NUM_SLICES),
          .LINE_BYTES (LINE_BYTES),
          .PADDR_WIDTH(PADDR_WIDTH)
      ) u_l1 (
          .clk            (clk),
          .rst_n          (cli_rst_n[c]),
          .lnk_rdy_o      (c_rdy_o[c]),
          .lnk_rdy_i      (c_rdy_i[c]),
          .lnk_req_valid  (c_req_valid[c]),
          .lnk_req_flit   (c_req_flit[c*99+:99]),
          .lnk_req_crd_gen(c_req_crd_gen[c]),
          .lnk_req_crd_wb (c_req_crd_wb[c]),
          .lnk_rspo_valid (c_rspo_valid[c]),
          .lnk_rspo_flit  (c_rspo_flit[c*63+:63]),
          .lnk_rspo_crd   (c_rspo_crd[c]),
          .lnk_dato_valid (c_dato_valid[c]),
          .lnk_dato_flit  (c_dato_flit[c*330+:330]),
          .lnk_dato_crd   (c_dato_crd[c]),
          .lnk_fwd_valid  (c_fwd_valid[c]),
          .lnk_fwd_flit   (c_fwd_flit[c*96+:96]),
          .lnk_fwd_crd    (c_fwd_crd[c]),
          .lnk_rspi_valid (c_rspi_valid[c]),
          .lnk_rspi_flit  (c_rspi_flit[c*63+:63]),
          .lnk_rspi_crd   (c_rspi_crd[c]),
          .lnk_dati_valid (c_dati_valid[c]),
          .lnk_dati_flit  (c_dati_flit[c*330+:330]),
          .lnk_dati_crd   (c_dati_crd[c]),
          .proto_err      (c_proto_err[c])
      );
      always @(cli_quiesce[c]) u_l1.quiesce = cli_quiesce[c];
      assign cli_quiet[c] = u_l1.quiet;
      always @(negedge clk) cli_taken[c] = u_l1.n_out;
`endif
    end else if (c < NUM_MESI + NUM_GPU) begin : g_gpu
      shn_tb_gpu #(
          .CLIENT     (c),
          .NUM_SLICES (NUM_SLICES),
          .LINE_BYTES (LINE_BYTES),
          .PADDR_WIDTH(PADDR_WIDTH)
      ) u_l1 (
          .clk            (clk),
          .rst_n          (cli_rst_n[c]),
          .lnk_rdy_o      (c_rdy_o[c]),
          .lnk_rdy_i      (c_rdy_i[c]),
          .lnk_req_valid  (c_req_valid[c]),
          .lnk_req_flit   (c_req_flit[c*99+:99]),
          .lnk_req_crd_gen(c_req_crd_gen[c]),
          .lnk_req_crd_wb (c_req_crd_wb[c]),
          .lnk_rspo_valid (c_rspo_valid[c]),
          .lnk_rspo_flit  (c_rspo_flit[c*63+:63]),
          .lnk_rspo_crd   (c_rspo_crd[c]),
          .lnk_dato_valid (c_dato_valid[c]),
          .lnk_dato_flit  (c_dato_flit[c*330+:330]),
          .lnk_dato_crd   (c_dato_crd[c]),
          .lnk_fwd_valid  (c_fwd_valid[c]),
          .lnk_fwd_flit   (c_fwd_flit[c*96+:96]),
          .lnk_fwd_crd    (c_fwd_crd[c]),
          .lnk_rspi_valid (c_rspi_valid[c]),
          .lnk_rspi_flit  (c_rspi_flit[c*63+:63]),
          .lnk_rspi_crd   (c_rspi_crd[c]),
          .lnk_dati_valid (c_dati_valid[c]),
          .lnk_dati_flit  (c_dati_flit[c*330+:330]),
          .lnk_dati_crd   (c_dati_crd[c]),
          .proto_err      (c_proto_err[c])
      );
      always @(cli_quiesce[c]) u_l1.quiesce = cli_quiesce[c];
      assign cli_quiet[c] = u_l1.quiet;
      always @(negedge clk) cli_taken[c] = u_l1.n_out;
    end else begin : g_acc
      shn_tb_acc #(
          .CLIENT    (c),
          .LINE_BYTES(LINE_BYTES)
      ) u_l1 (
          .clk            (clk),
          .rst_n          (cli_rst_n[c]),
          .lnk_rdy_o      (c_rdy_o[c]),
          .lnk_rdy_i      (c_rdy_i[c]),
          .lnk_req_valid  (c_req_valid[c]),
          .lnk_req_flit   (c_req_flit[c*99+:99]),
          .lnk_req_crd_gen(c_req_crd_gen[c]),
          .lnk_req_crd_wb (c_req_crd_wb[c]),
          .lnk_rspo_valid (c_rspo_valid[c]),
          .lnk_rspo_flit  (c_rspo_flit[c*63+:63]),
          .lnk_rspo_crd   (c_rspo_crd[c]),
          .lnk_dato_valid (c_dato_valid[c]),
          .lnk_dato_flit  (c_dato_flit[c*330+:330]),
          .lnk_dato_crd   (c_dato_crd[c]),
          .lnk_fwd_valid  (c_fwd_valid[c]),
          .lnk_fwd_flit   (c_fwd_flit[c*96+:96]),
          .lnk_fwd_crd    (c_fwd_crd[c]),
          .lnk_rspi_valid (c_rspi_valid[c]),
          .lnk_rspi_flit  (c_rspi_flit[c*63+:63]),
          .lnk_rspi_crd   (c_rspi_crd[c]),
          .lnk_dati_valid (c_dati_valid[c]),
          .lnk_dati_flit  (c_dati_flit[c*330+:330]),
          .lnk_dati_crd   (c_dati_crd[c])
      );
      assign c_proto_err[c] = 1'b0;
      always @(cli_quiesce[c]) u_l1.quiesce = cli_quiesce[c];
      assign cli_quiet[c] = u_l1.quiet;
      always @(negedge clk) cli_taken[c] = u_l1.m.n_out;
    end
  end

  // ---------------------------------------------------------------------------
  // Watchdog and latency probes
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && (shn_tb_pkg::cycle % 64) == 0) shn_tb_pkg::watchdog();
  end

  // ---------------------------------------------------------------------------
  // Link-up after a block reset
  // ---------------------------------------------------------------------------
  // Sampled one time unit after the falling edge, where the tests have
  // finished changing rst_n. A slice keeps lnk_rdy_o low through its walk of
  // NUM_SETS sets and raises it no later than NUM_SETS + 8 cycles after rst_n
  // rises. From the second cycle in which both levels are high it returns one
  // credit per buffer entry on each credit wire, one pulse per cycle.
  localparam int CREDIT_DEPTH[4] = '{REQ_GEN_DEPTH, REQ_WB_DEPTH, RSP_IN_DEPTH, DAT_IN_DEPTH};

  function automatic string credit_name(int k);
    case (k)
      0:       return "lnk_req_crd_gen";
      1:       return "lnk_req_crd_wb";
      2:       return "lnk_rspi_crd";
      default: return "lnk_dati_crd";
    endcase
  endfunction

  time rst_rise = 0;
  bit  rst_rose = 0;
  int  up_run       [NS];
  bit  up_fresh     [NS];
  bit  rdy_late     [NS];

  always @(posedge rst_n) begin
    rst_rose = 1;
    rst_rise = $time;
  end

  always @(negedge clk) begin
    #1;
    for (int s = 0; s < NS; s++) begin
      automatic bit [3:0] crd = {s_dati_crd[s], s_rspi_crd[s], s_req_crd_wb[s], s_req_crd_gen[s]};
      automatic longint since = longint'(($time - 1 - rst_rise) / 10);
      if (!rst_n) begin
        up_run[s]   = 0;
        up_fresh[s] = 1;
        rdy_late[s] = 0;
        if (s_rdy_o[s]) shn_tb_pkg::fail($sformatf("slice %0d lnk_rdy_o high in reset", s));
        continue;
      end
      if (!rst_rose) continue;

      // level against the walk
      if (since < NUM_SETS && s_rdy_o[s])
        shn_tb_pkg::fail($sformatf(
                         "slice %0d raised lnk_rdy_o %0d cycles after reset, within its walk of %0d sets",
                         s,
                         since,
                         NUM_SETS
                         ));
      if (since >= NUM_SETS + 8 && !s_rdy_o[s] && !rdy_late[s]) begin
        rdy_late[s] = 1;
        shn_tb_pkg::fail($sformatf(
                         "slice %0d lnk_rdy_o low %0d cycles after reset, the bound is NUM_SETS + 8 = %0d",
                         s,
                         since,
                         NUM_SETS + 8
                         ));
      end
      if (since == NUM_SETS + 8) shn_tb_pkg::checks++;

      // initial credits
      if (s_rdy_o[s] && s_rdy_i[s]) up_run[s]++;
      else if (up_run[s] > 0) begin
        up_run[s]   = 0;
        up_fresh[s] = 0;
      end
      if (up_fresh[s] && up_run[s] > 0) begin
        for (int k = 0; k < 4; k++) begin
          automatic bit want = up_run[s] >= 2;
          if (up_run[s] <= CREDIT_DEPTH[k] + 1 && crd[k] != want)
            shn_tb_pkg::fail($sformatf(
                             "slice %0d %s is %0d in cycle %0d of link-up, expected %0d (%0d credits from the second cycle)",
                             s,
                             credit_name(
                                 k
                             ),
                             crd[k],
                             up_run[s],
                             want,
                             CREDIT_DEPTH[k]
                             ));
        end
        if (up_run[s] > 16) begin
          up_fresh[s] = 0;
          shn_tb_pkg::checks++;
        end
      end
    end
  end

  // first REQ taken and first DAT presented, per slice
  longint unsigned probe_req_t[NS];
  longint unsigned probe_dat_t[NS];
  bit              probe_arm  [NS];
  always @(posedge clk) begin
    for (int s = 0; s < NS; s++) begin
      if (probe_arm[s] && s_req_valid[s] && probe_req_t[s] == 0) probe_req_t[s] = shn_tb_pkg::cycle;
      if (probe_arm[s] && s_dato_valid[s] && probe_dat_t[s] == 0)
        probe_dat_t[s] = shn_tb_pkg::cycle;
    end
  end

  `include "shn_tb_tests.svh"

endmodule
