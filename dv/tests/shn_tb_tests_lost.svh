// ============================================================================
// shn_tb_tests_lost.svh : ownership dropped with a failing tag way
// ============================================================================

// ---------------------------------------------------------------------------
// test_lost_owner_setway: owned words dropped with a failing way
// ---------------------------------------------------------------------------
localparam int PROTO_LOST_WB = 16;

// The way of a dirty V line is found by cleaning one way at a time until
// the line is written. The line is left V and clean.
task automatic find_way(bit [45:0] la, output int way);
  int w0 = wr_count(la);
  way = -1;
  for (int i = 0; i < NUM_WAYS && way < 0; i++) begin
    maint_run($sformatf("clean of set %0d way %0d", set_of(la), i), MAINT_CLEAN, SCOPE_SETWAY, 0,
              set_of(la), i, 1, 0);
    if (wr_count(la) != w0) way = i;
  end
  checks++;
  if (way < 0) fail($sformatf("line %0h found in no way of set %0d", la, set_of(la)));
  else note($sformatf("line %0h sits in way %0d", la, way));
endtask

// The home forgets the line, so the model takes memory as its contents.
function automatic void drop_line(bit [45:0] la);
  for (int w = 0; w < WORDS; w++) begin
    longint beat = (longint'(la) << beat_shift()) | longint'(w / 8);
    own_put(la, w, -1);
    sh_put(la, w, mem_peek_word(la, w));
    if (axi_pois.exists(beat) && axi_pois[beat][(w/2)%4]) pois_gran[wkey(la, w/2)] = 1;
    else pois_gran.delete(wkey(la, w / 2));
  end
endfunction

// tracker named by the last DataPull to client c since t0, or -1
function automatic int pull_trk(int c, longint t0);
  int trk = -1;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 1)
      continue;
    if (f[RSP_OP_LSB+:4] == RSP_PULL) trk = int'(f[RSP_TRK_LSB+:6]);
  end
  return trk;
endfunction

task automatic lost_arm(int s);
  apb_wr(sreg(s, SREG_LOST_INFO), 0);
  apb_wr(sreg(s, SREG_LOST_CNT), 0);
  apb_wr(sreg(s, SREG_TPAR_CNT), 0);
  apb_wr(sreg(s, SREG_TPAR_INFO), 0);
  proto_arm(s);
  apb_wr(REG_IRQ_STATUS, (32'd1 << IRQ_OWN_LOST) | (32'd1 << IRQ_TAG_PAR));
  apb_wr(REG_IRQ_ENABLE, (32'd1 << IRQ_OWN_LOST) | (32'd1 << IRQ_PROTO_ERR));
endtask

task automatic expect_lost(string what, int s, int set, int way, bit dirty, bit [31:0] words,
                           bit [31:0] owners);
  expect_reg({what, ": LOST_INFO"}, sreg(s, SREG_LOST_INFO),
             32'h8000_0000 | (32'(dirty) << 30) | (32'(way) << 16) | 32'(set));
  expect_reg({what, ": LOST_WORDS"}, sreg(s, SREG_LOST_WORDS), words);
  expect_reg({what, ": LOST_OWNERS"}, sreg(s, SREG_LOST_OWNERS), owners);
  expect_reg({what, ": LOST_CNT"}, sreg(s, SREG_LOST_CNT), 1);
  expect_irq(IRQ_OWN_LOST, 1);
endtask

// the dropped data never reaches memory, and a read returns what memory had
task automatic expect_old_memory(string what, int c, bit [45:0] la, bit [31:0] old[32]);
  for (int w = 0; w < WORDS; w++) begin
    checks++;
    if (mem_peek_word(la, w) != old[w])
      fail($sformatf(
           "%s: memory line %0h word %0d = %08h, expected the old %08h",
           what,
           la,
           w,
           mem_peek_word(
               la, w
           ),
           old[w]
           ));
  end
  rd(c, la, all_words());
  wait_idle();
endtask

// A dirty line with owned words sits in a known way. The way's tag entry is
// broken through the RAM door, a request to the set is refused, and an
// invalidate of the way drops the line. The drop must be logged, and the
// former owner's ReqWB is answered RspWB, writes nothing and is logged as a
// writeback of lost words.
task automatic test_lost_owner_setway();
  int a = acc_id(0), b = acc_id(1);
  int set = 27 % NUM_SETS, way, trk;
  bit [45:0] la = line_at(0, set, 0);
  bit [31:0] m = wbit(2) | wbit(3) | wbit(5);
  bit [31:0] old[32];
  longint t0;
  u_net.log_en[a] = 1;

  // dirty line owned by an accelerator in a known way
  wr(b, la, all_words());
  wait_idle();
  find_way(la, way);
  if (way < 0) return;
  wr(b, la, wbit(1));
  wait_idle();
  ownd(a, la, m);
  fence(a);
  lwr(a, la, m);
  wait_idle();
  for (int w = 0; w < 32; w++) old[w] = (w < WORDS) ? mem_peek_word(la, w) : 0;

  // broken tag entry, a refused request and the invalidate of the way
  lost_arm(0);
  tpar_set[tpar_key(0, set)] = 1;
  tag_flip(0, set, way, 0);
  rd(b, line_at(0, set, 1), wbit(0));
  wait_idle();
  expect_reg("refused request: TPAR_CNT", sreg(0, SREG_TPAR_CNT), 1);
  maint_run("invalidate of the failing way", MAINT_INV, SCOPE_SETWAY, 0, set, way, 1, 1);
  tpar_set.delete(tpar_key(0, set));
  drop_line(la);
  expect_lost("accelerator line dropped", 0, set, way, 1, m, 32'd1 << a);
  expect_proto("drop before any writeback", 0, -1, 0);

  // a client that LOST_OWNERS does not name is not logged
  raw(b, REQ_WB, GRAN_WORD, la, m, -1, 0, 0);
  wait_idle();
  expect_proto("ReqWB of a client not in LOST_OWNERS", 0, -1, 0);

  // the former owner's writeback
  t0 = longint'(shn_tb_pkg::cycle);
  wb(a, la, m);
  wait_idle();
  trk = pull_trk(a, t0);
  checks++;
  if (trk < 0) fail("the former owner's ReqWB was never pulled");
  expect_reg("writeback of lost words: PROTO_INFO", sreg(0, SREG_PROTO_INFO),
             32'h8000_0000 | (32'd1 << PROTO_LOST_WB) | (32'(trk) << 8) | 32'(a));
  expect_irq(IRQ_PROTO_ERR, 1);
  expect_owner("after the former owner's writeback", la, m, -1);
  expect_old_memory("accelerator line", b, la, old);

`ifndef SHN_TB_NO_MESI
  // a MESI line given back in M after a refused PutM
  begin
    int mm = mesi_id(0);
    int set2 = 28 % NUM_SETS;
    bit [45:0] lm = line_at(0, set2, 0);
    u_net.log_en[mm] = 1;
    g_cli[0].g_mesi.u_l1.log_en = 1;
    wr(b, lm, all_words());
    wait_idle();
    find_way(lm, way);
    if (way < 0) return;
    wr(b, lm, wbit(0));
    wait_idle();
    wr(mm, lm, all_words());
    wait_idle();
    for (int w = 0; w < 32; w++) old[w] = (w < WORDS) ? mem_peek_word(lm, w) : 0;

    t0 = longint'(shn_tb_pkg::cycle);
    u_net.hold_s[0][1] = 1;
    cmd_maker::put(mm, CMD_EVICT, lm, all_words());
    wait_net_wb(0);
    tpar_set[tpar_key(0, set2)] = 1;
    tag_flip(0, set2, way, 0);
    u_net.hold_s[0][1] = 0;
    wait_idle();
    expect_seen("PutM refused for tag parity", mesi_seen(TU_SEEN_RSP, TU_RSP_PUT, lm, t0), 3'b101);
    expect_owner("PutM refused for tag parity", lm, all_words(), mm);

    lost_arm(0);
    rd(b, line_at(0, set2, 1), wbit(0));
    wait_idle();
    expect_reg("refused request: TPAR_CNT", sreg(0, SREG_TPAR_CNT), 1);
    maint_run("invalidate of the failing MESI way", MAINT_INV, SCOPE_SETWAY, 0, set2, way, 1, 1);
    tpar_set.delete(tpar_key(0, set2));
    drop_line(lm);
    expect_lost("MESI line dropped", 0, set2, way, 1, all_words(), 32'd1 << mm);

    t0 = longint'(shn_tb_pkg::cycle);
    cmd_maker::put(mm, CMD_EVICT, lm, all_words());
    wait_idle();
    expect_seen("PutM after the drop", mesi_seen(TU_SEEN_RSP, TU_RSP_PUT, lm, t0), 3'b000);
    trk = pull_trk(mm, t0);
    checks++;
    if (trk < 0) fail("the MESI PutM was never pulled");
    expect_reg("MESI writeback of lost words: PROTO_INFO", sreg(0, SREG_PROTO_INFO),
               32'h8000_0000 | (32'd1 << PROTO_LOST_WB) | (32'(trk) << 8) | 32'(mm));
    expect_owner("after the MESI writeback", lm, all_words(), -1);
    expect_old_memory("MESI line", b, lm, old);
  end
`endif

  // A flipped owned bit adds a word holding 0xFFFF_FFFF, which votes to
  // owner ID 31. An ID of NUM_CLIENTS or more names no client. The tag
  // entry holds the tag from bit 0 and the owned mask above it.
  begin
    int set3 = 29 % NUM_SETS;
    int added = 6;
    int tag_w = PADDR_WIDTH - LINE_SHIFT - SET_W;
    bit [45:0] lx = line_at(0, set3, 0);
    bit [31:0] mx = wbit(2) | wbit(3);
    bit [31:0] owners = 32'd1 << a;
    if (NC > 31) owners |= 32'd1 << 31;
    wr(b, lx, all_words());
    wait_idle();
    find_way(lx, way);
    if (way < 0) return;
    cmd_maker::put_word(b, lx, added, 32'hFFFF_FFFF);
    wait_idle();
    ownd(a, lx, mx);
    fence(a);
    lwr(a, lx, mx);
    wait_idle();

    lost_arm(0);
    tpar_set[tpar_key(0, set3)] = 1;
    tag_flip(0, set3, way, tag_w + added);
    rd(b, line_at(0, set3, 1), wbit(0));
    wait_idle();
    expect_reg("refused request: TPAR_CNT", sreg(0, SREG_TPAR_CNT), 1);
    maint_run("invalidate of the way with an added owned word", MAINT_INV, SCOPE_SETWAY, 0, set3,
              way, 1, 1);
    tpar_set.delete(tpar_key(0, set3));
    drop_line(lx);
    expect_lost("added word voting ID 31", 0, set3, way, 1, mx | wbit(added), owners);

    wb(a, lx, mx);
    wait_idle();
    expect_owner("after the writeback of the added-word line", lx, mx, -1);
  end
endtask

`SHN_TB_TEST("test_lost_owner_setway", test_lost_owner_setway)
