// ============================================================================
// shn_tb_tests_refuse.svh : refused writebacks and poison through MESI
// ============================================================================

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
// Bit 0 of way 0's tag entry is inverted to break the parity of the set, and
// inverted again to repair it. The model refuses every request that reaches
// the set in between.
task automatic tag_parity(bit [45:0] la, bit on);
  int s = home_of(la);
  note($sformatf("tag parity %0d at slice %0d set %0d", on, s, set_of(la)));
  if (on) tpar_set[tpar_key(s, set_of(la))] = 1;
  else tpar_set.delete(tpar_key(s, set_of(la)));
  tag_flip(s, set_of(la), 0, 0);
endtask

// every word of mask is owned by client c at the home and in the client's
// own belief, or by nobody when c is -1
function automatic void expect_owner(string what, bit [45:0] la, bit [31:0] mask, int c);
  for (int w = 0; w < WORDS; w++) begin
    if (!mask[w]) continue;
    checks++;
    if (own_get(la, w) != c)
      fail($sformatf(
           "%s: line %0h word %0d owned by %0d at the home, expected %0d",
           what,
           la,
           w,
           own_get(
               la, w
           ),
           c
           ));
    else if (c >= 0 && (!bel_own.exists(wkey(la, w)) || bel_own[wkey(la, w)] != c))
      fail($sformatf("%s: client %0d does not hold line %0h word %0d", what, c, la, w));
    else if (c < 0 && bel_own.exists(wkey(la, w)))
      fail($sformatf(
           "%s: client %0d still holds line %0h word %0d", what, bel_own[wkey(la, w)], la, w));
  end
endfunction

task automatic wait_owner(bit [45:0] la, int w, int c);
  for (int n = 0; n < 4000 && own_get(la, w) != c; n++) @(negedge clk);
endtask

task automatic wait_net_wb(int s);
  for (int n = 0; n < 4000 && u_net.sq[s][1].size() == 0; n++) @(negedge clk);
endtask

// ---------------------------------------------------------------------------
// test_wb_refused: ReqWB answered RspErr
// ---------------------------------------------------------------------------
task automatic test_wb_refused();
  int a = acc_id(0), b = acc_id(1);
  bit [31:0] m = wbit(1) | wbit(2) | wbit(5);
  bit [45:0] la = line_at(0, 11, 2);
  int s = home_of(la);

  // the words of a refused ReqWB stay owned, and a later ReqWB writes them
  ownd(a, la, m);
  fence(a);
  lwr(a, la, m);
  wait_idle();
  tag_parity(la, 1);
  wb(a, la, m);
  wait_idle();
  expect_owner("ReqWB refused for tag parity", la, m, a);
  tag_parity(la, 0);
  rd(b, la, all_words());
  wait_idle();
  wb(a, la, m);
  wait_idle();
  expect_owner("ReqWB after the set was repaired", la, m, -1);

  // a ReqWB refused at ingress performs nothing either
  if (WORDS < 32) begin
    la = line_at(0, 11, 3);
    ownd(a, la, m);
    wait_idle();
    raw(a, REQ_WB, 0, la, m | wbit(WORDS), a, 0, 0);
    wait_idle();
    expect_owner("ReqWB refused with ERR_MASK_RANGE", la, m, a);
    rd(b, la, all_words());
    wait_idle();
  end

  // A ReqWB waits in the network while another client's ReqO takes one of
  // its words from the writeback copy. The refusal then leaves the others
  // with their owner.
  la = line_at(0, 11, 4);
  s  = home_of(la);
  ownd(a, la, m);
  fence(a);
  lwr(a, la, m);
  wait_idle();
  u_net.hold_s[s][1] = 1;
  wb(a, la, m);
  wait_net_wb(s);
  own(b, la, wbit(2));
  wait_owner(la, 2, b);
  cycles(20);
  tag_parity(la, 1);
  u_net.hold_s[s][1] = 0;
  wait_idle();
  expect_owner("crossed ReqWB refused, words kept", la, wbit(1) | wbit(5), a);
  expect_owner("crossed ReqWB refused, word given up", la, wbit(2), b);
  tag_parity(la, 0);
  rd(acc_id(2), la, all_words());
  wait_idle();

`ifndef SHN_TB_NO_MESI
  begin
    int mm = mesi_id(0);
    longint t0, t;
    g_cli[0].g_mesi.u_l1.log_en = 1;
    u_net.log_en[mm] = 1;

    // a refused PutM is installed again in M
    la = line_at(0, 12, 2);
    s = home_of(la);
    wr(mm, la, all_words());
    wait_idle();
    t0 = longint'(cycle);
    u_net.hold_s[s][1] = 1;
    cmd_maker::put(mm, CMD_EVICT, la, all_words());
    wait_net_wb(s);
    tag_parity(la, 1);
    u_net.hold_s[s][1] = 0;
    wait_idle();
    t = mesi_seen(TU_SEEN_RSP, TU_RSP_PUT, la, t0);
    expect_seen("PutM refused for tag parity", t, 3'b101);
    expect_owner("PutM refused for tag parity", la, all_words(), mm);
    tag_parity(la, 0);
    rd(a, la, all_words());
    wait_idle();
    cmd_maker::put(mm, CMD_EVICT, la, all_words());
    wait_idle();
    expect_owner("PutM after the set was repaired", la, all_words(), -1);

    // a refused PutM that a forwarded ReqO+data crossed leaves nothing
    la = line_at(0, 12, 3);
    s  = home_of(la);
    wr(mm, la, all_words());
    wait_idle();
    t0 = longint'(cycle);
    u_net.hold_s[s][1] = 1;
    cmd_maker::put(mm, CMD_EVICT, la, all_words());
    wait_net_wb(s);
    ownd(a, la, wbit(3));
    wait_owner(la, 3, a);
    cycles(20);
    tag_parity(la, 1);
    u_net.hold_s[s][1] = 0;
    wait_idle();
    t = mesi_seen(TU_SEEN_RSP, TU_RSP_PUT, la, t0);
    expect_seen("crossed PutM refused", t, 3'b100);
    expect_owner("crossed PutM refused", la, all_words() & ~wbit(3), -1);
    expect_owner("crossed PutM refused, word taken", la, wbit(3), a);
    tag_parity(la, 0);
    rd(b, la, all_words());
    wait_idle();
  end
`endif
endtask

`SHN_TB_TEST("test_wb_refused", test_wb_refused)

`ifndef SHN_TB_NO_MESI

// ---------------------------------------------------------------------------
// test_tu_mesi_poison: poison through the MESI unit
// ---------------------------------------------------------------------------
// poison bit of granule g in the DAT flits that client c sent (to_client 0)
// or received (to_client 1) since t0 with opcode op
function automatic bit dat_poison(int c, bit to_client, int op, longint t0, int g);
  bit found = 0;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (u_net.log_q[c][i].to_client != to_client || u_net.log_q[c][i].t < t0) continue;
    if (u_net.log_q[c][i].cls != (to_client ? 2 : 3) || int'(f[DAT_OP_LSB+:3]) != op) continue;
    if (int'(f[DAT_CHUNK_LSB+:2]) == g / 4 && f[DAT_POISON_LSB+g%4]) found = 1;
  end
  return found;
endfunction

task automatic expect_dat_poison(string what, int c, bit to_client, int op, longint t0, int g);
  checks++;
  if (!dat_poison(c, to_client, op, t0, g))
    fail($sformatf("%s: granule %0d not poisoned", what, g));
endtask

task automatic expect_gpu_poison(string what, bit [45:0] la, int g);
  int gp = gpu_id(0);
  longint t0 = longint'(cycle);
  longint t;
  cmd_maker::put(gp, CMD_ACQUIRE, 0, 0);
  rd(gp, la, wbit(2 * g));
  wait_idle();
  t = gpu_seen(TU_OP_LOAD, la, t0);
  checks++;
  if (t < 0 || !hit_mask[1])
    fail($sformatf("%s: GPU load of granule %0d returned without poison", what, g));
endtask

// a clean writes the line to memory with the granule's WUSER bit
task automatic expect_mem_poison(string what, bit [45:0] la, int g);
  longint beat = (longint'(la) << beat_shift()) | longint'(g / 4);
  maint_run(what, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 0, 1);
  checks++;
  if (!axi_pois.exists(beat) || !axi_pois[beat][g%4])
    fail($sformatf("%s: memory line %0h granule %0d written without WUSER", what, la, g));
endtask

task automatic test_tu_mesi_poison();
  int m = mesi_id(0), a = acc_id(0), gp = gpu_id(0);
  int g = 1;
  bit [45:0] la;
  longint t0;
  tu_short_hangs();
  u_net.log_en[m] = 1;
  u_net.log_en[a] = 1;
  g_cli[0].g_mesi.u_l1.log_en = 1;
  g_cli[NUM_MESI].g_gpu.u_l1.log_en = 1;

  // poisoned fill, written back by PutM
  la = line_at(0, 45, 1);
  poison_in_memory(la, g);
  t0 = longint'(cycle);
  wr(m, la, wbit(7));
  wait_idle();
  expect_seen("MESI GetM of a poisoned line", mesi_seen(TU_SEEN_RSP, TU_RSP_M, la, t0), 3'b011);
  t0 = longint'(cycle);
  cmd_maker::put(m, CMD_EVICT, la, all_words());
  wait_idle();
  expect_dat_poison("PutM payload", m, 0, DAT_PAYLOAD, t0, g);
  t0 = longint'(cycle);
  rd(a, la, all_words());
  wait_idle();
  expect_dat_poison("accelerator ReqV after the PutM", a, 1, DAT_RSPV, t0, g);
  expect_gpu_poison("after the PutM", la, g);
  expect_mem_poison("clean after the PutM", la, g);

  // poisoned fill, read and then revoked through snoop answers
  la = line_at(0, 46, 1);
  poison_in_memory(la, g);
  wr(m, la, wbit(7));
  wait_idle();
  t0 = longint'(cycle);
  rd(a, la, all_words());
  wait_idle();
  expect_dat_poison("READ answer", m, 0, DAT_FWDDATA, t0, g);
  expect_dat_poison("accelerator ReqV served by the READ answer", a, 1, DAT_RSPV, t0, g);
  t0 = longint'(cycle);
  wr(gp, la, wbit(8));
  cmd_maker::put(gp, CMD_RELEASE, 0, 0);
  wait_idle();
  expect_dat_poison("TAKE answer to the RvkO", m, 0, DAT_FWDDATA, t0, g);
  t0 = longint'(cycle);
  rd(a, la, all_words());
  wait_idle();
  expect_dat_poison("accelerator ReqV after the TAKE", a, 1, DAT_RSPV, t0, g);
  expect_gpu_poison("after the TAKE", la, g);
  expect_mem_poison("clean after the TAKE", la, g);
endtask

`SHN_TB_TEST("test_tu_mesi_poison", test_tu_mesi_poison)

`endif
