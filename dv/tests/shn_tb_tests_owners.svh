// ============================================================================
// shn_tb_tests_owners.svh : line-granular owners and forwards held back
// ============================================================================

// ---------------------------------------------------------------------------
// Link log helper
// ---------------------------------------------------------------------------
// FWD flits for line la that client c received since t0, with the opcode
// and mask of the last one
function automatic int fwds_got(int c, bit [45:0] la, longint t0, output int op,
                                output bit [31:0] m);
  int n = 0;
  op = -1;
  m  = 0;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 0)
      continue;
    if (f[FWD_LADDR_LSB+:46] != la) continue;
    n++;
    op = int'(f[FWD_OP_LSB+:3]);
    m  = f[FWD_WMASK_LSB+:32];
  end
  return n;
endfunction

// ---------------------------------------------------------------------------
// test_unnamed_line_owner_kept
// ---------------------------------------------------------------------------
// Two line-granular accelerators own one half of a line each, which rule 13
// of section 7 forbids and the test allows them. A ReqO, ReqO+data, ReqWT or
// 32-bit atomic of a word-granular accelerator naming one or two words of
// one half revokes every word of that half, leaves its unnamed words
// unowned and sends nothing to the owner of the other half, which keeps its
// words. Each round works on a line of its own, and the named half
// alternates.
localparam int UNNAMED_KINDS = 8;

task automatic test_unnamed_line_owner_kept();
  int p = NC - 2, q = NC - 1, r = acc_id(0);
  bit [31:0] lo = all_words() >> (WORDS / 2);
  bit [31:0] hi = all_words() & ~lo;
  if (lacks_acc(3)) return;
  if (client_kind[p] != KIND_ACC || client_kind[q] != KIND_ACC || !cfg_line_owners[p] ||
      !cfg_line_owners[q] || cfg_line_owners[r]) begin
    fail($sformatf(
         "clients %0d and %0d must be line-granular accelerators and client %0d word-granular",
         p,
         q,
         r
         ));
    return;
  end
  part_line_owner[p] = 1;
  part_line_owner[q] = 1;
  u_net.log_en[p] = 1;
  u_net.log_en[q] = 1;

  for (int k = 0; k < 2 * UNNAMED_KINDS; k++) begin
    bit [45:0] la = line_at(k % NS, (k / NS) % NUM_SETS, k / (NS * NUM_SETS));
    int v = k % UNNAMED_KINDS;
    bit upper = k >= UNNAMED_KINDS;
    int named = upper ? q : p, other = upper ? p : q;
    bit [31:0] half = upper ? hi : lo;
    int w0 = upper ? WORDS / 2 : 0;
    bit [31:0] m = v[0] ? wbit(w0 + 1) : wbit(w0) | wbit(w0 + 1);
    string row;
    longint t0;
    int n, op;
    bit [31:0] fm;

    // each owner takes its half
    ownd(p, la, lo);
    ownd(q, la, hi);
    fence(p);
    fence(q);
    lwr(p, la, lo);
    lwr(q, la, hi);
    wait_idle();
    expect_owner("setup", la, lo, p);
    expect_owner("setup", la, hi, q);

    mark();
    t0 = longint'(cycle);
    case (v / 2)
      0: begin
        row = "ReqO";
        own(r, la, m);
      end
      1: begin
        row = "ReqO+data";
        ownd(r, la, m);
      end
      2: begin
        row = "ReqWT";
        wr(r, la, m);
      end
      default: begin
        row = "32-bit atomic";
        m   = wbit(w0 + v % 2);
        amo(r, la, w0 + v % 2, AMO_ADD, 0, 64'(k + 1), 0);
      end
    endcase
    row = $sformatf("%s naming %0h of the half of client %0d", row, m, named);
    expect_msgs(row, 1, 1, 0);

    // RvkO of the whole named half, nothing to the other owner
    n = fwds_got(named, la, t0, op, fm);
    checks++;
    if (n != 1 || op != FWD_RVKO || fm != half)
      fail($sformatf(
           "%s: client %0d got %0d FWD, the last op%0d mask %0h, expected one RvkO of %0h",
           row,
           named,
           n,
           op,
           fm,
           half
           ));
    n = fwds_got(other, la, t0, op, fm);
    checks++;
    if (n != 0)
      fail($sformatf(
           "%s: client %0d, which owns none of the named words, got %0d FWD, the last op%0d mask %0h",
           row,
           other,
           n,
           op,
           fm
           ));
    expect_owner(row, la, upper ? lo : hi, other);
    expect_owner(row, la, half & ~m, -1);
    if (v < 4) expect_owner(row, la, m, r);
    else expect_owner(row, la, m, -1);
  end
endtask

`SHN_TB_TEST("test_unnamed_line_owner_kept", test_unnamed_line_owner_kept)

// ---------------------------------------------------------------------------
// test_waiting_fwd_keeps_op
// ---------------------------------------------------------------------------
// Slice 0 spends its FWD credits on forwarded ReqV and gets none back, so the
// forward of a ReqS to a line that one accelerator owns whole waits for a
// credit: a forwarded ReqS while the owner is S-capable, an RvkO while it is
// not. S_CAPABLE is then written with the owner's bit inverted, and the
// credit is returned. The flit that leaves must be the one that waited, as
// the reference model predicted it at the commit report.
task automatic test_waiting_fwd_keeps_op();
  int o = acc_id(0), q = acc_id(1), r = acc_id(2);
  bit [45:0] la = line_at(0, 5, 0), lb = line_at(0, 9, 0);
  logic [31:0] cap;
  if (!SHARERS_EN) begin
    fail("the test needs the sharer directory");
    return;
  end
  if (lacks_acc(3)) return;
  u_net.log_en[o] = 1;
  ownd(o, lb, all_words());
  wait_idle();

  for (int v = 0; v < 2; v++) begin
    bit capable = (v == 0);
    int want = capable ? FWD_REQS : FWD_RVKO;
    string row = capable ? "forwarded ReqS" : "RvkO";
    int rk, took = 0, n = 0, op;
    bit [31:0] fm;
    longint t0;

    apb_rd(REG_S_CAPABLE, cap);
    cap[o] = capable;
    apb_wr(REG_S_CAPABLE, cap);
    apb_rd(REG_S_CAPABLE, cap);
    cfg_s_capable = cap;
    ownd(o, la, all_words());
    fence(o);
    lwr(o, la, all_words());
    wait_idle();

    // slice 0 spends every FWD credit it holds
    fwd_credits(0);
    while (u_net.s_held[0][0] > 0 && n < 32) begin
      rd(r, lb, wbit(n % WORDS));
      wait_idle();
      n++;
    end
    checks++;
    if (u_net.s_held[0][0] != 0) begin
      fail($sformatf("slice 0 still holds %0d FWD credits", u_net.s_held[0][0]));
      fwd_credits(1);
      return;
    end

    // the forward of the ReqS waits for a credit
    mark();
    t0 = longint'(cycle);
    share(q, la);
    wait_accepted("ReqS", q, la, REQ_S, all_words(), 400, rk);
    while (rk >= 0 && parked(
        rk
    ) && took < 400) begin
      @(negedge clk);
      took++;
    end
    cycles(40);
    checks++;
    if (rk < 0 || !reqs.exists(rk) || !reqs[rk].committed || n_fwd != mark_fwd) begin
      fail($sformatf(
           "%s: the ReqS was not reported and held, or a FWD left without a credit (%0d sent)",
           row,
           n_fwd - mark_fwd
           ));
      fwd_credits(1);
      return;
    end

    $display("  %s: %0d FWD credits spent, ReqS reported at cycle %0d, S_CAPABLE written at %0d",
             row, n, reqs[rk].t_commit, cycle);

    // S_CAPABLE changes under the waiting flit
    cap[o] = !capable;
    apb_wr(REG_S_CAPABLE, cap);
    apb_rd(REG_S_CAPABLE, cap);
    cfg_s_capable = cap;
    cycles(20);
    fwd_credits(1);
    expect_msgs(row, 1, capable ? 0 : 1, 0);

    n = fwds_got(o, la, t0, op, fm);
    checks++;
    if (n != 1 || op != want || fm != all_words())
      fail($sformatf(
           "%s: the owner got %0d FWD, the last op%0d mask %0h, expected the op%0d that waited",
           row,
           n,
           op,
           fm,
           want
           ));
  end
endtask

`SHN_TB_TEST("test_waiting_fwd_keeps_op", test_waiting_fwd_keeps_op)
