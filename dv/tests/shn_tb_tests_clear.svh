// ============================================================================
// shn_tb_tests_clear.svh : poison of fills and stale writebacks, whole writes
// ============================================================================

// granule that memory returns poisoned in the lines of these tests
localparam int CLEAR_GRAN = 5;

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
function automatic bit [31:0] gran_words(int g);
  return wbit(2 * g) | wbit(2 * g + 1);
endfunction

// every word of m believed owned by client c, within 4000 cycles
task automatic wait_belief(bit [45:0] la, bit [31:0] m, int c);
  for (int n = 0; n < 4000; n++) begin
    bit all = 1;
    for (int w = 0; w < WORDS; w++)
    if (m[w] && !(bel_own.exists(wkey(la, w)) && bel_own[wkey(la, w)] == c)) all = 0;
    if (all) return;
    @(negedge clk);
  end
  fail($sformatf("client %0d never came to own words %08h of line %0h", c, m, la));
endtask

// a DataPull waits in the network toward client c
task automatic wait_net_pull(int c);
  for (int n = 0; n < 4000 && u_net.cq[c][1].size() == 0; n++) @(negedge clk);
  checks++;
  if (u_net.cq[c][1].size() == 0) fail($sformatf("no DataPull reached client %0d", c));
endtask

// ---------------------------------------------------------------------------
// test_fill_poison_whole_write
// ---------------------------------------------------------------------------
// Memory returns granule g of the line poisoned. A ReqWT that enables every
// byte of g clears the poison, and so does a ReqO or ReqO+data that names
// both words of g, after which the owner gives the words back one through
// the RvkO of a one-byte ReqWT and one through its ReqWB. Each runs on a miss
// and on the line made resident by a ReqV of another granule. A 64-bit swap
// of g keeps the poison, as does every write that covers g in part.
task automatic fill_whole_case(string what, bit [45:0] la, int kind, bit resident);
  int a = acc_id(0), b = acc_id(1);
  int g = CLEAR_GRAN;
  bit [31:0] gm = gran_words(g);
  int taken = resident ? 2 * g + 1 : 2 * g;
  bit want = (kind == CMD_AMO);
  string name = {what, resident ? " of a resident line" : " miss"};
  longint t0;

  poison_line(la, g);
  if (resident) begin
    rd(b, la, wbit(0));
    wait_idle();
  end
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  case (kind)
    CMD_WRITE: wr(a, la, gm);
    CMD_AMO:   amo(a, la, 2 * g, AMO_SWAP, AMO_SIZE_64, 64'h0BAD_F00D_1234_5678, 0);
    default: begin
      cmd_maker::put(a, kind, la, gm);
      fence(a);
    end
  endcase
  expect_msgs(name, 0, 0, 0);
  if (kind == CMD_OWN_DATA) expect_got_poison({name, ", RspO+data"}, a, DAT_RSPODATA, t0, g, 1);
  if (kind == CMD_AMO) expect_got_poison({name, ", RspWT+data"}, a, DAT_RSPWTDATA, t0, g, 1);

  // the owner writes g whole and gives its words back one at a time
  if (kind == CMD_OWN || kind == CMD_OWN_DATA) begin
    owners_expect(name, la, gm, a);
    lwr(a, la, gm);
    wait_idle();
    mark();
    wr_be(b, la, wbit(taken), 4'h1);
    expect_msgs({name, ", one-byte ReqWT"}, 1, 1, 0);
    wb(a, la, gm & ~wbit(taken));
    wait_idle();
    owners_expect({name, ", words given back"}, la, gm, -1);
  end

  lost_expect(name, la, gm, want);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, gm);
  expect_msgs({name, ", ReqV of the granule"}, 0, 0, 0);
  expect_got_poison({name, ", ReqV of the granule"}, b, DAT_RSPV, t0, g, want);
endtask

task automatic test_fill_poison_whole_write();
  int a = acc_id(0), b = acc_id(1);
  int g = CLEAR_GRAN;
  int kinds[4] = '{CMD_WRITE, CMD_OWN, CMD_OWN_DATA, CMD_AMO};
  string names[4] = '{"ReqWT", "ReqO", "ReqO+data", "64-bit swap"};
  int set = 2;
  bit [45:0] la;
  cmd_t c;
  longint t0;

  if (lacks_acc(2)) return;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;

  foreach (kinds[i]) begin
    fill_whole_case(names[i], line_at(0, set++, 0), kinds[i], 0);
    fill_whole_case(names[i], line_at(0, set++, 0), kinds[i], 1);
  end

  // ReqWT misses that cover g in part: one byte left out, one word named
  la = line_at(0, set++, 0);
  poison_line(la, g);
  c = cmd_maker::make(a, CMD_WRITE, la, gran_words(g));
  c.be[2*g+1] = 4'h7;
  cmd_maker::push(a, c);
  expect_msgs("ReqWT miss without one byte of the granule", 0, 0, 0);
  lost_expect("ReqWT miss without one byte of the granule", la, gran_words(g), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, gran_words(g));
  expect_msgs("ReqV after the ReqWT without one byte", 0, 0, 0);
  expect_got_poison("ReqV after the ReqWT without one byte", b, DAT_RSPV, t0, g, 1);

  la = line_at(0, set++, 0);
  poison_line(la, g);
  wr(a, la, wbit(2 * g));
  expect_msgs("ReqWT miss of one word of the granule", 0, 0, 0);
  lost_expect("ReqWT miss of one word of the granule", la, gran_words(g), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, gran_words(g));
  expect_msgs("ReqV after the ReqWT of one word", 0, 0, 0);
  expect_got_poison("ReqV after the ReqWT of one word", b, DAT_RSPV, t0, g, 1);

  // a ReqO+data miss that names one word of g leaves it poisoned
  la = line_at(0, set++, 0);
  poison_line(la, g);
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(a, la, wbit(2 * g));
  fence(a);
  expect_msgs("ReqO+data miss of one word of the granule", 0, 0, 0);
  expect_got_poison("ReqO+data miss of one word of the granule", a, DAT_RSPODATA, t0, g, 1);
  lost_expect("ReqO+data miss of one word of the granule", la, gran_words(g), 1);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, wbit(2 * g + 1));
  expect_msgs("ReqV of the unnamed word", 0, 0, 0);
  expect_got_poison("ReqV of the unnamed word", b, DAT_RSPV, t0, g, 1);
endtask

// ---------------------------------------------------------------------------
// test_stale_wb_poison
// ---------------------------------------------------------------------------
// Client m owns the line whole and holds the poison mark of granule g, which
// the home stores clean under m's owner IDs. m's ReqWB is held in the
// network, or its DataPull is, while a's ReqO+data of g is forwarded to m
// and answered from the writeback copy with the mark. The ReqWB then passes
// stale for g and must store no poison there. a writes g whole, gives the
// words back through the RvkO of a one-byte ReqWT and a ReqWB, and g must
// read clean. With part set, a also takes the second word of granule h
// with ReqO, and the stale ReqWB must store h poisoned through the first.
task automatic stale_wb_case(string what, bit [45:0] la, int late, bit [31:0] wb_mask, bit part);
  int m = acc_id(0), a = acc_id(1);
  int s = home_of(la);
  int g = CLEAR_GRAN, h = CLEAR_GRAN - 1;
  bit [31:0] gm = gran_words(g), hm = gran_words(h);
  bit [31:0] took = part ? gm | wbit(2 * h + 1) : gm;
  longint t0;

  // m takes the resident line whole and keeps the marks
  poison_line(la, g);
  if (part) poison_line(la, h);
  rd(a, la, wbit(0));
  wait_idle();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(m, la, all_words());
  fence(m);
  wait_idle();
  expect_got_poison({what, ", m's RspO+data"}, m, DAT_RSPODATA, t0, g, 1);
  lwr(m, la, all_words() & ~gm & ~hm);
  wait_idle();
  lost_expect({what, ", under m's owner IDs"}, la, gm | hm, 0);

  // the late ReqWB
  mark();
  if (late == 1) u_net.hold_s[s][1] = 1;
  if (late == 2) u_net.hold_c[m][1] = 1;
  if (late != 0) begin
    wb(m, la, wb_mask);
    if (late == 1) wait_net_wb(s);
    else wait_net_pull(m);
    cycles(2);
  end
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(a, la, gm);
  if (part) own(a, la, wbit(2 * h + 1));
  wait_belief(la, took, a);
  cycles(4);
  expect_sent_poison({what, ", FwdData"}, m, DAT_FWDDATA, t0, g, 1);
  u_net.hold_s[s][1] = 0;
  u_net.hold_c[m][1] = 0;
  expect_msgs(what, part ? 2 : 1, 0, 0);
  expect_got_poison({what, ", a's RspO+data"}, a, DAT_RSPODATA, t0, g, 1);
  owners_expect(what, la, took, a);
  lost_expect({what, ", granule g"}, la, gm, 0);
  if (part) lost_expect({what, ", granule h"}, la, hm, 1);

  // a writes g whole and gives its words back one at a time
  lwr(a, la, took);
  wait_idle();
  mark();
  wr_be(m, la, wbit(2 * g), 4'h1);
  expect_msgs({what, ", one-byte ReqWT"}, 1, 1, 0);
  wb(a, la, wbit(2 * g + 1));
  wait_idle();
  owners_expect({what, ", words given back"}, la, gm, -1);
  lost_expect({what, ", words given back"}, la, gm, 0);
  t0 = longint'(shn_tb_pkg::cycle);
  rd(m, la, part ? gm | wbit(2 * h) : gm);
  expect_msgs({what, ", ReqV"}, 0, 0, 0);
  expect_got_poison({what, ", ReqV of granule g"}, m, DAT_RSPV, t0, g, 0);
  if (part) expect_got_poison({what, ", ReqV of granule h"}, m, DAT_RSPV, t0, h, 1);
endtask

task automatic test_stale_wb_poison();
  int m = acc_id(0), a = acc_id(1);
  int g = CLEAR_GRAN;
  bit [31:0] masks[3];
  string mask_names[3] = '{"the line", "granule g", "granule g and one word beside it"};
  string late_names[3] = '{"", "ReqWB held", "DataPull held"};
  int set = 2;
  bit [45:0] la;

  if (lacks_acc(2)) return;
  u_net.log_en[m] = 1;
  u_net.log_en[a] = 1;
  proto_clear();
  masks[0] = all_words();
  masks[1] = gran_words(g);
  masks[2] = gran_words(g) | wbit(2 * g + 2);

  for (int late = 1; late <= 2; late++) begin
    foreach (masks[i]) begin
      la = line_at(0, set++, 0);
      stale_wb_case($sformatf("%s, ReqWB of %s", late_names[late], mask_names[i]), la, late,
                    masks[i], 0);
    end
  end
  stale_wb_case("no ReqWB", line_at(0, set++, 0), 0, 0, 0);
  for (int late = 1; late <= 2; late++) begin
    la = line_at(0, set++, 0);
    stale_wb_case($sformatf("%s, ReqWB of the line, granule h", late_names[late]), la, late,
                  all_words(), 1);
  end

  proto_expect_none("after the stale writebacks");
endtask

`SHN_TB_TEST("test_fill_poison_whole_write", test_fill_poison_whole_write)
`SHN_TB_TEST("test_stale_wb_poison", test_stale_wb_poison)
