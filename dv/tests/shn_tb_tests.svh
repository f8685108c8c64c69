// ============================================================================
// shn_tb_tests.svh : top-level tests, included in shn_tb_top
// ============================================================================

// ---------------------------------------------------------------------------
// Client roles
// ---------------------------------------------------------------------------
localparam int NUM_ACC = NC - NUM_MESI - NUM_GPU;

function automatic int acc_id(int k);
  return NUM_MESI + NUM_GPU + (k % NUM_ACC);
endfunction

function automatic int gpu_id(int k);
  return NUM_MESI + (k % NUM_GPU);
endfunction

function automatic int mesi_id(int k);
  return k % NUM_MESI;
endfunction

// acc_id wraps, so a test that needs n distinct accelerators checks first
function automatic bit lacks_acc(int n);
  if (NUM_ACC >= n) return 0;
  fail($sformatf("test needs %0d distinct accelerators, the build has %0d", n, NUM_ACC));
  return 1;
endfunction

// A role that only loads can go to a GPU client, whose loads are ReqV, once
// the accelerators run out. -1 when the build has neither.
function automatic int reader_id(int k);
  if (k < NUM_ACC) return acc_id(k);
  if (k - NUM_ACC < NUM_GPU) return gpu_id(k - NUM_ACC);
  return -1;
endfunction

string test_name = "test_smoke";
string run_name;
string figure = "";
bit    figure_fail = 0;

// ---------------------------------------------------------------------------
// Addresses
// ---------------------------------------------------------------------------
// n-th line homed at slice s in set `set`
function automatic bit [45:0] line_at(int s, int set, int n);
  int found = 0;
  for (longint hi = 1; hi < 100000; hi++) begin
    bit [45:0] la = 46'((hi << SET_W) | longint'(set));
    if (home_of(la) == s) begin
      if (found == n) return la;
      found++;
    end
  end
  return 0;
endfunction

function automatic bit [31:0] wbit(int w);
  return 32'd1 << w;
endfunction

function automatic bit [31:0] all_words();
  return line_mask();
endfunction

// ---------------------------------------------------------------------------
// Commands
// ---------------------------------------------------------------------------
function automatic void rd(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_READ, la, m);
endfunction

function automatic void wr(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_WRITE, la, m);
endfunction

function automatic void wr_be(int c, bit [45:0] la, bit [31:0] m, bit [3:0] be);
  cmd_maker::put_be(c, CMD_WRITE, la, m, be);
endfunction

function automatic void own(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_OWN, la, m);
endfunction

function automatic void ownd(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_OWN_DATA, la, m);
endfunction

function automatic void lwr(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_LOCAL_WR, la, m);
endfunction

function automatic void wb(int c, bit [45:0] la, bit [31:0] m);
  cmd_maker::put(c, CMD_WB, la, m);
endfunction

function automatic void share(int c, bit [45:0] la);
  cmd_maker::put(c, CMD_SHARE, la, all_words());
endfunction

function automatic void amo(int c, bit [45:0] la, int w, bit [2:0] op, bit size, bit [63:0] opd,
                            bit [63:0] cmpv);
  cmd_maker::put_amo(c, la, w, op, size, opd, cmpv);
endfunction

function automatic void raw(int c, bit [2:0] op, bit gran, bit [45:0] la, bit [31:0] m, int src,
                            bit [2:0] aop, bit asz);
  cmd_maker::put_raw(c, op, gran, la, m, src, aop, asz);
endfunction

function automatic void fence(int c);
  cmd_maker::put(c, CMD_FENCE, 0, 0);
endfunction

function automatic bit all_idle();
  for (int c = 0; c < NC; c++) if (!client_idle(c)) return 0;
  return in_flight() == 0 && u_net.queued() == 0;
endfunction

bit idle_now = 0;
bit hang_seen = 0;
int hang_limit = 400000;
int idle_wait = 0;

// The client and network state settles at the rising edge, so it is sampled
// at the falling one, where no process of the testbench changes it.
always @(negedge clk) idle_now <= all_idle();

always @(posedge clk) begin
  if (hang_seen) begin
    hang_seen <= 0;
    fail($sformatf(
         "traffic did not drain in %0d cycles, %0d requests in flight", hang_limit, in_flight()));
    foreach (reqs[rk]) $display("  in flight: %s committed %0d", rname(rk), reqs[rk].committed);
  end
end

// idle for four cycles in a row, so a command queued this cycle is seen
int idle_run = 0;
always @(posedge clk) idle_run <= idle_now ? idle_run + 1 : 0;

task automatic wait_idle();
  idle_wait = 0;
  do begin
    @(posedge clk);
    idle_wait++;
  end while (!(idle_run >= 4 && idle_wait >= 4) && idle_wait < hang_limit);
  if (idle_run < 4) hang_seen = 1;
endtask

task automatic cycles(int n);
  repeat (n) @(posedge clk);
endtask

function automatic void g_cli_acc_knobs(int c, int stall, int max_out);
  knob_stall[c]   = stall;
  knob_max_out[c] = max_out;
endfunction

function automatic void g_mem_rerr(int s, bit [45:0] la, bit [3:0] beats);
  if (beats == 0) axi_rerr.delete(longint'(la));
  else axi_rerr[longint'(la)] = beats;
endfunction

function automatic bit [31:0] g_mem_peek(int s, bit [45:0] la, int w);
  return mem_peek_word(la, w);
endfunction

// ---------------------------------------------------------------------------
// APB
// ---------------------------------------------------------------------------
function automatic logic [11:0] sreg(int s, logic [6:0] off);
  return 12'h400 + 12'(s) * 12'h080 + 12'(off);
endfunction

task automatic apb_rd(input logic [11:0] a, output logic [31:0] d);
  u_apb.read(a, d);
endtask

task automatic apb_wr(input logic [11:0] a, input logic [31:0] d);
  u_apb.write(a, d);
endtask

// ---------------------------------------------------------------------------
// Reset and end of test
// ---------------------------------------------------------------------------
task automatic do_reset();
  rst_n = 0;
  cycles(8);
  @(negedge clk);
  rst_n = 1;
endtask

// ---------------------------------------------------------------------------
// Reset of one client alone
// ---------------------------------------------------------------------------
// The client is quiesced first. In phase A it keeps returning FWD credits,
// and its link level falls only once none of its requests is outstanding.
// The level stays low for at least 3 cycles and rises again with no FWD
// credit returned (phase B). Quiet rises no earlier than 4 cycles after that
// rise, once every forward it took is answered and none of its requests is
// outstanding. The link log of the client must run from the start of the
// test.
int alone_client = -1;
int alone_phase = 0;
int alone_count = 0;

always @(negedge clk) begin
  if (alone_client >= 0) begin
    automatic int c = alone_client;
    if (!(cli_quiesce[c] && cli_rst_n[c])) begin
      alone_phase = 0;
    end else begin
      case (alone_phase)
        0: begin
          alone_phase = 1;
          alone_count = 0;
        end
        1: begin
          if (!c_rdy_o[c]) begin
            if (cli_taken[c] != 0)
              fail($sformatf(
                   "client %0d link level fell on quiesce with %0d requests outstanding",
                   c,
                   cli_taken[c]
                   ));
            alone_phase = 2;
            alone_count = 1;
          end
        end
        2: begin
          if (c_rdy_o[c]) begin
            if (alone_count < 3)
              fail($sformatf(
                   "client %0d link level low for %0d cycles on quiesce, at least 3 required",
                   c,
                   alone_count
                   ));
            alone_phase = 3;
            alone_count = 0;
          end else begin
            alone_count++;
          end
        end
        3: begin
          alone_count++;
          if (c_fwd_crd[c])
            fail($sformatf("client %0d returned a FWD credit in phase B of quiesce", c));
        end
        default: ;
      endcase
      if (cli_quiet[c] && (alone_phase != 3 || alone_count < 4))
        fail($sformatf(
             "client %0d quiet in phase %0d, %0d cycles after its level rose",
             c,
             alone_phase,
             alone_count
             ));
    end
  end
end

// forwards delivered to client c that it has not answered
function automatic int fwd_unanswered(int c);
  bit used[int];
  int open = 0;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    bit found = 0;
    if (!(u_net.log_q[c][i].to_client && u_net.log_q[c][i].cls == 0)) continue;
    foreach (u_net.log_q[c][j]) begin
      flit_t a = u_net.log_q[c][j].f;
      bit rsp, dat;
      if (found || used.exists(
              j
          ) || u_net.log_q[c][j].to_client || u_net.log_q[c][j].t < u_net.log_q[c][i].t)
        continue;
      rsp = u_net.log_q[c][j].cls == 2 && a[RSP_OP_LSB+:4] >= RSP_FWDACK && a[RSP_OP_LSB+:4] <= RSP_NOTOWNER &&
          a[RSP_TRK_LSB+:6] == f[FWD_TRK_LSB+:6] && a[RSP_SLICE_LSB+:4] == f[FWD_SLICE_LSB+:4];
      dat = u_net.log_q[c][j].cls == 3 && a[DAT_OP_LSB+:3] == DAT_FWDDATA && a[DAT_LAST_LSB] &&
          a[DAT_TRK_LSB+:6] == f[FWD_TRK_LSB+:6] && a[DAT_SLICE_LSB+:4] == f[FWD_SLICE_LSB+:4];
      if (rsp || dat) begin
        used[j] = 1;
        found   = 1;
      end
    end
    if (!found) open++;
  end
  return open;
endfunction

// Quiesce client c, reset it alone for len cycles once it is quiet, and
// lower quiesce late cycles after the release.
task automatic reset_alone(int c, int len, int late);
  int n = 0;
  int open;
  checks++;
  if (!u_net.log_en[c]) fail($sformatf("client %0d reset alone without its link log", c));
  @(negedge clk);
  alone_client   = c;
  cli_quiesce[c] = 1;
  while (!cli_quiet[c] && n < 4000) begin
    @(negedge clk);
    n++;
  end
  checks++;
  if (!cli_quiet[c]) fail($sformatf("client %0d quiet still low %0d cycles after quiesce", c, n));
  open = fwd_unanswered(c);
  if (open != 0) fail($sformatf("client %0d quiet with %0d forwards it took unanswered", c, open));
  if (cli_taken[c] != 0)
    fail($sformatf("client %0d quiet with %0d requests outstanding", c, cli_taken[c]));
  cli_reset[c] = 1;
  repeat (len) @(negedge clk);
  cli_reset[c] = 0;
  repeat (late) @(negedge clk);
  cli_quiesce[c] = 0;
  alone_client   = -1;
endtask

task automatic wait_links();
  int n = 0;
  while (!(&s_rdy_o) && n < NUM_SETS + 100) begin
    @(posedge clk);
    n++;
  end
  if (!(&s_rdy_o)) fail($sformatf("slice link-ready still low %0d cycles after reset", n));
  cycles(4);
endtask

// every owner writes back, then a checker reads every touched word
task automatic final_check();
  int chk = acc_id(0);
  bit [45:0] lines[$];
  for (int c = 0; c < NC; c++) cmd_maker::put(c, CMD_FLUSH, 0, 0);
  wait_idle();
  foreach (bel_own[key])
    fail($sformatf(
         "client %0d still owns line %0h word %0d after the flush", bel_own[key], key >> 5, key & 31
         ));
  foreach (touched_lines[la]) lines.push_back(46'(la));
  foreach (lines[i]) begin
    rd(chk, lines[i], all_words());
    if (i % 8 == 7) wait_idle();
  end
  wait_idle();
  for (int c = 0; c < NC; c++)
    foreach (fout[c][i])
      fail($sformatf(
           "forward to client %0d from slice %0d tracker %0d never answered",
           c,
           fout[c][i].slice,
           fout[c][i].trk
           ));
  foreach (fexp[rk])
    foreach (fexp[rk][i])
      fail($sformatf("%s: forward to client %0d never sent", rname(rk), fexp[rk][i].dst));
  for (int c = 0; c < NC; c++)
    if (c_proto_err[c]) fail($sformatf("client %0d unit raised its protocol error", c));

  // every credit of a quiet link is back at the network
  cycles(40);
  for (int s = 0; s < NS; s++) begin
    if (!(s_rdy_o[s] && s_rdy_i[s])) begin
      fail($sformatf("slice %0d link is down at the end of the test", s));
      continue;
    end
    for (int k = 0; k < 4; k++) begin
      checks++;
      if (u_net.s_tx_crd[s][k] != CREDIT_DEPTH[k])
        fail($sformatf(
             "slice %0d: the network holds %0d credits of %s on a quiet link, the buffer has %0d entries",
             s,
             u_net.s_tx_crd[s][k],
             credit_name(
                 k
             ),
             CREDIT_DEPTH[k]
             ));
    end
  end
endtask

task automatic finish_test();
  string res;
  int asserts = shn_tb_verdict_pkg::assert_failures();
  if (checks == 0) fail("no check ran");
  res = (errors == 0 && asserts == 0 && !figure_fail) ? "PASS" : "FAIL";
  $display("TEST %s %s %s", test_name, res, figure);
  $display(
      "  %0d checks, %0d errors, %0d commits, %0d requests, %0d forwards (%0d RvkO, %0d Inv, %0d eviction)",
      checks, errors, n_commit, n_done, n_fwd, n_rvk, n_inv, n_evict_fwd);
  report_streams($test$plusargs("stream_log"));
  $finish;
endtask

// ---------------------------------------------------------------------------
// Forward count expectations for directed rows
// ---------------------------------------------------------------------------
longint unsigned mark_fwd, mark_rvk, mark_inv;

function automatic void mark();
  mark_fwd = n_fwd;
  mark_rvk = n_rvk;
  mark_inv = n_inv;
endfunction

task automatic expect_msgs(string row, int fwd, int rvk, int inv);
  wait_idle();
  checks++;
  if (int'(n_fwd - mark_fwd) != fwd || int'(n_rvk - mark_rvk) != rvk || int'(n_inv - mark_inv) != inv)
    fail($sformatf(
         "%s: %0d forwards, %0d RvkO, %0d Inv sent; the row needs %0d, %0d, %0d",
         row,
         n_fwd - mark_fwd,
         n_rvk - mark_rvk,
         n_inv - mark_inv,
         fwd,
         rvk,
         inv
         ));
  mark();
endtask

// ---------------------------------------------------------------------------
// test_smoke
// ---------------------------------------------------------------------------
task automatic test_smoke();
  int a = acc_id(0);
  bit [45:0] la = line_at(0, 1, 0);
  rd(a, la, wbit(0));
  wr(a, la, wbit(1) | wbit(2));
  rd(a, la, all_words());
  own(a, la, wbit(5));
  fence(a);
  lwr(a, la, wbit(5));
  rd(a, la, wbit(5));
  wb(a, la, wbit(5));
  rd(a, la, all_words());
  wait_idle();
endtask

// ---------------------------------------------------------------------------
// test_home_actions: every row of the home action table
// ---------------------------------------------------------------------------
// With two accelerators the third requester is b, and the row that needs
// three distinct clients takes its two-client form.
task automatic test_home_actions();
  int a = acc_id(0), b = acc_id(1), c = (NUM_ACC >= 3) ? acc_id(2) : acc_id(1);
  bit [45:0] la;
  int n = 0;
  mark();

  // ReqV rows
  la = line_at(0, 2, n++);
  rd(a, la, wbit(0));
  expect_msgs("ReqV I", 0, 0, 0);
  rd(b, la, wbit(1));
  expect_msgs("ReqV V", 0, 0, 0);
  own(b, la, wbit(3));
  expect_msgs("ReqO V", 0, 0, 0);
  rd(a, la, wbit(2));
  expect_msgs("ReqV O unowned", 0, 0, 0);
  rd(a, la, wbit(3) | wbit(4));
  expect_msgs("ReqV O owned", 1, 0, 0);
  if (SHARERS_EN) begin
    bit [45:0] ls;
    ls = line_at(0, 3, n++);
    share(c, ls);
    expect_msgs("ReqS I", 0, 0, 0);
    rd(a, ls, wbit(7));
    expect_msgs("ReqV S", 0, 0, 0);
  end

  // ReqS rows
  if (SHARERS_EN) begin
    la = line_at(0, 4, n++);
    rd(a, la, wbit(0));
    share(a, la);
    expect_msgs("ReqS V", 0, 0, 0);
    share(b, la);
    expect_msgs("ReqS S", 0, 0, 0);
    la = line_at(0, 5, n++);
    ownd(c, la, all_words());
    expect_msgs("ReqO+data I", 0, 0, 0);
    lwr(c, la, all_words());
    share(a, la);
    expect_msgs("ReqS O one S-capable owner", 1, 0, 0);
    la = line_at(0, 6, n++);
    ownd(b, la, 32'h0000_00F0);
    ownd(c, la, 32'h0000_0F00);
    fence(b);
    fence(c);
    lwr(b, la, 32'h0000_00F0);
    lwr(c, la, 32'h0000_0F00);
    expect_msgs("setup", 0, 0, 0);
    share(a, la);
    expect_msgs("ReqS O two owners", 2, 2, 0);
    la = line_at(0, 7, n++);
    ownd(b, la, 32'h0000_000F);
    expect_msgs("setup", 0, 0, 0);
    share(a, la);
    expect_msgs("ReqS O partly owned", 1, 1, 0);
  end

  // ReqWT rows
  la = line_at(0, 8, n++);
  wr(a, la, wbit(1));
  expect_msgs("ReqWT I", 0, 0, 0);
  wr(a, la, wbit(2));
  expect_msgs("ReqWT V", 0, 0, 0);
  if (SHARERS_EN) begin
    share(b, la);
    expect_msgs("setup", 0, 0, 0);
    wr(b, la, wbit(3));
    expect_msgs("ReqWT S requester only", 0, 0, 0);
    share(b, la);
    share(c, la);
    expect_msgs("setup", 0, 0, 0);
    wr(a, la, wbit(4));
    expect_msgs("ReqWT S other sharers", 2, 0, 2);
  end
  own(b, la, wbit(9));
  expect_msgs("ReqO V", 0, 0, 0);
  wr(a, la, wbit(10));
  expect_msgs("ReqWT O unowned", 0, 0, 0);
  wr(a, la, wbit(9) | wbit(11));
  expect_msgs("ReqWT O owned", 1, 1, 0);

  // ReqO rows
  la = line_at(0, 9, n++);
  own(a, la, wbit(0));
  expect_msgs("ReqO I", 0, 0, 0);
  own(b, la, wbit(1));
  expect_msgs("ReqO O unowned", 0, 0, 0);
  own(c, la, wbit(0) | wbit(2));
  expect_msgs("ReqO O owned", 1, 0, 0);
  if (SHARERS_EN) begin
    la = line_at(0, 10, n++);
    share(b, la);
    share(c, la);
    expect_msgs("setup", 0, 0, 0);
    own(a, la, wbit(5));
    expect_msgs("ReqO S other sharers", 2, 0, 2);
    la = line_at(0, 11, n++);
    share(a, la);
    expect_msgs("setup", 0, 0, 0);
    own(a, la, all_words());
    expect_msgs("ReqO S requester only", 0, 0, 0);
  end

  // ReqO+data rows
  la = line_at(0, 12, n++);
  ownd(a, la, wbit(0));
  expect_msgs("ReqO+data I", 0, 0, 0);
  fence(a);
  lwr(a, la, wbit(0));
  ownd(b, la, wbit(1));
  expect_msgs("ReqO+data O unowned", 0, 0, 0);
  if (NUM_ACC >= 3) begin
    ownd(c, la, wbit(0) | wbit(1) | wbit(2));
    expect_msgs("ReqO+data O owned", 2, 0, 0);
  end else begin
    ownd(b, la, wbit(0) | wbit(2));
    expect_msgs("ReqO+data O owned", 1, 0, 0);
  end
  if (SHARERS_EN) begin
    la = line_at(0, 13, n++);
    share(b, la);
    share(a, la);
    expect_msgs("setup", 0, 0, 0);
    ownd(a, la, all_words());
    expect_msgs("ReqO+data S upgrade", 1, 0, 1);
  end

  // ReqWT+data rows
  la = line_at(0, 14, n++);
  amo(a, la, 3, AMO_ADD, 0, 5, 0);
  expect_msgs("ReqWT+data I", 0, 0, 0);
  amo(b, la, 3, AMO_ADD, 0, 7, 0);
  expect_msgs("ReqWT+data V", 0, 0, 0);
  if (SHARERS_EN) begin
    share(c, la);
    expect_msgs("setup", 0, 0, 0);
    amo(a, la, 4, AMO_SWAP, 0, 9, 0);
    expect_msgs("ReqWT+data S", 1, 0, 1);
  end
  ownd(c, la, wbit(6));
  fence(c);
  lwr(c, la, wbit(6));
  expect_msgs("setup", 0, 0, 0);
  amo(a, la, 6, AMO_UMAX, 0, 32'h8000_0000, 0);
  expect_msgs("ReqWT+data O owned", 1, 1, 0);

  // ReqWB rows
  la = line_at(0, 15, n++);
  raw(a, REQ_WB, GRAN_WORD, la, wbit(0), -1, 0, 0);
  expect_msgs("ReqWB I", 0, 0, 0);
  rd(a, la, wbit(0));
  raw(a, REQ_WB, GRAN_WORD, la, wbit(0), -1, 0, 0);
  expect_msgs("ReqWB V", 0, 0, 0);
  ownd(a, la, wbit(2) | wbit(3));
  fence(a);
  lwr(a, la, wbit(2) | wbit(3));
  wb(a, la, wbit(2) | wbit(3));
  expect_msgs("ReqWB O owned", 0, 0, 0);
  ownd(b, la, wbit(4));
  expect_msgs("setup", 0, 0, 0);
  raw(a, REQ_WB, GRAN_WORD, la, wbit(4), -1, 0, 0);
  expect_msgs("ReqWB O owned by another", 0, 0, 0);
  rd(a, la, all_words());
  expect_msgs("ReqV O owned", 1, 0, 0);
endtask

// ---------------------------------------------------------------------------
// test_errors: every ingress check and ERR_OWNED
// ---------------------------------------------------------------------------
task automatic test_errors();
  int a = acc_id(0);
  bit [45:0] la = line_at(0, 1, 0);
  bit [45:0] lo = line_at(NS > 1 ? 1 : 0, 1, 0);
  longint rej0, rej1;
  int want;
  bit [31:0] over = (WORDS == 32) ? 32'd0 : wbit(WORDS);
  rej_total(rej0);
  raw(a, 3'd7, GRAN_WORD, la, wbit(0), -1, 0, 0);
  raw(a, REQ_V, GRAN_WORD, la, wbit(0), NC < 32 ? NC : -1, 0, 0);
  raw(a, REQ_V, GRAN_WORD, la | (46'd1 << 45), wbit(0), -1, 0, 0);
  raw(a, REQ_V, GRAN_WORD, la, 0, -1, 0, 0);
  if (over != 0) raw(a, REQ_V, GRAN_WORD, la, wbit(0) | over, -1, 0, 0);
  raw(a, REQ_V, GRAN_LINE, la, wbit(0), -1, 0, 0);
  raw(a, REQ_S, GRAN_LINE, la, all_words(), -1, 0, 0);
  raw(a, REQ_S, GRAN_WORD, la, all_words(), -1, 0, 0);
  raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(0), -1, 3'd7, 0);
  raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(0) | wbit(1), -1, AMO_ADD, 0);
  raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(1) | wbit(2), -1, AMO_ADD, 1);
  raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(1), -1, AMO_ADD, 1);
  wait_idle();
  if (NS > 1) begin
    u_net.misroute[a] = 0;
    raw(a, REQ_V, GRAN_WORD, lo, wbit(0), -1, 0, 0);
    wait_idle();
  end

  // the owner names its own word
  ownd(a, la, wbit(5));
  fence(a);
  raw(a, REQ_V, GRAN_WORD, la, wbit(5) | wbit(6), -1, 0, 0);
  raw(a, REQ_O, GRAN_WORD, la, wbit(5), -1, 0, 0);
  raw(a, REQ_WT, GRAN_WORD, la, wbit(5), -1, 0, 0);
  if (SHARERS_EN) raw(a, REQ_S, GRAN_LINE, la, all_words(), -1, 0, 0);
  wait_idle();
  rej_total(rej1);
  want = 9 + (NC < 32) + (over != 0) + (SHARERS_EN ? 0 : 1) + (NS > 1);
  checks++;
  if (rej1 - rej0 != longint'(want))
    fail($sformatf(
         "CNT_REJ rose by %0d over all slices, %0d requests were refused", rej1 - rej0, want));
endtask

task automatic rej_total(output longint n);
  logic [31:0] d;
  n = 0;
  for (int s = 0; s < NS; s++) begin
    apb_rd(sreg(s, SREG_CNT_REJ), d);
    n += longint'(d);
  end
endtask

// ---------------------------------------------------------------------------
// test_atomics: every operation at both sizes
// ---------------------------------------------------------------------------
task automatic test_atomics();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] la = line_at(0, 3, 0);
  for (int op = 0; op < 7; op++) begin
    for (int sz = 0; sz < 2; sz++) begin
      for (int k = 0; k < 6; k++) begin
        int w = sz ? 2 * main_rng().range(WORDS / 2 - 1) : main_rng().range(WORDS - 1);
        bit [63:0] opd = {main_rng().next(), main_rng().next()};
        bit [63:0] cmpv = {main_rng().next(), main_rng().next()};
        if (op == AMO_CAS && k % 2 == 0) cmpv = {sh_get(la, w + 1), sh_get(la, w)};
        if (k == 3) opd = 64'hFFFF_FFFF_FFFF_FFFF;
        if (k == 4) opd = 64'h8000_0000_8000_0000;
        amo((k % 2) ? a : b, la, w, 3'(op), 1'(sz), opd, cmpv);
        wait_idle();
      end
    end
  end
  // back to back on one word
  for (int k = 0; k < 40; k++) amo(a, la, 7, AMO_ADD, 0, k, 0);
  for (int k = 0; k < 40; k++) amo(b, la, 7, AMO_SMAX, 0, main_rng().next(), 0);
  wait_idle();
endtask

// ---------------------------------------------------------------------------
// Random mixed traffic
// ---------------------------------------------------------------------------
bit [45:0] pool[$];

// lines held out of the pool while a test works on them through the door
bit pool_hold[longint];

function automatic void make_pool(int lines, int sets);
  pool.delete();
  for (int i = 0; i < lines; i++)
  pool.push_back(line_at(i % NS, (i * 7) % sets, i / (NS * sets) + i % 3));
endfunction

function automatic bit [31:0] rand_mask(rand_stream rng);
  int w = rng.range(WORDS - 1);
  case (rng.range(
      3
  ))
    0: return wbit(w);
    1: return wbit(w) | wbit((w + 1) % WORDS);
    2: return rng.next() & all_words() | wbit(w);
    default: return all_words();
  endcase
endfunction

// +no_amo leaves atomics out, to look past a known atomic fault when
// diagnosing; no listed test uses it
bit no_amo = $test$plusargs("no_amo");

function automatic void random_cmd(int c, bit allow_s);
  rand_stream rng = client_rng(c);
  bit [45:0] la = pool[rng.range(pool.size()-1)];
  int kind;
  int r;
  while (pool_hold.exists(longint'(la))) la = pool[rng.range(pool.size()-1)];
  r = rng.range(99);
  if (no_amo)
    while ((c < NUM_MESI && r >= 80 && r < 90) || (c >= NUM_MESI && c < NUM_MESI + NUM_GPU && r >= 75 && r < 90)
                       || (c >= NUM_MESI + NUM_GPU && r >= 78 && r < 86))
    r = rng.range(99);
  if (c < NUM_MESI) begin
    kind = (r < 40) ? CMD_READ : (r < 80) ? CMD_WRITE : (r < 90) ? CMD_AMO : CMD_EVICT;
    cmd_maker::put(c, kind, la, (kind == CMD_AMO) ? wbit(rng.range(WORDS - 1)) : rand_mask(rng));
    return;
  end
  if (c < NUM_MESI + NUM_GPU) begin
    if (r < 45) rd(c, la, rand_mask(rng));
    else if (r < 75) wr_be(c, la, rand_mask(rng), 4'(rng.range(1, 15)));
    else if (r < 90)
      amo(c, la, rng.range(WORDS - 1), 3'(rng.range(6)), 0, rng.next(), sh_get(la, 0));
    else cmd_maker::put(c, (r < 95) ? CMD_ACQUIRE : CMD_RELEASE, 0, 0);
    return;
  end
  if (r < 25) rd(c, la, rand_mask(rng));
  else if (r < 40) wr_be(c, la, rand_mask(rng), 4'(rng.range(1, 15)));
  else if (r < 50) own(c, la, rand_mask(rng));
  else if (r < 60) ownd(c, la, rand_mask(rng));
  else if (r < 68) lwr(c, la, all_words());
  else if (r < 78) wb(c, la, rand_mask(rng));
  else if (r < 86) begin
    int w = 2 * rng.range(WORDS / 2 - 1);
    amo(c, la, w, 3'(rng.range(6)), 1'(rng.range(1)), {rng.next(), rng.next()}, {
        sh_get(la, w + 1), sh_get(la, w)});
  end else if (r < 93 && allow_s && SHARERS_EN) share(c, la);
  else if (r < 96) cmd_maker::put(c, CMD_DROP_S, la, 0);
  else rd(c, la, all_words());
endfunction

task automatic run_random(int ops, int lines, int sets);
  make_pool(lines, sets);
  drive_random(ops);
endtask

// ops random commands per client on the present pool
task automatic drive_random(int ops);
  int left [NC];
  bit more;
  for (int c = 0; c < NC; c++) left[c] = ops;
  do begin
    @(negedge clk);
    more = 0;
    for (int c = 0; c < NC; c++) begin
      if (left[c] > 0 && cmd_q[c].size() < 4) begin
        random_cmd(c, 1);
        left[c]--;
      end
      if (left[c] > 0) more = 1;
    end
  end while (more);
  wait_idle();
endtask

task automatic test_random();
  int ops = 400, lines = 24;
  void'($value$plusargs("ops=%d", ops));
  void'($value$plusargs("lines=%d", lines));
  run_random(ops, lines, NUM_SETS < 8 ? NUM_SETS : 8);
endtask

// ---------------------------------------------------------------------------
// Target: throughput under the uniform hit mix
// ---------------------------------------------------------------------------
// Each client takes the type furthest behind its share among those it can
// issue now. Only ReqWB hands ownership back, so an equal mix leaves one
// more owned word for every round of types. The lines fill slice 0 up to 64
// per client and the window is kept at 10,000 cycles, so the unowned words
// last the whole run. The accelerator-only build ends with most of its words
// owned.
localparam int TPUT_KINDS = SHARERS_EN ? 7 : 6;
localparam int TPUT_TRIES = 32;
localparam string TPUT_NAMES[7] = '{
    "ReqV",
    "ReqS",
    "ReqWT",
    "ReqO",
    "ReqWT+data",
    "ReqO+data",
    "ReqWB"
};

bit     [45:0] own_lines[NC] [$];
bit     [45:0] shr_lines[NC] [$];
longint        tput_held[NC] [$];
int            tput_sent[ 8];

task automatic test_target_throughput();
  int sl_per = SHARERS_EN ? 6 : 0;
  int lines_per = NUM_SETS * NUM_WAYS / NUM_ACC - sl_per;
  int n = 0;
  longint unsigned c0, r0, c1, r1;
  longint unsigned op0[8], wait0[2], none0;
  real tput;
  string mix = "", counts = "";
  bit mix_off = 0;
  int owned = 0;
  if (lines_per > 64) lines_per = 64;
  u_net.stall_pct = 0;
  u_net.crd_pct   = 0;
  u_net.max_lat   = 0;
  for (int k = 0; k < NUM_ACC; k++) begin
    int c = acc_id(k);
    for (int i = 0; i < lines_per; i++) begin
      own_lines[c].push_back(line_at(0, n % NUM_SETS, n / NUM_SETS));
      n++;
    end
    for (int i = 0; i < sl_per; i++) begin
      shr_lines[c].push_back(line_at(0, n % NUM_SETS, n / NUM_SETS));
      n++;
    end
  end
  for (int k = 0; k < NUM_ACC; k++) begin
    int c = acc_id(k);
    foreach (own_lines[c][i]) rd(c, own_lines[c][i], all_words());
    foreach (shr_lines[c][i]) rd(c, shr_lines[c][i], all_words());
  end
  wait_idle();
  for (int c = 0; c < NC; c++) g_cli_acc_knobs(c, 0, 20);

  // warm up for 1,000 cycles, then count REQ flits into slice 0
  for (int cyc = 0; cyc < 11000; cyc++) begin
    @(posedge clk);
    if (cyc == 1000) begin
      c0 = shn_tb_pkg::cycle;
      r0 = u_net.req_to_slice[0];
      for (int t = 0; t < 8; t++) op0[t] = u_net.req_op_to_slice[0][t];
      for (int k = 0; k < 2; k++) wait0[k] = u_net.req_crd_wait[0][k];
      none0 = u_net.req_none[0];
    end
    for (int k = 0; k < NUM_ACC; k++) begin
      int c = acc_id(k);
      if (cmd_q[c].size() < 2) tput_cmd(c);
    end
  end
  @(posedge clk);
  c1   = shn_tb_pkg::cycle;
  r1   = u_net.req_to_slice[0];
  tput = real'(r1 - r0) / real'(c1 - c0);

  // realized shares over the same window
  for (int t = 0; t < 7; t++) begin
    longint unsigned count = u_net.req_op_to_slice[0][t] - op0[t];
    real part = real'(count) / real'(r1 - r0);
    if (!SHARERS_EN && t == REQ_S) continue;
    mix = {mix, $sformatf(", %s %0.1f%%", TPUT_NAMES[t], 100.0 * part)};
    counts = {counts, $sformatf(" %s %0d", TPUT_NAMES[t], count)};
    if (part < 0.9 / TPUT_KINDS || part > 1.1 / TPUT_KINDS) mix_off = 1;
  end
  foreach (tput_held[c]) owned += tput_held[c].size();
  $display("throughput: %0d REQ in %0d cycles,%s", r1 - r0, c1 - c0, counts);
  $display(
      "throughput: cycles with no REQ queued %0d, general REQ waiting for credit %0d, ReqWB waiting for credit %0d",
      u_net.req_none[0] - none0, u_net.req_crd_wait[0][0] - wait0[0],
      u_net.req_crd_wait[0][1] - wait0[1]);
  $display("throughput: %0d of %0d words owned or being taken at the end", owned,
           NUM_ACC * lines_per * WORDS);
  figure = $sformatf("%.3f requests/cycle (target 0.85)%s", tput, mix);
  if (tput < 0.85) figure_fail = 1;
  if (mix_off)
    fail($sformatf("a request type is more than 10%% off its share of 1/%0d", TPUT_KINDS));
  wait_idle();
endtask

// no request out or queued on the word
function automatic bit word_free(int c, bit [45:0] la, int w);
  if (out_words.exists(wkey(la, w))) return 0;
  foreach (cmd_q[c][i]) if (cmd_q[c][i].laddr == la && cmd_q[c][i].wmask[w]) return 0;
  return 1;
endfunction

function automatic void tput_cmd(int c);
  rand_stream rng = client_rng(c);
  int order[$];
  int first = rng.range(6);
  for (int i = 0; i < 7; i++) begin
    int t = (first + i) % 7;
    if (SHARERS_EN || t != REQ_S) order.push_back(t);
  end
  order.sort(t) with (tput_sent[t]);
  foreach (order[i]) if (tput_try(c, rng, order[i])) return;
endfunction

// sends one request of type t for client c if it has a word for it
function automatic bit tput_try(int c, rand_stream rng, int t);
  bit [45:0] la;
  int w;

  // ReqS on an idle shared line
  if (t == REQ_S) begin
    la = shr_lines[c][rng.range(shr_lines[c].size()-1)];
    for (int i = 0; i < WORDS; i++) if (!word_free(c, la, i)) return 0;
    share(c, la);
    tput_sent[t]++;
    return 1;
  end

  // ReqWB on an idle owned word
  if (t == REQ_WB) begin
    for (int tries = 0; tries < TPUT_TRIES && tput_held[c].size() > 0; tries++) begin
      int i = rng.range(tput_held[c].size() - 1);
      longint key = tput_held[c][i];
      la = 46'(key >> 5);
      w  = int'(key & 31);
      if (bel_own.exists(key) && bel_own[key] == c && word_free(c, la, w)) begin
        tput_held[c][i] = tput_held[c][tput_held[c].size()-1];
        void'(tput_held[c].pop_back());
        wb(c, la, wbit(w));
        tput_sent[t]++;
        return 1;
      end
    end
    return 0;
  end

  // the rest on an idle unowned word
  for (int tries = 0; tries < TPUT_TRIES; tries++) begin
    la = own_lines[c][rng.range(own_lines[c].size()-1)];
    w  = rng.range(WORDS - 1);
    if (!word_free(c, la, w) || bel_own.exists(wkey(la, w))) continue;
    case (t)
      REQ_V:      rd(c, la, wbit(w));
      REQ_WT:     wr(c, la, wbit(w));
      REQ_O:      own(c, la, wbit(w));
      REQ_WTDATA: amo(c, la, w, AMO_ADD, 0, 1, 0);
      default:    ownd(c, la, wbit(w));
    endcase
    if (t == REQ_O || t == REQ_ODATA) tput_held[c].push_back(wkey(la, w));
    tput_sent[t]++;
    return 1;
  end
  return 0;
endfunction

// ---------------------------------------------------------------------------
// Target: unloaded read-hit latency
// ---------------------------------------------------------------------------
task automatic test_target_latency();
  int a = acc_id(0);
  bit [45:0] la = line_at(0, 5, 0);
  int worst = 0;
  rd(a, la, all_words());
  wait_idle();
  for (int k = 0; k < 8; k++) begin
    int lat;
    probe_req_t[0] = 0;
    probe_dat_t[0] = 0;
    probe_arm[0]   = 1;
    rd(a, la, wbit(k));
    wait_idle();
    probe_arm[0] = 0;
    lat = int'(probe_dat_t[0] - probe_req_t[0]);
    if (probe_req_t[0] == 0 || probe_dat_t[0] == 0) begin
      fail("latency probe saw no request or no data");
      lat = 999;
    end
    if (lat > worst) worst = lat;
  end
  figure = $sformatf("%0d cycles (target 16)", worst);
  if (worst > 16) figure_fail = 1;
endtask

// ---------------------------------------------------------------------------
// Target: no revocation for disjoint ReqO
// ---------------------------------------------------------------------------
task automatic test_target_norvk();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] la = line_at(0, 6, 0);
  logic [31:0] rvk0, rvk1, fwd0, fwd1;
  bit [31:0] even = 32'h5555_5555 & all_words(), odd = 32'hAAAA_AAAA & all_words();
  longint unsigned n0, f0;
  rd(a, la, all_words());
  wait_idle();
  n0 = n_rvk;
  f0 = n_fwd;
  apb_rd(sreg(0, SREG_CNT_RVK), rvk0);
  apb_rd(sreg(0, SREG_CNT_FWD), fwd0);
  for (int k = 0; k < 40; k++) begin
    int w = main_rng().range(WORDS / 2 - 1);
    own(a, la, k % 2 ? even : wbit(2 * w));
    ownd(b, la, k % 2 ? odd : wbit(2 * w + 1));
    lwr(a, la, even);
    lwr(b, la, odd);
    wb(a, la, even);
    wb(b, la, odd);
  end
  wait_idle();
  apb_rd(sreg(0, SREG_CNT_RVK), rvk1);
  apb_rd(sreg(0, SREG_CNT_FWD), fwd1);
  figure = $sformatf(
      "%0d RvkO and %0d FWD messages on the link, CNT_RVK +%0d, CNT_FWD +%0d (target 0)",
      n_rvk - n0,
      n_fwd - f0,
      rvk1 - rvk0,
      fwd1 - fwd0
  );
  if (n_rvk != n0 || rvk1 != rvk0) figure_fail = 1;

  // no message of any kind on the FWD channel either
  checks++;
  if (n_fwd != f0 || fwd1 != fwd0)
    fail($sformatf(
         "disjoint ReqO sent %0d FWD messages, CNT_FWD +%0d, none allowed", n_fwd - f0, fwd1 - fwd0
         ));
endtask

// ---------------------------------------------------------------------------
// Target: hot-word atomic rate
// ---------------------------------------------------------------------------
task automatic amo_rate(input int clients[$], input int count, output real rate);
  bit [45:0] la = line_at(0, 7, 0);
  longint unsigned n0, t0;
  int sent = 0;
  u_net.stall_pct = 0;
  u_net.crd_pct   = 0;
  u_net.max_lat   = 0;
  rd(acc_id(0), la, all_words());
  wait_idle();
  amo_n = 0;
  while (sent < count) begin
    @(posedge clk);
    foreach (clients[i]) begin
      if (sent < count && cmd_q[clients[i]].size() < 2) begin
        amo(clients[i], la, 3, AMO_ADD, 0, 1, 0);
        sent++;
      end
    end
  end
  wait_idle();
  rate = (amo_n > 1) ? real'(amo_last - amo_first) / real'(amo_n - 1) : 99.0;
  if (amo_n != count) fail($sformatf("%0d atomic responses for %0d atomics", amo_n, count));
endtask

task automatic test_target_amo();
  int one [$];
  int many[$];
  real r1, r2;
  for (int c = 0; c < NC; c++) g_cli_acc_knobs(c, 0, 32);
  if (NUM_GPU > 0) one.push_back(gpu_id(0));
  else one.push_back(acc_id(0));
  for (int k = 0; k < NUM_ACC; k++) many.push_back(acc_id(k));
  for (int k = 0; k < NUM_GPU; k++) many.push_back(gpu_id(k));
  amo_rate(one, 1000, r1);
  amo_rate(many, 1000, r2);
  figure = $sformatf("%.2f cycles/atomic one client, %.2f several (target 4)", r1, r2);
  if (r1 > 4.0 || r2 > 4.0) figure_fail = 1;
endtask

// ---------------------------------------------------------------------------
// Target: memory bandwidth at 120-cycle latency
// ---------------------------------------------------------------------------
task automatic test_target_membw();
  longint unsigned b0, c0, b1, c1;
  int  n = 0;
  real bw;
  u_net.stall_pct = 0;
  u_net.crd_pct = 0;
  u_net.max_lat = 0;
  g_mem[0].u_mem.rd_lat = 120;
  g_mem[0].u_mem.jitter = 0;
  g_mem[0].u_mem.ready_pct = 100;
  for (int c = 0; c < NC; c++) g_cli_acc_knobs(c, 0, 32);
  for (int cyc = 0; cyc < 8000; cyc++) begin
    @(posedge clk);
    if (cyc == 2000) begin
      c0 = shn_tb_pkg::cycle;
      b0 = g_mem[0].u_mem.rd_beats;
    end
    if (cyc == 7999) begin
      c1 = shn_tb_pkg::cycle;
      b1 = g_mem[0].u_mem.rd_beats;
    end
    for (int k = 0; k < NUM_ACC; k++) begin
      int c = acc_id(k);
      if (cmd_q[c].size() < 2) begin
        rd(c, line_at(0, n % NUM_SETS, 20 + n / NUM_SETS), wbit(n % WORDS));
        n++;
      end
    end
  end
  wait_idle();
  bw = real'(b1 - b0) * 32.0 / real'(c1 - c0);
  figure = $sformatf(
      "%.2f bytes/cycle (target 23.5, ideal 25.6), %0d reads in flight at most",
      bw,
      g_mem[0].u_mem.rd_out_max
  );
  if (bw < 23.5 || g_mem[0].u_mem.rd_out_max < 47) figure_fail = 1;
endtask

// ---------------------------------------------------------------------------
// Corner cases of the requirements
// ---------------------------------------------------------------------------
// ReqWB racing RvkO for the same word
task automatic test_race_wb_rvko();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 30; k++) begin
    bit [45:0] la = line_at(0, 9, k % 4);
    ownd(a, la, wbit(k % WORDS) | wbit((k + 3) % WORDS));
    fence(a);
    lwr(a, la, all_words());
    wb(a, la, all_words());
    cycles(main_rng().range(0, 6));
    wr(b, la, wbit(k % WORDS));
    amo(b, la, (k + 3) % WORDS, AMO_ADD, 0, 1, 0);
    wait_idle();
  end
endtask

// ReqS to a line with words owned by two accelerators
task automatic test_race_reqs_two_owners();
  int a = acc_id(0), b = acc_id(1);
  int c = (NUM_ACC >= 3) ? acc_id(2) : (NUM_MESI > 0) ? mesi_id(0) : -1;
  if (!SHARERS_EN) begin
    raw(a, REQ_S, GRAN_LINE, line_at(0, 3, 0), all_words(), -1, 0, 0);
    wait_idle();
    return;
  end

  // a MESI client's GetS is the ReqS when a third accelerator is missing
  if (c < 0) begin
    fail("test needs a third accelerator or a MESI client to send the ReqS");
    return;
  end
  for (int k = 0; k < 10; k++) begin
    bit [45:0] la = line_at(0, 10, k);
    ownd(a, la, 32'h0000_000F);
    ownd(b, la, 32'h0000_00F0);
    fence(a);
    fence(b);
    lwr(a, la, 32'h0000_000F);
    lwr(b, la, 32'h0000_00F0);
    share(c, la);
    lwr(a, la, 32'h0000_000F);
    wait_idle();
    rd(c, la, all_words());
    wait_idle();
  end
endtask

// eviction of a line owned by two accelerators while a ReqO to it is in flight
task automatic test_race_evict_reqo();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2);
  if (lacks_acc(3)) return;
  for (int k = 0; k < 6; k++) begin
    bit [45:0] la = line_at(0, 11, 0);
    ownd(a, la, 32'h0000_0003);
    ownd(b, la, 32'h0000_0030);
    wait_idle();
    // fill the set so the owned line is chosen
    for (int i = 1; i <= NUM_WAYS + 1; i++) rd(c, line_at(0, 11, i + k * 20), wbit(0));
    own(b, la, 32'h0000_0300);
    ownd(c, la, 32'h0000_0001);
    wait_idle();
    cmd_maker::put(a, CMD_FLUSH, 0, 0);
    cmd_maker::put(b, CMD_FLUSH, 0, 0);
    cmd_maker::put(c, CMD_FLUSH, 0, 0);
    wait_idle();
  end
endtask

// an atomic on a word owned elsewhere
task automatic test_race_amo_owned();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 20; k++) begin
    bit [45:0] la = line_at(0, 12, k % 3);
    ownd(a, la, wbit(k % WORDS));
    fence(a);
    lwr(a, la, wbit(k % WORDS));
    amo(b, la, k % WORDS, 3'(k % 7), 0, main_rng().next(), sh_get(la, k % WORDS));
    if (k % 2) lwr(a, la, wbit(k % WORDS));
    wait_idle();
  end
endtask

// a write or ReqO that takes one word of a line owned whole by a MESI client
// parks behind a forwarded ReqV of another word, then revokes the whole line
task automatic test_line_take_parks();
  int m = mesi_id(0), g = gpu_id(0), h = gpu_id(1), a = acc_id(0);
  if (NUM_MESI < 1 || NUM_GPU < 2) begin
    fail("test needs a MESI client and two GPU clients");
    return;
  end
  for (int k = 0; k < 8; k++) begin
    bit [45:0] la = line_at(k % NS, 38 % NUM_SETS, k / NS);
    int w0 = (5 * k) % WORDS, w1 = (5 * k + 3) % WORDS;
    int kind = k % 4;
    int rv = -1, rt = -1;
    longint t_rel;
    string kn = (kind == 0) ? "ReqO" : (kind == 1) ? "ReqO+data" : (kind == 2) ? "ReqWT" : "ReqWT+data";
    bit [2:0] top = (kind == 0) ? REQ_O : (kind == 1) ? REQ_ODATA : (kind == 2) ? REQ_WT : REQ_WTDATA;
    int tc = (kind < 2) ? a : h;
    string what = $sformatf("round %0d: %s on word %0d behind a forwarded ReqV", k, kn, w0);

    // the MESI client owns the line, and its forwards are held
    wr(m, la, wbit(w1));
    wait_idle();
    mark();
    u_net.hold_c[m][0] = 1;
    rd(g, la, wbit(w1));
    for (int n = 0; n < 2000 && rv < 0; n++) begin
      @(posedge clk);
      rv = find_req(g, la, REQ_V);
      if (rv >= 0 && !reqs[rv].committed) rv = -1;
    end
    checks++;
    if (rv < 0) fail($sformatf("%s: ReqV of line %0h never passed", what, la));

    case (kind)
      0: own(a, la, wbit(w0));
      1: ownd(a, la, wbit(w0));
      2: wr(h, la, wbit(w0));
      default: amo(h, la, w0, AMO_ADD, AMO_SIZE_32, 64'd1, 64'd0);
    endcase
    cycles(300);
    rt = find_req(tc, la, top);
    checks++;
    if (rt < 0) fail($sformatf("%s: request not seen", what));
    else if (reqs[rt].committed)
      fail($sformatf("%s: acted on line %0h while the ReqV held word %0d", what, la, w1));
    checks++;
    if (n_fwd - mark_fwd != 1)
      fail($sformatf(
           "%s: %0d forwards sent before the ReqV finished, only its own expected",
           what,
           n_fwd - mark_fwd
           ));

    t_rel = longint'(shn_tb_pkg::cycle);
    u_net.hold_c[m][0] = 0;
    wait_idle();
    checks++;
    if (rt >= 0 && reqs.exists(rt) && reqs[rt].t_commit < t_rel)
      fail($sformatf(
           "%s: committed at cycle %0d, before the forward was released", what, reqs[rt].t_commit));

    // one RvkO takes the whole line back from the MESI client
    expect_msgs(what, 2, 1, 0);
    for (int w = 0; w < WORDS; w++) begin
      int want = (w == w0 && kind < 2) ? a : -1;
      checks++;
      if (own_get(la, w) != want)
        fail($sformatf(
             "%s: line %0h word %0d owned by %0d, expected %0d", what, la, w, own_get(la, w), want
             ));
    end
    cmd_maker::put(a, CMD_FLUSH, 0, 0);
    wait_idle();
    rd(acc_id(1), la, all_words());
    wait_idle();
  end
endtask

// ---------------------------------------------------------------------------
// First review
// ---------------------------------------------------------------------------
task automatic test_r1_inv_during_upgrade();
  bit [45:0] la;
  if (NUM_MESI < 2) begin
    fail("test needs two MESI clients");
    return;
  end
  for (int k = 0; k < 20; k++) begin
    la = line_at(0, 13, k % 3);
    rd(mesi_id(0), la, wbit(0));
    rd(mesi_id(1), la, wbit(0));
    wait_idle();
    wr(mesi_id(0), la, wbit(1));
    wr(mesi_id(1), la, wbit(2));
    rd(mesi_id(0), la, all_words());
    rd(mesi_id(1), la, all_words());
    wait_idle();
  end
endtask

task automatic test_r2_wb_after_forwarded_reqo();
  int a = acc_id(0);
  for (int k = 0; k < 20; k++) begin
    bit [45:0] la = line_at(0, 14, k % 3);
    int m = (NUM_MESI > 0) ? mesi_id(0) : acc_id(1);
    wr(m, la, all_words());
    wait_idle();
    own(a, la, wbit(3));
    cycles(main_rng().range(0, 4));
    cmd_maker::put(m, CMD_EVICT, la, all_words());
    wait_idle();
    lwr(a, la, wbit(3));
    rd(acc_id(1), la, all_words());
    wait_idle();
  end
endtask

task automatic test_r3_back_to_back_miss_same_set();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 8; k++) begin
    for (int i = 0; i < NUM_WAYS * 2; i++) begin
      rd(i % 2 ? a : b, line_at(0, 15, k * 64 + i), wbit(i % WORDS));
      if (i % 3 == 0) wr(i % 2 ? b : a, line_at(0, 15, k * 64 + i), wbit(0));
    end
    wait_idle();
  end
endtask

task automatic test_r4_revoked_victim_and_fill();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 6; k++) begin
    bit [45:0] la = line_at(0, 16 % NUM_SETS, k * 40);
    ownd(a, la, wbit(3));
    fence(a);
    lwr(a, la, wbit(3));
    wait_idle();
    for (int i = 1; i <= NUM_WAYS + 2; i++) begin
      rd(b, line_at(0, 16 % NUM_SETS, k * 40 + i), wbit(3));
      lwr(a, la, wbit(3));
    end
    wait_idle();
    rd(b, la, all_words());
    wait_idle();
  end
endtask

task automatic test_r5_gpu_byte_store();
  int g = (NUM_GPU > 0) ? gpu_id(0) : acc_id(0);
  int m = (NUM_MESI > 0) ? mesi_id(0) : acc_id(1);
  for (int k = 0; k < 16; k++) begin
    bit [45:0] la = line_at(0, 17 % NUM_SETS, k % 2);
    wr_be(m, la, wbit(3), 4'b0010);
    wait_idle();
    cmd_maker::put(m, CMD_EVICT, la, all_words());
    wr_be(g, la, wbit(3), 4'(1 << (k % 4)));
    wait_idle();
    rd(acc_id(0), la, wbit(3));
    wait_idle();
  end
endtask

task automatic test_r6_wb_credit_starvation();
  int m = (NUM_MESI > 0) ? mesi_id(0) : acc_id(0);
  int g = (NUM_GPU > 0) ? gpu_id(0) : acc_id(1);
  bit [45:0] ls[$];
  for (int i = 0; i < 24; i++) ls.push_back(line_at(0, i % NUM_SETS, 3 + i / NUM_SETS));
  foreach (ls[i]) wr(m, ls[i], all_words());
  wait_idle();
  foreach (ls[i]) wr(g, ls[i], wbit(0));
  foreach (ls[i]) if (NUM_ACC > 2) wr(acc_id(2), ls[i], wbit(1));
  wait_idle();
endtask

task automatic test_r9_fill_error_no_grant();
  int m = (NUM_MESI > 0) ? mesi_id(0) : acc_id(0);
  int a = acc_id(1);
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, 18 % NUM_SETS, k);
    fill_err_line[longint'(la)] = 1;
    g_mem_rerr(0, la, 4'b0001);
    wr(m, la, wbit(0));
    wait_idle();
    rd(a, la, all_words());
    wait_idle();
    fill_err_line.delete(longint'(la));
    g_mem_rerr(0, la, 4'b0000);
    ownd(a, la, wbit(0));
    rd(m, la, wbit(0));
    wait_idle();
  end
endtask

task automatic test_r11_dirty_victim_bandwidth();
  longint unsigned c0, w0;
  int  n = 0;
  real bw;
  g_mem[0].u_mem.rd_lat = 120;
  g_mem[0].u_mem.wr_lat = 120;
  g_mem[0].u_mem.jitter = 0;
  g_mem[0].u_mem.ready_pct = 100;
  u_net.stall_pct = 0;
  u_net.crd_pct = 0;
  for (int c = 0; c < NC; c++) g_cli_acc_knobs(c, 0, 32);
  for (int cyc = 0; cyc < 6000; cyc++) begin
    @(posedge clk);
    if (cyc == 2000) begin
      c0 = shn_tb_pkg::cycle;
      w0 = g_mem[0].u_mem.wr_bursts;
    end
    for (int k = 0; k < NUM_ACC; k++) begin
      int c = acc_id(k);
      if (cmd_q[c].size() < 2) begin
        wr(c, line_at(0, n % NUM_SETS, 30 + n / NUM_SETS), wbit(n % WORDS));
        n++;
      end
    end
  end
  bw = real'(g_mem[0].u_mem.wr_bursts - w0) * LINE_BYTES / real'(shn_tb_pkg::cycle - c0);
  figure = $sformatf("%.2f victim bytes/cycle written back", bw);
  if (bw < 8.0) figure_fail = 1;
  wait_idle();
endtask

task automatic test_r14_hot_atomic_one_client();
  int  one[$];
  real r;
  for (int c = 0; c < NC; c++) g_cli_acc_knobs(c, 0, 32);
  one.push_back(NUM_GPU > 0 ? gpu_id(0) : acc_id(0));
  amo_rate(one, 1000, r);
  figure = $sformatf("%.2f cycles/atomic (target 4)", r);
  if (r > 4.0) figure_fail = 1;
endtask

// ---------------------------------------------------------------------------
// Data-array backdoor
// ---------------------------------------------------------------------------
// The home array is reached through the doors bound into the RAM wrappers.
// A word is found by searching every data-bank row for a value written to
// it, so the test needs no knowledge of the row layout. The value is a hash
// of the address, because random RAM contents are drawn from the same
// generator as command data and can repeat a random value.
int door_id = -1;
int door_row = -1;
int door_pos = -1;

task automatic find_word(bit [45:0] la, int w);
  door_cmd_t c;
  door_id = -1;
  door_hits.delete();
  c.kind = DOOR_FIND;
  c.pattern = sh_get(la, w);
  c.row = 0;
  c.mask = '0;
  checks++;
  if (door_path.size() == 0) begin
    fail("no data-bank RAM door is bound, the array cannot be reached");
    return;
  end
  foreach (door_path[i]) door_push(i, c);
  cycles(2);
  if (door_hits.size() != 1) begin
    fail($sformatf(
         "line %0h word %0d value %08h found %0d times in the data array",
         la,
         w,
         c.pattern,
         door_hits.size()
         ));
    return;
  end
  door_id  = door_hits[0].door;
  door_row = door_hits[0].row;
  door_pos = door_hits[0].pos;
  note($sformatf(
       "line %0h word %0d at %s row %0d bit %0d", la, w, door_path[door_id], door_row, door_pos));
endtask

// flip bits of the word last found, given as offsets into its 32 bits
task automatic flip_bits(int b0, int b1);
  door_cmd_t c;
  if (door_id < 0) return;
  c.kind = DOOR_FLIP;
  c.pattern = 0;
  c.row = door_row;
  c.mask = '0;
  c.mask[door_pos+b0] = 1'b1;
  if (b1 >= 0) c.mask[door_pos+b1] = 1'b1;
  door_push(door_id, c);
  cycles(2);
endtask

// ---------------------------------------------------------------------------
// ECC registers
// ---------------------------------------------------------------------------
function automatic bit [63:0] line_byte_addr(bit [45:0] la);
  return 64'(la) << LINE_SHIFT;
endfunction

// clear counters and captures of a slice and the interrupt state
task automatic ecc_arm(int s);
  apb_wr(sreg(s, SREG_ECC_CE_CNT), 0);
  apb_wr(sreg(s, SREG_ECC_UE_CNT), 0);
  apb_wr(sreg(s, SREG_ECC_CE_INFO), 0);
  apb_wr(sreg(s, SREG_ECC_UE_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'h7F);
  apb_wr(REG_IRQ_ENABLE, (32'd1 << IRQ_ECC_CE) | (32'd1 << IRQ_ECC_UE));
endtask

task automatic expect_reg(string what, logic [11:0] a, logic [31:0] want);
  logic [31:0] d;
  apb_rd(a, d);
  checks++;
  if (d !== want) fail($sformatf("%s reads %08h, expected %08h", what, d, want));
endtask

// one capture set: count, valid, granule, a non-zero syndrome (or the one
// given) and the line address
task automatic expect_capture(string kind, int s, bit ue, bit [45:0] la, int cnt, int gran,
                              int syn);
  logic [31:0] info;
  logic [11:0] base = ue ? 12'(SREG_ECC_UE_ADDR_LO) : 12'(SREG_ECC_CE_ADDR_LO);
  bit   [63:0] ba = line_byte_addr(la);
  if (cnt >= 0)
    expect_reg({kind, " count"}, sreg(s, ue ? SREG_ECC_UE_CNT : SREG_ECC_CE_CNT), 32'(cnt));
  apb_rd(sreg(s, ue ? SREG_ECC_UE_INFO : SREG_ECC_CE_INFO), info);
  checks++;
  if (!info[31]) begin
    fail($sformatf("%s capture not valid (INFO %08h)", kind, info));
    return;
  end
  if (int'(info[4:0]) != gran)
    fail($sformatf("%s capture names granule %0d, expected %0d", kind, info[4:0], gran));
  if (syn >= 0 && int'(info[15:8]) != syn)
    fail($sformatf("%s capture syndrome %02h, expected %02h", kind, info[15:8], syn));
  if (syn < 0 && info[15:8] == 0) fail($sformatf("%s capture syndrome is zero", kind));
  expect_reg({kind, " ADDR_LO"}, sreg(s, 7'(base)), ba[31:0]);
  expect_reg({kind, " ADDR_HI"}, sreg(s, 7'(base) + 7'h04), 32'(ba[PADDR_WIDTH-1:32]));
endtask

task automatic expect_irq(int bit_no, bit want);
  logic [31:0] d;
  apb_rd(REG_IRQ_STATUS, d);
  checks++;
  if (d[bit_no] != want) fail($sformatf("IRQ_STATUS %08h, bit %0d expected %0d", d, bit_no, want));
  cycles(1);
  checks++;
  if (irq != want)
    fail($sformatf(
         "irq is %0d with IRQ_STATUS bit %0d %0s and enabled", irq, bit_no, want ? "set" : "clear"
         ));
endtask

// a line written through the home, so it is resident and dirty, and one
// word of it with a value that occurs nowhere else in the array
task automatic dirty_line(int c, bit [45:0] la, int w);
  wr(c, la, all_words());
  cmd_maker::put_word(c, la, w, mem_init_word(la ^ 46'h2A_5A5A_5A5A, w) ^ 32'hECC0_0000);
  wait_idle();
endtask

// line and start time of the last miss sent by evict_line
bit [45:0] evict_miss_la;
longint evict_miss_t;

// read new lines of the set until the victim write of la reaches memory
task automatic evict_line(int c, bit [45:0] la, int set, int first, bit owned);
  longint beat0 = longint'(la) << beat_shift();
  for (int i = 0; i < 4 * NUM_WAYS && !axi_mem.exists(beat0); i++) begin
    evict_miss_la = line_at(0, set, first + i);
    evict_miss_t  = longint'(shn_tb_pkg::cycle);
    if (owned) ownd(c, line_at(0, set, first + i), wbit(0));
    else rd(c, line_at(0, set, first + i), wbit(0));
    wait_idle();
    cycles(40);
  end
  checks++;
  if (!axi_mem.exists(beat0)) fail($sformatf("line %0h was never evicted", la));
endtask

// ---------------------------------------------------------------------------
// ECC and poison
// ---------------------------------------------------------------------------
// a single-bit error is corrected, counted per read and logged once
task automatic test_ecc_single_error();
  int a = acc_id(0);
  bit [45:0] la = line_at(0, 3, 1);
  int w = 5;
  dirty_line(a, la, w);
  ecc_arm(0);
  find_word(la, w);
  flip_bits(3, -1);
  rd(a, la, wbit(w));
  wait_idle();
  expect_capture("ECC_CE", 0, 0, la, 1, w / 2, -1);
  expect_reg("ECC_UE_CNT", sreg(0, SREG_ECC_UE_CNT), 0);
  expect_irq(IRQ_ECC_CE, 1);

  // the array keeps the error, so every read counts it again
  rd(a, la, all_words());
  rd(acc_id(1), la, wbit(w));
  wait_idle();
  expect_reg("ECC_CE_CNT after three reads", sreg(0, SREG_ECC_CE_CNT), 3);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_ECC_CE);
  expect_irq(IRQ_ECC_CE, 0);
endtask

// a double-bit error returns its granule poisoned until it is overwritten
task automatic test_ecc_double_error_read();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] la = line_at(0, 4, 1);
  int w = 6;
  dirty_line(a, la, w);
  ecc_arm(0);
  find_word(la, w);
  flip_bits(1, 9);
  pois_gran[wkey(la, w/2)] = 1;
  rd(a, la, wbit(w));
  wait_idle();
  expect_capture("ECC_UE", 0, 1, la, 1, w / 2, -1);
  expect_reg("ECC_CE_CNT", sreg(0, SREG_ECC_CE_CNT), 0);
  expect_irq(IRQ_ECC_UE, 1);
  rd(b, la, all_words());
  wait_idle();
  expect_reg("ECC_UE_CNT after two reads", sreg(0, SREG_ECC_UE_CNT), 2);

  // a partial write stores the granule as poison, read back with syndrome 0x7F
  wr_be(b, la, wbit(w), 4'b0001);
  wait_idle();
  apb_wr(sreg(0, SREG_ECC_UE_INFO), 0);
  apb_wr(sreg(0, SREG_ECC_UE_CNT), 0);
  rd(a, la, wbit(w ^ 1));
  wait_idle();
  expect_capture("ECC_UE of stored poison", 0, 1, la, 1, w / 2, 8'h7F);

  // a write of the whole granule clears it
  wr(b, la, wbit(w) | wbit(w ^ 1));
  wait_idle();
  checks++;
  if (gran_lost(la, w)) fail("the model kept the granule lost after a full write");
  ecc_arm(0);
  rd(a, la, all_words());
  wait_idle();
  expect_reg("ECC_UE_CNT after the granule was rewritten", sreg(0, SREG_ECC_UE_CNT), 0);
  expect_irq(IRQ_ECC_UE, 0);
endtask

// a revoked victim with a double error goes to memory with WUSER set, and
// the poison comes back with the fill
task automatic test_ecc_victim_double_error();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2);
  int set = 5;
  bit [45:0] la = line_at(0, set, 1);
  int w = 10 % WORDS;
  int g = w / 2;
  longint beat;
  logic [31:0] d;
  if (lacks_acc(3)) return;
  dirty_line(a, la, w);
  ownd(b, la, wbit(0) | wbit(1));
  fence(b);
  lwr(b, la, wbit(0) | wbit(1));
  wait_idle();
  ecc_arm(0);
  find_word(la, w);
  flip_bits(4, 20);
  pois_gran[wkey(la, g)] = 1;

  // every way of the set gets an owned word, so the owned line is evicted
  evict_line(c, la, set, 40, 1);
  beat = (longint'(la) << beat_shift()) | longint'(g / 4);
  checks++;
  if (!axi_pois.exists(beat) || !axi_pois[beat][g%4])
    fail($sformatf("victim write of line %0h granule %0d without WUSER poison", la, g));
  for (int k = 0; k < WORDS; k++) begin
    checks++;
    if (k / 2 != g && mem_peek_word(la, k) != sh_get(la, k))
      fail($sformatf(
           "memory line %0h word %0d = %08h after the victim write, expected %08h",
           la,
           k,
           mem_peek_word(
               la, k
           ),
           sh_get(
               la, k
           )
           ));
  end
  apb_rd(sreg(0, SREG_ECC_UE_CNT), d);
  checks++;
  if (d == 0) fail("victim read of an uncorrectable granule was not counted");
  expect_capture("ECC_UE", 0, 1, la, -1, g, -1);

  // the fill brings the poison back, and the installed granule reads as stored poison
  rd(a, la, all_words());
  wait_idle();
  apb_wr(sreg(0, SREG_ECC_UE_INFO), 0);
  apb_wr(sreg(0, SREG_ECC_UE_CNT), 0);
  rd(a, la, wbit(w));
  wait_idle();
  expect_capture("ECC_UE of stored poison", 0, 1, la, 1, g, 8'h7F);
endtask

// no ECC event without an injected error, from any initial array contents
task automatic test_ecc_no_spurious_error();
  int a = acc_id(0), b = acc_id(1);
  logic [31:0] d;
  for (int i = 0; i < 3 * NUM_WAYS; i++) begin
    bit [45:0] la = line_at(0, i % 8, 100 + i);
    case (i % 4)
      0: rd(a, la, wbit(i % WORDS));
      1: wr_be(a, la, wbit(i % WORDS), 4'b0110);
      2: ownd(b, la, wbit(i % WORDS) | wbit((i + 1) % WORDS));
      default: own(b, la, all_words());
    endcase
    if (i % 8 == 7) wait_idle();
  end
  push_cmd(b, cmd_new(main_rng(), CMD_FLUSH, 0, 0));
  wait_idle();
  for (int s = 0; s < NS; s++) begin
    apb_rd(sreg(s, SREG_ECC_CE_CNT), d);
    checks++;
    if (d != 0) fail($sformatf("slice %0d counted %0d corrected errors, none was injected", s, d));
    apb_rd(sreg(s, SREG_ECC_UE_CNT), d);
    checks++;
    if (d != 0)
      fail($sformatf("slice %0d counted %0d uncorrectable errors, none was injected", s, d));
  end
endtask

// R7: the owner of a word is found by the five-copy vote through a double error
task automatic test_r7_owner_id_double_error();
  int a = acc_id(0), b = acc_id(1), c = reader_id(2);
  bit [45:0] la = line_at(0, 6, 1);
  int w = 3;
  if (c < 0) begin
    fail("test needs a third accelerator or a GPU client for the ReqV");
    return;
  end
  dirty_line(a, la, w);
  ecc_arm(0);
  find_word(la, w);
  ownd(a, la, wbit(2) | wbit(3));
  fence(a);
  lwr(a, la, wbit(2) | wbit(3));
  wait_idle();
  flip_bits(0, 7);
  pois_gran[wkey(la, w/2)] = 1;

  // b's ReqO waits behind the hold of c's forwarded ReqV
  knob_fwd_delay[a] = 40;
  mark();
  rd(c, la, wbit(w));
  cycles(6);
  own(b, la, wbit(w));
  wait_idle();
  knob_fwd_delay[a] = 0;
  expect_msgs("ReqV and ReqO to an owner-ID word with a double error", 2, 0, 0);
  checks++;
  if (!bel_own.exists(wkey(la, w)) || bel_own[wkey(la, w)] != b)
    fail($sformatf("client %0d does not own line %0h word %0d after its ReqO", b, la, w));
  expect_capture("ECC_UE", 0, 1, la, -1, w / 2, -1);
  expect_irq(IRQ_ECC_UE, 1);
  lwr(b, la, wbit(w));
  rd(c, la, wbit(2) | wbit(w));
  wait_idle();
endtask

// R8: a GPU store survives a victim double error as poison in memory
task automatic test_r8_victim_double_error_poison();
  int gp = (NUM_GPU > 0) ? gpu_id(0) : acc_id(1);
  int a = acc_id(0);
  int set = 7;
  bit [45:0] la = line_at(0, set, 1);
  int w = 4;
  longint beat;
  cmd_maker::put_word(gp, la, w, mem_init_word(la ^ 46'h2A_5A5A_5A5A, w) ^ 32'hECC0_0000);
  wait_idle();
  ecc_arm(0);
  find_word(la, w);
  flip_bits(2, 30);
  pois_gran[wkey(la, w/2)] = 1;
  evict_line(a, la, set, 60, 0);
  beat = (longint'(la) << beat_shift()) | longint'(w / 8);
  checks++;
  if (!axi_pois.exists(beat) || !axi_pois[beat][(w/2)%4])
    fail($sformatf("victim write of line %0h granule %0d without WUSER poison", la, w / 2));
  rd(a, la, all_words());
  wait_idle();
endtask

// ---------------------------------------------------------------------------
// Second review
// ---------------------------------------------------------------------------
task automatic test_s1_stale_s_after_sharer_write();
  int a = acc_id(0), b = acc_id(1);
  if (!SHARERS_EN) return;
  for (int k = 0; k < 10; k++) begin
    bit [45:0] la = line_at(0, 19 % NUM_SETS, k % 2);
    share(a, la);
    share(b, la);
    wait_idle();
    wr(a, la, wbit(3));
    wait_idle();
    wr(b, la, wbit(5));
    wait_idle();
    rd(a, la, wbit(5));
    rd(b, la, wbit(3));
    wait_idle();
  end
endtask

task automatic test_s2_delayed_wb_after_regain();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 20; k++) begin
    bit [45:0] la = line_at(0, 20 % NUM_SETS, k % 2);
    ownd(a, la, wbit(3));
    fence(a);
    lwr(a, la, wbit(3));
    wb(a, la, wbit(3));
    own(b, la, wbit(3));
    ownd(a, la, wbit(3));
    fence(a);
    lwr(a, la, wbit(3));
    wait_idle();
    rd(b, la, wbit(3));
    wait_idle();
  end
endtask

task automatic test_s3_gpu_load_across_acquire();
  int a = acc_id(0);
  if (NUM_GPU == 0) begin
    fail("test needs a GPU client");
    return;
  end
  for (int k = 0; k < 20; k++) begin
    bit [45:0] la = line_at(0, 21 % NUM_SETS, 50 + k);
    int g = gpu_id(0);
    rd(g, la, wbit(0));
    wr(a, la, wbit(0));
    cmd_maker::put(g, CMD_ACQUIRE, 0, 0);
    rd(g, la, wbit(0));
    wait_idle();
    cmd_maker::put(g, CMD_ACQUIRE, 0, 0);
    rd(g, la, wbit(0));
    wait_idle();
  end
endtask

task automatic test_s4_fill_error_later_beat();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, 22 % NUM_SETS, k);
    fill_err_line[longint'(la)] = 1;
    g_mem_rerr(0, la, 4'b1110);
    ownd(a, la, all_words());
    wait_idle();
    rd(b, la, all_words());
    wait_idle();
    fill_err_line.delete(longint'(la));
    g_mem_rerr(0, la, 4'b0000);
    ownd(b, la, wbit(1));
    rd(a, la, all_words());
    wait_idle();
  end
endtask

task automatic test_s5_one_sided_link_reset();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] la = line_at(0, 23 % NUM_SETS, 0);
  u_net.log_en[a] = 1;
  run_random(40, 8, 4);
  cmd_maker::put(a, CMD_FLUSH, 0, 0);
  wait_idle();
  // quiesced client reset alone, then used at once
  reset_alone(a, 20, 0);
  rd(a, la, all_words());
  ownd(a, la, wbit(2));
  wr(b, la, wbit(2));
  wait_idle();
  run_random(40, 8, 4);
endtask

// ---------------------------------------------------------------------------
// Reset
// ---------------------------------------------------------------------------
task automatic test_reset_mid_traffic();
  int ops = 200;
  make_pool(16, 4);
  for (int c = 0; c < NC; c++) for (int i = 0; i < 20; i++) random_cmd(c, 1);
  cycles(300 + main_rng().range(200));
  // the block and every client are reset together
  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  for (int c = 0; c < NC; c++) cmd_q[c].delete();
  reset_model();
  bel_own.delete();
  bel_s.delete();
  owner.delete();
  sharers.delete();
  reload_shadow();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  // an access in the first cycle the links allow
  wait_links();
  rd(acc_id(0), pool[0], all_words());
  wait_idle();
  run_random(ops, 16, 4);
endtask

// the shadow takes what memory holds after a reset
function automatic void reload_shadow();
  bit [45:0] ls[$];
  foreach (touched_lines[la]) ls.push_back(46'(la));
  shadow.delete();
  hist.delete();
  foreach (ls[i]) begin
    int s = home_of(ls[i]);
    for (int w = 0; w < WORDS; w++) sh_put(ls[i], w, g_mem_peek(s, ls[i], w));
  end
endfunction

task automatic test_access_after_reset();
  int a = acc_id(0);
  bit [45:0] la = line_at(0, 2, 0);
  logic [31:0] id;
  // APB transfer started in the first cycle after reset is held until the walk ends
  fork
    apb_rd(REG_ID, id);
    begin
      wait_links();
      wr(a, la, wbit(0));
      rd(a, la, all_words());
    end
  join
  checks++;
  if (id != REG_ID_VALUE) fail($sformatf("ID register read %08h", id));
  wait_idle();
  // the written line was still in the cache, so memory keeps the old value
  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  forget_state();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  wait_links();
  rd(a, la, all_words());
  wait_idle();
endtask

function automatic void forget_state();
  for (int c = 0; c < NC; c++) cmd_q[c].delete();
  reset_model();
  bel_own.delete();
  bel_s.delete();
  owner.delete();
  sharers.delete();
  reload_shadow();
endfunction

// ---------------------------------------------------------------------------
// Register access
// ---------------------------------------------------------------------------
task automatic test_registers();
  logic [31:0] d;
  apb_rd(REG_ID, d);
  checks++;
  if (d != REG_ID_VALUE) fail($sformatf("ID reads %08h", d));
  apb_rd(REG_VERSION, d);
  checks++;
  if (d != REG_VERSION_VALUE) fail($sformatf("VERSION reads %08h", d));
  apb_rd(REG_CFG0, d);
  checks++;
  if (d != {2'b0, 6'(NC), 8'(LINE_BYTES), 3'b0, 5'(NUM_WAYS), 3'b0, 5'(NS)})
    fail($sformatf("CFG0 reads %08h", d));
  apb_rd(REG_CFG1, d);
  checks++;
  if (d != {2'b0, 6'(PADDR_WIDTH), 7'b0, 1'(SHARERS_EN), 1'b0, 7'(NUM_TRACKERS), 3'b0, 5'(SET_W)})
    fail($sformatf("CFG1 reads %08h", d));
  apb_wr(REG_S_CAPABLE, 32'h0000_0005);
  apb_rd(REG_S_CAPABLE, d);
  checks++;
  if (d != (32'h5 & ((NC == 32) ? 32'hFFFF_FFFF : ((32'd1 << NC) - 1))))
    fail($sformatf("S_CAPABLE reads %08h after writing 5", d));
  cfg_s_capable = d;
  // a non-S-capable owner gets RvkO instead of a forwarded ReqS
  if (SHARERS_EN) begin
    int a = acc_id(0), b = acc_id(1);
    bit [45:0] la = line_at(0, 4, 0);
    ownd(b, la, all_words());
    wait_idle();
    mark();
    share(a, la);
    expect_msgs("ReqS O owner not S-capable", cfg_s_capable[b] ? 1 : 1, cfg_s_capable[b] ? 0 : 1,
                0);
  end
endtask

// ---------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------
// Each test runs in a process of its own, so the code generated for one
// test is a function of its own and the C++ compiles in parallel.
bit test_go = 0;
bit test_found = 0;
bit test_done = 0;

`define SHN_TB_TEST(NAME, BODY) \
  initial begin \
    wait (test_go); \
    if (run_name == NAME) begin \
      test_found = 1; \
      BODY(); \
      test_done = 1; \
    end \
  end

`SHN_TB_TEST("test_access_after_reset", test_access_after_reset)
`SHN_TB_TEST("test_smoke", test_smoke)
`SHN_TB_TEST("test_home_actions", test_home_actions)
`SHN_TB_TEST("test_errors", test_errors)
`SHN_TB_TEST("test_atomics", test_atomics)
`SHN_TB_TEST("test_registers", test_registers)
`SHN_TB_TEST("test_random", test_random)
`SHN_TB_TEST("test_target_throughput", test_target_throughput)
`SHN_TB_TEST("test_target_latency", test_target_latency)
`SHN_TB_TEST("test_target_norvk", test_target_norvk)
`SHN_TB_TEST("test_target_amo", test_target_amo)
`SHN_TB_TEST("test_target_membw", test_target_membw)
`SHN_TB_TEST("test_race_wb_rvko", test_race_wb_rvko)
`SHN_TB_TEST("test_race_reqs_two_owners", test_race_reqs_two_owners)
`SHN_TB_TEST("test_race_evict_reqo", test_race_evict_reqo)
`SHN_TB_TEST("test_race_amo_owned", test_race_amo_owned)
`SHN_TB_TEST("test_line_take_parks", test_line_take_parks)
`SHN_TB_TEST("test_r1_inv_during_upgrade", test_r1_inv_during_upgrade)
`SHN_TB_TEST("test_r2_wb_after_forwarded_reqo", test_r2_wb_after_forwarded_reqo)
`SHN_TB_TEST("test_r3_back_to_back_miss_same_set", test_r3_back_to_back_miss_same_set)
`SHN_TB_TEST("test_r4_revoked_victim_and_fill", test_r4_revoked_victim_and_fill)
`SHN_TB_TEST("test_r5_gpu_byte_store", test_r5_gpu_byte_store)
`SHN_TB_TEST("test_r6_wb_credit_starvation", test_r6_wb_credit_starvation)
`SHN_TB_TEST("test_r9_fill_error_no_grant", test_r9_fill_error_no_grant)
`SHN_TB_TEST("test_r11_dirty_victim_bandwidth", test_r11_dirty_victim_bandwidth)
`SHN_TB_TEST("test_r14_hot_atomic_one_client", test_r14_hot_atomic_one_client)
`SHN_TB_TEST("test_s1_stale_s_after_sharer_write", test_s1_stale_s_after_sharer_write)
`SHN_TB_TEST("test_s2_delayed_wb_after_regain", test_s2_delayed_wb_after_regain)
`SHN_TB_TEST("test_s3_gpu_load_across_acquire", test_s3_gpu_load_across_acquire)
`SHN_TB_TEST("test_s4_fill_error_later_beat", test_s4_fill_error_later_beat)
`SHN_TB_TEST("test_s5_one_sided_link_reset", test_s5_one_sided_link_reset)
`SHN_TB_TEST("test_reset_mid_traffic", test_reset_mid_traffic)
`SHN_TB_TEST("test_ecc_single_error", test_ecc_single_error)
`SHN_TB_TEST("test_ecc_no_spurious_error", test_ecc_no_spurious_error)
`SHN_TB_TEST("test_ecc_double_error_read", test_ecc_double_error_read)
`SHN_TB_TEST("test_ecc_victim_double_error", test_ecc_victim_double_error)
`SHN_TB_TEST("test_r7_owner_id_double_error", test_r7_owner_id_double_error)
`SHN_TB_TEST("test_r8_victim_double_error_poison", test_r8_victim_double_error_poison)

// translation-unit and maintenance tests
`include "shn_tb_tests_tu.svh"
`include "shn_tb_tests_maint.svh"
`include "shn_tb_tests_refuse.svh"
`include "shn_tb_tests_cov.svh"
`include "shn_tb_tests_corner.svh"
`include "shn_tb_tests_lost.svh"
`include "shn_tb_tests_fwd.svh"
`include "shn_tb_tests_meet.svh"
`include "shn_tb_tests_void.svh"
`include "shn_tb_tests_poison.svh"
`include "shn_tb_tests_evict.svh"
`include "shn_tb_tests_marks.svh"
`include "shn_tb_tests_errinj.svh"
`include "shn_tb_tests_counters.svh"
`include "shn_tb_tests_dat.svh"
`include "shn_tb_tests_latency.svh"
`include "shn_tb_tests_order.svh"
`include "shn_tb_tests_clear.svh"
`include "shn_tb_tests_walk.svh"
`include "shn_tb_tests_owners.svh"

`undef SHN_TB_TEST

// ---------------------------------------------------------------------------
// Dispatch
// ---------------------------------------------------------------------------
initial begin
  automatic int seed = 1;
  void'($value$plusargs("test=%s", test_name));

  // the review names of two target tests
  case (test_name)
    "test_r10_throughput_mix": run_name = "test_target_throughput";
    "test_r12_miss_bandwidth": run_name = "test_target_membw";
    default:                   run_name = test_name;
  endcase
  void'($value$plusargs("seed=%d", seed));
  void'($urandom(seed));
  mem_seed = 32'h5eed_0000 + seed;
  cfg_slices = NS;
  cfg_sets = NUM_SETS;
  cfg_ways = NUM_WAYS;
  cfg_line_bytes = LINE_BYTES;
  cfg_words = WORDS;
  cfg_clients = NC;
  cfg_trackers = NUM_TRACKERS;
  cfg_laddr_w = PADDR_WIDTH - LINE_SHIFT;
  cfg_sharers_en = SHARERS_EN;
  cfg_line_owners = u_dut.LINE_OWNERS;
  cfg_verbose = $test$plusargs("verbose");
  cfg_test = test_name;
  for (int c = 0; c < NC; c++) begin
    client_kind[c] = (c < NUM_MESI) ? KIND_MESI : (c < NUM_MESI + NUM_GPU) ? KIND_GPU : KIND_ACC;
    cli_reset[c]   = 0;
  end
  for (int s = 0; s < NS; s++) probe_arm[s] = 0;
  cfg_bound = bound_cycles();
  #1 rst_n = 0;
  cycles(4);
  @(negedge clk);
  rst_n = 1;
  // test_access_after_reset starts its accesses while the walk still runs
  if (run_name != "test_access_after_reset") wait_links();
  test_go = 1;
  @(posedge clk);
  if (!test_found) fail($sformatf("no test named %s", test_name));
  else wait (test_done);
  final_check();
  finish_test();
end

// completion bound of the specification with the testbench's N, C, M and W
function automatic int bound_cycles();
  int n_lat = 8 + 64;
  int c_ans = 200;
  int m_rd = 200 + 8 * (LINE_BYTES / 32);
  int w_wr = 200;
  int t_pass_l = 12 + 2 * NUM_TRACKERS;
  int b_max = 16 + 3 * (2 * n_lat + c_ans) + 3 * t_pass_l + m_rd + w_wr;
  return b_max + t_pass_l;
endfunction

initial begin
  automatic int limit = 2000000;
  void'($value$plusargs("max_cycles=%d", limit));
  #(longint'(limit) * 10);
  $display("TEST %s FAIL simulation ran past %0d cycles", test_name, limit);
  $finish;
end
