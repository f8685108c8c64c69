// ============================================================================
// shn_tb_tests_fwd.svh : short forward answers and misses parked for room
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
          fail($sformatf("%s: word %0d %s", what, w,
                         fwd_short[wkey(la, w)] == 1 ? "was never left out" : "was left out of an unfinished answer"));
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
          fail($sformatf("%s: line %0h word %0d owned by %0d in the model, %0d expected", what, la, w, own_get(la, w), o));
        if (o >= 0 && (!bel_own.exists(key) || bel_own[key] != o))
          fail($sformatf("%s: client %0d does not believe it owns line %0h word %0d", what, o, la, w));
        if (o < 0 && bel_own.exists(key))
          fail($sformatf("%s: client %0d still believes it owns line %0h word %0d", what, bel_own[key], la, w));
      end
    end
  endfunction

  // whether the model holds the granule of each word lost in the array or memory
  function automatic void lost_expect(string what, bit [45:0] la, bit [31:0] m, bit want);
    for (int w = 0; w < WORDS; w++) begin
      if (m[w]) begin
        checks++;
        if (gran_lost(la, w) != want)
          fail($sformatf("%s: line %0h granule %0d lost = %0d, expected %0d", what, la, w / 2, gran_lost(la, w), want));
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
      if (shr_get(ls) != wbit(b)) fail($sformatf("sharers %08h after the forwarded ReqS, only %0d expected", shr_get(ls), b));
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
          if (evicted >= 0) fail($sformatf("lines %0d and %0d of set 14 both lost their owner", evicted, n));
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
      fail($sformatf("%s: %s was reported while the FWD link was stopped, so it never parked for room", what,
                     rname(rk)));
    else $display("  %s: %s taken at cycle %0d, not reported at cycle %0d", what, rname(rk), reqs[rk].t_acc, cycle);
  endfunction

  // a read hit of client c completes while the misses are parked
  task automatic expect_hit_done(string what, int c, bit [45:0] la, int w);
    int n = 0;
    rd(c, la, wbit(w));
    cycles(2);
    while (!client_idle(c) && n < 200) begin
      cycles(1);
      n++;
    end
    checks++;
    if (!client_idle(c)) fail($sformatf("%s: a read hit of client %0d did not complete in 200 cycles", what, c));
  endtask

  task automatic test_miss_victim_park();
    int a = acc_id(0), b = acc_id(1), c = acc_id(2), d = acc_id(3);
    int m0 = mesi_id(0), m1 = mesi_id(1);
    int own_set = 20, shr_set = 24;
    int jobs = 28;
    int left;
    bit [45:0] lh = line_at(0, 30, 0);
    bit [45:0] filler [$];
    if (NUM_ACC < 4 || NUM_MESI < 2 || !SHARERS_EN) begin
      fail("test needs four accelerators, two MESI clients and the sharer directory");
      return;
    end
    knob_max_out[c] = 40;
    wr(d, lh, wbit(0));

    // every way of one set holds a word owned by a
    for (int n = 0; n < NUM_WAYS; n++) ownd(a, line_at(0, own_set, n), wbit(0));
    for (int k = 0; k < jobs; k++) filler.push_back(line_at(0, 40 + k % 8, k / 8));
    foreach (filler[k]) ownd(b, filler[k], wbit(1));
    fence(a);
    fence(b);
    for (int n = 0; n < NUM_WAYS; n++) lwr(a, line_at(0, own_set, n), wbit(0));
    wait_idle();

    // forwarded ReqVs fill the owner engine, then two misses to the set
    knob_fwd_delay[b] = 200;
    fwd_credits(0);
    foreach (filler[k]) rd(c, filler[k], wbit(1));
    cycles(300);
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
    if (left != NUM_WAYS - 2) fail($sformatf("%0d lines of the owned set kept their owner, %0d expected", left, NUM_WAYS - 2));
    owners_expect("after the ReqO+data miss", line_at(0, own_set, NUM_WAYS), wbit(4) | wbit(5), d);
    foreach (filler[k]) owners_expect("filler after the forwarded ReqV", filler[k], wbit(1), b);

    // every way of another set is shared by m0
    filler = {};
    for (int n = 0; n < NUM_WAYS; n++) rd(m0, line_at(0, shr_set, n), wbit(0));
    for (int k = 0; k < jobs; k++) filler.push_back(line_at(0, 50 + k % 8, k / 8));
    foreach (filler[k]) begin
      rd(m0, filler[k], wbit(0));
      rd(m1, filler[k], wbit(1));
    end
    wait_idle();

    // writes to shared lines fill the Inv fan-out, then two misses to the set
    fwd_credits(0);
    foreach (filler[k]) wr(c, filler[k], wbit(3));
    cycles(300);
    wr(d, line_at(0, shr_set, NUM_WAYS), wbit(2));
    rd(b, line_at(0, shr_set, NUM_WAYS + 1), wbit(1) | wbit(6));
    cycles(300);
    expect_parked("ReqWT miss, shared victim", d, line_at(0, shr_set, NUM_WAYS));
    expect_parked("ReqV miss, shared victim", b, line_at(0, shr_set, NUM_WAYS + 1));
    expect_hit_done("Inv fan-out full", a, lh, 3);
    fwd_credits(1);
    wait_idle();

    left = 0;
    for (int n = 0; n < NUM_WAYS; n++) begin
      bit [45:0] la = line_at(0, shr_set, n);
      bit held = bel_s.exists(longint'(la)) && bel_s[longint'(la)][m0];
      if (shr_get(la)[m0]) left++;
      checks++;
      if (held != shr_get(la)[m0])
        fail($sformatf("line %0h: client %0d holds S %0d, the model's sharer bit is %0d", la, m0, held, shr_get(la)[m0]));
    end
    checks++;
    if (left != NUM_WAYS - 2) fail($sformatf("%0d lines of the shared set kept their sharer, %0d expected", left, NUM_WAYS - 2));
    knob_max_out[c] = 16;
  endtask

  `SHN_TB_TEST("test_miss_victim_park", test_miss_victim_park)
