// ============================================================================
// shn_tb_tests_marks.svh : accelerator poison marks and answers of other kinds
// ============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// Poison bit of granule g in the last DAT flit with opcode op that client c
// sent since t0, or -1 when no such flit carries a word of it
function automatic int sent_poison(int c, int op, longint t0, int g);
  int found = -1;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    bit [7:0] wval = f[DAT_WVAL_LSB+:8];
    if (u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 3)
      continue;
    if (int'(f[DAT_OP_LSB+:3]) != op || int'(f[DAT_CHUNK_LSB+:2]) != g / 4) continue;
    if (wval[(2*g)%8+:2] != 0) found = int'(f[DAT_POISON_LSB+g%4]);
  end
  return found;
endfunction

task automatic expect_sent_poison(string what, int c, int op, longint t0, int g, bit want);
  int p = sent_poison(c, op, t0, g);
  checks++;
  if (p < 0) fail($sformatf("%s: client %0d sent no DAT op%0d with granule %0d", what, c, op, g));
  else if (p != int'(want))
    fail($sformatf("%s: granule %0d sent with poison %0d, expected %0d", what, g, p, want));
endtask

// the owner took the arming of every word of m
function automatic void arm_used(string what, bit [45:0] la, bit [31:0] m);
  for (int w = 0; w < WORDS; w++) begin
    if (m[w]) begin
      checks++;
      if (fwd_short.exists(wkey(la, w))) begin
        fail($sformatf("%s: word %0d armed with %0d was never used", what, w, fwd_short[wkey(la, w)]
             ));
        fwd_short.delete(wkey(la, w));
      end
    end
  end
endfunction

// ---------------------------------------------------------------------------
// test_acc_poison_marks
// ---------------------------------------------------------------------------
// An accelerator takes words with ReqO+data from an owner that marks their
// granules poisoned. It must keep the marks and set them in every FwdData
// and Payload that carries a word of a marked granule, its writeback copy
// included, until it has written the granule in every byte. The model
// follows the marks into the array.
task automatic test_acc_poison_marks();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] lf = line_at(0, 8, 0);
  bit [45:0] lw = line_at(0, 9, 0);
  bit [45:0] lc = line_at(0, 7, 0);
  cmd_t c;
  longint t0;

  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  proto_clear();

  // b receives granule 4 named whole and granule 5 named in part, both poisoned
  own_written(a, lf, wbit(8) | wbit(9) | wbit(10));
  mark_arm(lf, wbit(8) | wbit(10));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, lf, wbit(8) | wbit(9) | wbit(10));
  fence(b);
  expect_msgs("ReqO+data forwarded to a marking owner", 1, 0, 0);
  mark_used("forwarded ReqO+data", lf, wbit(8) | wbit(10));
  expect_got_poison("ReqO+data, granule 4", b, DAT_RSPODATA, t0, 4, 1);
  expect_got_poison("ReqO+data, granule 5", b, DAT_RSPODATA, t0, 5, 1);
  owners_expect("after the ReqO+data", lf, wbit(8) | wbit(9) | wbit(10), b);
  lost_expect("ReqO+data, granule 4 named whole", lf, wbit(8), 0);
  lost_expect("ReqO+data, granule 5 named in part", lf, wbit(10), 1);

  // a forwarded ReqV is answered with the mark
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lf, wbit(8) | wbit(9));
  expect_msgs("forwarded ReqV of the marked granule", 1, 0, 0);
  expect_sent_poison("FwdData of granule 4", b, DAT_FWDDATA, t0, 4, 1);
  expect_got_poison("ReqV of granule 4", a, DAT_RSPV, t0, 4, 1);
  owners_expect("after the forwarded ReqV", lf, wbit(8) | wbit(9), b);

  // writing every byte of granule 4 clears its mark
  lwr(b, lf, wbit(8) | wbit(9));
  wait_idle();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lf, wbit(8));
  expect_msgs("forwarded ReqV after the granule was written", 1, 0, 0);
  expect_sent_poison("FwdData of the rewritten granule 4", b, DAT_FWDDATA, t0, 4, 0);
  expect_got_poison("ReqV of the rewritten granule 4", a, DAT_RSPV, t0, 4, 0);

  // granule 5 written in part keeps its mark through the writeback
  c = cmd_maker::make(b, CMD_LOCAL_WR, lf, wbit(10));
  c.be[10] = 4'h3;
  cmd_maker::push(b, c);
  wait_idle();
  t0 = longint'(shn_tb_pkg::cycle);
  wb(b, lf, wbit(10));
  wait_idle();
  expect_sent_poison("writeback of granule 5 written in part", b, DAT_PAYLOAD, t0, 5, 1);
  lost_expect("after the writeback of word 10", lf, wbit(10) | wbit(11), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  wb(b, lf, wbit(8) | wbit(9));
  wait_idle();
  expect_sent_poison("writeback of the rewritten granule 4", b, DAT_PAYLOAD, t0, 4, 0);
  owners_expect("after the writebacks", lf, wbit(8) | wbit(9) | wbit(10), -1);
  lost_expect("after the writeback of granule 4", lf, wbit(8) | wbit(9), 0);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lf, wbit(8) | wbit(9) | wbit(10) | wbit(11));
  expect_msgs("ReqV after the writebacks", 0, 0, 0);
  expect_got_poison("read-back of granule 4", a, DAT_RSPV, t0, 4, 0);
  expect_got_poison("read-back of granule 5", a, DAT_RSPV, t0, 5, 1);

  // b holds granule 6 through word 12 alone and writes word 13 through the
  // home, so the ReqWT and ReqWT+data payloads carry the mark
  own_written(a, lw, wbit(12));
  mark_arm(lw, wbit(12));
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, lw, wbit(12));
  fence(b);
  expect_msgs("ReqO+data of word 12 forwarded to a marking owner", 1, 0, 0);
  mark_used("forwarded ReqO+data of word 12", lw, wbit(12));
  expect_got_poison("ReqO+data, granule 6", b, DAT_RSPODATA, t0, 6, 1);
  t0 = longint'(shn_tb_pkg::cycle);
  wr(b, lw, wbit(13));
  wait_idle();
  expect_sent_poison("ReqWT payload of word 13", b, DAT_PAYLOAD, t0, 6, 1);
  t0 = longint'(shn_tb_pkg::cycle);
  amo(b, lw, 13, AMO_ADD, AMO_SIZE_32, 64'd5, 0);
  wait_idle();
  expect_sent_poison("ReqWT+data payload of word 13", b, DAT_PAYLOAD, t0, 6, 1);
  expect_got_poison("RspWT+data of word 13", b, DAT_RSPWTDATA, t0, 6, 1);
  lost_expect("after the writes to word 13", lw, wbit(13), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lw, wbit(13));
  expect_msgs("ReqV of word 13", 0, 0, 0);
  expect_got_poison("ReqV of word 13", a, DAT_RSPV, t0, 6, 1);

  // the final flush writes word 12 back with the mark
  t0 = longint'(shn_tb_pkg::cycle);
  wb(b, lw, wbit(12));
  wait_idle();
  expect_sent_poison("writeback of word 12", b, DAT_PAYLOAD, t0, 6, 1);

  // A ReqWB of a marked granule is held in the network while a ReqO+data
  // of its words is forwarded, so b answers from its writeback copy.
  own_written(a, lc, wbit(2) | wbit(3));
  mark_arm(lc, wbit(2) | wbit(3));
  ownd(b, lc, wbit(2) | wbit(3));
  fence(b);
  wait_idle();
  mark_used("ReqO+data of granule 1", lc, wbit(2) | wbit(3));
  u_net.hold_s[0][1] = 1;
  wb(b, lc, wbit(2) | wbit(3));
  wait_net_wb(0);
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(a, lc, wbit(2) | wbit(3));
  wait_owner(lc, 2, a);
  cycles(20);
  expect_sent_poison("FwdData from the writeback copy", b, DAT_FWDDATA, t0, 1, 1);
  u_net.hold_s[0][1] = 0;
  wait_idle();
  expect_got_poison("ReqO+data answered from the writeback copy", a, DAT_RSPODATA, t0, 1, 1);
  expect_sent_poison("payload of the crossed ReqWB", b, DAT_PAYLOAD, t0, 1, 1);
  owners_expect("after the crossed ReqWB", lc, wbit(2) | wbit(3), a);

  proto_expect_none("after the marked granules");
endtask

// ---------------------------------------------------------------------------
// test_fwd_answer_kinds
// ---------------------------------------------------------------------------
// Owners answer with the other kind: FwdData to a forwarded ReqO, and
// InvAck to forwards and RvkO. Each answer counts. Ownership and sharers change as for the expected answer,
// words of a data forward are lost as in a FwdAck, and nothing is logged.
task automatic test_fwd_answer_kinds();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] lo = line_at(0, 10, 0);
  bit [45:0] lp = line_at(0, 11, 0);
  bit [45:0] lr = line_at(0, 12, 0);
  bit [45:0] lk = line_at(0, 13, 0);
  bit [45:0] lv = line_at(0, 14, 0);
  cmd_t c;
  longint t0;

  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  proto_clear();

  // forwarded ReqO answered with FwdData
  own_written(a, lo, wbit(4) | wbit(5) | wbit(6));
  fwd_short[wkey(lo, 4)] = 4;
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  own(b, lo, wbit(4) | wbit(5) | wbit(6));
  fence(b);
  expect_msgs("forwarded ReqO answered with FwdData", 1, 0, 0);
  arm_used("forwarded ReqO answered with FwdData", lo, wbit(4));
  expect_sent_poison("FwdData to the forwarded ReqO", a, DAT_FWDDATA, t0, 2, 0);
  owners_expect("after the FwdData to the ReqO", lo, wbit(4) | wbit(5) | wbit(6), b);
  lwr(b, lo, wbit(4) | wbit(5) | wbit(6));
  wait_idle();
  rd(a, lo, wbit(3) | wbit(4) | wbit(6));
  expect_msgs("ReqV from the new owner", 1, 0, 0);

  // The same with a mark on granule 5, which a holds through word 10 alone
  // and which the home stored poisoned when a took the word.
  own_written(b, lp, wbit(10));
  mark_arm(lp, wbit(10));
  ownd(a, lp, wbit(10));
  fence(a);
  wait_idle();
  mark_used("ReqO+data of word 10", lp, wbit(10));
  lost_expect("after the ReqO+data of word 10", lp, wbit(10), 1);
  fwd_short[wkey(lp, 10)] = 4;
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  own(b, lp, wbit(10));
  fence(b);
  expect_msgs("forwarded ReqO answered with marked FwdData", 1, 0, 0);
  arm_used("forwarded ReqO answered with marked FwdData", lp, wbit(10));
  expect_sent_poison("marked FwdData to the forwarded ReqO", a, DAT_FWDDATA, t0, 5, 1);
  owners_expect("after the marked FwdData", lp, wbit(10), b);
  lost_expect("granule 5 after the marked FwdData", lp, wbit(10), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, lp, wbit(11));
  expect_msgs("ReqV of word 11", 0, 0, 0);
  expect_got_poison("ReqV of word 11", a, DAT_RSPV, t0, 5, 1);

  // RvkO of a ReqWT answered with InvAck: both words are lost, word 2 is
  // written in bytes 0 and 1
  own_written(a, lr, wbit(2) | wbit(4));
  fwd_short[wkey(lr, 2)] = 5;
  mark();
  c = cmd_maker::make(b, CMD_WRITE, lr, wbit(2) | wbit(3) | wbit(4));
  c.be[2] = 4'h3;
  cmd_maker::push(b, c);
  expect_msgs("RvkO answered with InvAck", 1, 1, 0);
  short_used("RvkO answered with InvAck", lr, wbit(2) | wbit(4));
  owners_expect("after the InvAck to the RvkO", lr, wbit(2) | wbit(4), -1);
  lost_expect("InvAck, word 2 written in part", lr, wbit(2), 1);
  lost_expect("InvAck, word 4 written in full", lr, wbit(4), 0);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lr, wbit(2) | wbit(4));
  expect_msgs("ReqV after the InvAck", 0, 0, 0);
  expect_got_word("InvAck, word 2 read back", b, DAT_RSPV, t0, 2, {16'h0000, c.data[2][15:0]}, 1);
  expect_got_word("InvAck, word 4 read back", b, DAT_RSPV, t0, 4, c.data[4], 0);

  // forwarded ReqO answered with InvAck
  own_written(a, lk, wbit(7));
  fwd_short[wkey(lk, 7)] = 5;
  mark();
  own(b, lk, wbit(7));
  fence(b);
  expect_msgs("forwarded ReqO answered with InvAck", 1, 0, 0);
  arm_used("forwarded ReqO answered with InvAck", lk, wbit(7));
  owners_expect("after the InvAck to the ReqO", lk, wbit(7), b);

  // forwarded ReqV answered with InvAck: the response alone loses the word
  own_written(a, lv, wbit(3));
  fwd_short[wkey(lv, 3)] = 5;
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, lv, wbit(3));
  expect_msgs("forwarded ReqV answered with InvAck", 1, 0, 0);
  short_used("forwarded ReqV answered with InvAck", lv, wbit(3));
  expect_got_word("forwarded ReqV answered with InvAck", b, DAT_RSPV, t0, 3, 0, 1);
  owners_expect("after the InvAck to the ReqV", lv, wbit(3), a);
  lost_expect("after the InvAck to the ReqV", lv, wbit(3), 0);

  proto_expect_none("after the answers of other kinds");
endtask

// ---------------------------------------------------------------------------
// test_inv_answer_data
// ---------------------------------------------------------------------------
// A sharer answers the Inv of a ReqWT with FwdData. The answer counts as its
// InvAck and its data is not used. A later Inv of the line, answered with
// InvAck, must be counted as usual.
task automatic test_inv_answer_data();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] ls = line_at(0, 15, 0);
  longint t0;
  if (!SHARERS_EN) begin
    fail("test needs the sharer directory");
    return;
  end
  proto_clear();
  u_net.log_en[a] = 1;

  share(a, ls);
  wait_idle();
  inv_data[longint'(ls)] = 1;
  mark();
  wr(b, ls, wbit(1));
  expect_msgs("Inv answered with FwdData", 1, 0, 1);
  checks++;
  if (inv_data.exists(longint'(ls))) begin
    fail("Inv answered with FwdData: the sharer never took its arming");
    inv_data.delete(longint'(ls));
  end
  checks++;
  if (shr_get(ls) != 0) fail($sformatf("sharers %08h after the Inv, none expected", shr_get(ls)));
  t0 = longint'(shn_tb_pkg::cycle);
  rd(a, ls, wbit(0) | wbit(1));
  expect_msgs("ReqV after the Inv", 0, 0, 0);
  expect_got_poison("ReqV after the Inv", a, DAT_RSPV, t0, 0, 0);

  share(a, ls);
  wait_idle();
  mark();
  wr(b, ls, wbit(2));
  expect_msgs("Inv answered with InvAck", 1, 0, 1);
  checks++;
  if (shr_get(ls) != 0)
    fail($sformatf("sharers %08h after the InvAck, none expected", shr_get(ls)));

  proto_expect_none("after the Inv answers");
endtask

`SHN_TB_TEST("test_acc_poison_marks", test_acc_poison_marks)
`SHN_TB_TEST("test_fwd_answer_kinds", test_fwd_answer_kinds)
`SHN_TB_TEST("test_inv_answer_data", test_inv_answer_data)
