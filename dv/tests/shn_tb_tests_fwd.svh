// ============================================================================
// shn_tb_tests_fwd.svh : short forward answers and passes parked for room
// ============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
function automatic void short_arm(bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) if (m[w]) fwd_short[wkey(la, w)] = 1;
endfunction

// the owner left every armed word out and the model took its answer
function automatic void short_used(string what, bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      checks++;
      if (fwd_short.exists(wkey(la, w))) begin
        fail($sformatf(
             "%s: word %0d %s",
             what,
             w,
             fwd_short[wkey(
                 la, w
             )] == 1 ? "was never left out" : "was left out of an unfinished answer"
             ));
        fwd_short.delete(wkey(la, w));
      end
    end
  end
endfunction

// owner of each word in the model and in the client's belief, -1 for none
function automatic void owners_expect(string what, bit [45:0] la, bit [31:0] m, int o);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      longint key = wkey(la, w);
      checks++;
      if (own_get(la, w) != o)
        fail($sformatf(
             "%s: line %0h word %0d owned by %0d in the model, %0d expected",
             what,
             la,
             w,
             own_get(
                 la, w
             ),
             o
             ));
      if (o >= 0 && (!bel_own.exists(key) || bel_own[key] != o))
        fail($sformatf("%s: client %0d does not believe it owns line %0h word %0d", what, o, la, w
             ));
      if (o < 0 && bel_own.exists(key))
        fail($sformatf(
             "%s: client %0d still believes it owns line %0h word %0d", what, bel_own[key], la, w));
    end
  end
endfunction

// whether the model holds the granule of each word lost in the array or memory
function automatic void lost_expect(string what, bit [45:0] la, bit [31:0] m, bit want);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      checks++;
      if (gran_lost(la, w) != want)
        fail($sformatf(
             "%s: line %0h granule %0d lost = %0d, expected %0d",
             what,
             la,
             w / 2,
             gran_lost(
                 la, w
             ),
             want
             ));
    end
  end
endfunction

task automatic proto_clear();
  apb_wr(sreg(0, SREG_PROTO_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_PROTO_ERR);
endtask

task automatic proto_expect_none(string what);
  logic [31:0] info, status;
  apb_rd(sreg(0, SREG_PROTO_INFO), info);
  apb_rd(REG_IRQ_STATUS, status);
  checks++;
  if (info[31]) fail($sformatf("%s: PROTO_INFO %08h holds a capture", what, info));
  checks++;
  if (status[IRQ_PROTO_ERR]) fail($sformatf("%s: IRQ_PROTO_ERR is set", what));
endtask

// ---------------------------------------------------------------------------
// test_fwd_data_short
// ---------------------------------------------------------------------------
// An owner answers with FwdData that lacks named words. The answer counts,
// ownership moves as for a full answer, and nothing is logged. The granule
// of each word left out comes back poisoned in the response, and is stored
// poisoned where the commit or the eviction writes the word. The model
// checks the poison of every response and read-back.
task automatic test_fwd_data_short();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] lv = line_at(0, 11, 0);
  bit [45:0] lo = line_at(0, 12, 0);
  bit [45:0] lr = line_at(0, 13, 0);
  bit [31:0] mv = wbit(2) | wbit(3) | wbit(5);
  bit [31:0] mo = wbit(8) | wbit(9) | wbit(10);
  bit [31:0] mr = wbit(11) | wbit(12) | wbit(14);
  cmd_t c;
  longint t0;

  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  proto_clear();
  ownd(a, lv, mv);
  ownd(a, lo, mo);
  ownd(a, lr, mr);
  fence(a);
  lwr(a, lv, mv);
  lwr(a, lo, mo);
  lwr(a, lr, mr);
  wait_idle();

  // forwarded ReqV, word 3 left out, the owner keeps all three
  short_arm(lv, wbit(3));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lv, mv);
  expect_msgs("forwarded ReqV with word 3 left out", 1, 0, 0);
  expect_got_poison("forwarded ReqV, granule of word 3", b, DAT_RSPV, t0, 1, 1);
  expect_got_poison("forwarded ReqV, granule of word 5", b, DAT_RSPV, t0, 2, 0);
  short_used("forwarded ReqV", lv, wbit(3));
  owners_expect("after the forwarded ReqV", lv, mv, a);
  lost_expect("after the forwarded ReqV", lv, wbit(3), 0);
  rd(b, lv, wbit(3));
  expect_msgs("ReqV of the word left out", 1, 0, 0);
  lwr(a, lv, wbit(3));
  wait_idle();
  rd(b, lv, wbit(3) | wbit(4));
  expect_msgs("ReqV after the owner wrote the word", 1, 0, 0);

  // forwarded ReqO+data, word 9 left out, the requester owns all three
  short_arm(lo, wbit(9));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, lo, mo);
  fence(b);
  expect_msgs("forwarded ReqO+data with word 9 left out", 1, 0, 0);
  expect_got_poison("forwarded ReqO+data, granule of word 9", b, DAT_RSPODATA, t0, 4, 1);
  expect_got_poison("forwarded ReqO+data, granule of word 10", b, DAT_RSPODATA, t0, 5, 0);
  short_used("forwarded ReqO+data", lo, wbit(9));
  owners_expect("after the forwarded ReqO+data", lo, mo, b);
  lost_expect("after the forwarded ReqO+data", lo, wbit(9), 0);
  rd(a, lo, mo | wbit(11));
  expect_msgs("ReqV by the former owner", 1, 0, 0);
  lwr(b, lo, wbit(9));
  wait_idle();
  rd(a, lo, wbit(9));
  expect_msgs("ReqV after the new owner wrote the word", 1, 0, 0);

  // RvkO before a ReqWT, words 12 and 14 left out, word 14 written in part
  short_arm(lr, wbit(12) | wbit(14));
  mark();
  c = cmd_maker::make(b, CMD_WRITE, lr, mr);
  c.be[14] = 4'h3;
  cmd_maker::push(b, c);
  expect_msgs("RvkO with words 12 and 14 left out", 1, 1, 0);
  short_used("RvkO", lr, wbit(12) | wbit(14));
  owners_expect("after the ReqWT", lr, mr, -1);
  lost_expect("word 12 written in full", lr, wbit(12), 0);
  lost_expect("word 14 written in part", lr, wbit(14), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lr, all_words());
  expect_msgs("ReqV of the written line", 0, 0, 0);
  expect_got_poison("read-back of word 12 written in full", b, DAT_RSPV, t0, 6, 0);
  expect_got_poison("read-back of word 14 written in part", b, DAT_RSPV, t0, 7, 1);

  // forwarded ReqS, word 6 left out, the requester alone shares the line
  if (SHARERS_EN) begin
    bit [45:0] ls = line_at(0, 15, 0);
    ownd(a, ls, all_words());
    fence(a);
    lwr(a, ls, all_words());
    wait_idle();
    short_arm(ls, wbit(6));
    mark();
    t0 = longint'(shn_tb_pkg::cycle);
    share(b, ls);
    expect_msgs("forwarded ReqS with word 6 left out", 1, 0, 0);
    expect_got_poison("forwarded ReqS, granule of word 6", b, DAT_RSPS, t0, 3, 1);
    expect_got_poison("forwarded ReqS, granule of word 8", b, DAT_RSPS, t0, 4, 0);
    short_used("forwarded ReqS", ls, wbit(6));
    owners_expect("after the forwarded ReqS", ls, all_words(), -1);
    lost_expect("after the forwarded ReqS", ls, wbit(6), 1);
    checks++;
    if (shr_get(ls) != wbit(b))
      fail($sformatf("sharers %08h after the forwarded ReqS, only %0d expected", shr_get(ls), b));
    wr(a, ls, wbit(1));
    expect_msgs("ReqWT to the shared line", 1, 0, 1);
    t0 = longint'(shn_tb_pkg::cycle);
    rd(a, ls, all_words());
    expect_msgs("ReqV of the shared line", 0, 0, 0);
    expect_got_poison("read-back of word 6", a, DAT_RSPV, t0, 3, 1);
  end

  // RvkO of a victim, word 1 left out of whichever line is evicted
  for (int n = 0; n < NUM_WAYS; n++) ownd(a, line_at(0, 14, n), wbit(0) | wbit(1));
  fence(a);
  for (int n = 0; n < NUM_WAYS; n++) lwr(a, line_at(0, 14, n), wbit(0) | wbit(1));
  wait_idle();
  for (int n = 0; n < NUM_WAYS; n++) short_arm(line_at(0, 14, n), wbit(1));
  mark();
  rd(b, line_at(0, 14, NUM_WAYS), wbit(0));
  expect_msgs("miss with an owned victim", 1, 1, 0);
  begin
    int evicted = -1;
    for (int n = 0; n < NUM_WAYS; n++) begin
      if (own_get(line_at(0, 14, n), 0) < 0) begin
        checks++;
        if (evicted >= 0)
          fail($sformatf("lines %0d and %0d of set 14 both lost their owner", evicted, n));
        evicted = n;
        short_used("RvkO of the victim", line_at(0, 14, n), wbit(1));
        owners_expect("after the eviction", line_at(0, 14, n), wbit(0) | wbit(1), -1);
        lost_expect("after the eviction", line_at(0, 14, n), wbit(1), 1);
        t0 = longint'(shn_tb_pkg::cycle);
        rd(b, line_at(0, 14, n), all_words());
        wait_idle();
        expect_got_poison("read-back of the evicted word 1", b, DAT_RSPV, t0, 0, 1);
      end else begin
        fwd_short.delete(wkey(line_at(0, 14, n), 1));
      end
    end
    checks++;
    if (evicted < 0) fail("no line of set 14 was evicted");

    // the line the first miss installed is the only one without owned
    // words, so the read of the evicted line takes its way
    expect_msgs("ReqV of the evicted line", 0, 0, 0);
  end

  proto_expect_none("after the short answers");
endtask

`SHN_TB_TEST("test_fwd_data_short", test_fwd_data_short)

// ---------------------------------------------------------------------------
// test_miss_victim_park
// ---------------------------------------------------------------------------
// FWD credits to slice 0 stop, so the jobs of forwarded requests and Inv
// fan-outs stay queued in the owner engine and the sharer directory.
task automatic fwd_credits(bit run);
  u_net.fwd_crd_period[0] = run ? 0 : 1000000000;
endtask

function automatic int miss_req(int c, bit [45:0] la);
  foreach (reqs[rk]) if (reqs[rk].client == c && reqs[rk].laddr == la) return rk;
  return -1;
endfunction

// A miss is reported in the pass that chooses its victim, so a miss that
// the slice has taken and not reported while the FWD link is stopped has
// parked.
function automatic void expect_parked(string what, int c, bit [45:0] la);
  int rk = miss_req(c, la);
  checks++;
  if (rk < 0) fail($sformatf("%s: no request of client %0d to line %0h in flight", what, c, la));
  else if (reqs[rk].t_acc < 0) fail($sformatf("%s: %s not taken by the slice", what, rname(rk)));
  else if (reqs[rk].committed)
    fail($sformatf(
         "%s: %s was reported while the FWD link was stopped, so it never parked", what, rname(rk)
         ));
  else
    $display(
        "  %s: %s taken at cycle %0d, not reported at cycle %0d",
        what,
        rname(
            rk
        ),
        reqs[rk].t_acc,
        cycle
    );
endfunction

// a read hit of client c completes while the misses are parked
task automatic expect_hit_done(string what, int c, bit [45:0] la, int w);
  int n = 0;
  rd(c, la, wbit(w));
  cycles(2);
  while (!client_idle(
      c
  ) && n < 200) begin
    cycles(1);
    n++;
  end
  checks++;
  if (!client_idle(c))
    fail($sformatf("%s: a read hit of client %0d did not complete in 200 cycles", what, c));
endtask

// jobs lines of slice 0, spread over eight sets from first
function automatic void filler_lines(int first, int jobs, output bit [45:0] q[$]);
  q = {};
  for (int k = 0; k < jobs; k++) q.push_back(line_at(0, (first + k % 8) % NUM_SETS, k / 8));
endfunction

// With the FWD link of slice 0 stopped, reads of c to words owned elsewhere
// fill the owner engine, or writes of c to shared lines the Inv fan-out.
task automatic fwd_flood(int c, bit [45:0] q[$], bit inv);
  fwd_credits(0);
  foreach (q[k]) begin
    if (inv) wr(c, q[k], wbit(3));
    else rd(c, q[k], wbit(1));
  end
  cycles(300);
endtask

// lines of the set that client m still shares, each checked against the
// client's belief
function automatic int shared_left(int set, int m);
  int left = 0;
  for (int n = 0; n < NUM_WAYS; n++) begin
    bit [45:0] la = line_at(0, set, n);
    bit held = bel_s.exists(longint'(la)) && bel_s[longint'(la)][m];
    if (shr_get(la) [m]) left++;
    checks++;
    if (held != shr_get(la) [m])
      fail($sformatf(
           "line %0h: client %0d holds S %0d, the model's sharer bit is %0d",
           la,
           m,
           held,
           shr_get(
               la
           ) [m]
           ));
  end
  return left;
endfunction

task automatic test_miss_victim_park();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2), d = acc_id(3);
  int m0 = mesi_id(0), m1 = mesi_id(1);
  int own_set = 20, shr_set = 24;
  int jobs = 28;
  int left;
  bit [45:0] lh = line_at(0, 30, 0);
  bit [45:0] filler[$];
  if (NUM_ACC < 4 || NUM_MESI < 2 || !SHARERS_EN) begin
    fail("test needs four accelerators, two MESI clients and the sharer directory");
    return;
  end
  knob_max_out[c] = 40;
  wr(d, lh, wbit(0));

  // every way of one set holds a word owned by a
  for (int n = 0; n < NUM_WAYS; n++) ownd(a, line_at(0, own_set, n), wbit(0));
  filler_lines(40, jobs, filler);
  foreach (filler[k]) ownd(b, filler[k], wbit(1));
  fence(a);
  fence(b);
  for (int n = 0; n < NUM_WAYS; n++) lwr(a, line_at(0, own_set, n), wbit(0));
  wait_idle();

  // forwarded ReqVs fill the owner engine, then two misses to the set
  knob_fwd_delay[b] = 200;
  fwd_flood(c, filler, 0);
  ownd(d, line_at(0, own_set, NUM_WAYS), wbit(4) | wbit(5));
  rd(c, line_at(0, own_set, NUM_WAYS + 1), all_words());
  cycles(300);
  expect_parked("ReqO+data miss, owned victim", d, line_at(0, own_set, NUM_WAYS));
  expect_parked("ReqV miss, owned victim", c, line_at(0, own_set, NUM_WAYS + 1));
  expect_hit_done("owner engine full", a, lh, 2);
  fwd_credits(1);
  wait_idle();
  knob_fwd_delay[b] = 0;

  left = 0;
  for (int n = 0; n < NUM_WAYS; n++) if (own_get(line_at(0, own_set, n), 0) == a) left++;
  checks++;
  if (left != NUM_WAYS - 2)
    fail($sformatf("%0d lines of the owned set kept their owner, %0d expected", left, NUM_WAYS - 2
         ));
  owners_expect("after the ReqO+data miss", line_at(0, own_set, NUM_WAYS), wbit(4) | wbit(5), d);
  foreach (filler[k]) owners_expect("filler after the forwarded ReqV", filler[k], wbit(1), b);

  // every way of another set is shared by m0
  for (int n = 0; n < NUM_WAYS; n++) rd(m0, line_at(0, shr_set, n), wbit(0));
  filler_lines(50, jobs, filler);
  foreach (filler[k]) begin
    rd(m0, filler[k], wbit(0));
    rd(m1, filler[k], wbit(1));
  end
  wait_idle();

  // writes to shared lines fill the Inv fan-out, then two misses to the set
  fwd_flood(c, filler, 1);
  wr(d, line_at(0, shr_set, NUM_WAYS), wbit(2));
  rd(b, line_at(0, shr_set, NUM_WAYS + 1), wbit(1) | wbit(6));
  cycles(300);
  expect_parked("ReqWT miss, shared victim", d, line_at(0, shr_set, NUM_WAYS));
  expect_parked("ReqV miss, shared victim", b, line_at(0, shr_set, NUM_WAYS + 1));
  expect_hit_done("Inv fan-out full", a, lh, 3);
  fwd_credits(1);
  wait_idle();

  left = shared_left(shr_set, m0);
  checks++;
  if (left != NUM_WAYS - 2)
    fail($sformatf("%0d lines of the shared set kept their sharer, %0d expected", left, NUM_WAYS - 2
         ));
  knob_max_out[c] = 16;
endtask

`SHN_TB_TEST("test_miss_victim_park", test_miss_victim_park)

// ---------------------------------------------------------------------------
// test_maint_short_answer
// ---------------------------------------------------------------------------
// memory holds granule g of the words in m with its WUSER bit
function automatic void expect_wuser(string what, bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      longint beat = (longint'(la) << beat_shift()) | longint'(w / 8);
      checks++;
      if (!axi_pois.exists(beat) || !axi_pois[beat][(w/2)%4])
        fail($sformatf("%s: memory line %0h granule %0d written without WUSER", what, la, w / 2));
    end
  end
endfunction

// The owner answers the RvkO of a command by address with FwdData that
// lacks words 5 and 9. Words 4 and 12 are carried, and words 8 and 13 come
// from the array. A clean stores the two granules poisoned, so its
// writeback read finds them uncorrectable. An invalidate merges the answer
// in a victim buffer and reads no poison from the array.
task automatic maint_short(int action, bit [45:0] la);
  int a = acc_id(0), b = acc_id(1);
  bit [31:0] owned = wbit(4) | wbit(5) | wbit(9) | wbit(12);
  bit [31:0] left = wbit(5) | wbit(9);
  bit clean = action == MAINT_CLEAN;
  string what = $sformatf("%s of line %0h with words 5 and 9 left out", act_name(action), la);
  int w0;

  wr(b, la, all_words());
  wait_idle();
  ownd(a, la, owned);
  fence(a);
  lwr(a, la, owned);
  wait_idle();
  proto_clear();
  ecc_arm(0);
  counters_mark();
  short_arm(la, left);
  w0 = wr_count(la);
  maint_run(what, action, SCOPE_ADDR, la, 0, 0, 1, clean);
  wait_idle();

  // ownership, memory and logs
  short_used(what, la, left);
  check_line(what, action, la, 0, w0, 1);
  expect_wuser(what, la, left);
  counters_check(what);
  proto_expect_none(what);
  if (clean) expect_capture({what, ": ECC_UE"}, 0, 1, la, -1, 2, 'h7F);
  else expect_reg({what, ": ECC_UE_CNT"}, sreg(0, SREG_ECC_UE_CNT), 0);

  // a clean line with stored poison needs no second write
  if (clean) begin
    w0 = wr_count(la);
    maint_run({what, ", cleaned again"}, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
    checks++;
    if (wr_count(la) != w0) fail($sformatf("%s: a second clean wrote the clean line", what));
  end

  // the next reader gets both granules poisoned, from the array after a
  // clean and from memory after an invalidate, until each is written whole
  expect_resident(what, b, la, clean);
  rd(b, la, all_words());
  wait_idle();
  wr(b, la, wbit(4) | wbit(5) | wbit(8) | wbit(9));
  wait_idle();
  rd(a, la, all_words());
  wait_idle();
endtask

task automatic test_maint_short_answer();
  if (NUM_ACC < 2) begin
    fail("test needs two accelerators");
    return;
  end
  maint_short(MAINT_INV, line_at(0, 17 % NUM_SETS, 0));
  maint_short(MAINT_CLEAN, line_at(0, 18 % NUM_SETS, 0));
endtask

`SHN_TB_TEST("test_maint_short_answer", test_maint_short_answer)

// ---------------------------------------------------------------------------
// test_maint_room_park
// ---------------------------------------------------------------------------
// A command is started while the owner engine or the Inv fan-out of slice 0
// is full and the FWD link is stopped. It must stay busy, write none of the
// lines and leave a read hit of client c free, then complete once the
// credits return. With read_line a later read of its line by c must wait.
task automatic room_command(string what, int action, int scope, bit [45:0] la, int set, int way,
                            bit [45:0] lines[$], int c, bit [45:0] lh, bit read_line);
  logic [31:0] st;
  int w0 = 0, w1 = 0;
  foreach (lines[i]) w0 += wr_count(lines[i]);
  maint_go(action, scope, la, set, way);
  cycles(300);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (!st[MST_BUSY])
    fail($sformatf("%s: done (MAINT_STATUS %08h) while the FWD link was stopped", what, st));
  foreach (lines[i]) w1 += wr_count(lines[i]);
  checks++;
  if (w1 != w0)
    fail($sformatf("%s: %0d lines written while the FWD link was stopped", what, w1 - w0));
  expect_hit_done(what, c, lh, 2);
  if (read_line) begin
    rd(c, la, wbit(3));
    cycles(100);
    expect_parked({what, ", read of its line"}, c, la);
  end
  fwd_credits(1);
  maint_wait(what, 1, st);
  checks++;
  if (st[MST_ERROR] || st[MST_REFUSED]) fail($sformatf("%s: MAINT_STATUS %08h at done", what, st));
  wait_idle();
endtask

task automatic test_maint_room_park();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2);
  int m0 = mesi_id(0), m1 = mesi_id(1);
  int shr_set = 24 % NUM_SETS, way = 5 % NUM_WAYS;
  int jobs = 28;
  int w0;
  bit [45:0] lm = line_at(0, 21 % NUM_SETS, 0);
  bit [45:0] lh = line_at(0, 22 % NUM_SETS, 0);
  bit [45:0] filler[$];
  bit [45:0] owned_lines[$];
  bit [45:0] set_lines[$];
  bit [31:0] shr_before[$];
  int wr_before[$];
  int dropped, left;
  if (NUM_ACC < 2) begin
    fail("test needs two accelerators");
    return;
  end
  knob_max_out[a] = 40;
  wr(b, lh, wbit(0));
  wr(b, lm, all_words());
  wait_idle();

  // clean by address of a line owned by a, parked for owner-engine room,
  // with a read of the line parked behind it
  filler_lines(40, jobs, filler);
  foreach (filler[k]) ownd(b, filler[k], wbit(1));
  ownd(a, lm, wbit(0) | wbit(6));
  fence(a);
  fence(b);
  lwr(a, lm, wbit(0) | wbit(6));
  wait_idle();
  counters_mark();
  owned_lines.push_back(lm);
  w0 = wr_count(lm);
  fwd_flood(a, filler, 0);
  room_command("clean behind forwarded ReqVs", MAINT_CLEAN, SCOPE_ADDR, lm, 0, 0, owned_lines, b,
               lh, 1);
  check_line("clean behind forwarded ReqVs", MAINT_CLEAN, lm, 0, w0, 1);
  expect_resident("clean behind forwarded ReqVs", b, lm, 1);
  foreach (filler[k]) owners_expect("filler after the forwarded ReqV", filler[k], wbit(1), b);
  counters_check("clean behind forwarded ReqVs");
  knob_max_out[a] = 16;
  if (!SHARERS_EN) return;
  if (NUM_ACC < 3 || NUM_MESI < 2) begin
    fail("test needs three accelerators and two MESI clients with the sharer directory");
    return;
  end

  // invalidate by set and way of a dirty line with two MESI sharers, parked
  // for Inv fan-out room
  knob_max_out[c] = 40;
  for (int n = 0; n < NUM_WAYS; n++) begin
    set_lines.push_back(line_at(0, shr_set, n));
    wr(b, set_lines[n], wbit(2));
  end
  wait_idle();
  foreach (set_lines[n]) begin
    rd(m0, set_lines[n], wbit(0));
    rd(m1, set_lines[n], wbit(1));
  end
  filler_lines(50, jobs, filler);
  foreach (filler[k]) begin
    rd(m0, filler[k], wbit(0));
    rd(m1, filler[k], wbit(1));
  end
  wait_idle();
  foreach (set_lines[n]) begin
    shr_before.push_back(shr_get(set_lines[n]));
    wr_before.push_back(wr_count(set_lines[n]));
  end
  counters_mark();
  fwd_flood(c, filler, 1);
  room_command("invalidate behind Inv fan-outs", MAINT_INV, SCOPE_SETWAY, 0, shr_set, way,
               set_lines, b, lh, 0);
  counters_check("invalidate behind Inv fan-outs");
  left = shared_left(shr_set, m0);
  checks++;
  if (left != NUM_WAYS - 1)
    fail($sformatf("%0d lines of the shared set kept their sharer, %0d expected", left, NUM_WAYS - 1
         ));
  dropped = -1;
  foreach (set_lines[n]) begin
    if (shr_get(set_lines[n]) == 0) begin
      dropped = n;
      check_line("invalidate behind Inv fan-outs", MAINT_INV, set_lines[n], shr_before[n],
                 wr_before[n], 1);
      expect_resident("invalidate behind Inv fan-outs", b, set_lines[n], 0);
    end else begin
      checks++;
      if (shr_get(set_lines[n]) != shr_before[n] || wr_count(set_lines[n]) != wr_before[n])
        fail($sformatf(
             "line %0h the invalidate left: sharers %0h, %0h before, written %0d times",
             set_lines[n],
             shr_get(
                 set_lines[n]
             ),
             shr_before[n],
             wr_count(
                 set_lines[n]
             ) - wr_before[n]
             ));
    end
  end
  checks++;
  if (dropped < 0) fail("the invalidate dropped no line of the shared set");
  knob_max_out[c] = 16;
endtask

`SHN_TB_TEST("test_maint_room_park", test_maint_room_park)
