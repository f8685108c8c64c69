// ============================================================================
// shn_tb_tests_void.svh : owner IDs that vote for no client
// ============================================================================

// ---------------------------------------------------------------------------
// test_fwd_vote_void: owned words whose vote names no client
// ---------------------------------------------------------------------------
// An owned word has all 32 bits inverted through the array backdoor, so
// each of its five ID copies holds 31 minus the owner and the vote gives an
// ID of NUM_CLIENTS or more. The home must send nothing for the word, take
// it as answered NotOwner, complete the request with the word poisoned and
// log the voted ID and the tracker in PROTO_INFO. A ReqV names only such a
// word, and a ReqO+data names one such word and one word that the owner
// still has, which is forwarded as usual.

// invert every bit of the word last found
task automatic invert_word();
  door_cmd_t c;
  if (door_id < 0) return;
  c.kind = DOOR_FLIP;
  c.pattern = 0;
  c.row = door_row;
  c.mask = '0;
  c.mask[door_pos+:32] = '1;
  door_push(door_id, c);
  cycles(2);
endtask

task automatic test_fwd_vote_void();
  int a = acc_id(0), b = acc_id(1);
  int w = 6 % WORDS, u = 9 % WORDS;
  int void_id = 31 - a;
  bit [45:0] la;
  longint t0;
  int trk;
  u_net.log_en[a] = 1;
  u_net.log_en[b] = 1;
  checks++;
  if (void_id < NC) begin
    fail($sformatf("no ID of %0d or more is the inverse of client %0d in this build", NC, a));
    return;
  end

  // ReqV of one such word: nothing sent, the word unowned and poisoned
  la = line_at(0, 27 % NUM_SETS, 0);
  dirty_line(b, la, w);
  find_word(la, w);
  ownd(a, la, wbit(w));
  fence(a);
  wait_idle();
  invert_word();
  own_vote_void[wkey(la, w)] = 1;
  vote_void_trk = -1;
  proto_arm(0);
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, wbit(w));
  expect_msgs("ReqV of a word voting for no client", 0, 0, 0);
  expect_got_poison("ReqV of a word voting for no client", b, DAT_RSPV, t0, w / 2, 1);
  expect_owner("ReqV of a word voting for no client", la, wbit(w), -1);
  checks++;
  if (vote_void_trk < 0) fail("the model saw no request meet the word voting for no client");
  expect_proto("ReqV of a word voting for no client", 0, void_id, vote_void_trk);

  // served from the array from now on, still poisoned
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  rd(b, la, wbit(w));
  expect_msgs("ReqV after the word was given up", 0, 0, 0);
  expect_got_poison("ReqV after the word was given up", b, DAT_RSPV, t0, w / 2, 1);

  // ReqO+data of one such word and one owned word: one forward, both taken
  la = line_at(0, 27 % NUM_SETS, 1);
  dirty_line(b, la, w);
  find_word(la, w);
  ownd(a, la, wbit(w) | wbit(u));
  fence(a);
  lwr(a, la, wbit(u));
  wait_idle();
  invert_word();
  own_vote_void[wkey(la, w)] = 1;
  proto_arm(0);
  mark();
  t0 = longint'(shn_tb_pkg::cycle);
  ownd(b, la, wbit(w) | wbit(u));
  fence(b);
  expect_msgs("ReqO+data of a word voting for no client", 1, 0, 0);
  trk = fwd_trk(a, FWD_REQODATA, t0);
  checks++;
  if (trk < 0) fail("forwarded ReqO+data never reached the owner of the other word");
  expect_got_poison("ReqO+data, word voting for no client", b, DAT_RSPODATA, t0, w / 2, 1);
  expect_got_poison("ReqO+data, forwarded word", b, DAT_RSPODATA, t0, u / 2, 0);
  expect_owner("ReqO+data of a word voting for no client", la, wbit(w) | wbit(u), b);
  expect_proto("ReqO+data of a word voting for no client", 0, void_id, trk);
  checks++;
  if (own_vote_void.num() != 0) fail("a word voting for no client was never met by a request");

  // the new owner writes both words back
  lwr(b, la, wbit(w) | wbit(u));
  wb(b, la, wbit(w) | wbit(u));
  wait_idle();
  expect_owner("writeback of both words", la, wbit(w) | wbit(u), -1);
endtask

`SHN_TB_TEST("test_fwd_vote_void", test_fwd_vote_void)

// ---------------------------------------------------------------------------
// Owner-ID copy layout
// ---------------------------------------------------------------------------
// The copies are found from the word itself. Two owners whose IDs differ in
// one bit leave words that differ in exactly that bit of each copy, so the
// accelerators and a MESI client give two bit positions per copy and the
// step between bits. The copies are then taken as ordered by position.
int id_bit_lsb[5];
int id_bit_step = 0;

task automatic read_word(output bit [31:0] value);
  door_cmd_t c;
  value = 0;
  if (door_id < 0) return;
  c.kind = DOOR_READ;
  c.pattern = 0;
  c.row = door_row;
  c.pos = door_pos;
  c.mask = '0;
  door_push(door_id, c);
  cycles(2);
  value = door_value;
endtask

task automatic take_word(int c, bit [45:0] la, int w, output bit [31:0] value);
  ownd(c, la, wbit(w));
  fence(c);
  wait_idle();
  read_word(value);
  note($sformatf("line %0h word %0d owned by client %0d reads %08h in the array", la, w, c, value));
endtask

// set bits of v in ascending order
function automatic void bit_list(bit [31:0] v, ref int pos[$]);
  pos.delete();
  for (int i = 0; i < 32; i++) if (v[i]) pos.push_back(i);
endfunction

task automatic learn_id_layout(bit [45:0] la, int w);
  int a = acc_id(0), b = acc_id(1), m = mesi_id(0);
  int low = $clog2(a ^ b), high = $clog2(a ^ m);
  bit [31:0] va, vb, vm, va_again;
  int p_low[$], p_high[$];
  checks++;
  if ($countones(a ^ b) != 1 || $countones(a ^ m) != 1 || low >= high) begin
    fail($sformatf("clients %0d, %0d and %0d do not differ in two single ID bits", a, b, m));
    return;
  end
  dirty_line(b, la, w);
  find_word(la, w);
  take_word(a, la, w, va);
  take_word(b, la, w, vb);
  take_word(m, la, w, vm);
  take_word(a, la, w, va_again);
  bit_list(va ^ vb, p_low);
  bit_list(va ^ vm, p_high);
  checks++;
  if (va_again != va || p_low.size() != 5 || p_high.size() != 5) begin
    fail($sformatf(
         "owner-ID words %08h, %08h, %08h, %08h do not show five ID copies", va, vb, vm, va_again));
    return;
  end
  id_bit_step = (p_high[0] - p_low[0]) / (high - low);
  for (int k = 0; k < 5; k++) begin
    id_bit_lsb[k] = p_low[k] - low * id_bit_step;
    checks++;
    if (id_bit_step == 0 || p_high[k] - p_low[k] != (high - low) * id_bit_step)
      fail($sformatf(
           "owner-ID copy %0d has bit %0d at %0d and bit %0d at %0d, unlike copy 0",
           k,
           low,
           p_low[k],
           high,
           p_high[k]
           ));
  end
endtask

// lowest ID that differs from the holder in one clear bit and names no client
function automatic int void_bit(int holder);
  for (int j = 0; j < 5; j++) if (!holder[j] && (holder | (1 << j)) >= NC) return j;
  return -1;
endfunction

// Flip that bit in four of the five copies. Four flips keep the granule a
// detected SECDED error, where five could be taken for a single error and
// miscorrected.
task automatic void_vote(int holder, output int void_id);
  door_cmd_t c;
  int j = void_bit(holder);
  void_id = -1;
  checks++;
  if (j < 0 || id_bit_step == 0 || door_id < 0) begin
    fail($sformatf("no vote naming no client can be made from owner %0d", holder));
    return;
  end
  c.kind = DOOR_FLIP;
  c.pattern = 0;
  c.row = door_row;
  c.pos = 0;
  c.mask = '0;
  for (int k = 0; k < 4; k++) c.mask[door_pos+id_bit_lsb[k]+j*id_bit_step] = 1'b1;
  door_push(door_id, c);
  cycles(2);
  void_id = holder ^ (1 << j);
endtask

// tracker of the last RvkO to client c for line la since t0, or -1
function automatic int rvk_trk(int c, bit [45:0] la, longint t0);
  int trk = -1;
  foreach (u_net.log_q[c][i]) begin
    flit_t f = u_net.log_q[c][i].f;
    if (!u_net.log_q[c][i].to_client || u_net.log_q[c][i].t < t0 || u_net.log_q[c][i].cls != 0)
      continue;
    if (int'(f[FWD_OP_LSB+:3]) == FWD_RVKO && f[FWD_LADDR_LSB+:46] == la)
      trk = int'(f[FWD_TRK_LSB+:6]);
  end
  return trk;
endfunction

// ---------------------------------------------------------------------------
// test_vote_void_evict_maint: void votes met by evictions and maintenance
// ---------------------------------------------------------------------------
// A line holds word w owned by one accelerator, with its vote bent to an ID
// of NUM_CLIENTS or more, and word u owned by the other. The line is then
// evicted, or cleaned or invalidated by address or set and way. Only u may
// be revoked. Word w must leave the home unowned with its granule poisoned
// in memory and in the array, and PROTO_INFO must name the voted ID and the
// tracker that revoked u. The miss of an eviction must get its own line
// without the victim's poison.
task automatic vote_void_check(string what, int other, bit [45:0] la, int w, int u, int void_id,
                               longint t0);
  int trk = rvk_trk(other, la, t0);
  longint t1;
  checks++;
  if (own_vote_void.exists(wkey(la, w))) begin
    fail($sformatf("%s: line %0h was not written to memory", what, la));
    own_vote_void.delete(wkey(la, w));
  end
  checks++;
  if (trk < 0) fail($sformatf("%s: word %0d was never revoked from client %0d", what, u, other));
  expect_proto(what, 0, void_id, trk);
  expect_owner(what, la, wbit(w) | wbit(u), -1);

  // read back, from the array or from memory
  t1 = longint'(shn_tb_pkg::cycle);
  rd(other, la, wbit(w) | wbit(u));
  wait_idle();
  expect_got_poison({what, ", word voting for no client"}, other, DAT_RSPV, t1, w / 2, 1);
  expect_got_poison({what, ", revoked word"}, other, DAT_RSPV, t1, u / 2, 0);
endtask

task automatic vote_void_line(int holder, int other, bit [45:0] la, int w, int u,
                              output int void_id);
  dirty_line(other, la, w);
  find_word(la, w);
  ownd(holder, la, wbit(w));
  ownd(other, la, wbit(u));
  fence(holder);
  fence(other);
  lwr(other, la, wbit(u));
  wait_idle();
  void_vote(holder, void_id);
  own_vote_void[wkey(la, w)] = 1;
  ecc_arm(0);
  proto_arm(0);
endtask

// A command reads the bent granule, so its error bit follows ECC_UE_CNT.
task automatic vote_void_maint(string what, int action, int scope, bit [45:0] la, int set, int way);
  logic [31:0] st, ue_before, ue_after;
  apb_rd(sreg(0, SREG_ECC_UE_CNT), ue_before);
  maint_go(action, scope, la, set, way);
  maint_wait(what, 1, st);
  apb_rd(sreg(0, SREG_ECC_UE_CNT), ue_after);
  checks++;
  if (st[MST_ERROR] != (ue_after != ue_before) || st[MST_REFUSED])
    fail($sformatf(
         "%s: MAINT_STATUS %08h with ECC_UE_CNT %0d before and %0d after",
         what,
         st,
         ue_before,
         ue_after
         ));
endtask

`ifndef SHN_TB_NO_MESI
// ---------------------------------------------------------------------------
// Void vote in the line of a line-granular (MESI) owner
// ---------------------------------------------------------------------------
// The MESI client holds the line whole in M and word w is bent, so its vote
// names no client and every other word still votes for the client. The
// home revokes only the words that vote for the client, and such an RvkO does
// not name every word of the line, so shn_mesi_tu answers it NotOwner and
// raises its protocol error (section 2.2). Every word is then given up with
// no data. With take set, an accelerator first takes word u by ReqO, which
// names w neither, so w keeps its vote until the eviction or command.
task automatic vote_void_mesi(int kind, bit take, int w, int u);
  int m = mesi_id(0), other = acc_id(0);
  int set = (23 + kind + 5 * take) % NUM_SETS;
  bit [45:0] la = line_at(0, set, 3);
  bit [31:0] rest = all_words() & ~wbit(w);
  string what;
  int void_id, trk;
  longint t0, t1;
  case (kind)
    0: what = "MESI line, eviction";
    1: what = "MESI line, clean by address";
    2: what = "MESI line, invalidate by address";
    3: what = "MESI line, clean by set and way";
    default: what = "MESI line, invalidate by set and way";
  endcase
  if (take) what = {what, " after a ReqO of one word"};
  u_net.log_en[m] = 1;
  u_net.log_en[other] = 1;

  // the line whole in M, then the bent vote
  dirty_line(other, la, w);
  find_word(la, w);
  wr(m, la, all_words());
  wait_idle();
  expect_owner({what, ", before the bend"}, la, all_words(), m);
  void_vote(m, void_id);
  own_vote_void[wkey(la, w)] = 1;
  ecc_arm(0);
  proto_arm(0);

  // a take of u revokes every word that still votes for the client
  if (take) begin
    t0 = longint'(shn_tb_pkg::cycle);
    own(other, la, wbit(u));
    fence(other);
    wait_idle();
    trk = rvk_trk(m, la, t0);
    checks++;
    if (trk < 0) fail($sformatf("%s: no RvkO reached client %0d", what, m));
    checks++;
    if (!own_vote_void.exists(wkey(la, w)))
      fail($sformatf("%s: the ReqO, which does not name word %0d, took its vote", what, w));
    expect_owner(what, la, wbit(u), other);
    expect_owner(what, la, rest & ~wbit(u), -1);
    expect_proto(what, 0, m, trk);
    lwr(other, la, wbit(u));
    wb(other, la, wbit(u));
    wait_idle();
    proto_arm(0);
  end

  // eviction or command
  t0 = longint'(shn_tb_pkg::cycle);
  case (kind)
    0: begin
      evict_line(other, la, set, 40, 1);
      wait_idle();
      expect_miss_clean(what, other);
    end
    1: vote_void_maint(what, MAINT_CLEAN, SCOPE_ADDR, la, 0, 0);
    2: vote_void_maint(what, MAINT_INV, SCOPE_ADDR, la, 0, 0);
    3: begin
      for (int way = 0; way < NUM_WAYS; way++)
      vote_void_maint(what, MAINT_CLEAN, SCOPE_SETWAY, 0, set, way);
    end
    default: begin
      for (int way = 0; way < NUM_WAYS; way++)
      vote_void_maint(what, MAINT_INV, SCOPE_SETWAY, 0, set, way);
    end
  endcase
  wait_idle();
  trk = rvk_trk(m, la, t0);
  checks++;
  if (own_vote_void.exists(wkey(la, w))) begin
    fail($sformatf("%s: line %0h was not written to memory", what, la));
    own_vote_void.delete(wkey(la, w));
  end
  checks++;
  if (!take && trk < 0) fail($sformatf("%s: no RvkO reached client %0d", what, m));
  if (take && trk >= 0) fail($sformatf("%s: RvkO to client %0d, which owns nothing", what, m));
  expect_owner(what, la, all_words(), -1);
  if (!take) begin
    expect_proto(what, 0, void_id, trk);
  end else begin
    // no RvkO names the tracker of the eviction or command, so only the ID is checked
    logic [31:0] info;
    apb_rd(sreg(0, SREG_PROTO_INFO), info);
    checks++;
    if (!info[31] || info[7:0] != 8'(void_id))
      fail($sformatf("%s: PROTO_INFO %08h, voted ID %0d expected", what, info, void_id));
  end

  // every word reads back poisoned, from the array or from memory
  t1 = longint'(shn_tb_pkg::cycle);
  rd(other, la, all_words());
  wait_idle();
  for (int g = 0; g < WORDS / 2; g++)
    expect_got_poison({what, ", read back"}, other, DAT_RSPV, t1, g, 1);

  // the L1 still holds the line in M; its PutM writes nothing
  checks++;
  if (!take && !c_proto_err[m])
    fail($sformatf(
         "%s: MESI unit answered an RvkO of part of the line without its protocol error", what));
  cmd_maker::put(m, CMD_FLUSH, 0, 0);
  wait_idle();
  reset_client(m);
endtask
`endif

task automatic test_vote_void_evict_maint();
  int w = 6 % WORDS, u = 9 % WORDS;
  int void_id;
  longint t0;
  checks++;
  if (NUM_MESI == 0 || NUM_ACC < 2) begin
    fail("the owner-ID layout needs a MESI client and two accelerators");
    return;
  end
  for (int k = 0; k < NUM_ACC; k++) u_net.log_en[acc_id(k)] = 1;
  learn_id_layout(line_at(0, 9 % NUM_SETS, 0), w);
  note($sformatf(
       "owner-ID copies start at bits %0d %0d %0d %0d %0d, step %0d",
       id_bit_lsb[0],
       id_bit_lsb[1],
       id_bit_lsb[2],
       id_bit_lsb[3],
       id_bit_lsb[4],
       id_bit_step
       ));

  // eviction by misses that own a word of every other way
  begin
    int holder = acc_id(0), other = acc_id(1);
    int set = 11 % NUM_SETS;
    bit [45:0] la = line_at(0, set, 0);
    vote_void_line(holder, other, la, w, u, void_id);
    t0 = longint'(shn_tb_pkg::cycle);
    evict_line(other, la, set, 1, 1);
    wait_idle();
    expect_miss_clean("eviction", other);
    vote_void_check("eviction", other, la, w, u, void_id, t0);
  end

  // clean and invalidate, by address and by set and way
  for (int k = 0; k < 4; k++) begin
    int action = (k % 2 == 0) ? MAINT_CLEAN : MAINT_INV;
    int scope = (k < 2) ? SCOPE_ADDR : SCOPE_SETWAY;
    int holder = acc_id(k % 2), other = acc_id(k % 2 + 1);
    int set = (13 + 2 * k) % NUM_SETS;
    bit [45:0] la = line_at(0, set, 0);
    string what = {act_name(action), " by set and way"};
    if (scope == SCOPE_ADDR) what = {act_name(action), " by address"};
    vote_void_line(holder, other, la, w, u, void_id);
    t0 = longint'(shn_tb_pkg::cycle);
    if (scope == SCOPE_ADDR) begin
      vote_void_maint(what, action, scope, la, 0, 0);
    end else begin
      for (int way = 0; way < NUM_WAYS; way++) vote_void_maint(what, action, scope, 0, set, way);
    end
    wait_idle();
    vote_void_check(what, other, la, w, u, void_id, t0);
  end
endtask

`SHN_TB_TEST("test_vote_void_evict_maint", test_vote_void_evict_maint)

`ifndef SHN_TB_NO_MESI
// ---------------------------------------------------------------------------
// test_vote_void_mesi: a void vote in a MESI owner's line
// ---------------------------------------------------------------------------
task automatic test_vote_void_mesi();
  int w = 6 % WORDS, u = 9 % WORDS;
  checks++;
  if (NUM_MESI == 0 || NUM_ACC < 2) begin
    fail("the owner-ID layout needs a MESI client and two accelerators");
    return;
  end
  for (int k = 0; k < NUM_ACC; k++) u_net.log_en[acc_id(k)] = 1;
  learn_id_layout(line_at(0, 9 % NUM_SETS, 0), w);

  // eviction, clean and invalidate by address and by set and way, each
  // without and then with a take of word u first
  for (int k = 0; k < 10; k++) vote_void_mesi(k % 5, k >= 5, w, u);
endtask

`SHN_TB_TEST("test_vote_void_mesi", test_vote_void_mesi)
`endif
