// ============================================================================
// shn_tb_tests_latency.svh : hit and pass latencies of every request kind
// ============================================================================

localparam int T_HIT = 16;
localparam int T_PASS = 12;

// ---------------------------------------------------------------------------
// Port times of slice 0
// ---------------------------------------------------------------------------
// Each time is the number of the cycle in which a flit or beat is on the
// port, sampled after the falling edge. Requests are keyed by client, so a
// case sends at most one measured request per client.
longint lat_now = 0;
longint lat_acc[int];
longint lat_pull[int];
longint lat_pay[int];
longint lat_first[int];
longint lat_last[int];
longint lat_answer = 0;
longint lat_fill = 0;
int lat_worst_hit = 0;
int lat_worst_pass = 0;
int lat_worst_pass2 = 0;
int lat_cases = 0;

always @(negedge clk) begin
  #1;
  lat_now++;
  if (s_req_valid[0]) lat_acc[int'(s_req_flit[REQ_SRC_LSB+:5])] = lat_now;
  if (s_rspo_valid[0]) begin
    automatic int c = int'(s_rspo_flit[RSP_CLIENT_LSB+:5]);
    if (s_rspo_flit[RSP_OP_LSB+:4] == RSP_PULL) lat_pull[c] = lat_now;
    else begin
      if (!lat_first.exists(c)) lat_first[c] = lat_now;
      lat_last[c] = lat_now;
    end
  end
  if (s_dato_valid[0]) begin
    automatic int c = int'(s_dato_flit[DAT_CLIENT_LSB+:5]);
    if (!lat_first.exists(c)) lat_first[c] = lat_now;
    lat_last[c] = lat_now;
  end

  // forward and Inv answers, payloads
  if (s_rspi_valid[0]) lat_answer = lat_now;
  if (s_dati_valid[0]) begin
    automatic int c = int'(s_dati_flit[DAT_CLIENT_LSB+:5]);
    if (s_dati_flit[DAT_OP_LSB+:3] != DAT_PAYLOAD) lat_answer = lat_now;
    else if (!lat_pay.exists(c)) lat_pay[c] = lat_now;
  end

  // last fill beat
  if (axi_rvalid[0] && axi_rready[0] && axi_rlast[0]) lat_fill = lat_now;
end

function automatic void lat_clear();
  lat_acc.delete();
  lat_pull.delete();
  lat_pay.delete();
  lat_first.delete();
  lat_last.delete();
  lat_answer = 0;
  lat_fill   = 0;
endfunction

// ---------------------------------------------------------------------------
// Figures of one case
// ---------------------------------------------------------------------------
// T_HIT runs from acceptance to the first response flit. For a request with a
// payload the DataPull round trip, from the DataPull to the first Payload
// flit, is left out, as term p(2N + C) of bound B0 leaves it out.
function automatic void lat_hit(string kind, int c, bit payload);
  int t;
  checks++;
  lat_cases++;
  if (!lat_acc.exists(c) || !lat_first.exists(c)) begin
    fail($sformatf("%s: no request or response of client %0d on slice 0", kind, c));
    return;
  end
  if (payload && (!lat_pull.exists(c) || !lat_pay.exists(c))) begin
    fail($sformatf("%s: no DataPull or payload of client %0d on slice 0", kind, c));
    return;
  end
  t = int'(lat_first[c] - lat_acc[c]);
  if (payload) t = int'(lat_pull[c] - lat_acc[c] + lat_first[c] - lat_pay[c]);
  $display("  T_HIT  %-40s %0d cycles", kind, t);
  if (t > lat_worst_hit) lat_worst_hit = t;
  if (t > T_HIT)
    fail($sformatf(
         "%s: %0d cycles from acceptance to the first response flit, T_HIT is %0d", kind, t, T_HIT
         ));
endfunction

// T_PASS runs from the event that allows the pass to the last flit of the
// response.
function automatic void lat_pass(string kind, int c, longint event_t, string event_name);
  int t;
  int limit;
  checks++;
  lat_cases++;
  if (event_t == 0 || !lat_last.exists(c)) begin
    fail($sformatf("%s: no %s or no response of client %0d on slice 0", kind, event_name, c));
    return;
  end
  t = int'(lat_last[c] - event_t);
  $display("  T_PASS %-40s %0d cycles after the %s", kind, t, event_name);
  limit = lat_second_pass(kind) ? 2 * T_PASS : T_PASS;
  if (lat_second_pass(kind) && t > lat_worst_pass2) lat_worst_pass2 = t;
  if (!lat_second_pass(kind) && t > lat_worst_pass) lat_worst_pass = t;
  if (t > limit)
    fail($sformatf(
         "%s: response ends %0d cycles after the %s, the limit is %0d", kind, t, event_name, limit
         ));
endfunction

// An atomic after a revocation or a miss passes once more after the pass that
// the event allows (section 6.5 of the specification), so term x T_PASS of
// bound B0 gives it two T_PASS.
function automatic bit lat_second_pass(string kind);
  return kind == "ReqWT+data revoking" || kind == "ReqWT+data miss";
endfunction

// A setup leaves the line in the state of the case, then the measured
// request runs alone.
task automatic lat_setup_done();
  wait_idle();
  lat_clear();
endtask

// ---------------------------------------------------------------------------
// test_target_latency_kinds
// ---------------------------------------------------------------------------
// Every request kind that completes in its first pass is measured against
// T_HIT. Every kind of pass that follows a last answer, a last fill beat or
// a hold release is measured against T_PASS. The release of a hold is taken
// at the holder's completion, the latest cycle the specification allows it.
task automatic test_target_latency_kinds();
  int a = acc_id(0), b = acc_id(1), c = acc_id(2), d = acc_id(3);
  int set = 1;
  bit [45:0] la;
  longint unsigned n0;
  if (lacks_acc(4)) return;

  // unloaded: no network stall or latency, clients answer at once
  u_net.stall_pct = 0;
  u_net.crd_pct   = 0;
  u_net.max_lat   = 0;
  for (int k = 0; k < NC; k++) knob_stall[k] = 0;

  // ReqV hits
  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  rd(b, la, wbit(3));
  wait_idle();
  lat_hit("ReqV V", b, 0);

  la = line_at(0, set++, 0);
  own(b, la, wbit(0));
  lat_setup_done();
  rd(a, la, wbit(5));
  wait_idle();
  lat_hit("ReqV O unowned word", a, 0);

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(b, la);
    lat_setup_done();
    rd(a, la, wbit(1));
    wait_idle();
    lat_hit("ReqV S", a, 0);

    // ReqS hits
    la = line_at(0, set++, 0);
    rd(a, la, wbit(0));
    lat_setup_done();
    share(b, la);
    wait_idle();
    lat_hit("ReqS V", b, 0);
    lat_setup_done();
    share(c, la);
    wait_idle();
    lat_hit("ReqS S", c, 0);
  end

  // ReqWT hits
  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  wr(b, la, wbit(2));
  wait_idle();
  lat_hit("ReqWT V", b, 1);

  la = line_at(0, set++, 0);
  own(b, la, wbit(9));
  lat_setup_done();
  wr(a, la, wbit(10));
  wait_idle();
  lat_hit("ReqWT O unowned word", a, 1);

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(b, la);
    lat_setup_done();
    wr(b, la, wbit(3));
    wait_idle();
    lat_hit("ReqWT S requester only", b, 1);
  end

  // ReqO hits
  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  own(b, la, wbit(1));
  wait_idle();
  lat_hit("ReqO V", b, 0);
  lat_setup_done();
  own(a, la, wbit(2));
  wait_idle();
  lat_hit("ReqO O unowned word", a, 0);

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(a, la);
    lat_setup_done();
    own(a, la, all_words());
    wait_idle();
    lat_hit("ReqO S requester only", a, 0);
  end

  // ReqO+data hits
  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  ownd(b, la, wbit(1));
  wait_idle();
  lat_hit("ReqO+data V", b, 0);
  lat_setup_done();
  ownd(a, la, wbit(2) | wbit(WORDS - 1));
  wait_idle();
  lat_hit("ReqO+data O unowned words", a, 0);

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(a, la);
    lat_setup_done();
    ownd(a, la, all_words());
    wait_idle();
    lat_hit("ReqO+data S requester only", a, 0);
  end

  // ReqWT+data hits
  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  amo(b, la, 3, AMO_ADD, AMO_SIZE_32, 5, 0);
  wait_idle();
  lat_hit("ReqWT+data V", b, 1);
  own(c, la, wbit(0));
  lat_setup_done();
  amo(a, la, 6, AMO_SWAP, AMO_SIZE_64, 64'h1234_5678_9ABC_DEF0, 0);
  wait_idle();
  lat_hit("ReqWT+data O unowned pair", a, 1);

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(b, la);
    lat_setup_done();
    amo(b, la, 4, AMO_UMAX, AMO_SIZE_32, 7, 0);
    wait_idle();
    lat_hit("ReqWT+data S requester only", b, 1);
  end

  // ReqWB
  la = line_at(0, set++, 0);
  lat_setup_done();
  raw(a, REQ_WB, GRAN_WORD, la, wbit(0), -1, 0, 0);
  wait_idle();
  lat_hit("ReqWB I", a, 1);

  la = line_at(0, set++, 0);
  rd(a, la, all_words());
  lat_setup_done();
  raw(b, REQ_WB, GRAN_WORD, la, wbit(1), -1, 0, 0);
  wait_idle();
  lat_hit("ReqWB V unowned word", b, 1);

  la = line_at(0, set++, 0);
  ownd(a, la, wbit(4) | wbit(5));
  fence(a);
  lwr(a, la, wbit(4) | wbit(5));
  lat_setup_done();
  wb(a, la, wbit(4) | wbit(5));
  wait_idle();
  lat_hit("ReqWB own words", a, 1);

  // passes after the last answer
  la = line_at(0, set++, 0);
  ownd(b, la, wbit(3));
  fence(b);
  lwr(b, la, wbit(3));
  lat_setup_done();
  rd(a, la, wbit(3) | wbit(4));
  wait_idle();
  lat_pass("ReqV forwarded", a, lat_answer, "last answer");
  lat_setup_done();
  own(c, la, wbit(3));
  wait_idle();
  lat_pass("ReqO forwarded", c, lat_answer, "last answer");
  fence(c);
  lwr(c, la, wbit(3));
  lat_setup_done();
  ownd(a, la, wbit(3) | wbit(6));
  wait_idle();
  lat_pass("ReqO+data forwarded", a, lat_answer, "last answer");

  la = line_at(0, set++, 0);
  ownd(b, la, wbit(9));
  fence(b);
  lwr(b, la, wbit(9));
  lat_setup_done();
  wr(a, la, wbit(9) | wbit(11));
  wait_idle();
  lat_pass("ReqWT revoking", a, lat_answer, "last answer");

  la = line_at(0, set++, 0);
  ownd(b, la, wbit(4));
  fence(b);
  lwr(b, la, wbit(4));
  lat_setup_done();
  amo(a, la, 4, AMO_ADD, AMO_SIZE_32, 9, 0);
  wait_idle();
  lat_pass("ReqWT+data revoking", a, lat_answer, "last answer");

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    ownd(c, la, all_words());
    fence(c);
    lwr(c, la, all_words());
    lat_setup_done();
    share(a, la);
    wait_idle();
    lat_pass("ReqS forwarded", a, lat_answer, "last answer");

    la = line_at(0, set++, 0);
    ownd(b, la, 32'h0000_00F0);
    ownd(c, la, 32'h0000_0F00);
    fence(b);
    fence(c);
    lwr(b, la, 32'h0000_00F0);
    lwr(c, la, 32'h0000_0F00);
    lat_setup_done();
    share(a, la);
    wait_idle();
    lat_pass("ReqS revoking two owners", a, lat_answer, "last answer");

    la = line_at(0, set++, 0);
    share(b, la);
    share(c, la);
    lat_setup_done();
    wr(a, la, wbit(4));
    wait_idle();
    lat_pass("ReqWT after Inv", a, lat_answer, "last answer");
    share(b, la);
    share(c, la);
    lat_setup_done();
    own(a, la, wbit(5));
    wait_idle();
    lat_pass("ReqO after Inv", a, lat_answer, "last answer");

    la = line_at(0, set++, 0);
    share(b, la);
    share(c, la);
    lat_setup_done();
    amo(a, la, 2, AMO_ADD, AMO_SIZE_32, 3, 0);
    wait_idle();
    lat_pass("ReqWT+data after Inv", a, lat_answer, "last answer");
  end

  // passes after the last fill beat, in sets with free ways
  la = line_at(0, set++, 0);
  lat_setup_done();
  rd(a, la, all_words());
  wait_idle();
  lat_pass("ReqV miss", a, lat_fill, "last fill beat");

  la = line_at(0, set++, 0);
  lat_setup_done();
  wr(a, la, wbit(1));
  wait_idle();
  lat_pass("ReqWT miss", a, lat_fill, "last fill beat");

  la = line_at(0, set++, 0);
  lat_setup_done();
  own(a, la, wbit(1));
  wait_idle();
  lat_pass("ReqO miss", a, lat_fill, "last fill beat");

  la = line_at(0, set++, 0);
  lat_setup_done();
  ownd(a, la, all_words());
  wait_idle();
  lat_pass("ReqO+data miss", a, lat_fill, "last fill beat");

  la = line_at(0, set++, 0);
  lat_setup_done();
  amo(a, la, 3, AMO_ADD, AMO_SIZE_32, 1, 0);
  wait_idle();
  lat_pass("ReqWT+data miss", a, lat_fill, "last fill beat");

  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    lat_setup_done();
    share(a, la);
    wait_idle();
    lat_pass("ReqS miss", a, lat_fill, "last fill beat");
  end

  // passes after a hold release: the owner holds its RvkO answer, and a
  // request on the revoked word is sent once the RvkO is on the link
  for (int k = 0; k < 2; k++) begin
    la = line_at(0, set++, 0);
    ownd(b, la, wbit(9));
    fence(b);
    lwr(b, la, wbit(9));
    lat_setup_done();
    knob_fwd_delay[b] = 80;
    n0 = n_rvk;
    wr(a, la, wbit(9));
    while (n_rvk == n0) @(negedge clk);
    if (k == 0) rd(c, la, wbit(9));
    else wr(c, la, wbit(9));
    wait_idle();
    knob_fwd_delay[b] = 0;
    hold_pass(k == 0 ? "ReqV behind a revoking ReqWT" : "ReqWT behind a revoking ReqWT", a, c);
  end

  // and a line hold: Inv answers wait in the network while a ReqV to another
  // word of the line arrives
  if (SHARERS_EN) begin
    la = line_at(0, set++, 0);
    share(b, la);
    share(c, la);
    lat_setup_done();
    u_net.hold_s[0][2] = 1;
    n0 = n_inv;
    wr(a, la, wbit(4));
    while (n_inv < n0 + 2) @(negedge clk);
    rd(d, la, wbit(7));
    while (!lat_acc.exists(d)) @(negedge clk);
    cycles(40);
    u_net.hold_s[0][2] = 0;
    wait_idle();
    hold_pass("ReqV behind an Inv line hold", a, d);
  end

  figure = $sformatf(
      "T_HIT worst %0d cycles (spec %0d), T_PASS worst %0d cycles (spec %0d), atomic second pass worst %0d cycles (spec %0d), %0d cases",
      lat_worst_hit,
      T_HIT,
      lat_worst_pass,
      T_PASS,
      lat_worst_pass2,
      2 * T_PASS,
      lat_cases
  );
endtask

// The parked request must end after its holder and within T_PASS of the
// holder's last response flit.
function automatic void hold_pass(string kind, int holder, int parked);
  checks++;
  if (!lat_last.exists(holder) || !lat_last.exists(parked)) begin
    fail($sformatf("%s: no response of client %0d or %0d on slice 0", kind, holder, parked));
    return;
  end
  if (lat_last[parked] <= lat_last[holder]) begin
    fail($sformatf(
         "%s: the parked request ended in cycle %0d, before its holder in cycle %0d",
         kind,
         lat_last[parked],
         lat_last[holder]
         ));
    return;
  end
  lat_pass(kind, parked, lat_last[holder], "holder's completion");
endfunction

`SHN_TB_TEST("test_target_latency_kinds", test_target_latency_kinds)
