// ============================================================================
// tb_regs.sv : register block, APB access, counters, capture and interrupt
// ============================================================================

module tb_regs;

  parameter NUM_SLICES = 3;
  parameter NUM_SETS = 512;
  parameter NUM_WAYS = 16;
  parameter LINE_BYTES = 64;
  parameter NUM_CLIENTS = 32;
  parameter NUM_TRACKERS = 48;
  parameter PADDR_WIDTH = 48;
  parameter SHARERS_EN = 1;
  parameter NUM_VBUFS = 8;
  parameter S_CAPABLE_RESET = 32'hFFFF_FFFF;
  // 1 when the parameters are the full-size configuration of the specification
  parameter FULL_SIZE = 0;

  // ---------------------------------------------------------------------------
  // Register map of the interface specification
  // ---------------------------------------------------------------------------

  localparam A_ID = 12'h000;
  localparam A_VERSION = 12'h004;
  localparam A_CFG0 = 12'h008;
  localparam A_CFG1 = 12'h00C;
  localparam A_STATUS = 12'h010;
  localparam A_S_CAPABLE = 12'h014;
  localparam A_IRQ_STATUS = 12'h018;
  localparam A_IRQ_ENABLE = 12'h01C;
  localparam A_CFG2 = 12'h020;
  localparam A_MAINT_CMD = 12'h040;
  localparam A_MAINT_ADDR_LO = 12'h044;
  localparam A_MAINT_ADDR_HI = 12'h048;
  localparam A_MAINT_SETWAY = 12'h04C;
  localparam A_MAINT_STATUS = 12'h050;

  localparam O_CNT_HIT = 7'h00;
  localparam O_CNT_MISS = 7'h04;
  localparam O_CNT_RVK = 7'h08;
  localparam O_CNT_INV = 7'h0C;
  localparam O_CNT_FWD = 7'h10;
  localparam O_CNT_REJ = 7'h14;
  localparam O_ECC_CE_CNT = 7'h20;
  localparam O_ECC_UE_CNT = 7'h24;
  localparam O_ECC_CE_ADDR_LO = 7'h28;
  localparam O_ECC_CE_ADDR_HI = 7'h2C;
  localparam O_ECC_CE_INFO = 7'h30;
  localparam O_ECC_UE_ADDR_LO = 7'h34;
  localparam O_ECC_UE_ADDR_HI = 7'h38;
  localparam O_ECC_UE_INFO = 7'h3C;
  localparam O_TPAR_INFO = 7'h40;
  localparam O_TPAR_CNT = 7'h44;
  localparam O_AXI_ERR_ADDR_LO = 7'h48;
  localparam O_AXI_ERR_ADDR_HI = 7'h4C;
  localparam O_AXI_ERR_INFO = 7'h50;
  localparam O_PROTO_INFO = 7'h54;
  localparam O_LOST_INFO = 7'h58;
  localparam O_LOST_WORDS = 7'h5C;
  localparam O_LOST_OWNERS = 7'h60;
  localparam O_LOST_CNT = 7'h64;

  // events, in the order of the per-slice event inputs below
  localparam EV_HIT = 0;
  localparam EV_MISS = 1;
  localparam EV_RVK = 2;
  localparam EV_INV = 3;
  localparam EV_FWD = 4;
  localparam EV_REJ = 5;
  localparam EV_CE = 6;
  localparam EV_UE = 7;
  localparam EV_TPAR = 8;
  localparam EV_AXI = 9;
  localparam EV_PROTO = 10;
  localparam EV_LOST = 11;
  localparam EV_WBL = 12;
  localparam NUM_EV = 13;
  localparam NUM_CNT = 10;

  localparam int COUNTER_EV[NUM_CNT] = '{
      EV_HIT,
      EV_MISS,
      EV_RVK,
      EV_INV,
      EV_FWD,
      EV_REJ,
      EV_CE,
      EV_UE,
      EV_TPAR,
      EV_LOST
  };
  localparam logic [6:0] COUNTER_OFS[NUM_CNT] = '{
      O_CNT_HIT,
      O_CNT_MISS,
      O_CNT_RVK,
      O_CNT_INV,
      O_CNT_FWD,
      O_CNT_REJ,
      O_ECC_CE_CNT,
      O_ECC_UE_CNT,
      O_TPAR_CNT,
      O_LOST_CNT
  };

  localparam WORDS = LINE_BYTES / 4;
  localparam GRANULES = LINE_BYTES / 8;
  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam SET_W = $clog2(NUM_SETS);
  localparam WAY_W = $clog2(NUM_WAYS);
  localparam CLIENT_W = $clog2(NUM_CLIENTS);
  localparam TRK_W = $clog2(NUM_TRACKERS);
  localparam GRAN_W = $clog2(GRANULES);

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [NUM_CLIENTS-1:0] s_capable;

  logic [NUM_SLICES-1:0] init_done = '0;
  logic [NUM_SLICES-1:0] ev[NUM_EV];
  logic [NUM_SLICES-1:0] axi_write = '0;
  logic [NUM_SLICES*LADDR_W-1:0] ecc_laddr = '0;
  logic [NUM_SLICES*GRAN_W-1:0] ecc_granule = '0;
  logic [NUM_SLICES*8-1:0] ecc_syndrome = '0;
  logic [NUM_SLICES*SET_W-1:0] tpar_set = '0;
  logic [NUM_SLICES*WAY_W-1:0] tpar_way = '0;
  logic [NUM_SLICES*2-1:0] axi_resp = '0;
  logic [NUM_SLICES*LADDR_W-1:0] axi_laddr = '0;
  logic [NUM_SLICES*5-1:0] proto_client = '0;
  logic [NUM_SLICES*TRK_W-1:0] proto_trk = '0;
  logic [NUM_SLICES*SET_W-1:0] lost_set = '0;
  logic [NUM_SLICES*WAY_W-1:0] lost_way = '0;
  logic [NUM_SLICES-1:0] lost_dirty = '0;
  logic [NUM_SLICES*WORDS-1:0] lost_words = '0;
  logic [NUM_SLICES*NUM_CLIENTS-1:0] lost_owners = '0;
  logic [NUM_SLICES*CLIENT_W-1:0] wbl_client = '0;
  logic [NUM_SLICES*TRK_W-1:0] wbl_trk = '0;
  wire [NUM_SLICES-1:0] rg_lost_valid;
  wire [NUM_SLICES*SET_W-1:0] rg_lost_set;
  wire [NUM_SLICES*WORDS-1:0] rg_lost_words;
  wire [NUM_SLICES*NUM_CLIENTS-1:0] rg_lost_owners;

  initial for (int e = 0; e < NUM_EV; e++) ev[e] = '0;

  wire [NUM_SLICES-1:0] mt_start;
  wire [1:0] mt_action;
  wire [1:0] mt_scope;
  wire [LADDR_W-1:0] mt_laddr;
  wire [SET_W-1:0] mt_set;
  wire [WAY_W-1:0] mt_way;
  logic [NUM_SLICES-1:0] mt_done = '0;
  logic [NUM_SLICES-1:0] mt_err = '0;

  shn_llc_regs #(
      .NUM_SLICES     (NUM_SLICES),
      .NUM_SETS       (NUM_SETS),
      .NUM_WAYS       (NUM_WAYS),
      .LINE_BYTES     (LINE_BYTES),
      .NUM_CLIENTS    (NUM_CLIENTS),
      .NUM_TRACKERS   (NUM_TRACKERS),
      .PADDR_WIDTH    (PADDR_WIDTH),
      .SHARERS_EN     (SHARERS_EN),
      .NUM_VBUFS      (NUM_VBUFS),
      .S_CAPABLE_RESET(S_CAPABLE_RESET)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_psel        (psel),
      .apb_penable     (penable),
      .apb_pwrite      (pwrite),
      .apb_paddr       (paddr),
      .apb_pwdata      (pwdata),
      .apb_pstrb       (pstrb),
      .apb_pprot       (pprot),
      .apb_prdata      (prdata),
      .apb_pready      (pready),
      .apb_pslverr     (pslverr),
      .irq             (irq),
      .rg_s_capable    (s_capable),
      .init_done       (init_done),
      .ev_hit          (ev[EV_HIT]),
      .ev_miss         (ev[EV_MISS]),
      .ev_rvk          (ev[EV_RVK]),
      .ev_inv          (ev[EV_INV]),
      .ev_fwd          (ev[EV_FWD]),
      .ev_rej          (ev[EV_REJ]),
      .log_ce_valid    (ev[EV_CE]),
      .log_ue_valid    (ev[EV_UE]),
      .log_ecc_laddr   (ecc_laddr),
      .log_ecc_granule (ecc_granule),
      .log_ecc_syndrome(ecc_syndrome),
      .log_tpar_valid  (ev[EV_TPAR]),
      .log_tpar_set    (tpar_set),
      .log_tpar_way    (tpar_way),
      .log_axi_valid   (ev[EV_AXI]),
      .log_axi_write   (axi_write),
      .log_axi_resp    (axi_resp),
      .log_axi_laddr   (axi_laddr),
      .log_proto_valid (ev[EV_PROTO]),
      .log_proto_client(proto_client),
      .log_proto_trk   (proto_trk),
      .log_lost_valid  (ev[EV_LOST]),
      .log_lost_set    (lost_set),
      .log_lost_way    (lost_way),
      .log_lost_dirty  (lost_dirty),
      .log_lost_words  (lost_words),
      .log_lost_owners (lost_owners),
      .log_wbl_valid   (ev[EV_WBL]),
      .log_wbl_client  (wbl_client),
      .log_wbl_trk     (wbl_trk),
      .rg_lost_valid   (rg_lost_valid),
      .rg_lost_set     (rg_lost_set),
      .rg_lost_words   (rg_lost_words),
      .rg_lost_owners  (rg_lost_owners),
      .mt_start        (mt_start),
      .mt_action       (mt_action),
      .mt_scope        (mt_scope),
      .mt_laddr        (mt_laddr),
      .mt_set          (mt_set),
      .mt_way          (mt_way),
      .mt_done         (mt_done),
      .mt_err          (mt_err)
  );

  // ---------------------------------------------------------------------------
  // Reporting
  // ---------------------------------------------------------------------------

  int errors = 0;
  int checks = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $display("ERROR at %0t: %s", $time, msg);
  endfunction

  function automatic void expect_eq(string what, logic [31:0] got, logic [31:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s read %h, expected %h", what, got, want));
  endfunction

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  // Signals change at the rising edge and are sampled at the falling edge.

  bit pulse_in_access = 1'b0;
  int pulse_slice;
  int pulse_kind;

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= write ? data : 32'(~data);
    pstrb   <= write ? strb : 4'b0000;
    @(posedge clk);
    penable <= 1'b1;
    if (pulse_in_access) drive_event(pulse_slice, pulse_kind);
    forever begin
      @(negedge clk);
      if (pready) break;
    end
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    psel    <= 1'b0;
    penable <= 1'b0;
    if (pulse_in_access) clear_events();
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit err;
    apb(1'b1, addr, data, strb, unused, err);
    if (err) fail($sformatf("write to %h answered PSLVERR", addr));
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data);
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    if (err) fail($sformatf("read of %h answered PSLVERR", addr));
  endtask

  task automatic check(logic [11:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    rd(addr, data);
    expect_eq(what, data, want);
  endtask

  task automatic check_unmapped(logic [11:0] addr);
    logic [31:0] data;
    bit err;
    apb(1'b0, addr, 32'd0, 4'h0, data, err);
    checks++;
    if (!err) fail($sformatf("read of unmapped %h without PSLVERR", addr));
    if (data !== 32'd0) fail($sformatf("read of unmapped %h returned %h", addr, data));
    apb(1'b1, addr, 32'hFFFF_FFFF, 4'hF, data, err);
    if (!err) fail($sformatf("write to unmapped %h without PSLVERR", addr));
  endtask

  function automatic logic [11:0] slice_reg(int s, logic [6:0] ofs);
    return 12'h400 + 12'(s) * 12'h080 + 12'(ofs);
  endfunction

  // ---------------------------------------------------------------------------
  // Event sources
  // ---------------------------------------------------------------------------

  task automatic drive_event(int s, int kind);
    ev[kind][s] <= 1'b1;
  endtask

  task automatic clear_events();
    for (int e = 0; e < NUM_EV; e++) ev[e] <= '0;
  endtask

  task automatic pulse(int s, int kind);
    @(posedge clk);
    drive_event(s, kind);
    @(posedge clk);
    clear_events();
  endtask

  // ---------------------------------------------------------------------------
  // Expected values
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] cfg0();
    return (32'(NUM_CLIENTS) << 24) | (32'(LINE_BYTES) << 16) | (32'(NUM_WAYS) << 8) |
        32'(NUM_SLICES);
  endfunction

  function automatic logic [31:0] cfg1();
    return (32'(PADDR_WIDTH) << 24) | (32'(SHARERS_EN) << 16) | (32'(NUM_TRACKERS) << 8) |
        32'(SET_W);
  endfunction

  function automatic logic [31:0] client_mask();
    return (NUM_CLIENTS == 32) ? 32'hFFFF_FFFF : ((32'd1 << NUM_CLIENTS) - 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // reset, then a read started in the first cycle after reset that waits for
  // the last slice to finish its walk
  task automatic reset_and_first_access();
    logic [31:0] data;
    bit err;
    int waited = 0;
    rst_n <= 1'b0;
    init_done <= '0;
    cycles(3);
    if (pready) fail("PREADY high in reset");
    rst_n <= 1'b1;
    fork
      apb(1'b0, A_ID, 32'd0, 4'h0, data, err);
      begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          cycles(7 + 3 * s);
          init_done[s] <= 1'b1;
        end
      end
      begin
        while (!init_done[NUM_SLICES-1]) begin
          @(negedge clk);
          if (pready) fail("PREADY before every slice finished its walk");
          waited++;
        end
      end
    join
    expect_eq("ID after reset", data, 32'h5348_4E4C);
    if (err) fail("first access after reset answered PSLVERR");
    if (waited < 5) fail("first access did not wait for init done");
  endtask

  task automatic test_identity();
    check(A_ID, 32'h5348_4E4C, "ID");
    check(A_VERSION, 32'h0001_0001, "VERSION");
    check(A_CFG0, cfg0(), "CFG0");
    check(A_CFG1, cfg1(), "CFG1");
    check(A_CFG2, 32'(NUM_VBUFS), "CFG2");
    if (FULL_SIZE) begin
      check(A_CFG0, 32'h2040_1008, "CFG0 full size");
      check(A_CFG1, 32'h3001_3009, "CFG1 full size");
      check(A_CFG2, 32'h0000_0008, "CFG2 full size");
    end
    check(A_STATUS, 32'h0000_0001, "STATUS");
    check(A_MAINT_STATUS, 32'h0, "MAINT_STATUS");
    // read-only registers ignore writes
    wr(A_ID, 32'h1234_5678);
    wr(A_CFG0, 32'h0);
    wr(A_STATUS, 32'hFFFF_FFFF);
    check(A_ID, 32'h5348_4E4C, "ID after write");
    check(A_CFG0, cfg0(), "CFG0 after write");
    check(A_STATUS, 32'h0000_0001, "STATUS after write");
  endtask

  task automatic test_rw_registers();
    logic [31:0] hi_mask = (PADDR_WIDTH == 32) ? 32'h0 : ((32'd1 << (PADDR_WIDTH - 32)) - 1);
    check(A_S_CAPABLE, 32'(S_CAPABLE_RESET) & client_mask(), "S_CAPABLE reset");
    if (s_capable !== NUM_CLIENTS'(S_CAPABLE_RESET)) fail("rg_s_capable reset value");
    check(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE reset");
    check(A_MAINT_CMD, 32'h0, "MAINT_CMD reset");
    check(A_MAINT_ADDR_LO, 32'h0, "MAINT_ADDR_LO reset");
    check(A_MAINT_ADDR_HI, 32'h0, "MAINT_ADDR_HI reset");
    check(A_MAINT_SETWAY, 32'h0, "MAINT_SETWAY reset");

    wr(A_S_CAPABLE, 32'h0);
    check(A_S_CAPABLE, 32'h0, "S_CAPABLE cleared");
    wr(A_S_CAPABLE, 32'hA5C3_5A3C, 4'b0101);
    check(A_S_CAPABLE, 32'h00C3_003C & client_mask(), "S_CAPABLE with strobes");
    cycles(1);
    if (s_capable !== NUM_CLIENTS'(32'h00C3_003C)) fail("rg_s_capable after write");
    wr(A_S_CAPABLE, 32'hFFFF_FFFF);
    check(A_S_CAPABLE, client_mask(), "S_CAPABLE all ones");

    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF);
    check(A_IRQ_ENABLE, 32'hFF, "IRQ_ENABLE all ones");
    wr(A_IRQ_ENABLE, 32'h0, 4'b0010);
    check(A_IRQ_ENABLE, 32'hFF, "IRQ_ENABLE upper strobe only");
    wr(A_IRQ_ENABLE, 32'h0);

    wr(A_MAINT_ADDR_LO, 32'hDEAD_BEEF);
    wr(A_MAINT_ADDR_HI, 32'hFFFF_FFFF);
    wr(A_MAINT_SETWAY, 32'hFFFF_FFFF);
    wr(A_MAINT_CMD, 32'h0000_000E);
    check(A_MAINT_ADDR_LO, 32'hDEAD_BEEF, "MAINT_ADDR_LO");
    check(A_MAINT_ADDR_HI, hi_mask, "MAINT_ADDR_HI");
    check(A_MAINT_SETWAY, 32'h000F_FFFF, "MAINT_SETWAY");
    check(A_MAINT_CMD, 32'h0000_000E, "MAINT_CMD");
    wr(A_MAINT_ADDR_LO, 32'h0000_1100, 4'b0010);
    check(A_MAINT_ADDR_LO, 32'hDEAD_11EF, "MAINT_ADDR_LO with strobes");
    // go with the upper strobe low is no go
    wr(A_MAINT_CMD, 32'h8000_0005, 4'b0111);
    check(A_MAINT_CMD, 32'h0000_0005, "MAINT_CMD after go without its strobe");
    check(A_MAINT_STATUS, 32'h0, "MAINT_STATUS after go without its strobe");
    wr(A_MAINT_CMD, 32'h0000_000E);
    check(A_MAINT_CMD, 32'h0000_000E, "MAINT_CMD rewritten");
    wr(A_MAINT_CMD, 32'h0000_0005);
    check(A_MAINT_CMD, 32'h0000_0005, "MAINT_CMD rewritten");
  endtask

  task automatic test_unmapped();
    check_unmapped(12'h024);
    check_unmapped(12'h030);
    check_unmapped(12'h054);
    check_unmapped(12'h3FC);
    check_unmapped(12'h001);
    check_unmapped(12'h016);
    check_unmapped(slice_reg(0, 7'h18));
    check_unmapped(slice_reg(0, 7'h1C));
    check_unmapped(slice_reg(0, 7'h68));
    check_unmapped(slice_reg(0, 7'h7C));
    check_unmapped(slice_reg(0, 7'h02));
    check_unmapped(slice_reg(NUM_SLICES - 1, 7'h21));
    if (NUM_SLICES < 16) begin
      check_unmapped(slice_reg(NUM_SLICES, O_CNT_HIT));
      check_unmapped(slice_reg(NUM_SLICES, O_PROTO_INFO));
    end
  endtask

  // random pulses on every counter of every slice, then read back
  task automatic test_counters();
    int expected[NUM_SLICES][NUM_CNT];
    for (int s = 0; s < NUM_SLICES; s++)
      for (int c = 0; c < NUM_CNT; c++) begin
        wr(slice_reg(s, COUNTER_OFS[c]), 32'h0);
        expected[s][c] = 0;
      end
    for (int i = 0; i < 400; i++) begin
      @(posedge clk);
      for (int s = 0; s < NUM_SLICES; s++)
      for (int c = 0; c < NUM_CNT; c++) begin
        bit fire = ($urandom_range(2) == 0);
        ev[COUNTER_EV[c]][s] <= fire;
        expected[s][c] += fire;
      end
    end
    @(posedge clk);
    clear_events();
    for (int s = 0; s < NUM_SLICES; s++)
      for (int c = 0; c < NUM_CNT; c++)
        check(slice_reg(s, COUNTER_OFS[c]), 32'(expected[s][c]), $sformatf(
              "slice %0d counter %0d", s, c));

    // a write clears whatever its data and strobes
    wr(slice_reg(0, O_CNT_MISS), 32'hFFFF_FFFF, 4'h0);
    check(slice_reg(0, O_CNT_MISS), 32'h0, "counter after a write with no strobes");

    // an event in the cycle of the clearing write counts
    pulse(0, EV_HIT);
    pulse(0, EV_HIT);
    pulse_in_access = 1'b1;
    pulse_slice = 0;
    pulse_kind = EV_HIT;
    wr(slice_reg(0, O_CNT_HIT), 32'h0);
    pulse_in_access = 1'b0;
    check(slice_reg(0, O_CNT_HIT), 32'h1, "counter cleared with an event in the same cycle");

    // saturation, from a value placed just below the limit
    dut.u_log.g_slice[0].g_cnt[1].count_q = 32'hFFFF_FFFD;
    for (int i = 0; i < 5; i++) pulse(0, EV_MISS);
    check(slice_reg(0, O_CNT_MISS), 32'hFFFF_FFFF, "saturated counter");
    pulse(0, EV_MISS);
    check(slice_reg(0, O_CNT_MISS), 32'hFFFF_FFFF, "counter stays saturated");
    wr(slice_reg(0, O_CNT_MISS), 32'h0);
    check(slice_reg(0, O_CNT_MISS), 32'h0, "saturated counter cleared");
  endtask

  // drive the capture fields of one slice with a random value set
  logic [LADDR_W-1:0] cap_laddr;
  logic [7:0] cap_synd;
  logic [GRAN_W-1:0] cap_gran;
  logic [SET_W-1:0] cap_set;
  logic [WAY_W-1:0] cap_way;
  logic cap_write;
  logic [1:0] cap_resp;
  logic [4:0] cap_client;
  logic [TRK_W-1:0] cap_trk;
  logic [SET_W-1:0] cap_lost_set;
  logic [WAY_W-1:0] cap_lost_way;
  logic cap_dirty;
  logic [WORDS-1:0] cap_words;
  logic [NUM_CLIENTS-1:0] cap_owners;
  logic [CLIENT_W-1:0] cap_wbl_client;
  logic [TRK_W-1:0] cap_wbl_trk;

  task automatic set_fields(int s);
    cap_laddr = LADDR_W'({$urandom, $urandom});
    cap_synd = 8'($urandom);
    cap_gran = GRAN_W'($urandom);
    cap_set = SET_W'($urandom);
    cap_way = WAY_W'($urandom);
    cap_write = 1'($urandom);
    cap_resp = 2'($urandom_range(1, 3));
    cap_client = 5'($urandom);
    cap_trk = TRK_W'($urandom);
    ecc_laddr[s*LADDR_W+:LADDR_W] <= cap_laddr;
    ecc_syndrome[s*8+:8] <= cap_synd;
    ecc_granule[s*GRAN_W+:GRAN_W] <= cap_gran;
    tpar_set[s*SET_W+:SET_W] <= cap_set;
    tpar_way[s*WAY_W+:WAY_W] <= cap_way;
    axi_write[s] <= cap_write;
    axi_resp[s*2+:2] <= cap_resp;
    axi_laddr[s*LADDR_W+:LADDR_W] <= cap_laddr;
    proto_client[s*5+:5] <= cap_client;
    proto_trk[s*TRK_W+:TRK_W] <= cap_trk;
    cap_lost_set = SET_W'($urandom);
    cap_lost_way = WAY_W'($urandom);
    cap_dirty = 1'($urandom);
    cap_words = WORDS'({$urandom, $urandom});
    cap_owners = NUM_CLIENTS'($urandom);
    cap_wbl_client = CLIENT_W'($urandom);
    cap_wbl_trk = TRK_W'($urandom);
    lost_set[s*SET_W+:SET_W] <= cap_lost_set;
    lost_way[s*WAY_W+:WAY_W] <= cap_lost_way;
    lost_dirty[s] <= cap_dirty;
    lost_words[s*WORDS+:WORDS] <= cap_words;
    lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS] <= cap_owners;
    wbl_client[s*CLIENT_W+:CLIENT_W] <= cap_wbl_client;
    wbl_trk[s*TRK_W+:TRK_W] <= cap_wbl_trk;
  endtask

  function automatic logic [63:0] line_address(logic [LADDR_W-1:0] laddr);
    return 64'(laddr) << LINE_SHIFT;
  endfunction

  typedef struct {
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] info;
  } capture_t;

  capture_t want_ce[NUM_SLICES];
  capture_t want_ue[NUM_SLICES];
  capture_t want_axi[NUM_SLICES];
  logic [31:0] want_tpar[NUM_SLICES];
  logic [31:0] want_proto[NUM_SLICES];
  capture_t want_lost[NUM_SLICES];

  function automatic void note_capture(int s, int kind);
    logic [63:0] a = line_address(cap_laddr);
    logic [31:0] ecc_info = 32'h8000_0000 | (32'(cap_synd) << 8) | 32'(cap_gran);
    case (kind)
      EV_CE: if (!want_ce[s].info[31]) want_ce[s] = '{a[31:0], a[63:32], ecc_info};
      EV_UE: if (!want_ue[s].info[31]) want_ue[s] = '{a[31:0], a[63:32], ecc_info};
      EV_TPAR:
      if (!want_tpar[s][31]) want_tpar[s] = 32'h8000_0000 | (32'(cap_way) << 16) | 32'(cap_set);
      EV_AXI:
      if (!want_axi[s].info[31])
        want_axi[s] = '{a[31:0], a[63:32], 32'h8000_0000 | (32'(cap_resp) << 1) | 32'(cap_write)};
      EV_PROTO:
      if (!want_proto[s][31]) want_proto[s] = 32'h8000_0000 | (32'(cap_trk) << 8) | 32'(cap_client);
      EV_WBL:
      if (!want_proto[s][31])
        want_proto[s] = 32'h8001_0000 | (32'(cap_wbl_trk) << 8) | 32'(cap_wbl_client);
      EV_LOST:
      if (!want_lost[s].info[31])
        want_lost[s] = '{
            32'(cap_words),
            32'(cap_owners),
            32'h8000_0000 | (32'(cap_dirty) << 30) | (32'(cap_lost_way) << 16) | 32'(cap_lost_set)
        };
      default: ;
    endcase
  endfunction

  task automatic check_captures(int s, string when);
    logic [31:0] data;
    if (want_ce[s].info[31]) begin
      check(slice_reg(s, O_ECC_CE_ADDR_LO), want_ce[s].lo, {when, " CE addr lo"});
      check(slice_reg(s, O_ECC_CE_ADDR_HI), want_ce[s].hi, {when, " CE addr hi"});
    end
    rd(slice_reg(s, O_ECC_CE_INFO), data);
    expect_eq({when, " CE info"}, want_ce[s].info[31] ? data : (data & 32'h8000_0000),
              want_ce[s].info);
    if (want_ue[s].info[31]) begin
      check(slice_reg(s, O_ECC_UE_ADDR_LO), want_ue[s].lo, {when, " UE addr lo"});
      check(slice_reg(s, O_ECC_UE_ADDR_HI), want_ue[s].hi, {when, " UE addr hi"});
    end
    rd(slice_reg(s, O_ECC_UE_INFO), data);
    expect_eq({when, " UE info"}, want_ue[s].info[31] ? data : (data & 32'h8000_0000),
              want_ue[s].info);
    rd(slice_reg(s, O_TPAR_INFO), data);
    expect_eq({when, " TPAR info"}, want_tpar[s][31] ? data : (data & 32'h8000_0000), want_tpar[s]);
    if (want_axi[s].info[31]) begin
      check(slice_reg(s, O_AXI_ERR_ADDR_LO), want_axi[s].lo, {when, " AXI addr lo"});
      check(slice_reg(s, O_AXI_ERR_ADDR_HI), want_axi[s].hi, {when, " AXI addr hi"});
    end
    rd(slice_reg(s, O_AXI_ERR_INFO), data);
    expect_eq({when, " AXI info"}, want_axi[s].info[31] ? data : (data & 32'h8000_0000),
              want_axi[s].info);
    rd(slice_reg(s, O_PROTO_INFO), data);
    expect_eq({when, " PROTO info"}, want_proto[s][31] ? data : (data & 32'h8000_0000),
              want_proto[s]);
    if (want_lost[s].info[31]) begin
      check(slice_reg(s, O_LOST_WORDS), want_lost[s].lo, {when, " LOST words"});
      check(slice_reg(s, O_LOST_OWNERS), want_lost[s].hi, {when, " LOST owners"});
      checks++;
      if (rg_lost_set[s*SET_W+:SET_W] !== want_lost[s].info[SET_W-1:0] ||
          rg_lost_words[s*WORDS+:WORDS] !== WORDS'(want_lost[s].lo) ||
          rg_lost_owners[s*NUM_CLIENTS+:NUM_CLIENTS] !== NUM_CLIENTS'(want_lost[s].hi))
        fail({when, " LOST fields at the slice"});
    end
    rd(slice_reg(s, O_LOST_INFO), data);
    expect_eq({when, " LOST info"}, want_lost[s].info[31] ? data : (data & 32'h8000_0000),
              want_lost[s].info);
    checks++;
    if (rg_lost_valid[s] !== want_lost[s].info[31]) fail({when, " LOST valid at the slice"});
  endtask

  task automatic test_capture();
    int kinds[7] = '{EV_CE, EV_UE, EV_TPAR, EV_AXI, EV_PROTO, EV_WBL, EV_LOST};
    logic [6:0] info_ofs[7] = '{
        O_ECC_CE_INFO,
        O_ECC_UE_INFO,
        O_TPAR_INFO,
        O_AXI_ERR_INFO,
        O_PROTO_INFO,
        O_PROTO_INFO,
        O_LOST_INFO
    };
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = 0; k < 7; k++) wr(slice_reg(s, info_ofs[k]), 32'h0);
      want_ce[s] = '{0, 0, 0};
      want_ue[s] = '{0, 0, 0};
      want_axi[s] = '{0, 0, 0};
      want_tpar[s] = 0;
      want_proto[s] = 0;
      want_lost[s] = '{0, 0, 0};
      check_captures(s, "empty");
    end

    // first event of each kind is kept, later ones are not
    for (int round = 0; round < 3; round++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int k = 0; k < 7; k++) begin
          @(posedge clk);
          set_fields(s);
          drive_event(s, kinds[k]);
          note_capture(s, kinds[k]);
          @(posedge clk);
          clear_events();
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) check_captures(s, $sformatf("round %0d", round));
    end

    // a write to INFO rearms; an event in the cycle of that write is captured
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int k = 0; k < 7; k++) begin
        @(posedge clk);
        set_fields(s);
        pulse_in_access = 1'b1;
        pulse_slice = s;
        pulse_kind = kinds[k];
        wr(slice_reg(s, info_ofs[k]), 32'h0);
        pulse_in_access = 1'b0;
        case (kinds[k])
          EV_CE:   want_ce[s].info = 0;
          EV_UE:   want_ue[s].info = 0;
          EV_TPAR: want_tpar[s] = 0;
          EV_AXI:  want_axi[s].info = 0;
          EV_LOST: want_lost[s].info = 0;
          default: want_proto[s] = 0;
        endcase
        note_capture(s, kinds[k]);
      end
      check_captures(s, "rearmed with an event");
      for (int k = 0; k < 7; k++) wr(slice_reg(s, info_ofs[k]), 32'h0, 4'h0);
      want_ce[s].info = 0;
      want_ue[s].info = 0;
      want_tpar[s] = 0;
      want_axi[s].info = 0;
      want_proto[s] = 0;
      want_lost[s].info = 0;
      check_captures(s, "rearmed");
    end

    // an unexpected answer and a writeback of lost words in one cycle: the
    // answer is captured
    @(posedge clk);
    set_fields(0);
    drive_event(0, EV_PROTO);
    drive_event(0, EV_WBL);
    note_capture(0, EV_PROTO);
    @(posedge clk);
    clear_events();
    check_captures(0, "answer and lost writeback together");
    wr(slice_reg(0, O_PROTO_INFO), 32'h0);
    want_proto[0] = 0;
    check_captures(0, "rearmed");
  endtask

  task automatic test_interrupt();
    int bit_of[NUM_EV];
    logic [31:0] data;
    for (int e = 0; e < NUM_EV; e++) bit_of[e] = -1;
    bit_of[EV_CE] = 0;
    bit_of[EV_UE] = 1;
    bit_of[EV_TPAR] = 2;
    bit_of[EV_PROTO] = 5;
    bit_of[EV_WBL] = 5;
    bit_of[EV_LOST] = 7;

    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_IRQ_ENABLE, 32'h0);
    check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS cleared");
    cycles(2);
    if (irq) fail("irq with nothing set");

    // counter-only events set no status bit
    for (int e = EV_HIT; e <= EV_REJ; e++) pulse(NUM_SLICES - 1, e);
    check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after counter events");

    // every event from every slice sets its bit, which W1C clears
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int e = 0; e < NUM_EV; e++) begin
        logic [31:0] want;
        if (e == EV_AXI) begin
          @(posedge clk);
          axi_write[s] <= 1'b0;
          pulse(s, EV_AXI);
          check(A_IRQ_STATUS, 32'h08, "AXI read error bit");
          wr(A_IRQ_STATUS, 32'h08);
          @(posedge clk);
          axi_write[s] <= 1'b1;
          pulse(s, EV_AXI);
          check(A_IRQ_STATUS, 32'h10, "AXI write error bit");
          wr(A_IRQ_STATUS, 32'h10);
        end else if (bit_of[e] >= 0) begin
          want = 32'd1 << bit_of[e];
          pulse(s, e);
          check(A_IRQ_STATUS, want, $sformatf("IRQ_STATUS for event %0d of slice %0d", e, s));
          if (irq) fail("irq while disabled");
          wr(A_IRQ_ENABLE, want);
          cycles(2);
          if (!irq) fail($sformatf("irq low with status bit %0d enabled", bit_of[e]));
          wr(A_IRQ_ENABLE, ~want);
          cycles(2);
          if (irq) fail($sformatf("irq high with bit %0d masked", bit_of[e]));
          wr(A_IRQ_ENABLE, 32'h0);
          wr(A_IRQ_STATUS, ~want);
          check(A_IRQ_STATUS, want, "W1C of other bits keeps the bit");
          wr(A_IRQ_STATUS, want, 4'h0);
          check(A_IRQ_STATUS, want, "W1C without strobes keeps the bit");
          wr(A_IRQ_STATUS, want);
          check(A_IRQ_STATUS, 32'h0, "W1C clears the bit");
        end
      end
    end

    // an event in the cycle of the clearing write leaves the bit set
    pulse(0, EV_UE);
    pulse_in_access = 1'b1;
    pulse_slice = NUM_SLICES - 1;
    pulse_kind = EV_UE;
    wr(A_IRQ_STATUS, 32'h02);
    pulse_in_access = 1'b0;
    check(A_IRQ_STATUS, 32'h02, "bit set by an event in the clearing cycle");
    wr(A_IRQ_STATUS, 32'h02);
    check(A_IRQ_STATUS, 32'h0, "bit cleared after");

    // irq follows the enabled bits with all sources
    wr(A_IRQ_ENABLE, 32'hFF);
    pulse(0, EV_PROTO);
    pulse(0, EV_CE);
    cycles(2);
    if (!irq) fail("irq low with two enabled bits");
    wr(A_IRQ_STATUS, 32'h20);
    cycles(2);
    if (!irq) fail("irq low with one enabled bit left");
    wr(A_IRQ_STATUS, 32'h01);
    cycles(2);
    if (irq) fail("irq high with no bit left");
    wr(A_IRQ_ENABLE, 32'h0);
  endtask

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------
  // Each slice model answers a start with done after its own delay. A slice
  // with hold set stays busy until hold is cleared.

  int mt_delay[NUM_SLICES];
  bit mt_hold[NUM_SLICES];
  bit mt_fail[NUM_SLICES];
  int mt_starts[NUM_SLICES];
  bit mt_running[NUM_SLICES];
  logic [1:0] mt_seen_action;
  logic [1:0] mt_seen_scope;
  logic [LADDR_W-1:0] mt_seen_laddr;
  logic [SET_W-1:0] mt_seen_set;
  logic [WAY_W-1:0] mt_seen_way;

  initial begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      mt_delay[s] = 5;
      mt_hold[s] = 1'b0;
      mt_fail[s] = 1'b0;
      mt_starts[s] = 0;
      mt_running[s] = 1'b0;
    end
  end

  for (genvar g = 0; g < NUM_SLICES; g++) begin : g_mt_model
    always @(posedge clk) begin
      if (!rst_n) begin
        mt_running[g] = 1'b0;
      end else if (mt_start[g]) begin
        if (mt_running[g]) fail($sformatf("slice %0d started while running", g));
        mt_starts[g]++;
        mt_running[g] = 1'b1;
        mt_seen_action = mt_action;
        mt_seen_scope = mt_scope;
        mt_seen_laddr = mt_laddr;
        mt_seen_set = mt_set;
        mt_seen_way = mt_way;
        fork
          begin
            repeat (mt_delay[g]) @(posedge clk);
            while (mt_hold[g]) @(posedge clk);
            if (rst_n && mt_running[g]) begin
              mt_done[g] <= 1'b1;
              mt_err[g]  <= mt_fail[g];
              mt_running[g] = 1'b0;
              @(posedge clk);
              mt_done[g] <= 1'b0;
              mt_err[g]  <= 1'b0;
            end
          end
        join_none
      end
    end
  end

  // home slice of a line address, section 5 of the specification
  function automatic int home_of(logic [LADDR_W-1:0] laddr);
    logic [ 3:0] fold = 4'd0;
    logic [47:0] wide = 48'(laddr);
    for (int n = 0; n < 12; n++) fold ^= wide[n*4+:4];
    return int'(fold) % NUM_SLICES;
  endfunction

  task automatic wait_maint_idle(string what);
    logic [31:0] data;
    int polls = 0;
    do begin
      rd(A_MAINT_STATUS, data);
      polls++;
    end while (data[0] && polls < 200);
    if (data[0]) fail({what, ": command never finished"});
  endtask

  task automatic clear_starts();
    for (int s = 0; s < NUM_SLICES; s++) mt_starts[s] = 0;
  endtask

  task automatic test_maint();
    logic [31:0] data;
    logic [63:0] byte_addr;
    logic [LADDR_W-1:0] laddr;
    int home;

    wr(A_IRQ_STATUS, 32'hFFFF_FFFF);
    wr(A_IRQ_ENABLE, 32'h0);
    check(A_MAINT_STATUS, 32'h0, "MAINT_STATUS idle");
    check(A_STATUS, 32'h1, "STATUS idle");

    // address clean goes to the home slice only
    for (int i = 0; i < 3 * NUM_SLICES; i++) begin
      byte_addr = {$urandom, $urandom};
      byte_addr = byte_addr & ((64'd1 << PADDR_WIDTH) - 1);
      laddr = LADDR_W'(byte_addr >> LINE_SHIFT);
      home = home_of(laddr);
      clear_starts();
      wr(A_MAINT_ADDR_LO, byte_addr[31:0]);
      wr(A_MAINT_ADDR_HI, byte_addr[63:32]);
      mt_delay[home] = 20;
      wr(A_MAINT_CMD, 32'h8000_0001);
      check(A_MAINT_STATUS, 32'h1, "MAINT_STATUS busy after an address clean");
      check(A_STATUS, 32'h3, "STATUS with a command running");
      check(A_MAINT_CMD, 32'h0000_0001, "MAINT_CMD reads back without go");
      wait_maint_idle("address clean");
      check(A_MAINT_STATUS, 32'h2, "MAINT_STATUS done after an address clean");
      check(A_STATUS, 32'h1, "STATUS after the command");
      for (int s = 0; s < NUM_SLICES; s++)
      if (mt_starts[s] != ((s == home) ? 1 : 0))
        fail($sformatf(
             "address command: slice %0d started %0d times, home %0d", s, mt_starts[s], home));
      if (mt_seen_action !== 2'd1 || mt_seen_scope !== 2'd0 || mt_seen_laddr !== laddr)
        fail("address command fields at the slice");
      mt_delay[home] = 5;
    end
    check(A_IRQ_STATUS, 32'h40, "IRQ_MAINT_DONE after a command");
    wr(A_IRQ_STATUS, 32'h40);

    // set-and-way invalidate goes to every slice and ends with the last one
    clear_starts();
    wr(A_MAINT_SETWAY, 32'hFFF5_A5A5);
    for (int s = 0; s < NUM_SLICES; s++) mt_delay[s] = 10 + 17 * s;
    mt_fail[NUM_SLICES-1] = 1'b1;
    wr(A_IRQ_ENABLE, 32'h40);
    wr(A_MAINT_CMD, 32'h8000_0006);
    check(A_MAINT_STATUS, 32'h1, "MAINT_STATUS busy after a set-and-way command");
    if (irq) fail("irq while the command runs");
    wait_maint_idle("set-and-way invalidate");
    check(A_MAINT_STATUS, 32'h6, "MAINT_STATUS done with error");
    for (int s = 0; s < NUM_SLICES; s++)
      if (mt_starts[s] != 1) fail($sformatf("set-and-way command: slice %0d not started once", s));
    if (mt_seen_action !== 2'd2 || mt_seen_scope !== 2'd1 ||
        mt_seen_set !== SET_W'(32'h0000_A5A5) || mt_seen_way !== WAY_W'(32'h5))
      fail("set-and-way command fields at the slice");
    cycles(2);
    if (!irq) fail("irq low with IRQ_MAINT_DONE enabled");
    wr(A_IRQ_STATUS, 32'h40);
    wr(A_IRQ_ENABLE, 32'h0);
    mt_fail[NUM_SLICES-1] = 1'b0;

    // a go write while busy is refused and changes nothing else
    clear_starts();
    for (int s = 0; s < NUM_SLICES; s++) mt_hold[s] = 1'b1;
    wr(A_MAINT_CMD, 32'h8000_000A);
    check(A_MAINT_STATUS, 32'h1, "MAINT_STATUS busy, error of the last command cleared");
    wr(A_MAINT_CMD, 32'h8000_0001);
    check(A_MAINT_STATUS, 32'h9, "MAINT_STATUS busy and refused");
    check(A_MAINT_CMD, 32'h0000_000A, "MAINT_CMD kept after a refused go");
    wr(A_MAINT_CMD, 32'h0000_0005);
    check(A_MAINT_CMD, 32'h0000_000A, "MAINT_CMD kept after a write while busy");
    for (int s = 0; s < NUM_SLICES - 1; s++) mt_hold[s] = 1'b0;
    cycles(30);
    check(A_MAINT_STATUS, 32'h9, "MAINT_STATUS busy until the last slice");
    mt_hold[NUM_SLICES-1] = 1'b0;
    wait_maint_idle("all clean");
    check(A_MAINT_STATUS, 32'hA, "MAINT_STATUS done and refused");
    for (int s = 0; s < NUM_SLICES; s++)
      if (mt_starts[s] != 1) fail($sformatf("all command: slice %0d not started once", s));
    if (mt_seen_action !== 2'd2 || mt_seen_scope !== 2'd2) fail("all command fields at the slice");

    // reserved fields are refused while idle
    wr(A_IRQ_STATUS, 32'h40);
    clear_starts();
    wr(A_MAINT_CMD, 32'h8000_0004);
    check(A_MAINT_STATUS, 32'hA, "MAINT_STATUS after a refused reserved action");
    check(A_MAINT_CMD, 32'h0000_000A, "MAINT_CMD kept after a reserved action");
    wr(A_MAINT_CMD, 32'h8000_000D);
    wr(A_MAINT_CMD, 32'h8000_0007);
    check(A_MAINT_STATUS, 32'hA, "MAINT_STATUS after refused reserved fields");
    check(A_IRQ_STATUS, 32'h0, "no IRQ_MAINT_DONE for a refused command");
    cycles(10);
    for (int s = 0; s < NUM_SLICES; s++)
      if (mt_starts[s] != 0) fail($sformatf("refused command started slice %0d", s));

    // the next accepted go clears done, error and refused
    wr(A_MAINT_CMD, 32'h8000_0005);
    check(A_MAINT_STATUS, 32'h1, "MAINT_STATUS busy, flags cleared");
    wait_maint_idle("set-and-way clean");
    check(A_MAINT_STATUS, 32'h2, "MAINT_STATUS done");
    wr(A_IRQ_STATUS, 32'h40);

    // reset with a command running
    mt_hold[0] = 1'b1;
    wr(A_MAINT_CMD, 32'h8000_0009);
    check(A_MAINT_STATUS, 32'h1, "MAINT_STATUS busy before reset");
    cycles(3);
    rst_n <= 1'b0;
    cycles(2);
    mt_hold[0] = 1'b0;
    reset_and_first_access();
    check(A_MAINT_STATUS, 32'h0, "MAINT_STATUS after reset in a command");
    check(A_STATUS, 32'h1, "STATUS after reset in a command");
    check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset in a command");
    check(A_MAINT_CMD, 32'h0, "MAINT_CMD after reset");
    clear_starts();
    wr(A_MAINT_CMD, 32'h8000_0009);
    wait_maint_idle("all invalidate after reset");
    check(A_MAINT_STATUS, 32'h2, "MAINT_STATUS done after reset");
    for (int s = 0; s < NUM_SLICES; s++)
      if (mt_starts[s] != 1) fail($sformatf("command after reset: slice %0d not started once", s));
    wr(A_IRQ_STATUS, 32'h40);
  endtask

  // reset in mid-traffic returns every register to its reset value
  task automatic test_reset();
    logic [31:0] data;
    wr(A_S_CAPABLE, 32'h0);
    wr(A_IRQ_ENABLE, 32'h3);
    wr(A_MAINT_ADDR_LO, 32'h1234_5678);
    pulse(0, EV_CE);
    pulse(0, EV_HIT);
    // events keep coming until the reset, as they would from a slice
    fork
      begin
        for (int i = 0; i < 20; i++) pulse(i % NUM_SLICES, i % NUM_EV);
      end
      begin
        cycles(9);
        rst_n <= 1'b0;
      end
    join
    clear_events();
    reset_and_first_access();
    check(A_S_CAPABLE, 32'(S_CAPABLE_RESET) & client_mask(), "S_CAPABLE after reset");
    check(A_IRQ_ENABLE, 32'h0, "IRQ_ENABLE after reset");
    check(A_IRQ_STATUS, 32'h0, "IRQ_STATUS after reset");
    check(A_MAINT_ADDR_LO, 32'h0, "MAINT_ADDR_LO after reset");
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int c = 0; c < NUM_CNT; c++)
      check(slice_reg(s, COUNTER_OFS[c]), 32'h0, $sformatf("slice %0d counter %0d after reset", s, c
            ));
      rd(slice_reg(s, O_ECC_CE_INFO), data);
      expect_eq("CE valid after reset", data & 32'h8000_0000, 32'h0);
    end
    if (irq) fail("irq after reset");
  endtask

  initial begin
    reset_and_first_access();
    test_identity();
    test_rw_registers();
    test_unmapped();
    test_counters();
    test_capture();
    test_interrupt();
    test_maint();
    test_reset();

    $display("regs: %0d register checks", checks);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_regs");
      $finish;
    end else begin
      $display("FAIL tb_regs (%0d errors)", errors);
      $fatal(1);
    end
  end

  // watchdog
  int cycle_count = 0;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > 500000) begin
      $display("FAIL tb_regs (watchdog at cycle %0d)", cycle_count);
      $fatal(1);
    end
  end

endmodule
