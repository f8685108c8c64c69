// ============================================================================
// shn_tb_tests_cov.svh : directed tests for rare tag pipeline paths
// ============================================================================

// ---------------------------------------------------------------------------
// Tag parity
// ---------------------------------------------------------------------------
// flip one bit of a way's tag entry in a set of a slice
task automatic tag_flip(int s, int set, int way, int bit_no);
  int groups = 0;
  int ways_per_group;
  int id;
  int entry_w;
  tag_flip_t f;
  while (tag_door_id.exists((longint'(s) << 16) | longint'(groups))) groups++;
  checks++;
  if (groups == 0) begin
    fail($sformatf("no tag RAM door is bound in slice %0d", s));
    return;
  end
  ways_per_group = NUM_WAYS / groups;
  id = tag_door_id[(longint'(s)<<16)|longint'(way/ways_per_group)];
  entry_w = tag_door_width[id] / ways_per_group;
  f.row = set;
  f.pos = (way % ways_per_group) * entry_w + bit_no;
  note($sformatf(
       "tag flip slice %0d set %0d way %0d bit %0d (door %0d bit %0d)",
       s,
       set,
       way,
       bit_no,
       id,
       f.pos
       ));
  tag_door_q[id].push_back(f);
  cycles(2);
endtask

// The way and set fields of TPAR_INFO are compared only while it is valid.
task automatic tpar_expect(string what, int s, int count, int set, int way);
  logic [31:0] info;
  expect_reg({what, ": TPAR_CNT"}, sreg(s, SREG_TPAR_CNT), 32'(count));
  apb_rd(sreg(s, SREG_TPAR_INFO), info);
  checks++;
  if (count == 0 && info[31]) fail($sformatf("%s: TPAR_INFO %08h is valid", what, info));
  if (count != 0 && info != (32'h8000_0000 | (32'(way) << 16) | 32'(set)))
    fail($sformatf("%s: TPAR_INFO %08h, way %0d set %0d expected", what, info, way, set));
endtask

// A set whose tag entry fails parity refuses every request with
// ERR_TAG_PAR, counts and captures each refusal, and stays so until an
// invalidate by set and way rewrites the failing way.
task automatic test_tag_parity();
  int a = acc_id(0), b = acc_id(1);
  int set = 5;
  int low_way = NUM_WAYS / 4 - 1;
  int high_way = NUM_WAYS - 2;
  bit [45:0] la = line_at(0, set, 0);
  bit [45:0] lb = line_at(0, set, 1);
  bit [45:0] other = line_at(0, set + 1, 0);
  longint hm0, hm1;
  longint unsigned commits0;
  logic [31:0] info;

  // fill a neighbouring set so that the error stays local
  wr(a, other, wbit(3));
  wait_idle();
  apb_wr(sreg(0, SREG_TPAR_CNT), 0);
  apb_wr(sreg(0, SREG_TPAR_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_TAG_PAR);
  apb_wr(REG_IRQ_ENABLE, 32'd1 << IRQ_TAG_PAR);
  tpar_expect("armed", 0, 0, 0, 0);

  // two failing invalid ways, the higher one first
  tag_flip(0, set, high_way, 0);
  tag_flip(0, set, low_way, 2);
  tpar_set[tpar_key(0, set)] = 1;
  hitmiss_total(hm0);
  commits0 = n_commit;

  raw(a, REQ_V, GRAN_WORD, la, wbit(1), -1, 0, 0);
  raw(b, REQ_O, GRAN_WORD, lb, wbit(4), -1, 0, 0);
  raw(a, REQ_V, GRAN_LINE, lb, all_words(), -1, 0, 0);
  wait_idle();
  tpar_expect("three refusals", 0, 3, set, low_way);
  expect_irq(IRQ_TAG_PAR, 1);
  hitmiss_total(hm1);
  checks++;
  if (hm1 != hm0 || n_commit != commits0)
    fail($sformatf(
         "refused requests counted as %0d hits or misses and %0d commit reports",
         hm1 - hm0,
         n_commit - commits0
         ));

  // the capture holds its first event and the neighbour set still works
  rd(b, other, wbit(3));
  raw(b, REQ_V, GRAN_WORD, la, wbit(7), -1, 0, 0);
  wait_idle();
  tpar_expect("fourth refusal", 0, 4, set, low_way);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_TAG_PAR);
  expect_irq(IRQ_TAG_PAR, 0);

  // a clean of a failing way and an invalidate of a good empty way both
  // report the error and rewrite nothing
  maint_run("clean a failing way", MAINT_CLEAN, SCOPE_SETWAY, 0, set, low_way, 1, 1);
  maint_run("invalidate a good empty way", MAINT_INV, SCOPE_SETWAY, 0, set, NUM_WAYS - 1, 1, 1);
  apb_wr(sreg(0, SREG_TPAR_INFO), 0);
  raw(a, REQ_V, GRAN_WORD, la, wbit(2), -1, 0, 0);
  wait_idle();
  apb_rd(sreg(0, SREG_TPAR_INFO), info);
  checks++;
  if (info != (32'h8000_0000 | (32'(low_way) << 16) | 32'(set)))
    fail($sformatf("after the clean: TPAR_INFO %08h, way %0d expected", info, low_way));

  // invalidating one failing way leaves the set refusing
  maint_run("invalidate the low failing way", MAINT_INV, SCOPE_SETWAY, 0, set, low_way, 1, 1);
  apb_wr(sreg(0, SREG_TPAR_INFO), 0);
  raw(a, REQ_V, GRAN_WORD, la, wbit(1), -1, 0, 0);
  wait_idle();
  apb_rd(sreg(0, SREG_TPAR_INFO), info);
  checks++;
  if (info != (32'h8000_0000 | (32'(high_way) << 16) | 32'(set)))
    fail($sformatf("after one repair: TPAR_INFO %08h, way %0d expected", info, high_way));

  // the second invalidate clears the set, and the next request misses
  maint_run("invalidate the high failing way", MAINT_INV, SCOPE_SETWAY, 0, set, high_way, 1, 1);
  tpar_set.delete(tpar_key(0, set));
  apb_wr(sreg(0, SREG_TPAR_CNT), 0);
  apb_wr(sreg(0, SREG_TPAR_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_TAG_PAR);
  hitmiss_total(hm0);
  rd(a, la, wbit(1));
  wr(b, lb, wbit(4));
  wait_idle();
  tpar_expect("after both repairs", 0, 0, 0, 0);
  expect_irq(IRQ_TAG_PAR, 0);
  hitmiss_total(hm1);
  checks++;
  if (hm1 - hm0 != 2)
    fail($sformatf("two requests after the repair counted %0d hits and misses", hm1 - hm0));
endtask

`SHN_TB_TEST("test_tag_parity", test_tag_parity)

// ---------------------------------------------------------------------------
// NotOwner for a revoked victim word
// ---------------------------------------------------------------------------
// An owner that dropped its word answers the revocation of an invalidate
// with NotOwner. The word leaves the victim buffer poisoned, and a later
// read of the line gets the granule poisoned from memory until a full write
// of the granule. With check_log the answer must also be logged in
// PROTO_INFO and set IRQ_PROTO_ERR.
task automatic owner_drop(bit check_log);
  int a = acc_id(0), b = acc_id(1);
  int w = 6;
  bit [45:0] la = line_at(0, 9, 0);
  logic [31:0] st, info, status;

  wr(b, la, all_words());
  wait_idle();
  ownd(a, la, wbit(w));
  fence(a);
  wait_idle();
  apb_wr(sreg(0, SREG_PROTO_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_PROTO_ERR);
  own_dropped[wkey(la, w)] = 1;

  maint_go(MAINT_INV, SCOPE_ADDR, la, 0, 0);
  maint_wait("invalidate of a line with a dropped word", 1, st);
  checks++;
  if (own_dropped.exists(wkey(la, w))) fail("the dropped word was never revoked");
  if (check_log) begin
    apb_rd(sreg(0, SREG_PROTO_INFO), info);
    checks++;
    if (!info[31] || int'(info[4:0]) != a)
      fail($sformatf("PROTO_INFO %08h, client %0d expected", info, a));
    apb_rd(REG_IRQ_STATUS, status);
    checks++;
    if (!status[IRQ_PROTO_ERR]) fail("IRQ_PROTO_ERR not set by the NotOwner answer");
  end

  rd(b, la, all_words());
  wait_idle();
  wr(b, la, wbit(w) | wbit(w ^ 1));
  wait_idle();
  rd(a, la, all_words());
  wait_idle();
endtask

task automatic test_owner_drop_victim();
  owner_drop(0);
endtask

task automatic test_notowner_log();
  owner_drop(1);
endtask

`SHN_TB_TEST("test_owner_drop_victim", test_owner_drop_victim)
`SHN_TB_TEST("test_notowner_log", test_notowner_log)

// ---------------------------------------------------------------------------
// Sharer and owner-engine room
// ---------------------------------------------------------------------------
task automatic paced_fwd(bit on);
  u_net.fwd_crd_period[0] = on ? 40 : 0;
endtask

// FWD credits to slice 0 are paced, so Inv fan-out and revocation jobs queue
// up. Bursts of writes and ReqO+data to shared lines and of writes to owned
// words then find the job queues full and park. Misses with shared victims are left
// out, because a ReqV miss completes before its victim's Inv can leave on
// the paced link, and the model then cannot tell whose Inv it is.
task automatic test_forward_room();
  int a = acc_id(0), b = acc_id(1);
  int lines = 12;
  if (NUM_MESI < 2 || !SHARERS_EN) begin
    fail("test needs two MESI clients and the sharer directory");
    return;
  end

  // writes to lines with two sharers
  for (int k = 0; k < lines; k++) begin
    rd(mesi_id(0), line_at(0, k, 2), wbit(1));
    rd(mesi_id(1), line_at(0, k, 2), wbit(2));
  end
  wait_idle();
  paced_fwd(1);
  for (int k = 0; k < lines; k++) wr((k % 2) ? a : b, line_at(0, k, 2), wbit(3));
  wait_idle();
  paced_fwd(0);

  // writes to words owned elsewhere
  for (int k = 0; k < lines; k++) ownd(a, line_at(0, k, 3), wbit(5));
  fence(a);
  wait_idle();
  paced_fwd(1);
  for (int k = 0; k < lines; k++) wr(b, line_at(0, k, 3), wbit(5));
  wait_idle();
  paced_fwd(0);

  // ownership of words of lines with two sharers
  for (int k = 0; k < lines; k++) begin
    rd(mesi_id(0), line_at(0, k, 4), wbit(1));
    rd(mesi_id(1), line_at(0, k, 4), wbit(2));
  end
  wait_idle();
  paced_fwd(1);
  for (int k = 0; k < lines; k++) ownd((k % 2) ? a : b, line_at(0, k, 4), wbit(6));
  fence(a);
  fence(b);
  wait_idle();
  paced_fwd(0);
endtask

`SHN_TB_TEST("test_forward_room", test_forward_room)
