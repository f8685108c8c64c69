// ============================================================================
// shn_tb_tests_meet.svh : held ways and the writeback tracker
// ============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// RvkO sent to client c for line la and not yet answered
function automatic int rvk_open(int c, bit [45:0] la);
  int n = 0;
  foreach (fout[c][i]) if (fout[c][i].laddr == la && fout[c][i].op == FWD_RVKO) n++;
  return n;
endfunction

// requests of slice s that passed T3 and have not completed
function automatic int slice_busy(int s);
  int n = 0;
  foreach (reqs[rk]) if (reqs[rk].slice == s && reqs[rk].committed) n++;
  return n;
endfunction

// wait until the client has drained its commands, at most `limit` cycles
task automatic wait_client(int c, int limit, output int took);
  took = 0;
  do begin
    @(posedge clk);
    took++;
  end while (!(client_idle(
      c
  ) && took >= 4) && took < limit);
endtask

// ---------------------------------------------------------------------------
// test_held_way_victim: a held way is never a victim
// ---------------------------------------------------------------------------
// Every way of a set has an owned word, so victim choice falls to tree-PLRU
// among the unheld ways. One line is held by a clean, by an invalidate or
// by a ReqWT of its owned word, and the RvkO to its owner is kept on the
// network. NUM_WAYS + 2 misses that take ownership in new lines of the set
// then run one at a time. Each must choose another way and complete, so no
// further RvkO may reach the held line's owner. After the release the held
// line must still be resident unless it was invalidated.
localparam int HW_CLEAN = 0;
localparam int HW_INV = 1;
localparam int HW_WT = 2;

task automatic held_way_round(int kind, int set);
  int a = acc_id(0), c = acc_id(1), b = acc_id(2), d = acc_id(3);
  bit [45:0] held = line_at(0, set, 0);
  string what = $sformatf(
      "%s holding line %0h",
      (kind == HW_CLEAN) ? "clean" : (kind == HW_INV) ? "invalidate" : "ReqWT",
      held
  );
  logic [31:0] st;
  int took, n;

  // every way owned, the held line by a and the others by c
  ownd(a, held, wbit(0));
  for (int i = 1; i < NUM_WAYS; i++) ownd(c, line_at(0, set, i), wbit(1));
  fence(a);
  lwr(a, held, wbit(0));
  wait_idle();

  // the held line's RvkO stays on the network
  u_net.hold_c[a][0] = 1;
  case (kind)
    HW_CLEAN: maint_go(MAINT_CLEAN, SCOPE_ADDR, held, 0, 0);
    HW_INV:   maint_go(MAINT_INV, SCOPE_ADDR, held, 0, 0);
    default:  wr(d, held, wbit(0));
  endcase
  n = 0;
  while (rvk_open(
      a, held
  ) == 0 && n < 2000) begin
    @(posedge clk);
    n++;
  end
  checks++;
  if (rvk_open(a, held) != 1)
    fail($sformatf("%s: %0d RvkO sent to its owner, 1 expected", what, rvk_open(a, held)));

  // misses one at a time, each evicting an owned line of another way
  for (int i = 0; i < NUM_WAYS + 2; i++) begin
    bit [45:0] la = line_at(0, set, NUM_WAYS + i);
    ownd(b, la, wbit(2));
    wait_client(b, 3000, took);
    checks++;
    if (!client_idle(b)) begin
      fail($sformatf("%s: miss %0d to line %0h not done in %0d cycles", what, i, la, took));
      break;
    end
  end
  checks++;
  if (rvk_open(a, held) != 1)
    fail($sformatf(
         "%s: %0d RvkO sent to its owner while held, the line was chosen as a victim",
         what,
         rvk_open(
             a, held
         )
         ));

  // release, then the holder completes
  u_net.hold_c[a][0] = 0;
  if (kind == HW_WT) wait_idle();
  else maint_wait(what, 0, st);
  wait_idle();
  expect_unowned(what, held, 0);
  if (kind != HW_WT) expect_mem_line(what, held);
  expect_resident(what, d, held, kind != HW_INV);
  cmd_maker::put(b, CMD_FLUSH, 0, 0);
  cmd_maker::put(c, CMD_FLUSH, 0, 0);
  wait_idle();
endtask

task automatic test_held_way_victim();
  if (NUM_ACC < 4) begin
    fail("test needs four accelerators");
    return;
  end
  held_way_round(HW_CLEAN, 41 % NUM_SETS);
  held_way_round(HW_INV, 42 % NUM_SETS);
  held_way_round(HW_WT, 43 % NUM_SETS);
endtask

`SHN_TB_TEST("test_held_way_victim", test_held_way_victim)

// ---------------------------------------------------------------------------
// test_tracker_reserve: the last tracker is kept for ReqWB
// ---------------------------------------------------------------------------
// Memory reads of slice 0 take 1000 cycles, and NUM_TRACKERS + 1 read
// misses are sent to it. Exactly NUM_TRACKERS - 1 of them may take a
// tracker. A clean by address then needs a tracker, which it may not take
// from the reserve, so it stays busy. ReqWBs of two accelerators and, with
// MESI clients, a PutM must each take the last tracker and complete while
// every fill is still outstanding.
task automatic test_tracker_reserve();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2), d = acc_id(3);
  int m = (NUM_MESI > 0) ? mesi_id(0) : -1;
  bit [45:0] wa = line_at(0, 50 % NUM_SETS, 0), wc = line_at(0, 51 % NUM_SETS, 0);
  bit [45:0] lm = line_at(0, 52 % NUM_SETS, 0), lh = line_at(0, 53 % NUM_SETS, 0);
  int lat = g_mem[0].u_mem.rd_lat, jit = g_mem[0].u_mem.jitter;
  int general = NUM_TRACKERS - 1;
  int took, n, taken;
  longint unsigned beats0;
  logic [31:0] st;
  int writers[$];
  bit [45:0] wlines[$];

  if (NUM_ACC < 4) begin
    fail("test needs four accelerators");
    return;
  end

  // owned words, a MESI line in M and a clean resident line
  ownd(a, wa, wbit(2));
  ownd(c, wc, wbit(3));
  fence(a);
  fence(c);
  lwr(a, wa, wbit(2));
  lwr(c, wc, wbit(3));
  if (m >= 0) wr(m, lm, all_words());
  rd(d, lh, wbit(0));
  wait_idle();

  // fill the general pool with slow misses, one more than it holds
  g_mem[0].u_mem.rd_lat = 1000;
  g_mem[0].u_mem.jitter = 0;
  g_cli_acc_knobs(b, 0, 32);
  g_cli_acc_knobs(d, 0, 32);
  beats0 = g_mem[0].u_mem.rd_beats;
  for (int i = 0; i <= NUM_TRACKERS; i++)
    rd((i % 2) ? b : d, line_at(0, i % (NUM_SETS - 16), 10 + i / (NUM_SETS - 16)), wbit(i % WORDS));
  n = 0;
  while (slice_busy(
      0
  ) < general && n < 600) begin
    @(posedge clk);
    n++;
  end
  cycles(60);
  taken = slice_busy(0);
  checks++;
  if (taken != general)
    fail($sformatf(
         "%0d misses of slice 0 passed T3 with %0d trackers, %0d expected",
         taken,
         NUM_TRACKERS,
         general
         ));
  checks++;
  if (g_mem[0].u_mem.rd_out != general)
    fail($sformatf("%0d fills outstanding at slice 0, %0d expected", g_mem[0].u_mem.rd_out, general
         ));

  // a line operation may not take the reserved tracker
  maint_go(MAINT_CLEAN, SCOPE_ADDR, lh, 0, 0);
  cycles(60);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (!st[MST_BUSY])
    fail($sformatf(
         "clean by address done with %0d of %0d trackers busy (MAINT_STATUS %08h)",
         slice_busy(
             0
         ),
         NUM_TRACKERS,
         st
         ));

  // every writeback takes the last tracker in turn
  writers = '{a, c};
  wlines  = '{wa, wc};
  wb(a, wa, wbit(2));
  wb(c, wc, wbit(3));
  if (m >= 0) begin
    cmd_maker::put(m, CMD_EVICT, lm, all_words());
    writers.push_back(m);
    wlines.push_back(lm);
  end
  foreach (writers[i]) begin
    wait_client(writers[i], 400, took);
    checks++;
    if (!client_idle(writers[i]))
      fail($sformatf(
           "ReqWB of client %0d to line %0h not done while the general trackers were busy",
           writers[i],
           wlines[i]
           ));
  end
  checks++;
  if (g_mem[0].u_mem.rd_beats != beats0)
    fail("a fill returned before the writebacks were checked, so the test window was too short");
  checks++;
  if (slice_busy(0) != general)
    fail($sformatf(
         "%0d requests of slice 0 in trackers after the writebacks, %0d expected",
         slice_busy(
             0
         ),
         general
         ));

  // the fills return and everything drains
  g_mem[0].u_mem.rd_lat = lat;
  g_mem[0].u_mem.jitter = jit;
  maint_wait("clean behind a full tracker pool", 0, st);
  wait_idle();
  for (int i = 0; i < 2; i++) expect_unowned("after the writebacks", wlines[i], 0);
  expect_resident("clean line", d, lh, 1);
endtask

`SHN_TB_TEST("test_tracker_reserve", test_tracker_reserve)

// ---------------------------------------------------------------------------
// test_tpar_in_flight: a parity error meets trackers in flight
// ---------------------------------------------------------------------------
// Every way of a set holds a line with an owned word, and cleans by set and
// way map ways 0 to 2 to their lines. Way 1 is invalidated, so a ReqO+data
// miss installs there while its fill takes 400 cycles. A ReqWT waits for
// the RvkO of an owned word of the line in way 0, which is kept on the
// network, and the owner's ReqWB of that word parks behind it. The tag
// entry of way 2 is then broken. The install pass and the ReqWT's commit
// pass must complete normally, the parked ReqWB must be refused with
// ERR_TAG_PAR at its replay, and so must a new request to the set.
task automatic test_tpar_in_flight();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2), d = acc_id(3);
  int set = 44 % NUM_SETS;
  bit [45:0] way_line[3];
  bit [45:0] fresh = line_at(0, set, 2 * NUM_WAYS);
  int lat = g_mem[0].u_mem.rd_lat;
  int seen[longint];
  int rk, n;
  logic [31:0] st;

  if (NUM_ACC < 4) begin
    fail("test needs four accelerators");
    return;
  end

  // every way owned, then ways 0 to 2 found by the line their clean revokes
  for (int i = 0; i < NUM_WAYS; i++) ownd(a, line_at(0, set, i), wbit(i % WORDS));
  wait_idle();
  for (int w = 0; w < 3; w++) begin
    int found = 0;
    seen = maint_lines;
    maint_run($sformatf("clean of way %0d", w), MAINT_CLEAN, SCOPE_SETWAY, 0, set, w, 1, 0);
    foreach (maint_lines[la]) begin
      if (!seen.exists(la) || seen[la] != maint_lines[la]) begin
        way_line[w] = 46'(la);
        found++;
      end
    end
    checks++;
    if (found != 1) begin
      fail($sformatf(
           "clean of set %0d way %0d revoked words of %0d lines, 1 expected", set, w, found));
      return;
    end
  end
  maint_run("invalidate of way 1", MAINT_INV, SCOPE_SETWAY, 0, set, 1, 1, 0);
  ownd(a, way_line[0], wbit(0));
  fence(a);
  lwr(a, way_line[0], wbit(0));
  wait_idle();
  apb_wr(sreg(0, SREG_TPAR_CNT), 0);
  apb_wr(sreg(0, SREG_TPAR_INFO), 0);

  // a fill pending in way 1
  g_mem[0].u_mem.rd_lat = 400;
  ownd(c, fresh, wbit(1));
  n = 0;
  do begin
    @(posedge clk);
    rk = find_req(c, fresh, REQ_ODATA);
    n++;
  end while (!(rk >= 0 && reqs[rk].committed) && n < 1000);
  checks++;
  if (!(rk >= 0 && reqs[rk].committed)) fail("the ReqO+data miss never passed T3");

  // a ReqWT waiting for its RvkO, and the owner's ReqWB parked behind it
  u_net.hold_c[a][0] = 1;
  wr(d, way_line[0], wbit(0));
  n = 0;
  while (rvk_open(
      a, way_line[0]
  ) == 0 && n < 1000) begin
    @(posedge clk);
    n++;
  end
  checks++;
  if (rvk_open(a, way_line[0]) != 1) fail("the ReqWT sent no RvkO");
  wb(a, way_line[0], wbit(0));
  cycles(80);
  rk = find_req(a, way_line[0], REQ_WB);
  checks++;
  if (rk < 0) fail("the ReqWB completed while the ReqWT held its word");
  else if (reqs[rk].committed) fail("the ReqWB was reported while the ReqWT held its word");

  // break way 2; the parked ReqWB and every new request are refused
  tag_flip(0, set, 2, 0);
  tpar_set[tpar_key(0, set)] = 1;
  if (rk >= 0) reqs[rk].exp_err = ERR_TAG_PAR;
  checks++;
  if (g_mem[0].u_mem.rd_out == 0) fail("the fill returned before the tag entry was broken");
  raw(b, REQ_V, GRAN_WORD, way_line[2], wbit(3), -1, 0, 0);
  cycles(40);
  u_net.hold_c[a][0] = 0;
  wait_idle();
  g_mem[0].u_mem.rd_lat = lat;
  tpar_expect("ReqWB replay and a new request", 0, 2, set, 2);
  checks++;
  if (own_get(fresh, 1) != c)
    fail($sformatf("line %0h word 1 owned by %0d after the install", fresh, own_get(fresh, 1)));
  checks++;
  if (own_get(way_line[0], 0) >= 0)
    fail($sformatf(
         "line %0h word 0 still owned by %0d after the ReqWT", way_line[0], own_get(way_line[0], 0)
         ));

  // repair, then the set serves requests again
  maint_run("invalidate of the broken way", MAINT_INV, SCOPE_SETWAY, 0, set, 2, 1, 1);
  tpar_set.delete(tpar_key(0, set));
  rd(b, way_line[0], all_words());
  rd(b, fresh, all_words());
  wait_idle();
endtask

`SHN_TB_TEST("test_tpar_in_flight", test_tpar_in_flight)
