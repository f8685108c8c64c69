// ============================================================================
// shn_tb_tests_poison.svh : poisoned and short answers to writing requests
// ============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// Word w of the last DAT flit with opcode op that client c received since
// t0, with its granule's poison bit. found is 0 when there is none.
function automatic void got_word(int c, int op, longint t0, int w, output bit found,
                                 output bit [31:0] data, output bit pz);
  found = 0;
  data  = 0;
  pz    = 0;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 2)
      continue;
    if (int'(f[DAT_OP_LSB+:3]) != op || int'(f[DAT_CHUNK_LSB+:2]) != w / 8) continue;
    if (!f[DAT_WVAL_LSB+w%8]) continue;
    found = 1;
    data  = f[DAT_DATA_LSB + 32 * (w % 8) +: 32];
    pz    = f[DAT_POISON_LSB + (w % 8) / 2];
  end
endfunction

function automatic void expect_got_word(string what, int c, int op, longint t0, int w,
                                        bit [31:0] want, bit want_pz);
  bit found, pz;
  bit [31:0] data;
  got_word(c, op, t0, w, found, data, pz);
  checks++;
  if (!found) fail($sformatf("%s: client %0d received no DAT op%0d with word %0d", what, c, op, w));
  else if (data != want || pz != want_pz)
    fail($sformatf(
         "%s: word %0d received as %08h poison %0d, expected %08h poison %0d",
         what,
         w,
         data,
         pz,
         want,
         want_pz
         ));
endfunction

function automatic void mark_arm(bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) if (m[w]) fwd_mark[wkey(la, w)] = 1;
endfunction

// the owner marked every armed word in an answer
function automatic void mark_used(string what, bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      checks++;
      if (fwd_mark.exists(wkey(la, w))) begin
        fail($sformatf("%s: word %0d was never sent with its granule marked", what, w));
        fwd_mark.delete(wkey(la, w));
      end
    end
  end
endfunction

// a owns the words of m in line la, with values of its own
task automatic own_written(int a, bit [45:0] la, bit [31:0] m);
  ownd(a, la, m);
  fence(a);
  lwr(a, la, m);
  wait_idle();
endtask

// ---------------------------------------------------------------------------
// test_fwd_poison_whole_write
// ---------------------------------------------------------------------------
// The owner's answer to the revocation or forward of a writing request
// marks two granules poisoned. The request covers one of them whole and
// the other in part. Afterwards the whole one reads back clean with the
// written data and the other stays poisoned. An atomic clears neither, so
// both granules of the swaps stay poisoned.
task automatic test_fwd_poison_whole_write();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] lt = line_at(0, 5, 0);
  bit [45:0] lw = line_at(0, 6, 0);
  bit [45:0] lo = line_at(0, 7, 0);
  bit [63:0] swap_wide = 64'h1357_9BDF_2468_ACE0;
  bit [31:0] swap_narrow = 32'h0F1E_2D3C;
  cmd_t c;
  longint t0;

  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  proto_clear();

  // ReqWT: granule 1 written whole, granule 2 in word 4 only
  own_written(a, lt, wbit(2) | wbit(4));
  mark_arm(lt, wbit(2) | wbit(4));
  mark();
  c = cmd_maker::make(b, CMD_WRITE, lt, wbit(2) | wbit(3) | wbit(4));
  cmd_maker::push(b, c);
  expect_msgs("ReqWT revoking two marked granules", 1, 1, 0);
  mark_used("RvkO before the ReqWT", lt, wbit(2) | wbit(4));
  owners_expect("after the ReqWT", lt, wbit(2) | wbit(4), -1);
  lost_expect("ReqWT, granule 1 written whole", lt, wbit(2), 0);
  lost_expect("ReqWT, granule 2 written in part", lt, wbit(4), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lt, wbit(2) | wbit(3) | wbit(4) | wbit(5));
  expect_msgs("ReqV after the ReqWT", 0, 0, 0);
  expect_got_word("ReqWT, word 2 read back", b, DAT_RSPV, t0, 2, c.data[2], 0);
  expect_got_word("ReqWT, word 3 read back", b, DAT_RSPV, t0, 3, c.data[3], 0);
  expect_got_poison("ReqWT, granule 2 read back", b, DAT_RSPV, t0, 2, 1);

  // ReqWT+data: a 64-bit swap covers granule 3, a 32-bit swap half of 4,
  // and neither clears the poison of its own RvkO answer
  own_written(a, lw, wbit(6) | wbit(8));
  mark_arm(lw, wbit(6) | wbit(8));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  amo(b, lw, 6, AMO_SWAP, AMO_SIZE_64, swap_wide, 0);
  expect_msgs("64-bit swap revoking a marked granule", 1, 1, 0);
  expect_got_poison("64-bit swap, old value", b, DAT_RSPWTDATA, t0, 3, 1);
  t0 = longint'(shn_tb_pkg::cycle);
  amo(b, lw, 8, AMO_SWAP, AMO_SIZE_32, 64'(swap_narrow), 0);
  expect_msgs("32-bit swap revoking a marked granule", 1, 1, 0);
  expect_got_poison("32-bit swap, old value", b, DAT_RSPWTDATA, t0, 4, 1);
  mark_used("RvkO before the swaps", lw, wbit(6) | wbit(8));
  owners_expect("after the swaps", lw, wbit(6) | wbit(8), -1);
  lost_expect("64-bit swap, granule 3", lw, wbit(6), 1);
  lost_expect("32-bit swap, granule 4", lw, wbit(8), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lw, wbit(6) | wbit(7) | wbit(8) | wbit(9));
  expect_msgs("ReqV after the swaps", 0, 0, 0);
  expect_got_poison("64-bit swap, granule 3 read back", b, DAT_RSPV, t0, 3, 1);
  expect_got_poison("32-bit swap, granule 4 read back", b, DAT_RSPV, t0, 4, 1);

  // ReqO+data: the new owner's IDs cover granule 4 whole and half of 5
  own_written(a, lo, wbit(8) | wbit(10));
  mark_arm(lo, wbit(8) | wbit(10));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, lo, wbit(8) | wbit(9) | wbit(10));
  fence(b);
  expect_msgs("ReqO+data forwarded to a marking owner", 1, 0, 0);
  mark_used("forwarded ReqO+data", lo, wbit(8) | wbit(10));
  expect_got_poison("ReqO+data, granule 4", b, DAT_RSPODATA, t0, 4, 1);
  expect_got_poison("ReqO+data, granule 5", b, DAT_RSPODATA, t0, 5, 1);
  owners_expect("after the ReqO+data", lo, wbit(8) | wbit(9) | wbit(10), b);
  lost_expect("ReqO+data, granule 4", lo, wbit(8), 0);
  lost_expect("ReqO+data, granule 5", lo, wbit(10), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lo, wbit(11));
  expect_msgs("ReqV of the unnamed word of granule 5", 0, 0, 0);
  expect_got_poison("ReqO+data, word 11 of granule 5", a, DAT_RSPV, t0, 5, 1);

  // The new owner writes granule 4 and gives back words 8 and 10 alone, so
  // word 8 is then read from a granule that the writeback wrote in part.
  c = cmd_maker::make(b, CMD_LOCAL_WR, lo, wbit(8) | wbit(9));
  cmd_maker::push(b, c);
  wb(b, lo, wbit(8) | wbit(10));
  wait_idle();
  owners_expect("after the writeback", lo, wbit(9), b);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lo, wbit(8) | wbit(10) | wbit(11));
  expect_msgs("ReqV after the ReqO+data", 0, 0, 0);
  expect_got_word("ReqO+data, word 8 read back", a, DAT_RSPV, t0, 8, c.data[8], 0);
  expect_got_poison("ReqO+data, granule 5 read back", a, DAT_RSPV, t0, 5, 1);

  proto_expect_none("after the marked answers");
endtask

// ---------------------------------------------------------------------------
// test_fwd_short_zero
// ---------------------------------------------------------------------------
// Before the short answers, writes to other lines of slice 0 pass through
// the trackers and, by their evictions, through the victim buffers, so a
// reused buffer holds data of another line. A word left out of an answer
// must still come back, and be stored, as zero with its granule poisoned.
task automatic test_fwd_short_zero();
  int a = acc_id(0), b = acc_id(1);
  int test_sets = 4;
  int fill_sets = NUM_TRACKERS / NUM_WAYS + 1;
  int fill_lines = 2 * NUM_TRACKERS;
  int max_a = knob_max_out[a], max_b = knob_max_out[b];
  int victim_set = NUM_SETS - 1;
  int peak = 0;
  bit [45:0] lv = line_at(0, NUM_SETS - 4, 0);
  bit [45:0] lr = line_at(0, NUM_SETS - 3, 0);
  bit [45:0] lo = line_at(0, NUM_SETS - 2, 0);
  bit [45:0] lk = line_at(0, NUM_SETS - 4, 1);
  bit [31:0] mv = wbit(2) | wbit(3) | wbit(5);
  bit [31:0] mr = wbit(4) | wbit(6) | wbit(8);
  bit [31:0] mo = wbit(10) | wbit(12);
  cmd_t c;
  longint t0;

  if (fill_sets > NUM_SETS - test_sets) fill_sets = NUM_SETS - test_sets;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  proto_clear();

  // owners, and a set whose every way has an owned word
  own_written(a, lv, mv);
  own_written(a, lr, mr);
  own_written(a, lo, mo);
  own_written(a, lk, wbit(2) | wbit(4));
  for (int n = 0; n < NUM_WAYS; n++) ownd(a, line_at(0, victim_set, n), wbit(0) | wbit(1));
  fence(a);
  for (int n = 0; n < NUM_WAYS; n++) lwr(a, line_at(0, victim_set, n), wbit(0) | wbit(1));
  wait_idle();

  // Foreign data: whole-line writes with no zero word, issued together
  knob_max_out[a] = NUM_TRACKERS;
  knob_max_out[b] = NUM_TRACKERS;
  for (int i = 0; i < fill_lines; i++) begin
    int k = (i % 2 == 0) ? a : b;
    c = cmd_maker::make(k, CMD_WRITE, line_at(0, i % fill_sets, 1 + i / fill_sets), all_words());
    for (int w = 0; w < WORDS; w++) c.data[w] = 32'hA500_0000 | (32'(i) << 8) | 32'(w + 1);
    cmd_maker::push(k, c);
  end
  cycles(2);
  while (!all_idle()) begin
    if (in_flight() > peak) peak = in_flight();
    cycles(1);
  end
  wait_idle();
  $display("  foreign data: %0d writes, at most %0d requests in flight, %0d trackers", fill_lines,
           peak, NUM_TRACKERS);
  knob_max_out[a] = max_a;
  knob_max_out[b] = max_b;

  // forwarded ReqV, word 3 left out: only the response carries it
  short_arm(lv, wbit(3));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lv, mv);
  expect_msgs("forwarded ReqV with word 3 left out", 1, 0, 0);
  short_used("forwarded ReqV", lv, wbit(3));
  expect_got_word("forwarded ReqV, word 3", b, DAT_RSPV, t0, 3, 0, 1);
  owners_expect("after the forwarded ReqV", lv, mv, a);

  // RvkO before a ReqWT, words 4 and 6 left out, word 4 written in bytes 0 and 1
  short_arm(lr, wbit(4) | wbit(6));
  mark();
  c = cmd_maker::make(b, CMD_WRITE, lr, mr);
  c.be[4] = 4'h3;
  cmd_maker::push(b, c);
  expect_msgs("RvkO with words 4 and 6 left out", 1, 1, 0);
  short_used("RvkO before the ReqWT", lr, wbit(4) | wbit(6));
  owners_expect("after the ReqWT", lr, mr, -1);
  lost_expect("word 4 written in part", lr, wbit(4), 1);
  lost_expect("word 6 written in full", lr, wbit(6), 0);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lr, wbit(4) | wbit(5) | wbit(6) | wbit(7));
  expect_msgs("ReqV of the written line", 0, 0, 0);
  expect_got_word("word 4 read back", b, DAT_RSPV, t0, 4, {16'h0000, c.data[4][15:0]}, 1);
  expect_got_word("word 6 read back", b, DAT_RSPV, t0, 6, c.data[6], 0);

  // forwarded ReqO+data, word 10 left out: the new owner holds zero
  short_arm(lo, wbit(10));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, lo, mo);
  fence(b);
  expect_msgs("forwarded ReqO+data with word 10 left out", 1, 0, 0);
  short_used("forwarded ReqO+data", lo, wbit(10));
  expect_got_word("forwarded ReqO+data, word 10", b, DAT_RSPODATA, t0, 10, 0, 1);
  owners_expect("after the forwarded ReqO+data", lo, mo, b);
  lost_expect("forwarded ReqO+data, granule 5 named in part", lo, wbit(10), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lo, wbit(11));
  expect_msgs("ReqV of the unnamed word of granule 5", 0, 0, 0);
  expect_got_poison("forwarded ReqO+data, word 11 of granule 5", a, DAT_RSPV, t0, 5, 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lo, wbit(10));
  expect_msgs("ReqV of word 10 from its new owner", 1, 0, 0);
  begin
    bit found, pz;
    bit [31:0] data;
    got_word(a, DAT_RSPV, t0, 10, found, data, pz);
    checks++;
    if (!found || data != 0)
      fail($sformatf("ReqV of word 10 from its new owner: found %0d, %08h", found, data));
  end

  // RvkO before a ReqWT answered with FwdAck, the wrong kind: both words
  // are lost, and word 2 is written in bytes 2 and 3
  fwd_short[wkey(lk, 2)] = 3;
  mark();
  c = cmd_maker::make(b, CMD_WRITE, lk, wbit(2) | wbit(4));
  c.be[2] = 4'hC;
  cmd_maker::push(b, c);
  expect_msgs("RvkO answered with FwdAck", 1, 1, 0);
  short_used("RvkO answered with FwdAck", lk, wbit(2) | wbit(4));
  owners_expect("after the FwdAck", lk, wbit(2) | wbit(4), -1);
  lost_expect("FwdAck, word 2 written in part", lk, wbit(2), 1);
  lost_expect("FwdAck, word 4 written in full", lk, wbit(4), 0);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lk, wbit(2) | wbit(4));
  expect_msgs("ReqV after the FwdAck", 0, 0, 0);
  expect_got_word("FwdAck, word 2 read back", b, DAT_RSPV, t0, 2, {c.data[2][31:16], 16'h0000}, 1);
  expect_got_word("FwdAck, word 4 read back", b, DAT_RSPV, t0, 4, c.data[4], 0);

  // RvkO of a victim, word 1 left out of whichever line is evicted
  for (int n = 0; n < NUM_WAYS; n++) short_arm(line_at(0, victim_set, n), wbit(1));
  mark();
  rd(b, line_at(0, victim_set, NUM_WAYS), wbit(0));
  expect_msgs("miss with an owned victim", 1, 1, 0);
  begin
    int evicted = -1;
    for (int n = 0; n < NUM_WAYS; n++) begin
      bit [45:0] la = line_at(0, victim_set, n);
      if (own_get(la, 0) < 0 && evicted < 0) begin
        evicted = n;
        short_used("RvkO of the victim", la, wbit(1));
        lost_expect("evicted word 1", la, wbit(1), 1);
        checks++;
        if (mem_peek_word(la, 1) != 0)
          fail($sformatf(
               "evicted line %0h word 1 = %08h in memory, zero expected", la, mem_peek_word(la, 1)
               ));
        expect_wuser("evicted word 1", la, wbit(1));
        t0 = longint'(shn_tb_pkg::cycle);
        rd(b, la, wbit(0) | wbit(1));
        wait_idle();
        expect_got_word("evicted word 1 read back", b, DAT_RSPV, t0, 1, 0, 1);
      end else begin
        fwd_short.delete(wkey(la, 1));
      end
    end
    checks++;
    if (evicted < 0) fail($sformatf("no line of set %0d was evicted", victim_set));
  end

  proto_expect_none("after the short answers");
endtask

`SHN_TB_TEST("test_fwd_poison_whole_write", test_fwd_poison_whole_write)
`SHN_TB_TEST("test_fwd_short_zero", test_fwd_short_zero)
