// ============================================================================
// tb_ingress.sv : ingress checks, error codes and throughput
// ============================================================================

module tb_ingress;

  parameter SLICE_ID = 3;
  parameter NUM_SLICES = 8;
  parameter NUM_SETS = 64;
  parameter NUM_WAYS = 16;
  parameter LINE_BYTES = 64;
  parameter NUM_CLIENTS = 32;
  parameter NUM_TRACKERS = 48;
  parameter PADDR_WIDTH = 48;
  parameter SHARERS_EN = 1;

  // ---------------------------------------------------------------------------
  // Reference values from the interface specification
  // ---------------------------------------------------------------------------

  localparam WORDS = LINE_BYTES / 4;
  localparam LINE_SHIFT = (LINE_BYTES == 128) ? 7 : 6;
  localparam LADDR_W = PADDR_WIDTH - LINE_SHIFT;
  localparam CLIENT_W = $clog2(NUM_CLIENTS);

  // REQ flit fields
  localparam OP_LSB = 0;
  localparam GRAN_BIT = 3;
  localparam WMASK_LSB = 4;
  localparam LADDR_LSB = 36;
  localparam SRC_LSB = 82;
  localparam TXN_LSB = 87;
  localparam AMO_LSB = 95;
  localparam AMOSZ_BIT = 98;

  // request opcodes
  localparam OP_REQV = 0;
  localparam OP_REQS = 1;
  localparam OP_REQWT = 2;
  localparam OP_REQO = 3;
  localparam OP_REQWTDATA = 4;
  localparam OP_REQODATA = 5;
  localparam OP_REQWB = 6;
  localparam OP_RESERVED = 7;

  // RspErr codes, in check order
  localparam NUM_CHECKS = 11;
  localparam int CHECK_CODE[NUM_CHECKS] = '{6, 8, 11, 9, 1, 12, 2, 4, 3, 7, 5};
  localparam CODE_NONE = 0;

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic clk = 1'b0;
  // rst_n falls at time 0, so every asynchronous reset sees an edge
  logic rst_n = 1'b1;
  initial rst_n = 1'b0;

  always #5 clk = ~clk;

  logic gen_head_valid = 1'b0;
  logic [98:0] gen_head_flit = '0;
  wire gen_pop;
  logic wb_head_valid = 1'b0;
  logic [98:0] wb_head_flit = '0;
  wire wb_pop;

  wire ig_gen_valid;
  logic ig_gen_ready = 1'b0;
  wire [2:0] ig_gen_op;
  wire ig_gen_gran;
  wire [WORDS-1:0] ig_gen_wmask;
  wire [LADDR_W-1:0] ig_gen_laddr;
  wire [CLIENT_W-1:0] ig_gen_src;
  wire [7:0] ig_gen_txn;
  wire [2:0] ig_gen_amo_op;
  wire ig_gen_amo_size;
  wire ig_wb_valid;
  logic ig_wb_ready = 1'b0;
  wire [WORDS-1:0] ig_wb_wmask;
  wire [LADDR_W-1:0] ig_wb_laddr;
  wire [CLIENT_W-1:0] ig_wb_src;
  wire [7:0] ig_wb_txn;
  wire np_erro_valid;
  logic np_erro_ready = 1'b0;
  wire [62:0] np_erro_flit;
  wire ig_rej_pulse;

  shn_llc_ingress #(
      .NUM_SLICES  (NUM_SLICES),
      .NUM_SETS    (NUM_SETS),
      .NUM_WAYS    (NUM_WAYS),
      .LINE_BYTES  (LINE_BYTES),
      .NUM_CLIENTS (NUM_CLIENTS),
      .NUM_TRACKERS(NUM_TRACKERS),
      .PADDR_WIDTH (PADDR_WIDTH),
      .SHARERS_EN  (SHARERS_EN)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .slice_id       (4'(SLICE_ID)),
      .np_reqg_valid  (gen_head_valid),
      .np_reqg_flit   (gen_head_flit),
      .np_reqg_pop    (gen_pop),
      .np_reqw_valid  (wb_head_valid),
      .np_reqw_flit   (wb_head_flit),
      .np_reqw_pop    (wb_pop),
      .ig_gen_valid   (ig_gen_valid),
      .ig_gen_ready   (ig_gen_ready),
      .ig_gen_op      (ig_gen_op),
      .ig_gen_gran    (ig_gen_gran),
      .ig_gen_wmask   (ig_gen_wmask),
      .ig_gen_laddr   (ig_gen_laddr),
      .ig_gen_src     (ig_gen_src),
      .ig_gen_txn     (ig_gen_txn),
      .ig_gen_amo_op  (ig_gen_amo_op),
      .ig_gen_amo_size(ig_gen_amo_size),
      .ig_wb_valid    (ig_wb_valid),
      .ig_wb_ready    (ig_wb_ready),
      .ig_wb_wmask    (ig_wb_wmask),
      .ig_wb_laddr    (ig_wb_laddr),
      .ig_wb_src      (ig_wb_src),
      .ig_wb_txn      (ig_wb_txn),
      .np_erro_valid  (np_erro_valid),
      .np_erro_ready  (np_erro_ready),
      .np_erro_flit   (np_erro_flit),
      .ig_rej_pulse   (ig_rej_pulse)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  int errors = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR at %0t: %s", $time, msg);
  endfunction

  // home slice: XOR fold of the 46-bit line address into 4 bits, then mod
  function automatic int home_of(logic [45:0] laddr);
    logic [47:0] wide = {2'b00, laddr};
    logic [ 3:0] fold = 4'd0;
    for (int i = 0; i < 12; i++) fold ^= wide[4*i+:4];
    return int'(fold) % NUM_SLICES;
  endfunction

  function automatic int popcount(logic [31:0] v);
    int n = 0;
    for (int i = 0; i < 32; i++) n += v[i];
    return n;
  endfunction

  function automatic logic [31:0] line_mask();
    return (WORDS == 32) ? 32'hFFFF_FFFF : ((32'd1 << WORDS) - 1);
  endfunction

  function automatic int expected_code(logic [98:0] f);
    int op = int'(f[OP_LSB+:3]);
    bit gran = f[GRAN_BIT];
    logic [31:0] wmask = f[WMASK_LSB+:32];
    logic [45:0] laddr = f[LADDR_LSB+:46];
    int src = int'(f[SRC_LSB+:5]);
    int amo = int'(f[AMO_LSB+:3]);
    bit amosz = f[AMOSZ_BIT];
    bit pair_ok = 1'b0;
    for (int w = 0; w < WORDS; w += 2) if (wmask == (32'd3 << w)) pair_ok = 1'b1;

    if (op == OP_RESERVED) return 6;
    if (src >= NUM_CLIENTS) return 8;
    if (LADDR_W < 46 && (laddr >> LADDR_W) != 0) return 11;
    if (home_of(laddr) != SLICE_ID) return 9;
    if (wmask == 0) return 1;
    if ((wmask & ~line_mask()) != 0) return 12;
    if (gran && wmask != line_mask()) return 2;
    if (op == OP_REQS && !SHARERS_EN) return 4;
    if (op == OP_REQS && !gran) return 3;
    if (op == OP_REQWTDATA && amo == 7) return 7;
    if (op == OP_REQWTDATA && !amosz && popcount(wmask) != 1) return 5;
    if (op == OP_REQWTDATA && amosz && !pair_ok) return 5;
    return CODE_NONE;
  endfunction

  // RspErr: op [3:0] = 4, client [8:4], slice [12:9], txn [20:13], trk [26:21],
  // wmask [58:27], err [62:59]
  function automatic logic [62:0] error_flit(logic [98:0] f, int code);
    logic [62:0] r = '0;
    r[3:0]   = 4'd4;
    r[8:4]   = f[SRC_LSB+:5];
    r[12:9]  = 4'(SLICE_ID);
    r[20:13] = f[TXN_LSB+:8];
    r[58:27] = f[WMASK_LSB+:32];
    r[62:59] = 4'(code);
    return r;
  endfunction

  // ---------------------------------------------------------------------------
  // Request construction
  // ---------------------------------------------------------------------------

  int txn_next = 0;

  function automatic logic [45:0] random_home_laddr(int slice);
    logic [45:0] laddr;
    do begin
      laddr = 46'({$urandom, $urandom});
      if (LADDR_W < 46) laddr &= (46'd1 << LADDR_W) - 1;
    end while (home_of(
        laddr
    ) != slice);
    return laddr;
  endfunction

  function automatic logic [98:0] make_req(int op, bit gran, logic [31:0] wmask, logic [45:0] laddr,
                                           int src, int amo, bit amosz);
    logic [98:0] f = '0;
    f[OP_LSB+:3] = 3'(op);
    f[GRAN_BIT] = gran;
    f[WMASK_LSB+:32] = wmask;
    f[LADDR_LSB+:46] = laddr;
    f[SRC_LSB+:5] = 5'(src);
    f[TXN_LSB+:8] = 8'(txn_next);
    f[AMO_LSB+:3] = 3'(amo);
    f[AMOSZ_BIT] = amosz;
    txn_next++;
    return f;
  endfunction

  // a legal word request of the given opcode
  function automatic logic [98:0] legal_req(int op);
    int w = 2 * $urandom_range(WORDS / 2 - 1);
    if (op == OP_REQS && !SHARERS_EN) op = OP_REQV;
    case (op)
      OP_REQS:
      return make_req(
          op,
          1'b1,
          line_mask(),
          random_home_laddr(
              SLICE_ID
          ),
          $urandom_range(
              NUM_CLIENTS - 1
          ),
          0,
          1'b0
      );
      OP_REQWTDATA:
      if ($urandom_range(1) != 0)
        return make_req(
            op,
            1'b0,
            32'd3 << w,
            random_home_laddr(
                SLICE_ID
            ),
            $urandom_range(
                NUM_CLIENTS - 1
            ),
            $urandom_range(
                6
            ),
            1'b1
        );
      else
        return make_req(
            op,
            1'b0,
            32'd1 << (w + $urandom_range(
                1
            )),
            random_home_laddr(
                SLICE_ID
            ),
            $urandom_range(
                NUM_CLIENTS - 1
            ),
            $urandom_range(
                6
            ),
            1'b0
        );
      default: begin
        bit gran = ($urandom_range(3) == 0);
        return make_req(
            op,
            gran,
            gran ? line_mask() : (($urandom & line_mask()) | 32'd1),
            random_home_laddr(
                SLICE_ID
            ),
            $urandom_range(
                NUM_CLIENTS - 1
            ),
            $urandom_range(
                7
            ),
            1'($urandom_range(
                1))
        );
      end
    endcase
  endfunction

  // Break check k (0-based, in check order) of a request that passes the
  // checks before k. Returns 0 when the configuration cannot fail check k.
  function automatic bit violate(inout logic [98:0] f, input int k);
    logic [31:0] wmask = f[WMASK_LSB+:32];
    case (k)
      0: f[OP_LSB+:3] = 3'd7;
      1: begin
        if (NUM_CLIENTS == 32) return 1'b0;
        f[SRC_LSB+:5] = 5'($urandom_range(31, NUM_CLIENTS));
      end
      2: begin
        if (LADDR_W >= 46) return 1'b0;
        f[LADDR_LSB+$urandom_range(45, LADDR_W)] = 1'b1;
      end
      3: begin
        if (NUM_SLICES == 1) return 1'b0;
        f[LADDR_LSB+:46] =
            random_home_laddr((SLICE_ID + $urandom_range(1, NUM_SLICES - 1)) % NUM_SLICES);
      end
      4: f[WMASK_LSB+:32] = 32'd0;
      5: begin
        if (WORDS == 32) return 1'b0;
        f[WMASK_LSB+$urandom_range(31, WORDS)] = 1'b1;
      end
      6: begin
        f[GRAN_BIT] = 1'b1;
        f[WMASK_LSB+$urandom_range(WORDS-1)] = 1'b0;
        if (f[WMASK_LSB+:32] == 0) f[WMASK_LSB] = 1'b1;
        if (f[WMASK_LSB+:32] == line_mask()) f[WMASK_LSB+1] = 1'b0;
      end
      7: begin
        if (SHARERS_EN) return 1'b0;
        f[OP_LSB+:3] = 3'(OP_REQS);
      end
      8: begin
        if (!SHARERS_EN) return 1'b0;
        f[OP_LSB+:3] = 3'(OP_REQS);
        f[GRAN_BIT]  = 1'b0;
      end
      9: begin
        f[OP_LSB+:3]  = 3'(OP_REQWTDATA);
        f[AMO_LSB+:3] = 3'd7;
      end
      10: begin
        f[OP_LSB+:3]  = 3'(OP_REQWTDATA);
        f[AMO_LSB+:3] = 3'($urandom_range(6));
        f[GRAN_BIT]   = 1'b0;
        if (f[AMOSZ_BIT]) f[WMASK_LSB+:32] = 32'd6;
        else f[WMASK_LSB+:32] = 32'd5;
      end
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Queue heads
  // ---------------------------------------------------------------------------

  logic [98:0] gen_queue[$];
  logic [98:0] wb_queue [$];

  always @(posedge clk) begin
    if (gen_pop) void'(gen_queue.pop_front());
    if (wb_pop) void'(wb_queue.pop_front());
    gen_head_valid <= (gen_queue.size() != 0);
    gen_head_flit  <= (gen_queue.size() != 0) ? gen_queue[0] : '0;
    wb_head_valid  <= (wb_queue.size() != 0);
    wb_head_flit   <= (wb_queue.size() != 0) ? wb_queue[0] : '0;
  end

  // ---------------------------------------------------------------------------
  // Expected outcomes
  // ---------------------------------------------------------------------------

  logic [98:0] exp_gen[$];
  logic [98:0] exp_wb[$];
  logic [62:0] exp_err_gen[$];
  logic [62:0] exp_err_wb[$];
  int sent = 0;
  int rejects_expected = 0;
  int rejects_seen = 0;
  int code_seen[16];

  task automatic push_req(logic [98:0] f);
    int code = expected_code(f);
    bit wb = (f[OP_LSB+:3] == 3'(OP_REQWB));
    if (code != CODE_NONE) begin
      rejects_expected++;
      if (wb) exp_err_wb.push_back(error_flit(f, code));
      else exp_err_gen.push_back(error_flit(f, code));
    end else begin
      if (wb) exp_wb.push_back(f);
      else exp_gen.push_back(f);
    end
    code_seen[code]++;
    if (wb) wb_queue.push_back(f);
    else gen_queue.push_back(f);
    sent++;
  endtask

  // ---------------------------------------------------------------------------
  // Output monitors
  // ---------------------------------------------------------------------------

  int accepted_gen = 0;
  int accepted_wb = 0;

  always @(posedge clk) begin
    if (rst_n && ig_gen_valid && ig_gen_ready) begin
      accepted_gen++;
      if (exp_gen.size() == 0) fail("general request accepted but none expected");
      else begin
        static logic [98:0] f;
        f = exp_gen.pop_front();
        if (ig_gen_op != f[OP_LSB+:3] || ig_gen_gran != f[GRAN_BIT] ||
            ig_gen_wmask != f[WMASK_LSB+:WORDS] || ig_gen_laddr != f[LADDR_LSB+:LADDR_W] ||
            ig_gen_src != f[SRC_LSB+:CLIENT_W] || ig_gen_txn != f[TXN_LSB+:8] ||
            ig_gen_amo_op != f[AMO_LSB+:3] || ig_gen_amo_size != f[AMOSZ_BIT])
          fail($sformatf("general request fields differ, txn %0d", f[TXN_LSB+:8]));
      end
    end
    if (rst_n && ig_wb_valid && ig_wb_ready) begin
      accepted_wb++;
      if (exp_wb.size() == 0) fail("writeback accepted but none expected");
      else begin
        static logic [98:0] f;
        f = exp_wb.pop_front();
        if (ig_wb_wmask != f[WMASK_LSB+:WORDS] || ig_wb_laddr != f[LADDR_LSB+:LADDR_W] ||
            ig_wb_src != f[SRC_LSB+:CLIENT_W] || ig_wb_txn != f[TXN_LSB+:8])
          fail($sformatf("writeback fields differ, txn %0d", f[TXN_LSB+:8]));
      end
    end
    if (rst_n && np_erro_valid && np_erro_ready) begin
      if (exp_err_gen.size() != 0 && exp_err_gen[0] == np_erro_flit) void'(exp_err_gen.pop_front());
      else if (exp_err_wb.size() != 0 && exp_err_wb[0] == np_erro_flit)
        void'(exp_err_wb.pop_front());
      else
        fail($sformatf(
             "RspErr %h (code %0d txn %0d) not expected",
             np_erro_flit,
             np_erro_flit[62:59],
             np_erro_flit[20:13]
             ));
    end
    if (rst_n && ig_rej_pulse) rejects_seen++;
  end

  // ---------------------------------------------------------------------------
  // Ready stalls
  // ---------------------------------------------------------------------------

  int ready_pct = 100;

  always @(posedge clk) begin
    ig_gen_ready  <= ($urandom_range(99) < ready_pct);
    ig_wb_ready   <= ($urandom_range(99) < ready_pct);
    np_erro_ready <= ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string when);
    int guard = 0;
    while ((gen_queue.size() + wb_queue.size() + exp_gen.size() + exp_wb.size() +
            exp_err_gen.size() + exp_err_wb.size()) != 0 && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    cycles(4);
    if (exp_gen.size() + exp_wb.size() + exp_err_gen.size() + exp_err_wb.size() != 0)
      fail($sformatf(
           "%s: %0d outcomes missing",
           when,
           exp_gen.size() + exp_wb.size() + exp_err_gen.size() + exp_err_wb.size()
           ));
    if (rejects_seen != rejects_expected)
      fail($sformatf("%s: %0d reject pulses, expected %0d", when, rejects_seen, rejects_expected));
  endtask

  // every code alone, then with every later check also failing
  task automatic directed_codes();
    int ops[7] = '{OP_REQV, OP_REQS, OP_REQWT, OP_REQO, OP_REQWTDATA, OP_REQODATA, OP_REQWB};
    for (int k = 0; k < NUM_CHECKS; k++) begin
      for (int n = 0; n < 20; n++) begin
        logic [98:0] f = legal_req(ops[n%7]);
        if (!violate(f, k)) break;
        if (expected_code(f) != CHECK_CODE[k])
          fail($sformatf("reference gives %0d for check %0d", expected_code(f), k + 1));
        push_req(f);
      end
      for (int n = 0; n < 20; n++) begin
        logic [98:0] f = legal_req(ops[n%7]);
        for (int j = NUM_CHECKS - 1; j > k; j--) if ($urandom_range(1) != 0) void'(violate(f, j));
        if (!violate(f, k)) break;
        push_req(f);
      end
    end
  endtask

  task automatic random_requests(int n);
    for (int i = 0; i < n; i++) begin
      logic [98:0] f;
      int op = $urandom_range(7);
      if ($urandom_range(3) != 0) f = legal_req(op == OP_RESERVED ? OP_REQV : op);
      else begin
        f = make_req(
            op,
            1'($urandom_range(
                1
            )),
            $urandom >> $urandom_range(
                31
            ),
            46'({$urandom, $urandom} >> $urandom_range(
                20
            )),
            $urandom_range(
                31
            ),
            $urandom_range(
                7
            ),
            1'($urandom_range(
                1))
        );
        f[LADDR_LSB+:46] = ($urandom_range(1) != 0) ? random_home_laddr(SLICE_ID) :
            f[LADDR_LSB+:46];
      end
      push_req(f);
      if ($urandom_range(3) == 0) @(posedge clk);
    end
  endtask

  // back-to-back legal requests on both queues with the tracker always ready
  task automatic throughput();
    int start_gen = accepted_gen;
    int start_wb = accepted_wb;
    longint t0;
    ready_pct = 100;
    cycles(4);
    for (int i = 0; i < 200; i++) begin
      push_req(legal_req(OP_REQV + (i % 6)));
      push_req(legal_req(OP_REQWB));
    end
    t0 = $time;
    for (int i = 0; i < 1000; i++) begin
      if (accepted_gen - start_gen >= 200 && accepted_wb - start_wb >= 200) break;
      @(posedge clk);
    end
    if (($time - t0) / 10 > 204)
      fail($sformatf("200 requests per queue took %0d cycles", ($time - t0) / 10));
    $display("ingress: 200 requests per queue in %0d cycles", ($time - t0) / 10);
  endtask

  initial begin
    cycles(3);
    rst_n <= 1'b1;

    // the worked example of the address mapping
    if (NUM_SLICES == 8 && home_of(46'h48D159) != 4) fail("home function example");

    // a request in the first cycle after reset
    push_req(legal_req(OP_REQV));
    drain("first request");

    ready_pct = 100;
    directed_codes();
    drain("directed codes, no stalls");

    ready_pct = 40;
    directed_codes();
    drain("directed codes, stalls");

    for (int r = 0; r < 4; r++) begin
      ready_pct = $urandom_range(20, 100);
      random_requests(3000);
      drain("random requests");
    end

    throughput();
    drain("throughput");

    for (int c = 0; c < 16; c++)
    if (code_seen[c] != 0) $display("ingress: code %0d x %0d", c, code_seen[c]);
    for (int k = 0; k < NUM_CHECKS; k++) begin
      static logic [98:0] f;
      f = legal_req(OP_REQV);
      if (violate(f, k) && code_seen[CHECK_CODE[k]] == 0)
        fail($sformatf("code %0d never produced", CHECK_CODE[k]));
    end

    $display("ingress: %0d requests, %0d refused", sent, rejects_seen);
    errors += shn_tb_verdict_pkg::assert_failures();
    if (errors == 0) begin
      $display("PASS tb_ingress");
      $finish;
    end else begin
      $display("FAIL tb_ingress (%0d errors)", errors);
      $fatal(1);
    end
  end

  // watchdog
  int cycle_count = 0;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > 2000000) begin
      $display("FAIL tb_ingress (watchdog at cycle %0d)", cycle_count);
      $fatal(1);
    end
  end

endmodule
