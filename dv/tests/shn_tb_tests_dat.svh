// ============================================================================
// shn_tb_tests_dat.svh : issue waits for DAT queue room
// ============================================================================

// RS_DAT_DEPTH of the architecture
localparam int DAT_QUEUE_DEPTH = 8;

// ---------------------------------------------------------------------------
// Helpers
// ---------------------------------------------------------------------------
function automatic bit answered_with_data(bit [2:0] op);
  return op == REQ_V || op == REQ_S || op == REQ_ODATA || op == REQ_WTDATA;
endfunction

// Responses with data of slice s that passed T3 and have not left. While the
// slice holds no DAT credit, each one keeps an entry of its DAT queue.
function automatic int dat_queued(int s);
  int n = 0;
  foreach (reqs[rk])
  if (reqs[rk].slice == s && reqs[rk].committed && answered_with_data(reqs[rk].op)) n++;
  return n;
endfunction

function automatic int find_req_mask(int c, bit [45:0] la, bit [2:0] op, bit [31:0] m);
  foreach (reqs[rk])
  if (reqs[rk].client == c && reqs[rk].laddr == la && reqs[rk].op == op && reqs[rk].wmask == m)
    return rk;
  return -1;
endfunction

// slice 0 holds no DAT credit and has `queued` responses waiting for one
function automatic bit dat_stalled(int queued);
  return dat_queued(0) == queued && u_net.s_held[0][2] == 0;
endfunction

function automatic bit parked(int rk);
  return rk >= 0 && reqs.exists(rk) && reqs[rk].t_acc >= 0 && !reqs[rk].committed;
endfunction

// wait until the request is accepted by its slice, at most `limit` cycles
task automatic wait_accepted(string what, int c, bit [45:0] la, bit [2:0] op, bit [31:0] m,
                             int limit, output int rk);
  int n = 0;
  do begin
    @(negedge clk);
    rk = find_req_mask(c, la, op, m);
    n++;
  end while (!(rk >= 0 && reqs[rk].t_acc >= 0) && n < limit);
  checks++;
  if (!(rk >= 0 && reqs[rk].t_acc >= 0)) begin
    fail($sformatf("%s not accepted in %0d cycles", what, limit));
    rk = -1;
  end
endtask

task automatic wait_committed(int rk, int limit, output int took);
  took = 0;
  while (parked(
      rk
  ) && took < limit) begin
    @(negedge clk);
    took++;
  end
endtask

// one DAT credit back to slice 0, whose queue then drops to one short of full
task automatic dat_credit_back();
  int n = 0;
  bit done;
  u_net.dat_crd_left[0] = 1;
  do begin
    @(negedge clk);
    n++;
    done = u_net.dat_crd_left[0] == 0 && dat_stalled(DAT_QUEUE_DEPTH - 1);
  end while (!done && n < 400);
  checks++;
  if (!done)
    fail($sformatf(
         "one DAT credit given back, the queue of slice 0 still holds %0d responses", dat_queued(0)
         ));
endtask

// ---------------------------------------------------------------------------
// Waker and monitor
// ---------------------------------------------------------------------------
bit dr_waking = 0;
bit dr_watch = 0;
int dr_wakes = 0;
int dr_short = 0;
int dr_short_wakes = 0;
int dr_miss[2];

// Two clients take one word from each other in turn. Every ReqO waits for
// its forward and then releases its hold, which wakes every miss parked on
// a victim way in the slice.
task automatic dat_room_waker(bit [45:0] la, int first, int second);
  int turn = 0;
  while (dr_waking) begin
    int c = turn ? second : first;
    own(c, la, wbit(0));
    do @(negedge clk); while (!client_idle(c));
    dr_wakes++;
    turn ^= 1;
  end
endtask

// cycles with the DAT queue of slice 0 one short of full, no DAT credit in
// the slice and both misses parked
task automatic dat_room_watch();
  int seen = dr_wakes;
  while (dr_watch) begin
    @(negedge clk);
    if (dat_stalled(DAT_QUEUE_DEPTH - 1) && parked(dr_miss[0]) && parked(dr_miss[1])) begin
      dr_short++;
      dr_short_wakes += dr_wakes - seen;
    end
    seen = dr_wakes;
  end
endtask

// forwards and DAT credits flow again, so a failed test still drains
function automatic void dat_room_release(int holder);
  u_net.hold_c[holder][0] = 0;
  u_net.dat_crd_left[0] = -1;
  dr_waking = 0;
  dr_watch = 0;
endfunction

// ---------------------------------------------------------------------------
// test_dat_room_wait: ReqV waits for DAT queue room, ReqO commits meanwhile
// ---------------------------------------------------------------------------
// DAT credits to slice 0 are withheld, so hits to a filler set leave its DAT
// queue one entry short of full. Every way of set `set` is held by a ReqO
// whose forward is kept on the network, and two ReqV misses to the set park
// for a victim way. A pair of clients trading one word in another set
// releases a hold every few tens of cycles, and each release replays both
// misses, which take the last DAT entry and return it when they park again.
// In each round one ReqV to the set arrives either into the queue one short
// of full or into the full queue, where it must wait until one DAT credit is
// given back. The rounds end with the queue full, a ReqV to the set that
// cannot issue, and a ReqO to a held word of the set. When the forwards are
// released, the ReqO and every held ReqO must complete while the DAT credits
// are still withheld, the ReqO within N + T_PASS_L of its answer.
task automatic test_dat_room_wait();
  int a = acc_id(0), b = acc_id(1), e = acc_id(2), f = acc_id(3);
  int set = 45 % NUM_SETS, wake_set = 46 % NUM_SETS, fill_set = 47 % NUM_SETS;
  int rounds = 32;
  int n_lat = 8 + 64;
  int t_pass_l = 12 + 2 * NUM_TRACKERS;
  int ans_limit = n_lat + t_pass_l;
  bit [45:0] way_line[], fill_line[4], miss_line[2], wake_line;
  int held_rk[];
  int rk, took, n, credits, wait_len, longest[2] = '{0, 0}, full_waits = 0;
  longint t_free;
  int rk_x, rk_r, queued;
  longint t_ans = -1, t_done = -1;
  bit all_done;
  rand_stream rng;

  if (lacks_acc(4)) return;
  if (NUM_TRACKERS < NUM_WAYS + 2 * DAT_QUEUE_DEPTH + 8) begin
    fail($sformatf(
         "test needs %0d trackers, the build has %0d",
         NUM_WAYS + 2 * DAT_QUEUE_DEPTH + 8,
         NUM_TRACKERS
         ));
    return;
  end
  void'($value$plusargs("rounds=%d", rounds));
  rng = new("dat_room");
  way_line = new[NUM_WAYS];
  held_rk = new[NUM_WAYS];
  for (int i = 0; i < NUM_WAYS; i++) way_line[i] = line_at(0, set, i);
  for (int i = 0; i < 4; i++) fill_line[i] = line_at(0, fill_set, i);
  for (int i = 0; i < 2; i++) miss_line[i] = line_at(0, set, NUM_WAYS + i);
  wake_line = line_at(0, wake_set, 0);
  g_cli_acc_knobs(a, 10, 32);
  g_cli_acc_knobs(b, 10, 32);

  // b owns word 0 of every way of the set, and word 1 of way_line[0]
  for (int i = 0; i < NUM_WAYS; i++) ownd(b, way_line[i], (i == 0) ? wbit(0) | wbit(1) : wbit(0));
  for (int i = 0; i < 4; i++) rd(a, fill_line[i], all_words());
  own(e, wake_line, wbit(0));
  wait_idle();
  for (int i = 0; i < NUM_WAYS; i++) begin
    int word_owner = own_get(way_line[i], 0);
    checks++;
    if (word_owner != b) begin
      fail($sformatf(
           "line %0h word 0 owned by %0d after setup, %0d expected", way_line[i], word_owner, b));
      return;
    end
  end

  // DAT credits withheld, then hits until the queue is one short of full
  u_net.dat_crd_left[0] = 0;
  cycles(8);
  credits = u_net.s_held[0][2];
  for (int i = 0; i < credits + DAT_QUEUE_DEPTH - 1; i++) rd(b, fill_line[i%4], wbit(i / 4));
  n = 0;
  do begin
    @(negedge clk);
    n++;
    all_done = cmd_q[b].size() == 0 && dat_stalled(DAT_QUEUE_DEPTH - 1);
  end while (!all_done && n < 1000);
  cycles(16);
  queued = dat_queued(0);
  checks++;
  if (!dat_stalled(DAT_QUEUE_DEPTH - 1)) begin
    fail($sformatf(
         "%0d hits with %0d DAT credits left %0d responses queued and %0d credits in the slice, %0d and 0 expected",
         credits + DAT_QUEUE_DEPTH - 1,
         credits,
         queued,
         u_net.s_held[0][2],
         DAT_QUEUE_DEPTH - 1
         ));
    dat_room_release(b);
    return;
  end

  // every way held by a ReqO waiting for its forward
  u_net.hold_c[b][0] = 1;
  for (int i = 0; i < NUM_WAYS; i++) own(a, way_line[i], wbit(0));
  for (int i = 0; i < NUM_WAYS; i++) begin
    wait_accepted("ReqO holding a way", a, way_line[i], REQ_O, wbit(0), 400, held_rk[i]);
    wait_committed(held_rk[i], 400, took);
  end
  cycles(16);
  checks++;
  if (u_net.cq[b][0].size() != NUM_WAYS) begin
    fail($sformatf(
         "%0d forwards to client %0d kept on the network, %0d expected",
         u_net.cq[b][0].size(),
         b,
         NUM_WAYS
         ));
    dat_room_release(b);
    return;
  end

  // two ReqV misses with no unheld way park
  for (int i = 0; i < 2; i++) begin
    rd(a, miss_line[i], wbit(0));
    wait_accepted("ReqV miss", a, miss_line[i], REQ_V, wbit(0), 400, dr_miss[i]);
  end
  cycles(64);
  for (int i = 0; i < 2; i++) begin
    checks++;
    if (!parked(dr_miss[i]))
      fail($sformatf(
           "ReqV miss to line %0h passed T3 with every way of set %0d held", miss_line[i], set));
  end

  // releases in another set and the count of one-short cycles
  dr_waking = 1;
  dr_watch  = 1;
  fork
    dat_room_waker(wake_line, f, e);
    dat_room_watch();
  join_none

  // A ReqV to the set arrives into the queue one short of full in even
  // rounds, and into the full queue in odd rounds, where it waits for a
  // credit. Every round ends with the queue full.
  for (int k = 0; k < rounds; k++) begin
    bit [45:0] la = way_line[k%NUM_WAYS];
    bit [31:0] m = wbit(2 + k % (WORDS - 3));
    string what = $sformatf("round %0d ReqV to line %0h", k, la);
    int d = int'(rng.range(16, 47));
    if (k % 2 == 0) begin
      if (dat_queued(0) == DAT_QUEUE_DEPTH) dat_credit_back();
      cycles(d);
      rd(b, la, m);
      wait_accepted(what, b, la, REQ_V, m, 400, rk);
    end else begin
      rd(b, la, m);
      wait_accepted(what, b, la, REQ_V, m, 400, rk);
      cycles(d);
      queued = dat_queued(0);
      checks++;
      if (!parked(rk))
        fail($sformatf(
             "%s passed T3 with %0d responses queued and no DAT credit in the slice", what, queued
             ));
      full_waits++;
      t_free = longint'(cycle);
      u_net.dat_crd_left[0] = 1;
    end
    if (rk < 0 || !reqs.exists(rk)) break;

    // no bound applies while the misses replay, so the releases stop after
    // 1000 cycles and the ReqV must then issue within T_PASS_L
    wait_committed(rk, 1000, took);
    if (reqs.exists(rk) && !reqs[rk].committed) begin
      dr_waking = 0;
      note($sformatf("%s still waiting after 1000 cycles, releases stopped", what));
      wait_committed(rk, t_pass_l + n_lat, took);
      checks++;
      if (reqs.exists(rk) && !reqs[rk].committed) begin
        fail($sformatf("%s not issued %0d cycles after the releases stopped", what, took));
        break;
      end
    end
    if (!reqs.exists(rk)) begin
      fail($sformatf("%s completed with no DAT credit in the slice", what));
      break;
    end
    if (k % 2 == 0) begin
      wait_len = int'(reqs[rk].t_commit - reqs[rk].t_acc);
      note($sformatf("%s passed T3 %0d cycles after its acceptance", what, wait_len));
    end else begin
      wait_len = int'(reqs[rk].t_commit - t_free);
      note($sformatf("%s passed T3 %0d cycles after the credit", what, wait_len));
    end
    if (wait_len > longest[k%2]) longest[k%2] = wait_len;
    cycles(4);
    queued = dat_queued(0);
    checks++;
    if (!dat_stalled(DAT_QUEUE_DEPTH))
      fail($sformatf(
           "%s passed T3 and left %0d responses queued, %0d expected", what, queued, DAT_QUEUE_DEPTH
           ));
    for (int i = 0; i < 2; i++) begin
      checks++;
      if (!parked(dr_miss[i]))
        fail($sformatf(
             "ReqV miss to line %0h passed T3 with every way of set %0d held", miss_line[i], set));
    end
  end
  dr_watch = 0;

  // the queue is full: a ReqV to the set cannot issue, a ReqO to a held word
  // of the set issues its request pass and waits for its forward
  rd(b, way_line[1], wbit(WORDS - 1));
  wait_accepted("ReqV to the set with the DAT queue full", b, way_line[1], REQ_V, wbit(WORDS - 1),
                400, rk_x);
  cycles(4);
  own(a, way_line[0], wbit(1));
  wait_accepted("ReqO to a held word", a, way_line[0], REQ_O, wbit(1), 400, rk_r);
  if (rk_x < 0 || rk_r < 0) begin
    dat_room_release(b);
    return;
  end
  wait_committed(rk_r, 400, took);
  cycles(32);
  checks++;
  if (!reqs.exists(rk_r) || !reqs[rk_r].committed)
    fail("the ReqO did not pass T3 and wait for its forward while the ReqV waited for DAT room");
  queued = dat_queued(0);
  checks++;
  if (!parked(rk_x) || !dat_stalled(DAT_QUEUE_DEPTH))
    fail($sformatf(
         "ReqV to line %0h passed T3 with %0d responses queued and no DAT credit",
         way_line[1],
         queued
         ));
  checks++;
  if (u_net.cq[b][0].size() != NUM_WAYS + 1)
    fail($sformatf(
         "%0d forwards to client %0d kept on the network, %0d expected",
         u_net.cq[b][0].size(),
         b,
         NUM_WAYS + 1
         ));

  // the forwards go out; every ReqO commits with the DAT credits withheld
  u_net.hold_c[b][0] = 0;
  n = 0;
  do begin
    @(negedge clk);
    n++;
    if (t_ans < 0 && reqs.exists(rk_r) && reqs[rk_r].own_wait == 0) t_ans = longint'(cycle);
    if (t_done < 0 && !reqs.exists(rk_r)) t_done = longint'(cycle);
    all_done = t_done >= 0;
    foreach (held_rk[i]) if (reqs.exists(held_rk[i])) all_done = 0;
  end while (!all_done && n < 2000);
  checks++;
  if (t_done < 0)
    fail($sformatf(
         "ReqO to line %0h word 1 not complete %0d cycles after its forward left, with the DAT queue full",
         way_line[0],
         n
         ));
  else if (t_ans < 0) fail("the ReqO completed before its owner answered");
  else if (t_done - t_ans > longint'(ans_limit))
    fail($sformatf(
         "ReqO to line %0h word 1 complete %0d cycles after its answer, bound N + T_PASS_L = %0d",
         way_line[0],
         t_done - t_ans,
         ans_limit
         ));
  foreach (held_rk[i]) begin
    checks++;
    if (reqs.exists(held_rk[i]))
      fail($sformatf("ReqO to line %0h word 0 not complete with the DAT queue full", way_line[i]));
  end
  checks++;
  if (!parked(rk_x) || !dat_stalled(DAT_QUEUE_DEPTH) || u_net.dat_crd_left[0] != 0)
    fail("the DAT queue did not stay full while the ReqO committed");

  // credits back, every request drains
  dat_room_release(b);
  wait_idle();

  figure = $sformatf(
      "one short of full for %0d cycles with two misses parked and %0d releases in another set; ReqV to the set passed T3 at most %0d cycles after acceptance into the queue one short of full and %0d after a credit freed an entry of the full queue (%0d times); ReqO complete %0d cycles after its answer (bound %0d)",
      dr_short,
      dr_short_wakes,
      longest[0],
      longest[1],
      full_waits,
      t_done - t_ans,
      ans_limit
  );
  checks++;
  if (dr_short < 128 || dr_short_wakes < 4)
    fail($sformatf(
         "the DAT queue was one short of full with the misses parked for %0d cycles and %0d releases, 128 and 4 needed",
         dr_short,
         dr_short_wakes
         ));
endtask

`SHN_TB_TEST("test_dat_room_wait", test_dat_room_wait)
