// ============================================================================
// shn_tb_tests_maint.svh : maintenance tests, included in shn_tb_tests.svh
// ============================================================================

// maintenance commands, one at a time from whichever process runs them
rand_stream maint_rng = new("maint");

// Forked branches take their delays from the parent, which draws them in a
// fixed order before the fork.
int delay_a, delay_b, delay_c, delay_d;

// ---------------------------------------------------------------------------
// Memory and residency helpers
// ---------------------------------------------------------------------------
function automatic int wr_count(bit [45:0] la);
  return axi_wr_count.exists(longint'(la)) ? axi_wr_count[longint'(la)] : 0;
endfunction

function automatic int rd_count(bit [45:0] la);
  return axi_rd_count.exists(longint'(la)) ? axi_rd_count[longint'(la)] : 0;
endfunction

// memory holds the shadow value of every word, and a lost granule is
// marked poisoned on WUSER and still holds a word the model knows
function automatic void expect_mem_line(string what, bit [45:0] la);
  for (int w = 0; w < WORDS; w++) begin
    longint beat = (longint'(la) << beat_shift()) | longint'(w / 8);
    checks++;
    if (gran_lost(la, w)) begin
      if (!axi_pois.exists(beat) || !axi_pois[beat][(w/2)%4])
        fail($sformatf(
             "%s: memory line %0h granule %0d lost in the home but not poisoned in memory",
             what,
             la,
             w / 2
             ));
      else if (pois_exact.exists(wkey(la, w)) && mem_peek_word(la, w) != sh_get(la, w))
        fail($sformatf(
             "%s: memory line %0h word %0d = %08h poisoned, expected %08h",
             what,
             la,
             w,
             mem_peek_word(
                 la, w
             ),
             sh_get(
                 la, w
             )
             ));
    end else if (mem_peek_word(la, w) != sh_get(la, w)) begin
      fail($sformatf(
           "%s: memory line %0h word %0d = %08h, expected %08h",
           what,
           la,
           w,
           mem_peek_word(
               la, w
           ),
           sh_get(
               la, w
           )
           ));
    end
  end
endfunction

// the home records no owner of the line and, when asked, no sharer
function automatic void expect_unowned(string what, bit [45:0] la, bit no_sharers);
  for (int w = 0; w < WORDS; w++) begin
    checks++;
    if (own_get(la, w) >= 0)
      fail($sformatf("%s: line %0h word %0d still owned by client %0d", what, la, w, own_get(la, w)
           ));
  end
  checks++;
  if (no_sharers && shr_get(la) != 0)
    fail($sformatf("%s: line %0h still has sharers %0h", what, la, shr_get(la)));
  if (no_sharers && bel_s.exists(longint'(la)))
    fail($sformatf("%s: clients %0h still hold line %0h in S", what, bel_s[longint'(la)], la));
endfunction

// misses to 2 x NUM_WAYS new lines of the set push every unheld line out,
// because consecutive misses visit every leaf of the PLRU tree
task automatic sweep_set(int c, int s, int set, int first);
  for (int i = 0; i < 2 * NUM_WAYS; i++) begin
    rd(c, line_at(s, set, first + i), wbit(i % WORDS));
    if (i % 4 == 3) wait_idle();
  end
  wait_idle();
endtask

// a read of the line must miss (resident = 0) or hit (resident = 1)
task automatic expect_resident(string what, int c, bit [45:0] la, bit resident);
  int r0 = rd_count(la);
  rd(c, la, wbit(0));
  wait_idle();
  checks++;
  if ((rd_count(la) == r0) != resident)
    fail($sformatf(
         "%s: line %0h %s",
         what,
         la,
         resident ? "missed, it should still be resident" : "hit, it should have been dropped"
         ));
endtask

// ---------------------------------------------------------------------------
// test_err_owned_data: ReqWT+data and ReqO+data naming an owned word
// ---------------------------------------------------------------------------
task automatic test_err_owned_data();
  int a = acc_id(0), b = acc_id(1);
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, 24 % NUM_SETS, k);
    int w = 2 * (k % (WORDS / 2 - 1));
    ownd(a, la, wbit(w) | wbit(w + 1));
    fence(a);
    lwr(a, la, wbit(w) | wbit(w + 1));
    wait_idle();

    // each refused with ERR_OWNED, no forward, no change
    mark();
    raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(w + 1), -1, AMO_ADD, AMO_SIZE_32);
    raw(a, REQ_WTDATA, GRAN_WORD, la, wbit(w) | wbit(w + 1), -1, AMO_SWAP, AMO_SIZE_64);
    raw(a, REQ_ODATA, GRAN_WORD, la, wbit(w) | wbit(w + 2), -1, 0, 0);
    raw(a, REQ_ODATA, GRAN_WORD, la, wbit(w + 1), -1, 0, 0);
    expect_msgs("ERR_OWNED of ReqWT+data and ReqO+data", 0, 0, 0);
    for (int i = 0; i < 2; i++) begin
      checks++;
      if (own_get(la, w + i) != a)
        fail($sformatf("line %0h word %0d lost its owner after ERR_OWNED", la, w + i));
    end
    checks++;
    if (own_get(la, w + 2) >= 0)
      fail($sformatf("line %0h word %0d owned after a refused ReqO+data", la, w + 2));

    // the owner still answers, and the unowned word is taken without a forward
    rd(b, la, all_words());
    expect_msgs("ReqV after ERR_OWNED", 1, 0, 0);
    ownd(b, la, wbit(w + 2));
    expect_msgs("ReqO+data of the unowned word", 0, 0, 0);
    amo(b, la, w, AMO_ADD, 0, 3, 0);
    expect_msgs("atomic on the owned word", 1, 1, 0);
  end
endtask

// ---------------------------------------------------------------------------
// test_wb_during_fill: ReqWB arriving while its line is fill pending
// ---------------------------------------------------------------------------
task automatic test_wb_during_fill();
  int a = acc_id(0), b = acc_id(1);
  int lat = g_mem[0].u_mem.rd_lat, jit = g_mem[0].u_mem.jitter;
  g_mem[0].u_mem.rd_lat = 200;
  g_mem[0].u_mem.jitter = 0;
  for (int k = 0; k < 6; k++) begin
    bit [45:0] la = line_at(0, 25 % NUM_SETS, k);
    int w = k % WORDS;
    longint unsigned r0 = g_mem[0].u_mem.rd_bursts;
    int r_line = rd_count(la);
    // the miss is a ReqV, or a ReqO+data that leaves the word owned by a
    if (k % 2) ownd(a, la, wbit(w));
    else rd(a, la, wbit(w));
    while (rd_count(la) == r_line) @(negedge clk);
    cycles(main_rng().range(0, 20));
    checks++;
    if (g_mem[0].u_mem.rd_bursts == r0) fail("fill read not seen");
    // b names words it has never owned, one of them a's
    raw(b, REQ_WB, GRAN_WORD, la, wbit(w) | wbit((w + 1) % WORDS), -1, 0, 0);
    wait_idle();
    checks++;
    if ((k % 2) && own_get(la, w) != a)
      fail($sformatf("line %0h word %0d lost its owner to a stray ReqWB", la, w));
    rd(b, la, all_words());
    wait_idle();
  end
  g_mem[0].u_mem.rd_lat = lat;
  g_mem[0].u_mem.jitter = jit;
endtask

// ---------------------------------------------------------------------------
// test_evict_shared_mesi: eviction of an S line back-invalidates MESI sharers
// ---------------------------------------------------------------------------
task automatic test_evict_shared_mesi();
  int g = (NUM_GPU > 0) ? gpu_id(0) : acc_id(1);
  int a = acc_id(0);
  int set = 26 % NUM_SETS;
  if (NUM_MESI < 2 || !SHARERS_EN) begin
    fail("test needs two MESI clients and the sharer directory");
    return;
  end
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, set, k);
    int i0;
    int w0;
    // dirty in even rounds, clean in odd ones
    if (k % 2 == 0) begin
      wr(g, la, 32'h0000_0F0F & all_words());
      cmd_maker::put(g, CMD_RELEASE, 0, 0);
      wait_idle();
    end
    rd(mesi_id(0), la, wbit(1));
    rd(mesi_id(1), la, wbit(2));
    wait_idle();
    checks++;
    if (shr_get(la) != 32'h3)
      fail($sformatf("line %0h sharers %0h after two GetS", la, shr_get(la)));
    w0 = wr_count(la);
    i0 = inv_lines.exists(longint'(la)) ? inv_lines[longint'(la)] : 0;
    sweep_set(a, 0, set, 100 + 40 * k);
    checks++;
    if (inv_lines[longint'(la)] - i0 != 2)
      fail($sformatf(
           "eviction of S line %0h sent %0d Inv, two sharers", la, inv_lines[longint'(la)] - i0));
    checks++;
    if (wr_count(la) - w0 != ((k % 2 == 0) ? 1 : 0))
      fail($sformatf(
           "eviction of %s S line %0h wrote it %0d times",
           (k % 2 == 0) ? "a dirty" : "a clean",
           la,
           wr_count(
               la
           ) - w0
           ));
    expect_unowned("after eviction", la, 1);
    expect_mem_line("after eviction", la);
    expect_resident("after eviction", a, la, 0);
    rd(mesi_id(0), la, all_words());
    wait_idle();
  end
endtask

// ---------------------------------------------------------------------------
// test_wb_dirty_only_written: a ReqWB that writes nothing leaves the line clean
// ---------------------------------------------------------------------------
task automatic test_wb_dirty_only_written();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2);
  int set = 27 % NUM_SETS;
  if (lacks_acc(3)) return;
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, set, k);
    int w = (3 * k) % WORDS;
    int w0;
    // clean V line, or clean S line in the full build
    rd(a, la, all_words());
    if (k % 2 && SHARERS_EN) begin
      share(a, la);
      share(c, la);
    end
    wait_idle();
    // b has never owned the words it writes back
    raw(b, REQ_WB, GRAN_WORD, la, wbit(w) | wbit((w + 5) % WORDS), -1, 0, 0);
    wait_idle();
    w0 = wr_count(la);
    sweep_set(a, 0, set, 200 + 40 * k);
    checks++;
    if (wr_count(la) != w0)
      fail($sformatf(
           "clean line %0h whose only ReqWB wrote nothing was written back %0d times at eviction",
           la,
           wr_count(
               la
           ) - w0
           ));
    expect_resident("after eviction", a, la, 0);
  end

  // the owner's ReqWB parks behind a clean, whose RvkO it crosses, and
  // replays after the revocation took its words, so it writes nothing
  for (int k = 4; k < 8; k++) begin
    bit [45:0] la = line_at(0, set, k);
    bit [31:0] m = wbit(k % WORDS) | wbit((k + 3) % WORDS);
    longint unsigned r0;
    int w0, n = 0;
    ownd(a, la, m);
    fence(a);
    lwr(a, la, m);
    wait_idle();
    knob_fwd_delay[a] = 80;
    r0 = n_rvk;
    fork
      maint_run("clean crossing a ReqWB", MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 0, 0);
      begin
        while (n_rvk == r0 && n++ < 2000) @(negedge clk);
        wb(a, la, m);
      end
    join
    wait_idle();
    knob_fwd_delay[a] = 0;
    expect_unowned("clean crossing a ReqWB", la, 0);
    expect_mem_line("clean crossing a ReqWB", la);
    w0 = wr_count(la);
    sweep_set(c, 0, set, 400 + 40 * k);
    checks++;
    if (wr_count(la) != w0)
      fail($sformatf(
           "line %0h cleaned while its owner's ReqWB was parked was written back %0d times at eviction",
           la,
           wr_count(
               la
           ) - w0
           ));
    expect_resident("after eviction", a, la, 0);
  end
endtask

// ---------------------------------------------------------------------------
// Maintenance commands
// ---------------------------------------------------------------------------
localparam logic [31:0] MAINT_GO = 32'h8000_0000;
localparam int MST_BUSY = 0;
localparam int MST_DONE = 1;
localparam int MST_ERROR = 2;
localparam int MST_REFUSED = 3;
localparam int MAINT_INFLIGHT = (NUM_TRACKERS < 16) ? 2 : 4;

// cycles one command may take with no other traffic: every way of every
// set needs at most one completion bound, MAINT_INFLIGHT at a time
function automatic int maint_limit();
  return (NUM_SETS * NUM_WAYS / MAINT_INFLIGHT + 1) * (cfg_bound + 3 * (12 + 2 * NUM_TRACKERS + 17));
endfunction

function automatic string act_name(int action);
  return (action == MAINT_CLEAN) ? "clean" : "invalidate";
endfunction

function automatic logic [31:0] maint_word(int action, int scope);
  return MAINT_GO | (32'(scope) << 2) | 32'(action);
endfunction

// announce the command to the model, then start it
task automatic maint_go(int action, int scope, bit [45:0] la, int set, int way);
  bit [63:0] ba = line_byte_addr(la) | 64'(maint_rng.range(LINE_BYTES - 1));
  for (int s = 0; s < NS; s++) begin
    maint[s].active = (scope != SCOPE_ADDR) || (s == home_of(la));
    maint[s].action = action;
    maint[s].scope  = scope;
    maint[s].laddr  = la;
    maint[s].set    = set;
  end
  if (scope == SCOPE_ADDR) begin
    apb_wr(REG_MAINT_ADDR_LO, ba[31:0]);
    apb_wr(REG_MAINT_ADDR_HI, ba[63:32]);
  end
  if (scope == SCOPE_SETWAY) apb_wr(REG_MAINT_SETWAY, (32'(way) << 16) | 32'(set));
  note($sformatf(
       "maintenance %s scope %0d line %0h set %0d way %0d", act_name(action), scope, la, set, way));
  apb_wr(REG_MAINT_CMD, maint_word(action, scope));
endtask

// poll until busy clears; done must be set and, with no other traffic,
// every AXI write must have had its B response
task automatic maint_wait(string what, bit quiet, output logic [31:0] st);
  longint unsigned t0 = shn_tb_pkg::cycle;
  logic [31:0] d;
  do begin
    apb_rd(REG_MAINT_STATUS, st);
    if (quiet && !st[MST_BUSY]) begin
      for (int s = 0; s < NS; s++) begin
        checks++;
        if (axi_wr_open[s] != 0)
          fail($sformatf(
               "%s: done with %0d AXI writes of slice %0d still waiting for B",
               what,
               axi_wr_open[s],
               s
               ));
      end
    end
  end while (st[MST_BUSY] && shn_tb_pkg::cycle - t0 < longint'(maint_limit()));
  checks++;
  if (st[MST_BUSY])
    fail($sformatf("%s: still busy %0d cycles after the go write", what, shn_tb_pkg::cycle - t0));
  else if (!st[MST_DONE])
    fail($sformatf("%s: busy cleared without done (MAINT_STATUS %08h)", what, st));
  apb_rd(REG_STATUS, d);
  checks++;
  if (d[1]) fail($sformatf("%s: STATUS[1] reads 1 after busy cleared", what));
  apb_rd(REG_IRQ_STATUS, d);
  checks++;
  if (!st[MST_BUSY] && !d[IRQ_MAINT_DONE])
    fail($sformatf("%s: IRQ_MAINT_DONE not set at done", what));
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_MAINT_DONE);
  for (int s = 0; s < NS; s++) maint[s].active = 0;
endtask

// one command from go to done, with its status word expected
task automatic maint_run(string what, int action, int scope, bit [45:0] la, int set, int way,
                         bit quiet, bit want_error);
  logic [31:0] st;
  maint_go(action, scope, la, set, way);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (!st[MST_BUSY] && !st[MST_DONE])
    fail($sformatf("%s: MAINT_STATUS %08h after the go write, neither busy nor done", what, st));
  maint_wait(what, quiet, st);
  checks++;
  if (st[MST_ERROR] != want_error || st[MST_REFUSED])
    fail($sformatf("%s: MAINT_STATUS %08h, error expected %0d", what, st, want_error));
endtask

// ---------------------------------------------------------------------------
// Counters
// ---------------------------------------------------------------------------
logic [31:0] cnt_rvk0[NS], cnt_inv0[NS];
longint unsigned link_rvk0[NS], link_inv0[NS];
longint hitmiss0;
longint unsigned commit0;

task automatic hitmiss_total(output longint n);
  logic [31:0] d;
  n = 0;
  for (int s = 0; s < NS; s++) begin
    apb_rd(sreg(s, SREG_CNT_HIT), d);
    n += longint'(d);
    apb_rd(sreg(s, SREG_CNT_MISS), d);
    n += longint'(d);
  end
endtask

task automatic counters_mark();
  for (int s = 0; s < NS; s++) begin
    apb_rd(sreg(s, SREG_CNT_RVK), cnt_rvk0[s]);
    apb_rd(sreg(s, SREG_CNT_INV), cnt_inv0[s]);
    link_rvk0[s] = n_rvk_s[s];
    link_inv0[s] = n_inv_s[s];
  end
  hitmiss_total(hitmiss0);
  commit0 = n_commit;
endtask

// CNT_RVK and CNT_INV follow the link, and maintenance passes count in
// neither CNT_HIT nor CNT_MISS
task automatic counters_check(string what);
  logic [31:0] r, i;
  longint hm;
  for (int s = 0; s < NS; s++) begin
    apb_rd(sreg(s, SREG_CNT_RVK), r);
    apb_rd(sreg(s, SREG_CNT_INV), i);
    checks++;
    if (longint'(r - cnt_rvk0[s]) != longint'(n_rvk_s[s] - link_rvk0[s]) ||
          longint'(i - cnt_inv0[s]) != longint'(n_inv_s[s] - link_inv0[s]))
      fail($sformatf(
           "%s: slice %0d CNT_RVK +%0d CNT_INV +%0d, the link carried %0d RvkO and %0d Inv",
           what,
           s,
           r - cnt_rvk0[s],
           i - cnt_inv0[s],
           n_rvk_s[s] - link_rvk0[s],
           n_inv_s[s] - link_inv0[s]
           ));
  end
  hitmiss_total(hm);
  checks++;
  if (hm - hitmiss0 != longint'(n_commit - commit0))
    fail($sformatf(
         "%s: CNT_HIT plus CNT_MISS rose by %0d for %0d commit reports",
         what,
         hm - hitmiss0,
         n_commit - commit0
         ));
endtask

// ---------------------------------------------------------------------------
// Line contents
// ---------------------------------------------------------------------------
localparam int LK_TWO_OWNERS = 0;
localparam int LK_MESI_M = 1;
localparam int LK_GPU_DIRTY = 2;
localparam int LK_SHARED = 3;
localparam int LK_CLEAN = 4;
localparam int LK_KINDS = 5;

// the kinds a build can make: two owners, MESI M, GPU-written, sharers, clean
function automatic bit kind_ok(int kind);
  case (kind)
    LK_MESI_M:    return NUM_MESI > 0;
    LK_GPU_DIRTY: return NUM_GPU > 0;
    LK_SHARED:    return SHARERS_EN != 0;
    default:      return 1;
  endcase
endfunction

// whether the line differs from memory once made
function automatic bit kind_dirty(int kind);
  return (kind == LK_SHARED) ? NUM_GPU > 0 : kind != LK_CLEAN;
endfunction

task automatic make_line(int kind, bit [45:0] la);
  int a = acc_id(0), b = acc_id(1);
  bit [31:0] lo = 32'h0000_00F0, hi = 32'h0000_0F00;
  case (kind)
    LK_TWO_OWNERS: begin
      wr(a, la, wbit(0) | wbit(1));
      wait_idle();
      ownd(a, la, lo);
      ownd(b, la, hi);
      fence(a);
      fence(b);
      lwr(a, la, lo);
      lwr(b, la, hi);
    end
    LK_MESI_M: wr(mesi_id(0), la, 32'h0000_3C3C & all_words());
    LK_GPU_DIRTY: begin
      wr_be(gpu_id(0), la, 32'h0000_0505 & all_words(), 4'b0110);
      wr(gpu_id(0), la, wbit(3));
      cmd_maker::put(gpu_id(0), CMD_RELEASE, 0, 0);
    end
    LK_SHARED: begin
      if (NUM_GPU > 0) begin
        wr(gpu_id(0), la, wbit(2) | wbit(9 % WORDS));
        cmd_maker::put(gpu_id(0), CMD_RELEASE, 0, 0);
        wait_idle();
      end
      if (NUM_MESI >= 2) begin
        rd(mesi_id(0), la, wbit(0));
        rd(mesi_id(1), la, wbit(1));
      end else begin
        share(a, la);
        share(b, la);
      end
    end
    default:   rd(a, la, all_words());
  endcase
  wait_idle();
endtask

// state of one line after a quiet command
task automatic check_line(string what, int action, bit [45:0] la, bit [31:0] shr_before,
                          int wr_before, int writes);
  expect_unowned(what, la, action == MAINT_INV);
  checks++;
  if (action == MAINT_CLEAN && shr_get(la) != shr_before)
    fail($sformatf(
         "%s: line %0h sharers %0h after clean, %0h before", what, la, shr_get(la), shr_before));
  expect_mem_line(what, la);
  checks++;
  if (writes >= 0 && wr_count(la) - wr_before != writes)
    fail($sformatf(
         "%s: line %0h written %0d times, expected %0d", what, la, wr_count(la) - wr_before, writes
         ));
endtask

// ---------------------------------------------------------------------------
// test_maint_addr: clean and invalidate by address on every kind of line
// ---------------------------------------------------------------------------
task automatic test_maint_addr();
  int a = acc_id(0);
  int n = 0;
  for (int action = MAINT_CLEAN; action <= MAINT_INV; action++) begin
    for (int kind = 0; kind < LK_KINDS; kind++) begin
      bit [45:0] la = line_at(n % NS, 28 % NUM_SETS, n);
      bit [31:0] shr;
      int w0;
      string what = $sformatf("%s by address, line kind %0d", act_name(action), kind);
      n++;
      if (!kind_ok(kind)) continue;
      make_line(kind, la);
      shr = shr_get(la);
      w0  = wr_count(la);
      counters_mark();
      maint_run(what, action, SCOPE_ADDR, la, 0, 0, 1, 0);
      wait_idle();
      check_line(what, action, la, shr, w0, kind_dirty(kind) ? 1 : 0);
      for (int s = 0; s < NS; s++) begin
        checks++;
        if (s != home_of(la) && (n_rvk_s[s] != link_rvk0[s] || n_inv_s[s] != link_inv0[s]))
          fail($sformatf("%s: slice %0d, not the home, sent RvkO or Inv", what, s));
      end
      counters_check(what);
      if (action == MAINT_CLEAN) begin
        // clean leaves the line valid and clean, so a second clean writes nothing
        w0 = wr_count(la);
        maint_run({what, ", again"}, action, SCOPE_ADDR, la, 0, 0, 1, 0);
        check_line({what, ", again"}, action, la, shr, w0, 0);
        expect_resident(what, a, la, 1);
      end else begin
        expect_resident(what, a, la, 0);
      end
    end
  end

  // an address that is not present needs nothing
  begin
    bit [45:0] la = line_at(0, 29 % NUM_SETS, 0);
    int w0 = wr_count(la);
    maint_run("invalidate of an absent line", MAINT_INV, SCOPE_ADDR, la, 0, 0, 1, 0);
    checks++;
    if (wr_count(la) != w0) fail("invalidate of an absent line wrote it");
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_setway: one way per command, in every slice
// ---------------------------------------------------------------------------
task automatic test_maint_setway();
  int a = acc_id(0), b = acc_id(1);
  int set = 30 % NUM_SETS;
  bit [45:0] ls[$];
  int w0[$];
  bit [31:0] shr[$];
  // slice 0: every way holds a line with an owned word; other slices: a few of each kind
  for (int i = 0; i < NUM_WAYS; i++) begin
    bit [45:0] la = line_at(0, set, i);
    ls.push_back(la);
    ownd(i % 2 ? a : b, la, wbit(i % WORDS));
    if (i % 4 == 3) wait_idle();
  end
  wait_idle();
  for (int s = 1; s < NS; s++) begin
    for (int kind = 0; kind < LK_KINDS; kind++) begin
      bit [45:0] la = line_at(s, set, kind);
      if (!kind_ok(kind) || kind >= NUM_WAYS) continue;
      make_line(kind, la);
      ls.push_back(la);
    end
  end
  for (int action = MAINT_CLEAN; action <= MAINT_INV; action++) begin
    w0.delete();
    shr.delete();
    foreach (ls[i]) begin
      w0.push_back(wr_count(ls[i]));
      shr.push_back(shr_get(ls[i]));
    end
    counters_mark();
    for (int way = 0; way < NUM_WAYS; way++) begin
      int per_slice[NS];
      string what = $sformatf("%s set %0d way %0d", act_name(action), set, way);
      maint_lines.delete();
      maint_run(what, action, SCOPE_SETWAY, 0, set, way, 1, 0);
      wait_idle();
      for (int s = 0; s < NS; s++) per_slice[s] = 0;
      foreach (maint_lines[la]) per_slice[home_of(46'(la))]++;
      for (int s = 0; s < NS; s++) begin
        checks++;
        if (per_slice[s] > 1)
          fail($sformatf("%s: slice %0d acted on %0d lines", what, s, per_slice[s]));
        checks++;
        if (s == 0 && action == MAINT_CLEAN && per_slice[s] != 1)
          fail($sformatf(
               "%s: slice 0 revoked %0d lines, every way of the set has an owned word",
               what,
               per_slice[s]
               ));
      end
    end
    counters_check("set and way");
    foreach (ls[i])
    check_line({"set and way ", act_name(action)}, action, ls[i], shr[i], w0[i],
               (i < NUM_WAYS) ? 1 : -1);
    if (action == MAINT_CLEAN) begin
      // every line stays, so reads hit, and the owners take their words again
      for (int i = 0; i < NUM_WAYS; i++) begin
        expect_resident("after set and way clean", a, ls[i], 1);
        ownd(i % 2 ? a : b, ls[i], wbit((i + 1) % WORDS));
      end
      wait_idle();
    end else begin
      foreach (ls[i]) expect_resident("after set and way invalidate", a, ls[i], 0);
    end
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_all: clean all, then invalidate all
// ---------------------------------------------------------------------------
task automatic test_maint_all();
  int a = acc_id(0);
  bit [45:0] ls[$];
  int w0[$];
  bit [31:0] shr[$];
  int n = 0;
  for (int r = 0; r < 2; r++) begin
    for (int kind = 0; kind < LK_KINDS; kind++) begin
      bit [45:0] la = line_at(n % NS, (31 + 3 * n) % NUM_SETS, 2 + n / NS);
      n++;
      if (!kind_ok(kind)) continue;
      make_line(kind, la);
      ls.push_back(la);
    end
  end
  for (int action = MAINT_CLEAN; action <= MAINT_INV; action++) begin
    string what = {act_name(action), " all"};
    logic [31:0] d;
    w0.delete();
    shr.delete();
    foreach (ls[i]) begin
      w0.push_back(wr_count(ls[i]));
      shr.push_back(shr_get(ls[i]));
    end
    counters_mark();
    maint_go(action, SCOPE_ALL, 0, 0, 0);
    apb_rd(REG_STATUS, d);
    checks++;
    if (!d[1]) fail($sformatf("%s: STATUS[1] reads 0 during the walk", what));
    maint_wait(what, 1, d);
    checks++;
    if (d[MST_ERROR] || d[MST_REFUSED]) fail($sformatf("%s: MAINT_STATUS %08h", what, d));
    wait_idle();
    counters_check(what);
    foreach (ls[i]) check_line(what, action, ls[i], shr[i], w0[i], -1);
    foreach (touched_lines[la]) expect_unowned(what, 46'(la), action == MAINT_INV);
    if (action == MAINT_CLEAN) begin
      foreach (ls[i]) expect_resident(what, a, ls[i], 1);
      // the clean lines are written again, in part
      foreach (ls[i]) if (i % 2) wr(a, ls[i], wbit(i % WORDS));
      wait_idle();
    end else begin
      foreach (ls[i]) expect_resident(what, a, ls[i], 0);
    end
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_race: a command racing ReqO, ReqWB and ReqS to its line
// ---------------------------------------------------------------------------
task automatic test_maint_race();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2);
  // the ReqS or ReqV of race 2 must not come from the owner a, so b, which
  // sends nothing else in that race, stands in for a third accelerator
  int sharer = (NUM_ACC >= 3) ? c : b;
  int set = 32 % NUM_SETS;
  for (int k = 0; k < 32; k++) begin
    bit [45:0] la = line_at(0, set, k % 6);
    int action = (k % 2) ? MAINT_INV : MAINT_CLEAN;
    int race = (k / 2) % 4;
    bit [31:0] m = 32'h0000_000F << (4 * (k % 3));
    string rn = (race == 0) ? "ReqO+data" : (race == 1) ? "ReqWB" : (race == 2) ? "ReqS" : "ReqO";
    string what = $sformatf("round %0d: %s racing %s", k, act_name(action), rn);
    int w0;
    ownd(a, la, m);
    fence(a);
    lwr(a, la, m);
    wait_idle();
    delay_a = main_rng().range(0, 12);
    delay_b = main_rng().range(0, 12);
    fork
      begin
        cycles(delay_a);
        maint_run(what, action, SCOPE_ADDR, la, 0, 0, 0, 0);
      end
      begin
        cycles(delay_b);
        case (race)
          0: ownd(b, la, m | (m << 1));
          1: wb(a, la, m);
          2:
          if (SHARERS_EN) share(sharer, la);
          else rd(sharer, la, all_words());
          default: own(b, la, m | (m << 1));
        endcase
      end
    join
    wait_idle();
    // ReqO+data and ReqS bring no new data, so memory holds every word in either order
    if (race == 0 || race == 2) expect_mem_line(what, la);
    // a clean that raced a ReqWB leaves the line clean, whichever passed first
    if (race == 1) begin
      expect_mem_line(what, la);
      expect_unowned(what, la, 0);
      if (action == MAINT_CLEAN) begin
        w0 = wr_count(la);
        sweep_set(c, 0, set, 300 + 40 * k);
        checks++;
        if (wr_count(la) != w0)
          fail($sformatf(
               "%s: line %0h written again at eviction, the ReqWB after the clean wrote nothing",
               what,
               la
               ));
      end
    end
    cmd_maker::put(a, CMD_FLUSH, 0, 0);
    cmd_maker::put(b, CMD_FLUSH, 0, 0);
    wait_idle();
    rd(c, la, all_words());
    wait_idle();
  end

  // a command on a line that is fill pending acts after the install
  begin
    int lat = g_mem[0].u_mem.rd_lat;
    g_mem[0].u_mem.rd_lat = 150;
    for (int k = 0; k < 4; k++) begin
      bit [45:0] la = line_at(0, set, 50 + k);
      int action = (k % 2) ? MAINT_INV : MAINT_CLEAN;
      int r0 = rd_count(la);
      if (k < 2) rd(b, la, all_words());
      else ownd(b, la, wbit(k));
      while (rd_count(la) == r0) @(negedge clk);
      maint_run($sformatf("%s of a fill-pending line", act_name(action)), action, SCOPE_ADDR, la, 0,
                0, 0, 0);
      wait_idle();
      expect_unowned("command on a fill-pending line", la, 0);
      expect_mem_line("command on a fill-pending line", la);
      expect_resident("command on a fill-pending line", c, la, action == MAINT_CLEAN);
    end
    g_mem[0].u_mem.rd_lat = lat;
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_busy: go writes while busy, reserved fields, field updates
// ---------------------------------------------------------------------------
task automatic test_maint_busy();
  logic [31:0] st, d, cmd0;
  int a = acc_id(0);
  // lines to make the walk long
  for (int i = 0; i < 16; i++) wr(a, line_at(i % NS, i % NUM_SETS, 5), wbit(i % WORDS));
  wait_idle();
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_MAINT_DONE);

  // reserved action and scope are refused while idle
  apb_wr(REG_MAINT_CMD, MAINT_GO | 32'd3);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st != 32'h8) fail($sformatf("reserved action: MAINT_STATUS %08h, refused only expected", st));
  apb_wr(REG_MAINT_CMD, MAINT_GO | (32'd3 << 2) | 32'd1);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st != 32'h8) fail($sformatf("reserved scope: MAINT_STATUS %08h, refused only expected", st));
  apb_wr(REG_MAINT_CMD, MAINT_GO);
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st != 32'h8) fail($sformatf("action 0: MAINT_STATUS %08h, refused only expected", st));
  expect_irq_bit("after refused go writes", IRQ_MAINT_DONE, 0);

  // a write without go while idle updates the fields and starts nothing
  apb_wr(REG_MAINT_CMD, (32'(SCOPE_ALL) << 2) | 32'(MAINT_INV));
  apb_rd(REG_MAINT_CMD, d);
  checks++;
  if (d != ((32'(SCOPE_ALL) << 2) | 32'(MAINT_INV)))
    fail($sformatf("MAINT_CMD reads %08h after a write without go", d));
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st[MST_BUSY]) fail("a write without go started a command");

  // go while busy is refused, the running command keeps its fields
  maint_go(MAINT_CLEAN, SCOPE_ALL, 0, 0, 0);
  apb_rd(REG_MAINT_CMD, cmd0);
  checks++;
  if (cmd0 != ((32'(SCOPE_ALL) << 2) | 32'(MAINT_CLEAN)))
    fail($sformatf("MAINT_CMD reads %08h while busy", cmd0));
  apb_wr(REG_MAINT_CMD, maint_word(MAINT_INV, SCOPE_ADDR));
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st[MST_BUSY] && st != 32'h9)
    fail($sformatf("go while busy: MAINT_STATUS %08h, busy and refused expected", st));
  apb_wr(REG_MAINT_CMD, (32'(SCOPE_SETWAY) << 2) | 32'(MAINT_INV));
  apb_rd(REG_MAINT_CMD, d);
  checks++;
  if (st[MST_BUSY] && d != cmd0)
    fail($sformatf("MAINT_CMD reads %08h after writes while busy, %08h before", d, cmd0));
  apb_rd(REG_STATUS, d);
  checks++;
  if (st[MST_BUSY] && !d[1]) fail("STATUS[1] reads 0 while busy");
  maint_wait("clean all after refused writes", 1, st);
  checks++;
  if (st != 32'hA)
    fail($sformatf("MAINT_STATUS %08h at the end of the command, done and refused expected", st));

  for (int i = 0; i < 16; i++)
    expect_mem_line("clean all after refused writes", line_at(i % NS, i % NUM_SETS, 5));

  // the next accepted go clears refused and done
  maint_run("invalidate all", MAINT_INV, SCOPE_ALL, 0, 0, 0, 1, 0);
  for (int i = 0; i < 16; i++) begin
    expect_mem_line("invalidate all", line_at(i % NS, i % NUM_SETS, 5));
    expect_unowned("invalidate all", line_at(i % NS, i % NUM_SETS, 5), 1);
  end
endtask

task automatic expect_irq_bit(string what, int bit_no, bit want);
  logic [31:0] d;
  apb_rd(REG_IRQ_STATUS, d);
  checks++;
  if (d[bit_no] != want)
    fail($sformatf("%s: IRQ_STATUS %08h, bit %0d expected %0d", what, d, bit_no, want));
endtask

// ---------------------------------------------------------------------------
// test_maint_ecc: double error and write error during a command
// ---------------------------------------------------------------------------
task automatic test_maint_ecc();
  int a = acc_id(0), b = acc_id(1);
  int set = 33 % NUM_SETS;
  bit [45:0] la = line_at(0, set, 1);
  bit [45:0] lo = line_at(0, set, 2);
  bit [45:0] le = line_at(0, set, 3);
  int w = 10 % WORDS;
  int g = w / 2;
  logic [31:0] d;

  // clean of a dirty line with a double error: written with WUSER, logged
  dirty_line(a, la, w);
  ecc_arm(0);
  find_word(la, w);
  flip_bits(4, 20);
  pois_gran[wkey(la, g)] = 1;
  maint_run("clean of a line with a double error", MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 1);
  expect_mem_line("clean of a line with a double error", la);
  expect_capture("ECC_UE", 0, 1, la, -1, g, -1);
  expect_irq(IRQ_ECC_UE, 1);

  // invalidate of the clean line reads nothing and drops it, the fill brings the poison back
  ecc_arm(0);
  maint_run("invalidate of the cleaned line", MAINT_INV, SCOPE_ADDR, la, 0, 0, 1, 0);
  expect_reg("ECC_UE_CNT after invalidate of a clean line", sreg(0, SREG_ECC_UE_CNT), 0);
  rd(b, la, all_words());
  wait_idle();

  // invalidate of an owned line with a double error in an unowned word
  dirty_line(a, lo, w);
  ownd(b, lo, wbit(0) | wbit(1));
  fence(b);
  lwr(b, lo, wbit(0) | wbit(1));
  wait_idle();
  ecc_arm(0);
  find_word(lo, w);
  flip_bits(1, 17);
  pois_gran[wkey(lo, g)] = 1;
  maint_run("invalidate of an owned line with a double error", MAINT_INV, SCOPE_ADDR, lo, 0, 0, 1,
            1);
  expect_mem_line("invalidate of an owned line with a double error", lo);
  expect_unowned("invalidate of an owned line with a double error", lo, 1);
  expect_capture("ECC_UE", 0, 1, lo, -1, g, -1);
  rd(b, lo, all_words());
  wait_idle();

  // a write error sets error, is captured, and the line stays resident
  wr(a, le, all_words());
  wait_idle();
  axi_werr[longint'(le)] = 1;
  apb_wr(sreg(0, SREG_AXI_ERR_INFO), 0);
  apb_wr(REG_IRQ_STATUS, 32'h7F);
  maint_run("clean with a write error", MAINT_CLEAN, SCOPE_ADDR, le, 0, 0, 1, 1);
  axi_werr.delete(longint'(le));
  apb_rd(sreg(0, SREG_AXI_ERR_INFO), d);
  checks++;
  if (!d[31] || !d[0] || d[2:1] != AXI_RESP_SLVERR)
    fail($sformatf("AXI_ERR_INFO %08h after a failed maintenance write", d));
  expect_reg("AXI_ERR_ADDR_LO", sreg(0, SREG_AXI_ERR_ADDR_LO), 32'(line_byte_addr(le)));
  expect_irq_bit("write error", IRQ_AXI_WR_ERR, 1);
  rd(b, le, all_words());
  wait_idle();

  // a command after an error starts with error clear
  maint_run("clean after the error", MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
endtask

// ---------------------------------------------------------------------------
// test_maint_reset: reset in mid-walk, then a command right after reset
// ---------------------------------------------------------------------------
task automatic test_maint_reset();
  int a = acc_id(0);
  logic [31:0] st, d;
  for (int i = 0; i < 48; i++) wr(a, line_at(i % NS, i % NUM_SETS, 7), all_words());
  wait_idle();
  maint_go(MAINT_INV, SCOPE_ALL, 0, 0, 0);
  cycles(main_rng().range(20, 200));
  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  forget_state();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  // a go write in the first cycle after reset ends is held until init is done
  apb_rd(REG_MAINT_STATUS, st);
  checks++;
  if (st != 0) fail($sformatf("MAINT_STATUS %08h after reset", st));
  apb_rd(REG_IRQ_STATUS, d);
  checks++;
  if (d[IRQ_MAINT_DONE]) fail("IRQ_MAINT_DONE set by a command abandoned at reset");
  wait_links();
  for (int i = 0; i < 8; i++) wr(a, line_at(i % NS, i % NUM_SETS, 7), wbit(i));
  wait_idle();

  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  forget_state();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  maint_run("clean all right after reset", MAINT_CLEAN, SCOPE_ALL, 0, 0, 0, 1, 0);
  for (int i = 0; i < 8; i++) rd(a, line_at(i % NS, i % NUM_SETS, 7), all_words());
  wait_idle();

  // an invalidate all from the first cycle after reset, with writes as soon
  // as the links are up; a quiet clean then leaves every word in memory
  rst_n = 0;
  u_net.observe = 0;
  cycles(2);
  forget_state();
  cycles(6);
  @(negedge clk);
  rst_n = 1;
  u_net.observe = 1;
  fork
    maint_run("invalidate all right after reset under writes", MAINT_INV, SCOPE_ALL, 0, 0, 0, 0, 0);
    begin
      wait_links();
      for (int i = 0; i < 8; i++) wr(a, line_at(i % NS, i % NUM_SETS, 7), wbit(i + 1));
    end
  join
  wait_idle();
  maint_run("clean all after the writes", MAINT_CLEAN, SCOPE_ALL, 0, 0, 0, 1, 0);
  for (int i = 0; i < 8; i++)
    expect_mem_line("clean all after the writes", line_at(i % NS, i % NUM_SETS, 7));
endtask

// ---------------------------------------------------------------------------
// test_maint_walk_random, test_maint_walk_shared: walks under traffic
// ---------------------------------------------------------------------------
// MESI evictions are left out of the traffic while commands run, because
// shn_mesi_tu's answer to an RvkO or forward that crosses its ReqWB is a
// known failure of test_random. A forward for part of a MESI line also makes
// the unit write the rest back, so with apart set the MESI clients work on
// lines of their own, which other clients never touch. The shared variant
// runs every client on one pool.
bit walk_on = 0;
bit walk_apart = 1;
bit walk_extend = 0;

// Clients go on past their ops while walk_extend is set, so every command
// still meets traffic on builds where a walk of all lasts long.
task automatic walk_traffic(int ops, int lines, int sets);
  int left [NC];
  bit more;
  make_pool(lines, sets);
  for (int c = 0; c < NC; c++) left[c] = ops;
  do begin
    @(negedge clk);
    more = walk_extend;
    for (int c = 0; c < NC; c++) begin
      if (left[c] <= 0 && walk_extend) left[c] = 1;
      if (left[c] > 0 && cmd_q[c].size() < 4) begin
        random_cmd(c, 1);
        if (c < NUM_MESI && cmd_q[c][$].kind == CMD_EVICT) cmd_q[c][$].kind = CMD_READ;
        if (c < NUM_MESI && walk_apart && cmd_q[c][$].kind != CMD_FENCE)
          cmd_q[c][$].laddr = line_at(
              c % NS, (c + 3 * client_rng(c).range(3)) % NUM_SETS, 70 + client_rng(c).range(2)
          );
        left[c]--;
      end
      if (left[c] > 0) more = 1;
    end
  end while (more);
  wait_idle();
endtask

task automatic test_maint_walk_shared();
  walk_apart = 0;
  test_maint_walk_random();
endtask

// commands run under traffic, by action and scope
int walk_count[MAINT_INV+1][SCOPE_ALL+1];

function automatic bit walk_all_seen();
  foreach (walk_count[action, scope])
  if (action >= MAINT_CLEAN && walk_count[action][scope] == 0) return 0;
  return 1;
endfunction

function automatic string command_name(int action, int scope);
  case (scope)
    SCOPE_ADDR:   return {act_name(action), " by address"};
    SCOPE_SETWAY: return {act_name(action), " by set and way"};
    default:      return {act_name(action), " all"};
  endcase
endfunction

task automatic test_maint_walk_random();
  int ops = 300;
  int done_cmds = 0;
  string counts = "";
  longint unsigned f0 = n_maint_fwd;
  void'($value$plusargs("ops=%d", ops));
  walk_extend = 1;
  fork
    walk_traffic(ops, 24, NUM_SETS < 8 ? NUM_SETS : 8);
    begin
      walk_on = 1;
      for (int k = 0; walk_on && k < 40; k++) begin
        // the first two are an invalidate all and a clean all
        int action = (k < 2) ? MAINT_INV - k : maint_rng.range(MAINT_CLEAN, MAINT_INV);
        int scope = (k < 2) ? SCOPE_ALL : maint_rng.range(0, 2);
        bit [45:0] la = pool.size() > 0 ? pool[maint_rng.range(pool.size()-1)] : 0;
        logic [31:0] st;
        cycles(maint_rng.range(0, 20));
        maint_go(action, scope, la, int'(set_of(la)), maint_rng.range(NUM_WAYS - 1));
        maint_wait($sformatf("command %0d action %0d scope %0d under traffic", k, action, scope), 0,
                   st);
        checks++;
        if (st[MST_ERROR] || st[MST_REFUSED])
          fail($sformatf("command %0d: MAINT_STATUS %08h", k, st));
        done_cmds++;
        walk_count[action][scope]++;
        if (walk_all_seen()) walk_extend = 0;
        @(negedge clk);
        if (all_idle()) walk_on = 0;
      end
      walk_extend = 0;
    end
  join

  // every action and scope must have met traffic
  for (int action = MAINT_CLEAN; action <= MAINT_INV; action++) begin
    for (int scope = SCOPE_ADDR; scope <= SCOPE_ALL; scope++) begin
      if (counts != "") counts = {counts, ", "};
      counts = {counts, command_name(action, scope), $sformatf(" %0d", walk_count[action][scope])};
      checks++;
      if (walk_count[action][scope] == 0)
        fail($sformatf(
             "no %s ran under traffic in %0d commands", command_name(action, scope), done_cmds));
    end
  end
  figure = $sformatf(
      "%0d commands under traffic (%s), %0d maintenance RvkO and Inv",
      done_cmds,
      counts,
      n_maint_fwd - f0
  );

  // a clean of everything, then memory must hold every word the model has
  wait_idle();
  maint_run("clean all after the traffic", MAINT_CLEAN, SCOPE_ALL, 0, 0, 0, 1, 0);
  wait_idle();
  foreach (touched_lines[la]) begin
    expect_unowned("clean all after the traffic", 46'(la), 0);
    expect_mem_line("clean all after the traffic", 46'(la));
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_walk_rate: walk speed over ways that need nothing
// ---------------------------------------------------------------------------
task automatic test_maint_walk_rate();
  longint unsigned t0, t1;
  int limit = NUM_SETS * NUM_WAYS * ((MAINT_INFLIGHT == 4) ? 4 : 8);
  logic [31:0] st;
  real per_way;
  // clean lines in a few sets, so the walk meets valid ways that need nothing
  for (int i = 0; i < 8; i++) rd(acc_id(0), line_at(i % NS, i % NUM_SETS, 9), wbit(0));
  wait_idle();
  u_apb.write(REG_MAINT_CMD, maint_word(MAINT_CLEAN, SCOPE_ALL));
  t0 = shn_tb_pkg::cycle;
  do
    u_apb.read(REG_MAINT_STATUS, st);
  while (st[MST_BUSY] && shn_tb_pkg::cycle - t0 < longint'(maint_limit()));
  t1 = shn_tb_pkg::cycle;
  checks++;
  if (!st[MST_DONE]) fail($sformatf("clean all over clean lines not done (MAINT_STATUS %08h)", st));
  per_way = real'(t1 - t0) / real'(NUM_SETS * NUM_WAYS);
  figure = $sformatf(
      "%0d cycles for %0d ways per slice, %.2f cycles per way (limit %0d)",
      t1 - t0,
      NUM_SETS * NUM_WAYS,
      per_way,
      (MAINT_INFLIGHT == 4) ? 4 : 8
  );
  if (t1 - t0 > longint'(limit)) figure_fail = 1;
  apb_wr(REG_IRQ_STATUS, 32'd1 << IRQ_MAINT_DONE);
endtask

// ---------------------------------------------------------------------------
// test_race_amo_parked: payload requests parked behind a revoking atomic
// ---------------------------------------------------------------------------
localparam int PK_AMO = 0;
localparam int PK_ODATA = 1;
localparam int PK_WB = 2;
localparam int PK_WT = 3;
localparam int PK_AMO2 = 4;
localparam int PK_WTL = 5;
localparam int PK_KINDS = 6;

function automatic string pk_name(int kind);
  case (kind)
    PK_AMO:   return "ReqWT+data";
    PK_ODATA: return "ReqO+data";
    PK_WB:    return "owner ReqWB";
    PK_AMO2:  return "ReqWT+data, behind a second atomic of the requester";
    PK_WTL:   return "ReqWT of the line, then an atomic on the owner's other word";
    default:  return "ReqWT";
  endcase
endfunction

function automatic bit [63:0] pair_get(bit [45:0] la, int w, bit size);
  return size ? {sh_get(la, w + 1), sh_get(la, w)} : {32'd0, sh_get(la, w)};
endfunction

// Every round: a owns the atomic's words and one more and has written them,
// b's atomic revokes them, and a payload request to the same words arrives
// once the RvkO is on the link, so it parks behind the atomic's hold. Three
// rounds in four also run a clean or an invalidate of the line, or of all,
// at a random offset or, in odd rounds, once the RvkO is on the link while
// the owner holds its answer. In one kind the parked request is a ReqWT of
// every word, and a fourth client's atomic on the owner's other word follows
// it, so that atomic must not pass the parked ReqWT and revoke on its own.
// The final values are computed here.
task automatic test_race_amo_parked();
  int a = acc_id(0), c = acc_id(2), d = acc_id(3);
  int set = 34 % NUM_SETS;
  int rounds = 48;
  void'($value$plusargs("ops=%d", rounds));
  for (int k = 0; k < rounds; k++) begin
    bit [45:0] la = line_at(k % NS, set, (k / NS) % 3);
    int kind = (NUM_ACC < 3) ? PK_WB : (NUM_ACC < 4 && k % PK_KINDS == PK_WTL) ? PK_WT : k % PK_KINDS;
    int with_maint = (k / PK_KINDS) % 4;
    int m_action = (with_maint == 1 || (with_maint == 3 && k % 8 < 4)) ? MAINT_CLEAN : MAINT_INV;
    int b = (NUM_GPU > 0 && k % 3 == 1) ? gpu_id(k) : acc_id(1);
    bit size = ((k / 3) % 2) ? AMO_SIZE_64 : AMO_SIZE_32;
    int w = size ? 2 * ((k / 2) % (WORDS / 2)) : (3 * k) % WORDS;
    bit [31:0] am = size ? (wbit(w) | wbit(w + 1)) : wbit(w);
    int wx = (w + 2) % WORDS;
    bit [31:0] om = am | wbit(wx);
    bit [2:0] op = 3'(k % 7), op2 = 3'((k + 3) % 7);
    bit [63:0]
        opd = {main_rng().next(), main_rng().next()}, opd2 = {main_rng().next(), main_rng().next()};
    bit [63:0] cmp, cmp2, want, v0, got;
    bit [31:0] wt_val = main_rng().next();
    bit [31:0] x_want, y_want;
    int wy = (w + 5) % WORDS;
    cmd_t line_wr = cmd_new(main_rng(), CMD_WRITE, la, all_words());
    bit [63:0] x_amo;
    longint unsigned r0;
    int n = 0;
    string what = $sformatf(
        "round %0d: %0d-bit atomic parking %s%s%s",
        k,
        size ? 64 : 32,
        pk_name(
            kind
        ),
        (with_maint == 0) ? "" : (m_action == MAINT_CLEAN) ? " with a clean" : " with an invalidate",
        (with_maint == 3) ? " of all" : ""
    );

    ownd(a, la, om);
    fence(a);
    lwr(a, la, om);
    wait_idle();

    // expected words after both requests, from the owner's values
    v0 = pair_get(la, w, size);
    x_want = sh_get(la, wx);
    y_want = amo_apply(op2, AMO_SIZE_32, {32'd0, sh_get(la, wy)}, opd2, {32'd0, sh_get(la, wy)}) &
        32'hFFFF_FFFF;
    cmp = (k % 2) ? v0 : ~v0;
    want = amo_apply(op, size, v0, opd, cmp);
    cmp2 = (k % 4 < 2) ? want : opd2;
    case (kind)
      PK_AMO, PK_AMO2: want = amo_apply(op2, size, want, opd2, cmp2);
      PK_WT: want = size ? {want[63:32], wt_val} : {32'd0, wt_val};
      PK_WTL: want = size ? {line_wr.data[w+1], line_wr.data[w]} : {32'd0, line_wr.data[w]};
      default: ;
    endcase

    // the atomic on wx comes after the line write, or before it and is overwritten
    x_amo = amo_apply(op, AMO_SIZE_32, {32'd0, line_wr.data[wx]}, opd2, {32'd0, line_wr.data[wx]});

    knob_fwd_delay[a] = (with_maint != 0 && k % 2) ? main_rng().range(30, 60) :
        main_rng().range(0, 60);
    delay_b = main_rng().range(0, 30);
    delay_c = main_rng().range(2, 20);
    delay_d = (k % 2) ? main_rng().range(0, 8) : main_rng().range(0, 60);
    r0 = n_rvk;
    mark();
    fork
      begin
        amo(b, la, w, op, size, opd, cmp);
        if (kind == PK_AMO2) amo(b, la, wy, op2, AMO_SIZE_32, opd2, {32'd0, sh_get(la, wy)});
      end
      begin
        while (n_rvk == r0 && n++ < 4000) @(negedge clk);
        cycles(delay_b);
        case (kind)
          PK_AMO, PK_AMO2: amo(c, la, w, op2, size, opd2, cmp2);
          PK_ODATA: ownd(c, la, am);
          PK_WB:    wb(a, la, om);
          PK_WTL: begin
              cmd_maker::push(c, line_wr);
              cycles(delay_c);
              amo(d, la, wx, op, AMO_SIZE_32, opd2, {32'd0, line_wr.data[wx]});
            end
          default:  cmd_maker::put_word(c, la, w, wt_val);
        endcase
      end
      begin
        int n2 = 0;
        if (with_maint != 0) begin
          if (k % 2) begin
            while (n_rvk == r0 && n2++ < 4000) @(negedge clk);
            cycles(delay_d);
          end else begin
            cycles(delay_d);
          end
          maint_run(what, m_action, (with_maint == 3) ? SCOPE_ALL : SCOPE_ADDR, la, 0, 0, 0, 0);
        end
      end
    join
    wait_idle();
    knob_fwd_delay[a] = 0;
    checks++;
    if (n_rvk == r0) fail($sformatf("%s: no RvkO for the atomic", what));

    // only the atomic's RvkO when no command ran: the parked request finds its words unowned
    if (with_maint == 0) expect_msgs(what, (kind == PK_WTL) ? 2 : 1, (kind == PK_WTL) ? 2 : 1, 0);

    // the parked request saw the atomic's result
    checks++;
    if (pair_get(la, w, size) != want)
      fail($sformatf(
           "%s: line %0h word %0d holds %0h, expected %0h", what, la, w, pair_get(la, w, size), want
           ));
    // a command after the ReqO+data may have revoked it again
    checks++;
    if (kind == PK_ODATA) begin
      for (int i = 0; i < 2; i++)
      if (am[(w+i)%WORDS] && own_get(
              la, w + i
          ) != c && !(with_maint != 0 && own_get(
              la, w + i
          ) < 0))
        fail($sformatf(
             "%s: line %0h word %0d owned by %0d, the parked ReqO+data's sender is %0d",
             what,
             la,
             w + i,
             own_get(
                 la, w + i
             ),
             c
             ));
    end else begin
      for (int i = 0; i < 2; i++)
      if (am[(w+i)%WORDS] && own_get(la, w + i) >= 0)
        fail($sformatf(
             "%s: line %0h word %0d still owned by %0d after the atomic",
             what,
             la,
             w + i,
             own_get(
                 la, w + i
             )
             ));
    end
    checks++;
    if (kind == PK_WTL) begin
      if (sh_get(la, wx) != line_wr.data[wx] && sh_get(la, wx) != x_amo[31:0])
        fail($sformatf(
             "%s: line %0h word %0d holds %08h, the line write %08h or the atomic after it %08h expected",
             what,
             la,
             wx,
             sh_get(
                 la, wx
             ),
             line_wr.data[wx],
             x_amo[31:0]
             ));
    end else if (sh_get(la, wx) != x_want) begin
      fail($sformatf("%s: line %0h word %0d, not named by the atomic, changed", what, la, wx));
    end
    checks++;
    if (kind == PK_AMO2 && sh_get(la, wy) != y_want)
      fail($sformatf(
           "%s: line %0h word %0d holds %08h after the second atomic, computed %08h",
           what,
           la,
           wy,
           sh_get(
               la, wy
           ),
           y_want
           ));

    // owners write back, then a quiet clean puts every word in memory
    for (int i = 0; i < NC; i++) cmd_maker::put(i, CMD_FLUSH, 0, 0);
    wait_idle();
    maint_run({what, ", clean after the flush"}, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
    wait_idle();
    expect_unowned(what, la, 0);
    expect_mem_line(what, la);
    got = size ? {mem_peek_word(la, w + 1), mem_peek_word(la, w)} : {32'd0, mem_peek_word(la, w)};
    checks++;
    if (got != want)
      fail($sformatf(
           "%s: memory of line %0h word %0d holds %0h, computed %0h", what, la, w, got, want));
    rd(acc_id(1), la, all_words());
    wait_idle();
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_gpu_acquire: a command meets GPU acquires and MESI sharers
// ---------------------------------------------------------------------------
// A GPU-written line is shared by both MESI clients and cached by a GPU L1.
// An invalidate (every fourth round a clean) by address then races an
// acquire and reload by that GPU, and in some rounds a GPU store that sends
// Inv to the sharers, a MESI re-read or a MESI write. Rounds without a racing
// write check memory as soon as the command is done.
task automatic test_maint_gpu_acquire();
  int set = 35 % NUM_SETS;
  int wr_lat = g_mem[0].u_mem.wr_lat;
  if (NUM_GPU < 2 || NUM_MESI < 2 || !SHARERS_EN) begin
    fail("test needs two GPU and two MESI clients and the sharer directory");
    return;
  end
  for (int k = 0; k < 24; k++) begin
    bit [45:0] la = line_at(k % NS, set, (k / NS) % 4);
    int g = gpu_id(k), h = gpu_id(k + 1);
    int action = (k % 4 == 3) ? MAINT_CLEAN : MAINT_INV;
    int w = (5 * k) % WORDS;
    int race = (k / 4) % 3;
    bit writes = (race == 1) || (k % 2 == 1);
    string what = $sformatf(
        "round %0d: %s meeting a GPU acquire%s%s",
        k,
        act_name(
            action
        ),
        (race == 1) ? " and a MESI write" : (race == 2) ? " and a MESI read" : "",
        (k % 2) ? " and a GPU store" : ""
    );
    bit [31:0] shr;

    wr(h, la, wbit(w) | wbit((w + 7) % WORDS));
    cmd_maker::put(h, CMD_RELEASE, 0, 0);
    wait_idle();
    rd(mesi_id(0), la, wbit(0));
    rd(mesi_id(1), la, wbit(1));
    rd(g, la, all_words());
    wait_idle();
    shr = shr_get(la);
    checks++;
    if (shr != 32'h3) fail($sformatf("%s: sharers %0h before the command", what, shr));

    delay_a = main_rng().range(0, 16);
    delay_b = main_rng().range(0, 16);
    delay_c = main_rng().range(0, 16);
    fork
      begin
        cycles(delay_a);
        maint_run(what, action, SCOPE_ADDR, la, 0, 0, 0, 0);
      end
      begin
        cycles(delay_b);
        if (k % 2) begin
          wr(h, la, wbit((w + 3) % WORDS));
          cmd_maker::put(h, CMD_RELEASE, 0, 0);
        end
        cmd_maker::put(g, CMD_ACQUIRE, 0, 0);
        rd(g, la, all_words());
      end
      begin
        cycles(delay_c);
        if (race == 1) wr(mesi_id(1), la, wbit((w + 5) % WORDS));
        if (race == 2) rd(mesi_id(0), la, all_words());
      end
    join
    wait_idle();

    if (!writes) begin
      expect_mem_line(what, la);
      checks++;
      if (action == MAINT_INV && race == 0 && (shr_get(la) != 0 || bel_s.exists(longint'(la))))
        fail($sformatf(
             "%s: sharers %0h left after an invalidate with no racing ReqS", what, shr_get(la)));
    end

    // a later acquire must see every write, and memory every word after a quiet clean
    cmd_maker::put(g, CMD_ACQUIRE, 0, 0);
    rd(g, la, all_words());
    for (int i = 0; i < NUM_MESI; i++) cmd_maker::put(mesi_id(i), CMD_FLUSH, 0, 0);
    wait_idle();

    // on slice 0 the write response comes late, and done must still wait for it
    if (home_of(la) == 0) g_mem[0].u_mem.wr_lat = 150;
    maint_run({what, ", clean after the race"}, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
    g_mem[0].u_mem.wr_lat = wr_lat;
    wait_idle();
    expect_unowned({what, ", clean after the race"}, la, 0);
    expect_mem_line({what, ", clean after the race"}, la);
  end
endtask

// ---------------------------------------------------------------------------
// test_maint_vb_park: a clean's writeback pass parks for a victim buffer
// ---------------------------------------------------------------------------
// Every victim buffer of slice 0 holds a dirty victim whose W beats memory
// does not take. A GPU store to the clean's line is accepted before the go
// write, but its DataPull is held back, so it passes T3 after the clean's
// revocation and parks on the clean's hold while the clean waits for a
// buffer. The clean's replay must not wait for that older parked store.
function automatic int mnt_vb_parked(bit [45:0] la);
  for (int t = 0; t < NUM_TRACKERS; t++)
  if (u_dut.g_slice[0].u_slice.u_trk.u_room.g_room[2].sleep_q[t] &&
          u_dut.g_slice[0].u_slice.u_trk.u_ent.mnt_vec[t] &&
          46'(u_dut.g_slice[0].u_slice.u_trk.u_ent.laddr_q[t]) == la)
    return t;
  return -1;
endfunction

function automatic bit trk_parked_on(int t, int holder);
  logic [3:0] st = u_dut.g_slice[0].u_slice.u_trk.u_ent.st_q[t];
  return st == u_dut.g_slice[0].u_slice.u_trk.u_ent.TS_PARK && u_dut.g_slice[0].u_slice.u_trk.u_ent.dep_q[t][holder];
endfunction

function automatic int find_req(int c, bit [45:0] la, bit [2:0] op);
  foreach (reqs[rk])
  if (reqs[rk].client == c && reqs[rk].laddr == la && reqs[rk].op == op) return rk;
  return -1;
endfunction

task automatic test_maint_vb_park();
  int a = acc_id(0), b = acc_id(1), g = gpu_id(0);
  int set = 36 % NUM_SETS, vset = 37 % NUM_SETS;
  int ready = g_mem[0].u_mem.ready_pct;
  if (NUM_GPU < 1) begin
    fail("test needs a GPU client");
    return;
  end
  for (int k = 0; k < 4; k++) begin
    bit [45:0] la = line_at(0, set, k);
    int w = (3 * k) % WORDS, w2 = (3 * k + 5) % WORDS;
    bit [31:0] old_w2, own_w;
    int w0, rk = -1;
    longint t_park = -1, t_write = -1, t_store = -1;
    int mt = -1;
    logic [31:0] st;
    string what = $sformatf("round %0d: clean parked for a victim buffer", k);

    // dirty lines in every way of the victim set, and an owned word in the clean's line
    for (int i = 0; i < NUM_WAYS; i++) wr(b, line_at(0, vset, 100 * k + i), all_words());
    ownd(a, la, wbit(w));
    fence(a);
    lwr(a, la, wbit(w));
    wait_idle();
    old_w2 = sh_get(la, w2);
    own_w = sh_get(la, w);
    w0 = wr_count(la);

    // misses to the victim set take every buffer, none is freed without W beats
    g_mem[0].u_mem.ready_pct = 0;
    for (int i = 0; i < NUM_WAYS; i++) rd(b, line_at(0, vset, 100 * k + 50 + i), wbit(0));
    cycles(300);

    // the store takes its tracker first, then waits for its payload
    u_net.hold_c[g][1] = 1;
    wr(g, la, wbit(w2));
    for (int n = 0; n < 2000 && rk < 0; n++) begin
      @(posedge clk);
      rk = find_req(g, la, REQ_WT);
      if (rk >= 0 && reqs[rk].t_acc < 0) rk = -1;
    end
    checks++;
    if (rk < 0) fail($sformatf("%s: GPU store to line %0h never accepted", what, la));
    cycles(40);
    maint_go(MAINT_CLEAN, SCOPE_ADDR, la, 0, 0);

    for (int n = 0; n < 4000 && t_park < 0; n++) begin
      @(posedge clk);
      mt = mnt_vb_parked(la);
      if (mt >= 0) t_park = longint'(shn_tb_pkg::cycle);
    end
    checks++;
    if (t_park < 0)
      fail($sformatf("%s: the clean's writeback pass never waited for a victim buffer", what));
    else $display("%s: clean of line %0h waits for a victim buffer at cycle %0d", what, la, t_park);

    // the store's payload arrives while the clean holds the line
    u_net.hold_c[g][1] = 0;
    cycles(300);
    checks++;
    if (rk >= 0 && reqs.exists(rk) && reqs[rk].committed)
      fail($sformatf("%s: GPU store acted on line %0h while the clean held it", what, la));
    checks++;
    if (rk >= 0 && mt >= 0 && reqs.exists(rk) && reqs[rk].pulled) begin
      if (!trk_parked_on(reqs[rk].trk, mt))
        fail($sformatf(
             "%s: GPU store on tracker %0d is not parked behind the clean on tracker %0d",
             what,
             reqs[rk].trk,
             mt
             ));
      else
        $display(
            "%s: GPU store on tracker %0d parked behind the clean on tracker %0d",
            what,
            reqs[rk].trk,
            mt
        );
    end else begin
      fail($sformatf("%s: GPU store was never pulled", what));
    end
    checks++;
    if (wr_count(la) != w0)
      fail($sformatf("%s: line %0h written before any victim buffer was free", what, la));

    // memory takes the writes again, and the clean must go ahead of the parked store
    g_mem[0].u_mem.ready_pct = ready;
    for (int n = 0; n < 20000 && (t_write < 0 || t_store < 0); n++) begin
      @(posedge clk);
      if (t_write < 0 && wr_count(la) != w0) begin
        t_write = longint'(shn_tb_pkg::cycle);
        checks++;
        if (mem_peek_word(la, w2) != old_w2 || mem_peek_word(la, w) != own_w)
          fail($sformatf(
               "%s: clean wrote %08h %08h to words %0d and %0d, expected %08h %08h",
               what,
               mem_peek_word(
                   la, w
               ),
               mem_peek_word(
                   la, w2
               ),
               w,
               w2,
               own_w,
               old_w2
               ));
      end
      if (t_store < 0 && rk >= 0 && (!reqs.exists(rk) || reqs[rk].committed))
        t_store = reqs.exists(rk) ? reqs[rk].t_commit : longint'(shn_tb_pkg::cycle);
    end
    checks++;
    if (t_write < 0 || t_store < 0 || t_store < t_write)
      fail($sformatf(
           "%s: clean write at cycle %0d, store committed at cycle %0d", what, t_write, t_store));
    maint_wait(what, 0, st);
    checks++;
    if (st[MST_ERROR] || st[MST_REFUSED]) fail($sformatf("%s: MAINT_STATUS %08h", what, st));
    wait_idle();

    // a quiet clean then puts the store in memory
    cmd_maker::put(a, CMD_FLUSH, 0, 0);
    wait_idle();
    maint_run({what, ", quiet clean"}, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0, 1, 0);
    wait_idle();
    expect_unowned(what, la, 0);
    expect_mem_line(what, la);
  end
endtask

`SHN_TB_TEST("test_maint_addr", test_maint_addr)
`SHN_TB_TEST("test_maint_setway", test_maint_setway)
`SHN_TB_TEST("test_maint_all", test_maint_all)
`SHN_TB_TEST("test_maint_race", test_maint_race)
`SHN_TB_TEST("test_maint_busy", test_maint_busy)
`SHN_TB_TEST("test_maint_ecc", test_maint_ecc)
`SHN_TB_TEST("test_maint_reset", test_maint_reset)
`SHN_TB_TEST("test_maint_walk_random", test_maint_walk_random)
`SHN_TB_TEST("test_maint_walk_rate", test_maint_walk_rate)
`SHN_TB_TEST("test_maint_walk_shared", test_maint_walk_shared)
`SHN_TB_TEST("test_err_owned_data", test_err_owned_data)
`SHN_TB_TEST("test_wb_during_fill", test_wb_during_fill)
`SHN_TB_TEST("test_evict_shared_mesi", test_evict_shared_mesi)
`SHN_TB_TEST("test_wb_dirty_only_written", test_wb_dirty_only_written)
`SHN_TB_TEST("test_race_amo_parked", test_race_amo_parked)
`SHN_TB_TEST("test_maint_gpu_acquire", test_maint_gpu_acquire)
`SHN_TB_TEST("test_maint_vb_park", test_maint_vb_park)
