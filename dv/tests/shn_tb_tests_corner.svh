// ============================================================================
// shn_tb_tests_corner.svh : write-pending, atomic poison, forward misses
// ============================================================================

// ---------------------------------------------------------------------------
// Link log helpers
// ---------------------------------------------------------------------------
// Poison bit of granule g in the last DAT flit with opcode op that client c
// received since t0 and that carries a word of g, or -1 if there is none.
function automatic int got_poison(int c, int op, longint t0, int g);
  int found = -1;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    bit [7:0] wval = f[DAT_WVAL_LSB+:8];
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 2)
      continue;
    if (int'(f[DAT_OP_LSB+:3]) != op || int'(f[DAT_CHUNK_LSB+:2]) != g / 4) continue;
    if (wval[(2*g)%8+:2] != 0) found = int'(f[DAT_POISON_LSB+g%4]);
  end
  return found;
endfunction

task automatic expect_got_poison(string what, int c, int op, longint t0, int g, bit want);
  int p = got_poison(c, op, t0, g);
  checks++;
  if (p < 0)
    fail($sformatf("%s: client %0d received no DAT op%0d with granule %0d", what, c, op, g));
  else if (p != int'(want))
    fail($sformatf("%s: granule %0d received with poison %0d, expected %0d", what, g, p, want));
endtask

// The ReqO+data miss that evicted a line owns its word 0 and gets it back
// with the poison the reference model holds for its own line, whatever the
// victim's answers were.
task automatic expect_miss_clean(string what, int c);
  bit want = gran_lost(evict_miss_la, 0);
  expect_owner({what, ", line of the miss"}, evict_miss_la, wbit(0), c);
  expect_got_poison({what, ", response of the miss"}, c, DAT_RSPODATA, evict_miss_t, 0, want);
endtask

// tracker of the last forward of kind op sent to client c since t0, or -1
function automatic int fwd_trk(int c, int op, longint t0);
  int trk = -1;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 0)
      continue;
    if (int'(f[FWD_OP_LSB+:3]) == op) trk = int'(f[FWD_TRK_LSB+:6]);
  end
  return trk;
endfunction

// PROTO_INFO and IRQ_PROTO_ERR after a logged answer (c >= 0) or none
task automatic expect_proto(string what, int s, int c, int trk);
  logic [31:0] info, status;
  apb_rd(sreg(s, SREG_PROTO_INFO), info);
  apb_rd(REG_IRQ_STATUS, status);
  checks++;
  if (c < 0) begin
    if (info[31] || status[IRQ_PROTO_ERR])
      fail($sformatf(
           "%s: PROTO_INFO %08h and IRQ_STATUS %08h, nothing should be logged", what, info, status
           ));
  end else begin
    if (info != (32'h8000_0000 | (32'(trk) << 8) | 32'(c)))
      fail($sformatf("%s: PROTO_INFO %08h, client %0d tracker %0d expected", what, info, c, trk));
    if (!status[IRQ_PROTO_ERR]) fail($sformatf("%s: IRQ_PROTO_ERR not set", what));
  end
endtask

task automatic proto_arm(int s);
  apb_wr(sreg(s, SREG_PROTO_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_PROTO_ERR);
endtask

// ---------------------------------------------------------------------------
// test_maint_wp_park: maintenance meets a victim write waiting for B
// ---------------------------------------------------------------------------
// A dirty line is evicted while memory holds back every write response of
// slice 0, and a clean or invalidate by address of the line meets it in one
// of four states:
//   0  absent, the eviction complete
//   1  held by the evicting miss, whose fill takes 300 cycles
//   2  held by the evicting miss, with no AXI handshake taken, so the
//      victim write has not left the slice
//   3  fill pending behind a ReqO+data miss that waits for the B
// In states 1 and 2 the command parks on the miss's hold, so it cannot be
// done before fill data arrives. In state 3 it acts after the install,
// revokes the new owner and writes the line again. An absent line is not
// written, and memory ends with the model's contents.
task automatic test_maint_wp_park();
  int a = acc_id(0), b = acc_id(1);
  int set = 21 % NUM_SETS;
  int rd_lat = g_mem[0].u_mem.rd_lat;
  int ready = g_mem[0].u_mem.ready_pct;
  int waited = 0;
  for (int k = 0; k < 8; k++) begin
    bit [45:0] la = line_at(0, set, k);
    int action = (k % 2) ? MAINT_INV : MAINT_CLEAN;
    int kind = k / 2;
    int w = (3 * k + 1) % WORDS;
    int r0, w0, rk = -1;
    longint beats0;
    longint t_go, t_b = -1, t_done = -1;
    logic [31:0] st;
    string state;
    string what;
    case (kind)
      0:       state = "absent";
      1:       state = "held by an evicting miss with a slow fill";
      2:       state = "held by an evicting miss with AXI stopped";
      default: state = "fill pending";
    endcase
    what = $sformatf("round %0d: %s of a line %s", k, act_name(action), state);

    // dirty line, then every way of the set taken by new lines
    wr(a, la, all_words());
    wait_idle();
    w0 = wr_count(la);
    g_mem[0].u_mem.b_hold = 1;
    if (kind == 1) g_mem[0].u_mem.rd_lat = 300;
    if (kind == 2) g_mem[0].u_mem.ready_pct = 0;
    for (int i = 0; i < NUM_WAYS; i++) rd(b, line_at(0, set, 20 + 20 * k + i), wbit(i % WORDS));
    for (int n = 0; n < 4000; n++) begin
      @(posedge clk);
      if (kind != 2 && wr_count(la) != w0) break;
      if (kind == 2 && g_mem[0].u_mem.awvalid && longint'(g_mem[0].u_mem.awaddr >> LINE_SHIFT) == longint'(la))
        break;
    end
    if (kind == 0 || kind == 3) wait_idle();
    checks++;
    if (kind == 2 ? !(g_mem[0].u_mem.awvalid && wr_count(
            la
        ) == w0) : !(g_mem[0].u_mem.pend_wr.exists(
            longint'(la)
        ) && wr_count(
            la
        ) == w0 + 1)) begin
      fail($sformatf("%s: line %0h was not evicted with its B held", what, la));
      g_mem[0].u_mem.b_hold = 0;
      g_mem[0].u_mem.rd_lat = rd_lat;
      g_mem[0].u_mem.ready_pct = ready;
      wait_idle();
      continue;
    end

    // a ReqO+data miss to the line, which must not read it before the B
    r0 = rd_count(la);
    if (kind == 3) begin
      ownd(b, la, wbit(w));
      for (int n = 0; n < 200 && rk < 0; n++) begin
        @(posedge clk);
        rk = find_req(b, la, REQ_ODATA);
      end
      cycles(30);
    end

    beats0 = longint'(g_mem[0].u_mem.rd_beats);
    t_go   = longint'(shn_tb_pkg::cycle);
    maint_go(action, SCOPE_ADDR, la, 0, 0);
    for (int n = 0; n < 100 && t_done < 0; n++) begin
      apb_rd(REG_MAINT_STATUS, st);
      if (!st[MST_BUSY]) t_done = longint'(shn_tb_pkg::cycle);
    end
    checks++;
    if (rd_count(la) != r0)
      fail($sformatf("%s: line %0h read before its write had its B response", what, la));
    if ((kind == 1 || kind == 2) && t_done >= 0 && longint'(g_mem[0].u_mem.rd_beats) == beats0)
      fail($sformatf(
           "%s: done %0d cycles after the go write, before any fill data, so not parked on the hold",
           what,
           t_done - t_go
           ));
    if (kind == 2 && t_done >= 0 && wr_count(la) == w0)
      fail($sformatf("%s: done while the write of line %0h had not left the slice", what, la));
    if (kind == 3) begin
      checks++;
      if (t_done >= 0) fail($sformatf("%s: done before the fill of the line it waits for", what));
      checks++;
      if (rk < 0 || !reqs.exists(rk))
        fail($sformatf("%s: ReqO+data to line %0h done before the B", what, la));
    end

    // release memory, then note when done came against the B
    g_mem[0].u_mem.b_hold = 0;
    g_mem[0].u_mem.rd_lat = rd_lat;
    g_mem[0].u_mem.ready_pct = ready;
    while (t_done < 0 && shn_tb_pkg::cycle - t_go < longint'(maint_limit())) begin
      apb_rd(REG_MAINT_STATUS, st);
      if (t_b < 0 && wr_count(la) != w0 && !g_mem[0].u_mem.pend_wr.exists(longint'(la)))
        t_b = longint'(shn_tb_pkg::cycle);
      if (!st[MST_BUSY]) t_done = longint'(shn_tb_pkg::cycle);
    end
    for (int n = 0; n < 2000 && t_b < 0; n++) begin
      @(posedge clk);
      if (wr_count(la) != w0 && !g_mem[0].u_mem.pend_wr.exists(longint'(la)))
        t_b = longint'(shn_tb_pkg::cycle);
    end
    maint_wait(what, 0, st);
    checks++;
    if (st[MST_ERROR] || st[MST_REFUSED]) fail($sformatf("%s: MAINT_STATUS %08h", what, st));
    if (t_b >= 0 && t_done > t_b) waited++;
    if (t_done > t_b)
      $display(
          "%s: done %0d cycles after the go write, %0d after the B",
          what,
          t_done - t_go,
          t_done - t_b
      );
    else
      $display(
          "%s: done %0d cycles after the go write, %0d before the B",
          what,
          t_done - t_go,
          t_b - t_done
      );
    wait_idle();

    // the miss read the written data, and the command revoked its word
    checks++;
    if (kind == 3) begin
      if (rd_count(la) != r0 + 1)
        fail($sformatf("%s: line %0h read %0d times", what, la, rd_count(la) - r0));
      expect_owner(what, la, wbit(w), -1);
      checks++;
      if (wr_count(la) != w0 + 2)
        fail($sformatf("%s: line %0h written %0d times, two expected", what, la, wr_count(la) - w0
             ));
    end else if (wr_count(la) != w0 + 1) begin
      fail($sformatf(
           "%s: line %0h written %0d times, once by its eviction expected",
           what,
           la,
           wr_count(
               la
           ) - w0
           ));
    end
    expect_mem_line(what, la);
  end
  checks++;
  if (waited < 2)
    fail($sformatf("%0d commands finished after the B they met, at least 2 expected", waited));
  $display("%0d of 8 commands finished after the B of the victim write they met", waited);
endtask

// ---------------------------------------------------------------------------
// test_amo_poison: atomics on poisoned and good granules
// ---------------------------------------------------------------------------
// Stored poison from a RUSER fill beat, a miss whose fill beat carries
// RUSER and, with MESI clients, a poisoned FwdData answering the atomic's
// RvkO. The old value comes back poisoned exactly for a poisoned granule,
// the granule stays poisoned after any atomic, a 64-bit swap of the whole
// granule included, and only a plain write of every byte clears it.
task automatic amo_check(string what, int c, bit [45:0] la, int w, bit [2:0] op, bit size,
                         bit [63:0] opd, bit want);
  longint t0 = longint'(shn_tb_pkg::cycle);
  amo(c, la, w, op, size, opd, 0);
  wait_idle();
  expect_got_poison(what, c, DAT_RSPWTDATA, t0, w / 2, want);
  checks++;
  if (gran_lost(la, w) != want)
    fail($sformatf("%s: model holds granule %0d lost = %0d", what, w / 2, gran_lost(la, w)));
endtask

task automatic read_check(string what, int c, bit [45:0] la, int g, bit want);
  longint t0 = longint'(shn_tb_pkg::cycle);
  rd(c, la, wbit(2 * g) | wbit(2 * g + 1));
  wait_idle();
  expect_got_poison(what, c, DAT_RSPV, t0, g, want);
endtask

task automatic test_amo_poison();
  int a = acc_id(0), b = acc_id(1);
  int g = 2, good = 5 % (WORDS / 2);
  bit   [45:0] la;
  logic [31:0] d;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;

  // stored poison in a resident V line
  la = line_at(0, 23 % NUM_SETS, 0);
  poison_line(la, g);
  read_check("read of a RUSER fill", b, la, g, 1);
  amo_check("32-bit ADD on stored poison", a, la, 2 * g, AMO_ADD, 0, 64'd7, 1);
  amo_check("32-bit ADD on a good granule", a, la, 2 * good + 1, AMO_ADD, 0, 64'd9, 0);
  amo_check("64-bit SWAP of the whole poisoned granule", a, la, 2 * g, AMO_SWAP, 1,
            64'h0123_4567_89AB_CDEF, 1);
  amo_check("64-bit CAS on a good granule", a, la, 2 * good, AMO_CAS, 1, 64'h5555_0000_5555_0000,
            0);
  ecc_arm(0);
  read_check("read after the atomics", b, la, g, 1);
  expect_capture("ECC_UE of the atomic's granule", 0, 1, la, 1, g, 8'h7F);
  read_check("good granule after the atomics", b, la, good, 0);

  // a whole-granule write clears it
  wr(b, la, wbit(2 * g) | wbit(2 * g + 1));
  wait_idle();
  amo_check("32-bit UMAX after the granule was rewritten", a, la, 2 * g + 1, AMO_UMAX, 0,
            64'h8000_0000, 0);
  read_check("read after the rewrite", b, la, g, 0);

  // misses whose fill beat carries RUSER for the atomic's granule or another
  la = line_at(0, 23 % NUM_SETS, 1);
  poison_line(la, g);
  amo_check("32-bit SMIN miss on a RUSER granule", a, la, 2 * g + 1, AMO_SMIN, 0, 64'hFFFF_FFF0, 1);
  read_check("read after the miss", b, la, g, 1);
  la = line_at(0, 23 % NUM_SETS, 2);
  poison_line(la, g);
  amo_check("64-bit ADD miss on a good granule", a, la, 2 * good, AMO_ADD, 1, 64'd3, 0);
  read_check("RUSER granule beside the atomic", b, la, g, 1);
  apb_rd(sreg(0, SREG_ECC_UE_CNT), d);
  checks++;
  if (d == 0) fail("stored poison read by the atomics was not counted in ECC_UE_CNT");

`ifndef SHN_TB_NO_MESI
  // the atomic's RvkO takes a MESI line whose granule is poisoned
  begin
    int m = mesi_id(0);
    u_net.log_en[m] = 1;
    la = line_at(0, 24 % NUM_SETS, 0);
    poison_line(la, g);
    wr(m, la, wbit(7));
    wait_idle();
    expect_owner("MESI GetM of a poisoned line", la, all_words(), m);
    amo_check("32-bit SWAP revoking a poisoned MESI granule", a, la, 2 * g, AMO_SWAP, 0,
              64'hCAFE_0001, 1);
    read_check("read after the revoked atomic", b, la, g, 1);
    la = line_at(0, 24 % NUM_SETS, 1);
    poison_line(la, g);
    wr(m, la, wbit(7));
    wait_idle();
    amo_check("32-bit ADD revoking a good MESI granule", a, la, 2 * good, AMO_ADD, 0, 64'd1, 0);
    read_check("poisoned granule of the revoked line", b, la, g, 1);
  end
`endif
endtask

// memory returns granule g of a new line with RUSER set
function automatic void poison_line(bit [45:0] la, int g);
  longint beat = (longint'(la) << beat_shift()) | longint'(g / 4);
  axi_pois[beat] = (axi_pois.exists(beat) ? axi_pois[beat] : 4'h0) | 4'(1 << (g % 4));
  pois_gran[wkey(la, g)] = 1;
endfunction

// ---------------------------------------------------------------------------
// test_fwd_notowner_commit: forwards that miss their owner
// ---------------------------------------------------------------------------
// An accelerator drops owned words without a writeback and answers the
// forwarded ReqV, ReqO+data or ReqS with NotOwner. The home must take the
// words as given up with no data, change their owner in the request's
// commit, return them poisoned and log the answer. A ReqWB crossing a
// forwarded ReqO is answered from the writeback copy, and its stale
// commit must leave the new owner in place with nothing logged.
task automatic test_fwd_notowner_commit();
  int a = acc_id(0), b = acc_id(1);
  int w = 6 % WORDS, u = 9 % WORDS;
  bit [45:0] la;
  longint t0;
  int trk;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;

  // forwarded ReqV answered NotOwner: the word is unowned after the ReqV
  la = line_at(0, 25 % NUM_SETS, 0);
  wr(b, la, all_words());
  wait_idle();
  ownd(a, la, wbit(w));
  fence(a);
  wait_idle();
  proto_arm(0);
  own_dropped[wkey(la, w)] = 1;
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, wbit(w) | wbit(u));
  wait_idle();
  trk = fwd_trk(a, FWD_REQV, t0);
  checks++;
  if (trk < 0) fail("forwarded ReqV never reached the owner");
  expect_got_poison("ReqV answered NotOwner", b, DAT_RSPV, t0, w / 2, 1);
  expect_got_poison("ReqV answered NotOwner, unowned word", b, DAT_RSPV, t0, u / 2, 0);
  expect_owner("ReqV answered NotOwner", la, wbit(w), -1);
  expect_proto("ReqV answered NotOwner", 0, a, trk);
  checks++;
  if (own_dropped.exists(wkey(la, w))) fail("the dropped word was never forwarded");

  // no further forward: the next ReqV is served from the array, poisoned
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, wbit(w));
  expect_msgs("ReqV after the NotOwner", 0, 0, 0);
  expect_got_poison("ReqV after the NotOwner", b, DAT_RSPV, t0, w / 2, 1);
  wr(b, la, wbit(w & ~1) | wbit(w | 1));
  wait_idle();
  read_check("read after the granule was rewritten", b, la, w / 2, 0);

  // forwarded ReqO+data answered NotOwner: the requester owns the granule
  la = line_at(0, 25 % NUM_SETS, 1);
  wr(b, la, all_words());
  wait_idle();
  ownd(a, la, wbit(w) | wbit(w ^ 1) | wbit(u));
  fence(a);
  wait_idle();
  proto_arm(0);
  own_dropped[wkey(la, w)] = 1;
  own_dropped[wkey(la, w^1)] = 1;
  own_dropped[wkey(la, u)] = 1;
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, la, wbit(w) | wbit(w ^ 1));
  fence(b);
  wait_idle();
  trk = fwd_trk(a, FWD_REQODATA, t0);
  checks++;
  if (trk < 0) fail("forwarded ReqO+data never reached the owner");
  expect_got_poison("ReqO+data answered NotOwner", b, DAT_RSPODATA, t0, w / 2, 1);
  expect_owner("ReqO+data answered NotOwner", la, wbit(w) | wbit(w ^ 1), b);
  expect_proto("ReqO+data answered NotOwner", 0, a, trk);

  // the other dropped word is found by a revocation, which is not logged again
  t0 = longint'(shn_tb_pkg::cycle);
  wr(b, la, wbit(u));
  wait_idle();
  expect_owner("write revoking the other dropped word", la, wbit(u), -1);
  expect_proto("second NotOwner with the capture full", 0, a, trk);
  lwr(b, la, wbit(w) | wbit(w ^ 1));
  wb(b, la, wbit(w) | wbit(w ^ 1));
  wait_idle();
  expect_owner("writeback after the NotOwner", la, wbit(w) | wbit(w ^ 1), -1);
  read_check("granule written back whole", a, la, w / 2, 0);
  rd(a, la, all_words());
  wait_idle();

  // forwarded ReqS answered NotOwner: every word unowned, the line shared
  if (SHARERS_EN) begin
    la = line_at(0, 25 % NUM_SETS, 2);
    ownd(a, la, all_words());
    fence(a);
    wait_idle();
    proto_arm(0);
    for (int k = 0; k < WORDS; k++) own_dropped[wkey(la, k)] = 1;
    t0 = longint'(shn_tb_pkg::cycle);
    mark();
    share(b, la);
    expect_msgs("ReqS answered NotOwner", 1, 0, 0);
    trk = fwd_trk(a, FWD_REQS, t0);
    expect_got_poison("ReqS answered NotOwner", b, DAT_RSPS, t0, 0, 1);
    expect_owner("ReqS answered NotOwner", la, all_words(), -1);
    expect_proto("ReqS answered NotOwner", 0, a, trk);
    checks++;
    if (!shr_get(la) [b]) fail($sformatf("client %0d is not a sharer after its ReqS", b));
    wr(a, la, all_words());
    wait_idle();
  end

  // ReqWB crossing a forwarded ReqO: the stale commit keeps the new owner
  la = line_at(0, 25 % NUM_SETS, 3);
  ownd(a, la, wbit(w) | wbit(u));
  fence(a);
  lwr(a, la, wbit(w) | wbit(u));
  wait_idle();
  proto_arm(0);
  u_net.hold_s[0][1] = 1;
  wb(a, la, wbit(w) | wbit(u));
  wait_net_wb(0);
  t0 = longint'(shn_tb_pkg::cycle);
  own(b, la, wbit(w));
  wait_owner(la, w, b);
  cycles(20);
  checks++;
  if (fwd_trk(a, FWD_REQO, t0) < 0) fail("the ReqO was not forwarded to the writer-back");
  u_net.hold_s[0][1] = 0;
  wait_idle();
  expect_owner("stale ReqWB after a forwarded ReqO", la, wbit(w), b);
  expect_owner("stale ReqWB, its other word", la, wbit(u), -1);
  expect_proto("stale ReqWB after a forwarded ReqO", 0, -1, 0);
  lwr(b, la, wbit(w));
  wb(b, la, wbit(w));
  wait_idle();
  maint_run("clean after the stale ReqWB", MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
  expect_mem_line("clean after the stale ReqWB", la);
endtask

`SHN_TB_TEST("test_maint_wp_park", test_maint_wp_park)
`SHN_TB_TEST("test_amo_poison", test_amo_poison)
`SHN_TB_TEST("test_fwd_notowner_commit", test_fwd_notowner_commit)

// ---------------------------------------------------------------------------
// test_evict_notowner: eviction RvkO answered NotOwner
// ---------------------------------------------------------------------------
// An accelerator drops every word of a line it owns without a writeback, and
// ReqO+data misses of the other accelerator to word 0 of new lines in the set
// evict it. The victim's words are given up poisoned, while the miss that
// sent the RvkO must get its own line clean.
task automatic test_evict_notowner();
  int a = acc_id(0), b = acc_id(1);
  int set = 29 % NUM_SETS;
  bit [45:0] la = line_at(0, set, 0);
  logic [31:0] info;
  longint t0;
  if (lacks_acc(2)) return;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  wr(b, la, all_words());
  wait_idle();
  ownd(a, la, all_words());
  fence(a);
  wait_idle();
  proto_arm(0);
  for (int k = 0; k < WORDS; k++) own_dropped[wkey(la, k)] = 1;

  evict_line(b, la, set, 1, 1);
  wait_idle();
  expect_miss_clean("eviction answered NotOwner", b);
  checks++;
  if (own_dropped.exists(wkey(la, 0))) fail("the dropped words were never revoked");
  own_dropped.delete();
  expect_owner("eviction answered NotOwner", la, all_words(), -1);
  apb_rd(sreg(0, SREG_PROTO_INFO), info);
  checks++;
  if (!info[31] || int'(info[4:0]) != a)
    fail($sformatf("PROTO_INFO %08h, client %0d expected", info, a));

  // the victim comes back poisoned from memory
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, all_words());
  wait_idle();
  for (int g = 0; g < WORDS / 2; g++)
    expect_got_poison("victim answered NotOwner, read back", b, DAT_RSPV, t0, g, 1);
endtask

`SHN_TB_TEST("test_evict_notowner", test_evict_notowner)
