// ============================================================================
// shn_tb_tests_errinj.svh : random traffic with injected array errors
// ============================================================================

// ---------------------------------------------------------------------------
// Injection record
// ---------------------------------------------------------------------------
typedef struct {
  bit [45:0] laddr;
  int        word;
  int        slice;
  bit        ue;
  int        bit0;
  int        bit1;
  int        round;
} errinj_t;

errinj_t errinj_log[$];
bit errinj_used[longint];
int errinj_skipped = 0;
int errinj_probes = 0;
rand_stream errinj_rng;

// A tracker can still write the array some cycles after its response (the
// install pass of a ReqV miss, for one), and a row write would undo a flip
// that landed between its read and its write. A line is therefore injected
// only after it has had no request queued or in flight for this many cycles.
localparam int ERRINJ_QUIET = 400;

function automatic bit errinj_line_busy(bit [45:0] la);
  foreach (reqs[rk]) if (reqs[rk].laddr == la) return 1;
  for (int c = 0; c < NC; c++) foreach (cmd_q[c][i]) if (cmd_q[c][i].laddr == la) return 1;
  return 0;
endfunction

// Only unowned granules with a known value are injected. An owned word holds
// its owner ID in the array, which the door cannot find by value, and a
// granule already lost has no value to search for.
function automatic bit errinj_granule_ok(bit [45:0] la, int g);
  if (errinj_used.exists(wkey(la, g)) || gran_lost(la, 2 * g)) return 0;
  for (int k = 0; k < 2; k++) begin
    longint key = wkey(la, 2 * g + k);
    if (own_get(la, 2 * g + k) >= 0 || bel_own.exists(key)) return 0;
    if (sh_unknown.exists(key) || pois_exact.exists(key) || own_vote_void.exists(key)) return 0;
  end
  return 1;
endfunction

// search every data-bank row for a value, without failing on a miss
task automatic errinj_find(bit [31:0] value, output int hits);
  door_cmd_t c;
  door_id = -1;
  door_hits.delete();
  c.kind = DOOR_FIND;
  c.pattern = value;
  c.row = 0;
  c.pos = 0;
  c.mask = '0;
  foreach (door_path[i]) door_push(i, c);
  cycles(2);
  hits = door_hits.size();
  if (hits == 1) begin
    door_id  = door_hits[0].door;
    door_row = door_hits[0].row;
    door_pos = door_hits[0].pos;
  end
endtask

// ---------------------------------------------------------------------------
// One injection
// ---------------------------------------------------------------------------
// The line is taken out of the random pool while it drains, so the flip is
// ordered against every request to it. Other lines keep their traffic.
task automatic errinj_one(int round, int delay);
  cycles(delay);
  for (int tries = 0; tries < 16; tries++) begin
    bit [45:0] la = pool[errinj_rng.range(pool.size()-1)];
    int g = errinj_rng.range(WORDS / 2 - 1);
    int w = 2 * g + int'(errinj_rng.range(1));
    bit ue = errinj_rng.chance(50);
    int b0 = errinj_rng.range(31);
    int b1 = (b0 + 1 + int'(errinj_rng.range(30))) % 32;
    int quiet = 0;
    int hits;
    errinj_t e;
    if (pool_hold.exists(longint'(la)) || !errinj_granule_ok(la, g)) continue;
    pool_hold[longint'(la)] = 1;
    while (quiet < ERRINJ_QUIET) begin
      @(negedge clk);
      quiet = errinj_line_busy(la) ? 0 : quiet + 1;
    end

    // a value found other than once is a line not yet filled or a repeat
    if (errinj_granule_ok(la, g)) errinj_find(sh_get(la, w), hits);
    else hits = 0;
    if (hits != 1) begin
      pool_hold.delete(longint'(la));
      errinj_skipped++;
      continue;
    end

    flip_bits(b0, ue ? b1 : -1);
    e.laddr = la;
    e.word  = w;
    e.slice = home_of(la);
    e.ue    = ue;
    e.bit0  = b0;
    e.bit1  = ue ? b1 : -1;
    e.round = round;
    errinj_log.push_back(e);
    errinj_used[wkey(la, g)] = 1;

    // The data of an uncorrectable granule is not specified, so both words
    // are unknown until written again.
    if (ue) begin
      pois_gran[wkey(la, g)] = 1;
      sh_unknown[wkey(la, 2*g)] = 1;
      sh_unknown[wkey(la, 2*g+1)] = 1;
    end
    note($sformatf(
         "round %0d: %s error in line %0h word %0d (slice %0d, bits %0d %0d)",
         round,
         ue ? "uncorrectable" : "corrected",
         la,
         w,
         e.slice,
         b0,
         e.bit1
         ));
    pool_hold.delete(longint'(la));
    return;
  end
  errinj_skipped++;
endtask

// ---------------------------------------------------------------------------
// Register checks
// ---------------------------------------------------------------------------
task automatic errinj_arm_all();
  for (int s = 0; s < NS; s++) ecc_arm(s);
endtask

// index of an injection of the kind in slice s that the capture names, or -1
function automatic int errinj_named(int s, bit ue, int round, bit [63:0] ba, int gran);
  foreach (errinj_log[i]) begin
    if (errinj_log[i].slice != s || errinj_log[i].ue != ue) continue;
    if (!ue && errinj_log[i].round != round) continue;
    if (line_byte_addr(errinj_log[i].laddr) == ba && errinj_log[i].word / 2 == gran) return i;
  end
  return -1;
endfunction

// After the traffic of a round, every count and capture must come from an
// injected granule. A corrected error lives only in its own round, because
// the probe repairs it, and an uncorrectable one can be read in any later
// round while its granule stays lost.
task automatic errinj_check_round(int round, output bit ce_any, output bit ue_any);
  ce_any = 0;
  ue_any = 0;
  for (int s = 0; s < NS; s++) begin
    for (int kind = 0; kind < 2; kind++) begin
      bit ue = kind == 1;
      bit may = 0;
      logic [31:0] cnt, info, lo, hi;
      bit [63:0] ba;
      string what = ue ? "ECC_UE" : "ECC_CE";
      foreach (errinj_log[i])
      if (errinj_log[i].slice == s && errinj_log[i].ue == ue && (ue || errinj_log[i].round == round))
        may = 1;
      apb_rd(sreg(s, ue ? SREG_ECC_UE_CNT : SREG_ECC_CE_CNT), cnt);
      apb_rd(sreg(s, ue ? SREG_ECC_UE_INFO : SREG_ECC_CE_INFO), info);
      apb_rd(sreg(s, ue ? SREG_ECC_UE_ADDR_LO : SREG_ECC_CE_ADDR_LO), lo);
      apb_rd(sreg(s, ue ? SREG_ECC_UE_ADDR_HI : SREG_ECC_CE_ADDR_HI), hi);
      ba = {hi, lo};
      checks++;
      if (!may && cnt != 0)
        fail($sformatf(
             "round %0d: slice %0d %s_CNT %0d with no such error injected", round, s, what, cnt));
      checks++;
      if ((cnt != 0) != info[31])
        fail($sformatf("round %0d: slice %0d %s_CNT %0d with INFO %08h", round, s, what, cnt, info
             ));
      if (info[31] && errinj_named(s, ue, round, ba, int'(info[4:0])) < 0)
        fail($sformatf(
             "round %0d: slice %0d %s capture names line address %0h granule %0d, not injected",
             round,
             s,
             what,
             ba,
             info[4:0]
             ));
      if (cnt != 0) begin
        if (ue) ue_any = 1;
        else ce_any = 1;
        note($sformatf("round %0d: slice %0d %s_CNT %0d", round, s, what, cnt));
      end
    end
  end

  // the irq output is the OR of both enabled bits, so the bits are read alone
  begin
    logic [31:0] status;
    apb_rd(REG_IRQ_STATUS, status);
    checks++;
    if (status[IRQ_ECC_CE] != ce_any || status[IRQ_ECC_UE] != ue_any)
      fail($sformatf(
           "round %0d: IRQ_STATUS %08h, expected ECC_CE %0d and ECC_UE %0d",
           round,
           status,
           ce_any,
           ue_any
           ));
  end
endtask

// one ReqV of the word on a quiet home is one data-array operation
task automatic errinj_probe_one(errinj_t e);
  int p = acc_id(0);
  int g = e.word / 2;
  errinj_probes++;
  ecc_arm(e.slice);
  cmd_maker::put(p, CMD_DROP_S, e.laddr, 0);
  rd(p, e.laddr, wbit(e.word));
  wait_idle();
  expect_capture(e.ue ? "probe ECC_UE" : "probe ECC_CE", e.slice, e.ue, e.laddr, 1, g, -1);
  expect_reg(e.ue ? "probe ECC_CE_CNT" : "probe ECC_UE_CNT", sreg(
             e.slice, e.ue ? SREG_ECC_CE_CNT : SREG_ECC_UE_CNT), 0);
  expect_irq(e.ue ? IRQ_ECC_UE : IRQ_ECC_CE, 1);
endtask

// ---------------------------------------------------------------------------
// Probes
// ---------------------------------------------------------------------------
// A corrected error still in the array is read once and then repaired
// through the door. A granule that the model holds lost is read once through
// an unowned word. Granules written whole since, or owned in both words, are
// not probed.
task automatic errinj_probe(int round);
  foreach (errinj_log[i]) begin
    errinj_t e = errinj_log[i];
    int g = e.word / 2;
    int hits;
    if (!e.ue) begin
      if (e.round != round || own_get(e.laddr, e.word) >= 0) continue;
      errinj_find(sh_get(e.laddr, e.word) ^ (32'd1 << e.bit0), hits);
      if (hits != 1) continue;
      errinj_probe_one(e);
      errinj_find(sh_get(e.laddr, e.word) ^ (32'd1 << e.bit0), hits);
      if (hits == 1) flip_bits(e.bit0, -1);
      continue;
    end
    if (!gran_lost(e.laddr, e.word)) continue;
    if (own_get(e.laddr, e.word) >= 0) e.word ^= 1;
    if (own_get(e.laddr, e.word) >= 0) continue;
    errinj_probe_one(e);
  end
endtask

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------
task automatic test_random_errors();
  int ops = 400, lines = 24, rounds = 8;
  int n_ce = 0, n_ue = 0;
  void'($value$plusargs("ops=%d", ops));
  void'($value$plusargs("lines=%d", lines));
  void'($value$plusargs("rounds=%d", rounds));
  errinj_rng = new("errinj");
  make_pool(lines, NUM_SETS < 8 ? NUM_SETS : 8);
  for (int r = 0; r < rounds; r++) begin
    int delay = int'(errinj_rng.range(20, 800));
    bit ce_any, ue_any;
    errinj_arm_all();
    fork
      drive_random(ops / rounds);
      errinj_one(r, delay);
    join
    wait_idle();
    errinj_check_round(r, ce_any, ue_any);
    errinj_probe(r);
  end
  foreach (errinj_log[i])
    if (errinj_log[i].ue) n_ue++;
    else n_ce++;
  checks++;
  if (errinj_log.size() == 0) fail("no error was injected");
  figure = $sformatf(
      "%0d corrected and %0d uncorrectable injected, %0d probes, %0d tries skipped",
      n_ce,
      n_ue,
      errinj_probes,
      errinj_skipped
  );
endtask

`SHN_TB_TEST("test_random_errors", test_random_errors)
