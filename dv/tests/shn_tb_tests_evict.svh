// ============================================================================
// shn_tb_tests_evict.svh : random traffic that evicts owned and shared lines
// ============================================================================

// ---------------------------------------------------------------------------
// Crowded sets
// ---------------------------------------------------------------------------
// sets sets of every slice, each with NUM_WAYS + extra lines, so that most
// misses there find every unheld way owned or shared
function automatic void make_crowded_pool(int sets, int extra);
  pool.delete();
  for (int s = 0; s < NS; s++)
  for (int k = 0; k < sets; k++)
  for (int n = 0; n < NUM_WAYS + extra; n++) pool.push_back(line_at(s, (5 * k + 3) % NUM_SETS, n));
endfunction

// ---------------------------------------------------------------------------
// Test
// ---------------------------------------------------------------------------
task automatic test_random_evict();
  int ops = 400;
  int sets = 2;
  int extra = NUM_WAYS / 2 > 3 ? NUM_WAYS / 2 : 3;
  longint unsigned owned0, shared0, met0, met_o0, met_v0;
  longint unsigned check0, free0, open0, clean0, victim_owned0;
  longint unsigned owned, shared;
  string victim;
  void'($value$plusargs("ops=%d", ops));
  void'($value$plusargs("evict_sets=%d", sets));
  void'($value$plusargs("evict_extra=%d", extra));
  if (sets > NUM_SETS) sets = NUM_SETS;

  owned0  = n_evict_owned;
  shared0 = n_evict_shared;
  met0    = n_evict_met;
  met_o0  = n_evict_met_o;
  met_v0  = n_evict_met_v;
  check0  = n_victim_check;
  free0   = n_victim_free;
  open0   = n_victim_open;
  clean0  = n_victim_clean;
  victim_owned0 = n_victim_owned;
  make_crowded_pool(sets, extra);
  drive_random(ops);

  // Counted before the flush and read-back that end every test, because
  // those evict lines too.
  owned = n_evict_owned - owned0;
  shared = n_evict_shared - shared0;
  victim = $sformatf(
      "victim order checked on %0d (%0d without owned words, %0d with)",
      n_victim_check - check0,
      n_victim_clean - clean0,
      n_victim_owned - victim_owned0
  );
  victim = {
    victim,
    $sformatf(
        ", known at %0d misses with a free way and %0d with an unheld way without owned words",
        n_victim_free - free0,
        n_victim_open - open0
    )
  };
  figure = $sformatf(
      "evictions: %0d with owned words, %0d with sharers, met by %0d requests (%0d ReqO, %0d ReqV); %s",
      owned,
      shared,
      n_evict_met - met0,
      n_evict_met_o - met_o0,
      n_evict_met_v - met_v0,
      victim
  );
  checks++;
  if (owned == 0) fail("no line with owned words was evicted");
  if (SHARERS_EN && shared == 0) fail("no line with sharers was evicted");
endtask

`SHN_TB_TEST("test_random_evict", test_random_evict)
