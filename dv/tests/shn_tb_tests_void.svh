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
