// ============================================================================
// shn_tb_tests_counters.svh : performance counters read over APB
// ============================================================================

// ---------------------------------------------------------------------------
// Expected counts
// ---------------------------------------------------------------------------
localparam int EV_HIT = 0;
localparam int EV_MISS = 1;
localparam int EV_RVK = 2;
localparam int EV_INV = 3;
localparam int EV_FWD = 4;
localparam int EV_REJ = 5;
localparam int EV_KINDS = 6;

longint cnt_want[NS][EV_KINDS];
longint cnt_link0[NS][EV_KINDS];
logic [31:0] cnt_read[NS][EV_KINDS];

function automatic logic [6:0] cnt_offset(int kind);
  case (kind)
    EV_HIT:  return SREG_CNT_HIT;
    EV_MISS: return SREG_CNT_MISS;
    EV_RVK:  return SREG_CNT_RVK;
    EV_INV:  return SREG_CNT_INV;
    EV_FWD:  return SREG_CNT_FWD;
    default: return SREG_CNT_REJ;
  endcase
endfunction

function automatic string cnt_name(int kind);
  case (kind)
    EV_HIT:  return "CNT_HIT";
    EV_MISS: return "CNT_MISS";
    EV_RVK:  return "CNT_RVK";
    EV_INV:  return "CNT_INV";
    EV_FWD:  return "CNT_FWD";
    default: return "CNT_REJ";
  endcase
endfunction

// What the testbench saw of each event kind: commit reports for CNT_HIT and
// CNT_MISS, FWD messages by opcode, and requests the model refuses at ingress.
function automatic longint cnt_link(int s, int kind);
  case (kind)
    EV_HIT, EV_MISS: return longint'(n_commit_s[s]);
    EV_RVK:          return longint'(n_rvk_s[s]);
    EV_INV:          return longint'(n_inv_s[s]);
    EV_FWD:          return longint'(n_fwd_s[s] - n_rvk_s[s] - n_inv_s[s]);
    default:         return longint'(n_rej_s[s]);
  endcase
endfunction

function automatic void cnt_start();
  for (int s = 0; s < NS; s++)
  for (int k = 0; k < EV_KINDS; k++) begin
    cnt_want[s][k]  = 0;
    cnt_link0[s][k] = cnt_link(s, k);
  end
endfunction

function automatic void cnt_expect(int s, int hit, int miss, int rvk, int inv, int fwd, int rej);
  cnt_want[s][EV_HIT] += hit;
  cnt_want[s][EV_MISS] += miss;
  cnt_want[s][EV_RVK] += rvk;
  cnt_want[s][EV_INV] += inv;
  cnt_want[s][EV_FWD] += fwd;
  cnt_want[s][EV_REJ] += rej;
endfunction

// Every counter of every slice against the count built up step by step, and
// the same count against the events the testbench saw. A difference in the
// second comparison is a fault of the step's expectation, not of the design.
task automatic cnt_check(string what);
  logic [31:0] got[EV_KINDS];
  for (int s = 0; s < NS; s++) begin
    string line = "";
    bit bad = 0;
    longint reports;
    for (int k = 0; k < EV_KINDS; k++) begin
      apb_rd(sreg(s, cnt_offset(k)), got[k]);
      cnt_read[s][k] = got[k];
      checks++;
      if (longint'(got[k]) != cnt_want[s][k]) bad = 1;
      line = {line, $sformatf(" %s %0d/%0d", cnt_name(k), got[k], cnt_want[s][k])};
    end
    if (bad) fail($sformatf("%s: slice %0d read/expected%s", what, s, line));

    for (int k = EV_RVK; k < EV_KINDS; k++) begin
      string  name = cnt_name(k);
      longint seen = cnt_link(s, k) - cnt_link0[s][k];
      checks++;
      if (seen != cnt_want[s][k])
        fail($sformatf(
             "%s: slice %0d expects %0d for %s, the testbench saw %0d events",
             what,
             s,
             cnt_want[s][k],
             name,
             seen
             ));
    end
    reports = cnt_link(s, EV_HIT) - cnt_link0[s][EV_HIT];
    checks++;
    if (cnt_link0[s][EV_HIT] == cnt_link0[s][EV_MISS] &&
        reports != cnt_want[s][EV_HIT] + cnt_want[s][EV_MISS])
      fail($sformatf(
           "%s: slice %0d expects %0d hits and %0d misses, the testbench saw %0d commit reports",
           what,
           s,
           cnt_want[s][EV_HIT],
           cnt_want[s][EV_MISS],
           reports
           ));
  end
endtask

task automatic cnt_step(string what, int s, int hit, int miss, int rvk, int inv, int fwd, int rej);
  wait_idle();
  cnt_expect(s, hit, miss, rvk, inv, fwd, rej);
  cnt_check(what);
endtask

// ---------------------------------------------------------------------------
// Known sequence on one slice
// ---------------------------------------------------------------------------
// Every line is fresh, so it is I until its first reported request other
// than ReqWB, and each sits in a set of its own or beside one other line, so
// nothing is evicted. extra adds hits and refusals, so the slices differ.
// The sharer steps need a third accelerator, which the accelerator-only
// sequence replaces by the first.
task automatic cnt_sequence(int s, int n, int extra);
  int a = acc_id(0), b = acc_id(1);
  int c = SHARERS_EN ? acc_id(2) : a;
  bit [45:0] line1 = line_at(s, 1, n);
  bit [45:0] line2 = line_at(s, 2, n);
  bit [45:0] line3 = line_at(s, 3, n);
  bit [45:0] line4 = line_at(s, 4, n);
  bit [45:0] line5 = line_at(s, 5, n);
  bit [45:0] line9 = line_at(s, 9, n);
  string where = $sformatf("slice %0d line set %0d", s, n);

  // ReqV, ReqWT and an atomic on unowned words
  rd(a, line1, wbit(0));
  cnt_step({where, ", ReqV to I"}, s, 0, 1, 0, 0, 0, 0);
  rd(b, line1, wbit(1));
  cnt_step({where, ", ReqV to V"}, s, 1, 0, 0, 0, 0, 0);
  amo(a, line1, 2, AMO_ADD, 0, 1, 0);
  cnt_step({where, ", ReqWT+data to V"}, s, 1, 0, 0, 0, 0, 0);
  wr(a, line2, wbit(1));
  cnt_step({where, ", ReqWT to I"}, s, 0, 1, 0, 0, 0, 0);

  // a ReqWB to I completes without a fill, so the line stays I
  raw(a, REQ_WB, GRAN_WORD, line3, wbit(0), -1, 0, 0);
  cnt_step({where, ", ReqWB to I"}, s, 0, 1, 0, 0, 0, 0);
  raw(b, REQ_WB, GRAN_WORD, line3, wbit(1), -1, 0, 0);
  cnt_step({where, ", second ReqWB to I"}, s, 0, 1, 0, 0, 0, 0);
  rd(a, line3, wbit(0));
  cnt_step({where, ", ReqV after the ReqWBs"}, s, 0, 1, 0, 0, 0, 0);

  // forwards to owned words
  own(a, line4, wbit(2));
  cnt_step({where, ", ReqO to I"}, s, 0, 1, 0, 0, 0, 0);
  rd(b, line4, wbit(2) | wbit(3));
  cnt_step({where, ", ReqV to a word owned by another"}, s, 1, 0, 0, 0, 1, 0);
  own(b, line4, wbit(2));
  cnt_step({where, ", ReqO to a word owned by another"}, s, 1, 0, 0, 0, 1, 0);
  ownd(c, line4, wbit(2) | wbit(4));
  cnt_step({where, ", ReqO+data to a word owned by another"}, s, 1, 0, 0, 0, 1, 0);
  wr(b, line4, wbit(4));
  cnt_step({where, ", ReqWT to a word owned by another"}, s, 1, 0, 1, 0, 0, 0);
  fence(c);
  raw(c, REQ_V, GRAN_WORD, line4, wbit(2), -1, 0, 0);
  cnt_step({where, ", ReqV to the requester's own word (ERR_OWNED)"}, s, 1, 0, 0, 0, 0, 0);
  wb(c, line4, wbit(2));
  cnt_step({where, ", ReqWB of an owned word"}, s, 1, 0, 0, 0, 0, 0);

  // refused at ingress, never reported
  raw(a, 3'd7, GRAN_WORD, line1, wbit(0), -1, 0, 0);
  cnt_step({where, ", reserved opcode"}, s, 0, 0, 0, 0, 0, 1);

  // The second request finds the line fill pending, parks and is reported
  // at its replay after the install, so it is a hit.
  rd(a, line5, wbit(0));
  rd(b, line5, wbit(1));
  cnt_step({where, ", two ReqV to one I line"}, s, 1, 1, 0, 0, 0, 0);

  if (SHARERS_EN) begin
    bit [45:0] line6 = line_at(s, 6, n);
    bit [45:0] line7 = line_at(s, 7, n);
    bit [45:0] line8 = line_at(s, 8, n);
    share(a, line6);
    cnt_step({where, ", ReqS to I"}, s, 0, 1, 0, 0, 0, 0);
    share(b, line6);
    cnt_step({where, ", ReqS to S"}, s, 1, 0, 0, 0, 0, 0);
    wr(c, line6, wbit(0));
    cnt_step({where, ", ReqWT to S with two other sharers"}, s, 1, 0, 0, 2, 0, 0);

    ownd(b, line7, all_words());
    cnt_step({where, ", ReqO+data of a whole I line"}, s, 0, 1, 0, 0, 0, 0);
    fence(b);
    lwr(b, line7, all_words());
    share(a, line7);
    cnt_step({where, ", ReqS to a line owned whole by one S-capable client"}, s, 1, 0, 0, 0, 1, 0);

    ownd(a, line8, wbit(0));
    ownd(b, line8, wbit(1));
    cnt_step({where, ", two ReqO+data to one I line"}, s, 1, 1, 0, 0, 0, 0);
    share(c, line8);
    cnt_step({where, ", ReqS to a line with two owners"}, s, 1, 0, 2, 0, 0, 0);
  end else begin
    raw(a, REQ_S, GRAN_LINE, line1, all_words(), -1, 0, 0);
    cnt_step({where, ", ReqS in the accelerator-only build"}, s, 0, 0, 0, 0, 0, 1);
  end

  // maintenance revokes but reports nothing
  own(a, line9, wbit(3));
  cnt_step({where, ", ReqO to I before a clean"}, s, 0, 1, 0, 0, 0, 0);
  maint_run({where, ", clean by address"}, MAINT_CLEAN, SCOPE_ADDR, line9, 0, 0, 1, 0);
  cnt_step({where, ", clean by address of an owned line"}, s, 0, 0, 1, 0, 0, 0);

  for (int k = 0; k < extra; k++) begin
    rd(b, line1, wbit(k % WORDS));
    raw(b, 3'd7, GRAN_WORD, line1, wbit(0), -1, 0, 0);
  end
  cnt_step({where, ", extra hits and refusals"}, s, extra, 0, 0, 0, 0, extra);
endtask

// ---------------------------------------------------------------------------
// test_counters: every counter of every slice after each step
// ---------------------------------------------------------------------------
task automatic test_counters();
  logic [31:0] d;
  if (lacks_acc(SHARERS_EN ? 3 : 2)) return;

  // the forwarded ReqS step needs its owner S-capable
  apb_wr(REG_S_CAPABLE, 32'hFFFF_FFFF);
  apb_rd(REG_S_CAPABLE, d);
  cfg_s_capable = d;

  cnt_start();
  cnt_check("after reset");
  for (int s = 0; s < NS; s++) cnt_sequence(s, 0, 1 + 2 * s);

  // cleared counters count the same sequence again from zero
  for (int s = 0; s < NS; s++)
    for (int k = 0; k < EV_KINDS; k++) apb_wr(sreg(s, cnt_offset(k)), 32'h0);
  cnt_start();
  cnt_check("after clearing every counter");
  for (int s = NS - 1; s >= 0; s--) cnt_sequence(s, 1, 3 - s % 3);

  figure = "hit, miss, RvkO, Inv, forward and refusal counts read last:";
  for (int s = 0; s < NS; s++)
    figure = {
      figure,
      $sformatf(
          " slice %0d %0d %0d %0d %0d %0d %0d",
          s,
          cnt_read[s][EV_HIT],
          cnt_read[s][EV_MISS],
          cnt_read[s][EV_RVK],
          cnt_read[s][EV_INV],
          cnt_read[s][EV_FWD],
          cnt_read[s][EV_REJ]
      )
    };
endtask

// ---------------------------------------------------------------------------
// test_counter_clear: clearing writes, alone and beside an event
// ---------------------------------------------------------------------------
task automatic apb_wr_strobe(input logic [11:0] a, input logic [31:0] d, input logic [3:0] strobe);
  u_apb.write(a, d, strobe);
endtask

// One event per round, with the clearing write started offset cycles after
// the request is queued. The counter already holds an event, so a write that
// lost to the event would leave 2 or more. The specification gives no cycle
// from a request to its count, so the offset at which the write meets the
// event in its own cycle is not known.
task automatic clear_sweep(string what, int kind, bit [45:0] la, int client, output int first_zero);
  logic [31:0] d;
  int ones = 0;
  string name = cnt_name(kind);
  first_zero = -1;
  for (int offset = 0; offset < 80; offset++) begin
    rd(client, la, wbit(0));
    wait_idle();
    rd(client, la, wbit(0));
    cycles(offset);
    apb_wr(sreg(0, cnt_offset(kind)), 32'h0);
    wait_idle();
    apb_rd(sreg(0, cnt_offset(kind)), d);
    checks++;
    if (d > 1)
      fail($sformatf(
           "%s: %s reads %0d after a clearing write %0d cycles after the request, 0 or 1 expected",
           what,
           name,
           d,
           offset
           ));
    if (d == 1) ones++;
    if (d == 0 && first_zero < 0) first_zero = offset;
  end
  checks++;
  if (ones == 0 || first_zero < 0)
    fail($sformatf(
         "%s: the clearing writes did not straddle the event (%0d rounds read 1)", what, ones));
endtask

task automatic test_counter_clear();
  int a = acc_id(0), b = acc_id(1);
  bit [45:0] hot = line_at(0, 1, 0);
  bit [45:0] owned = line_at(0, 2, 0);
  int hit_zero, fwd_zero;
  logic [3:0] strobes[4] = '{4'hF, 4'h0, 4'h5, 4'h8};
  logic [31:0] data[4] = '{32'hFFFF_FFFF, 32'h0000_0000, 32'h1234_5678, 32'h8000_0001};
  int round = 0;
  string what;
  if (lacks_acc(SHARERS_EN ? 3 : 2)) return;

  // events in every counter of every slice
  cnt_start();
  for (int s = 0; s < NS; s++) cnt_sequence(s, 0, 2 + s);

  // Each write clears its own counter whatever its data and strobes, and
  // leaves every other counter of every slice as it was.
  for (int s = 0; s < NS; s++)
    for (int k = 0; k < EV_KINDS; k++) begin
      apb_wr_strobe(sreg(s, cnt_offset(k)), data[round%4], strobes[round%4]);
      cnt_want[s][k] = 0;
      cnt_link0[s][k] = cnt_link(s, k);
      what = $sformatf("write of %08h with strobes %1h to slice %0d", data[round%4],
                       strobes[round%4], s);
      cnt_check({what, " ", cnt_name(k)});
      round++;
    end

  // counting resumes from zero
  cnt_sequence(0, 1, 1);

  // the clearing write beside an event of the counter
  u_net.stall_pct = 0;
  u_net.crd_pct   = 0;
  u_net.max_lat   = 0;
  g_cli_acc_knobs(a, 0, 16);
  g_cli_acc_knobs(b, 0, 16);
  rd(a, hot, all_words());
  own(b, owned, wbit(0));
  wait_idle();
  clear_sweep("ReqV hit", EV_HIT, hot, a, hit_zero);
  clear_sweep("forwarded ReqV", EV_FWD, owned, a, fwd_zero);
  figure = $sformatf(
      "first clearing write that reads 0: %0d cycles after a hit, %0d after a forwarded ReqV",
      hit_zero,
      fwd_zero
  );
endtask

`SHN_TB_TEST("test_counters", test_counters)
`SHN_TB_TEST("test_counter_clear", test_counter_clear)
