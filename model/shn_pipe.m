-- ============================================================================
-- shn_pipe.m : tag pipeline, holds and replay, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes
-- ----------------------------------------------------------------------------

const
  NUM_LINES : 3;
  NUM_WAYS  : 2;
  NUM_WORDS : 2;
  NUM_TRK   : 2;

  -- 1 turns on line operations (clean and invalidate)
  MAINT        : 1;
  -- 1 makes a clean's replay after its revocation look up holds like any replay
  REPLAY_WAITS : 0;
  -- 1 turns a clean's line hold into a parked hold when its writeback pass parks
  PARK_RELEASE : 0;
  -- 1 passes over the park hold of a tracker whose dependency vector names the looker
  LOOK_SKIP    : 1;
  -- 1 makes a ReqO that takes owned words of a fully owned line hold the whole line
  LINE_TAKE    : 1;

type
  -- Lines and words are only compared for equality. As scalarsets they let
  -- rumur keep one state per renaming of them.
  lid    : scalarset(NUM_LINES);
  way_t  : 0..NUM_WAYS-1;
  wid    : scalarset(NUM_WORDS);
  tid    : 0..NUM_TRK-1;
  qpos   : 0..NUM_TRK-1;
  qcnt   : 0..NUM_TRK;
  mask_t : array [wid] of boolean;

  -- RD: ReqV or atomic, OW: ReqO, WB: ReqWB, MC: clean, MI: invalidate
  op_t   : enum { RD, OW, WB, MC, MI };
  kst_t  : enum { K_NEW, K_PIPE, K_PARK, K_REPLAY, K_WAIT, K_READY };
  pass_t : enum { P_REQ, P_COMMIT, P_INSTALL };

  -- tag entry, tag undefined when the way is invalid
  entry_t : record
    tag  : lid;
    fill : boolean;
    own  : mask_t;
  end;

  row_t : array [way_t] of entry_t;

  trk_t : record
    st    : kst_t;
    pass  : pass_t;
    op    : op_t;
    line  : lid;
    mask  : mask_t;
    hold  : mask_t;
    vline : lid;
    way   : way_t;
    dep   : array [tid] of boolean;
    age   : qcnt;
    miss  : boolean;
    again : mask_t;
    -- line operation past its acting pass, holding its line and way
    acted : boolean;
    -- clean after its revocation commit, and its replay that skips the hold lookup
    again_mc : boolean;
    nolook   : boolean;
    -- ReqO that revokes every owned word of its line, and whether the owner was
    -- line-granular, which unowns the words it does not name
    take  : boolean;
    whole : boolean;
    -- line operation parked for a victim buffer, and the hold it keeps meanwhile
    vbwait : boolean;
    phold  : boolean;
    -- line operation waiting for the B response of its write
    bwait  : boolean;
  end;

  -- pipeline registers, t undefined for a bubble
  t1_t : record
    t : tid;
  end;

  t2_t : record
    t      : tid;
    rd     : row_t;
    rdlru  : way_t;
    bypass : boolean;
  end;

  t3_t : record
    t    : tid;
    hit  : way_t;
    vict : way_t;
    view : row_t;
    dep  : array [tid] of boolean;
    park : boolean;
    take : boolean;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  row    : row_t;
  lru    : way_t;
  trk    : array [tid] of trk_t;
  nact   : qcnt;

  p1     : t1_t;
  p2     : t2_t;
  p3     : t3_t;
  wreg   : row_t;
  wlru   : way_t;
  issued : boolean;

  -- ghost: requests ordered at T3 on a word and not yet in effect, oldest first
  queue  : array [lid] of array [wid] of array [qpos] of tid;
  qlen   : array [lid] of array [wid] of qcnt;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function busy(t : tid) : boolean;
begin
  return !isundefined(trk[t].st);
end;

function none(m : mask_t) : boolean;
begin
  return forall w : wid do !m[w] endforall;
end;

function all_words() : mask_t;
var m : mask_t;
begin
  for w : wid do
    m[w] := true;
  endfor;
  return m;
end;

function no_words() : mask_t;
var m : mask_t;
begin
  for w : wid do
    m[w] := false;
  endfor;
  return m;
end;

function one_word(v : wid) : mask_t;
var m : mask_t;
begin
  for w : wid do
    m[w] := (w = v);
  endfor;
  return m;
end;

function is_mnt(u : tid) : boolean;
begin
  return trk[u].op = MC | trk[u].op = MI;
end;

-- a tracker acting on its words: past T3 and not yet released. A line operation
-- acts from its acting pass to its completion, replays and parks included.
function active(u : tid) : boolean;
begin
  if !busy(u) then
    return false;
  endif;
  if trk[u].acted & !trk[u].phold then
    return true;
  endif;
  return trk[u].st = K_WAIT | trk[u].st = K_READY
         | (trk[u].st = K_PIPE & trk[u].pass != P_REQ);
end;

-- the way of a line operation is kept from victim choice until it completes
function keeps(u : tid; t : tid; v : way_t) : boolean;
begin
  if u = t | !busy(u) then
    return false;
  endif;
  return trk[u].acted & trk[u].way = v;
end;

function parked(u : tid) : boolean;
begin
  if !busy(u) then
    return false;
  endif;
  return trk[u].st = K_PARK | trk[u].st = K_REPLAY
         | (trk[u].st = K_PIPE & trk[u].pass = P_REQ & !none(trk[u].hold));
end;

-- does tracker u hold any of words m of line l
function holds(u : tid; l : lid; m : mask_t) : boolean;
begin
  if !isundefined(trk[u].vline) then
    if trk[u].vline = l then
      return true;
    endif;
  endif;
  if trk[u].line != l then
    return false;
  endif;
  return exists w : wid do m[w] & trk[u].hold[w] endexists;
end;

function overlap(t : tid; u : tid) : boolean;
var m : mask_t;
begin
  for l : lid do
    for w : wid do
      m := one_word(w);
      if holds(t, l, m) & holds(u, l, m) then
        return true;
      endif;
    endfor;
  endfor;
  return false;
end;

-- the holds a T2 lookup of t sees: every active hold, and parked holds of older trackers
function blocks(u : tid; t : tid; l : lid; m : mask_t) : boolean;
begin
  if u = t | !busy(u) then
    return false;
  endif;
  if active(u) | (parked(u) & trk[u].age < trk[t].age) then
    return holds(u, l, m);
  endif;
  return false;
end;

-- A parked tracker that waits for the looker was ordered behind it, so its park
-- hold does not count. Victim choice still counts it.
function waits_for(u : tid; t : tid) : boolean;
begin
  if LOOK_SKIP = 0 | u = t | !busy(u) then
    return false;
  endif;
  return !active(u) & trk[u].dep[t];
end;

-- an acting ReqWB has cleared its owned bits, so its line counts as fully owned
function wb_line(t : tid; l : lid) : boolean;
begin
  return exists u : tid do
    u != t & active(u) & trk[u].op = WB & trk[u].line = l & !none(trk[u].hold)
  endexists;
end;

-- ----------------------------------------------------------------------------
-- Word order
-- ----------------------------------------------------------------------------

procedure order(t : tid; l : lid; m : mask_t);
begin
  for w : wid do
    if m[w] then
      queue[l][w][qlen[l][w]] := t;
      qlen[l][w] := qlen[l][w] + 1;
    endif;
  endfor;
end;

procedure effect(t : tid; l : lid; m : mask_t);
begin
  for w : wid do
    if m[w] then
      assert qlen[l][w] > 0 "effect without a T3 report";
      assert queue[l][w][0] = t "word takes effect out of T3 order";
      for i : qpos do
        if i < qlen[l][w] - 1 then
          queue[l][w][i] := queue[l][w][i + 1];
        endif;
      endfor;
      qlen[l][w] := qlen[l][w] - 1;
      undefine queue[l][w][qlen[l][w]];
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Tracker release
-- ----------------------------------------------------------------------------

procedure release(t : tid);
begin
  for u : tid do
    if busy(u) & u != t then
      if trk[u].age > trk[t].age then
        trk[u].age := trk[u].age - 1;
      endif;
      trk[u].dep[t] := false;
      if trk[u].st = K_PARK & !trk[u].vbwait & (forall v : tid do !trk[u].dep[v] endforall) then
        trk[u].st := K_REPLAY;
      endif;
    endif;
  endfor;
  -- the vector on its way into T3 is cleared as well, or its request parks on a free tracker
  if !isundefined(p3.t) then
    p3.dep[t] := false;
    p3.park := exists u : tid do p3.dep[u] endexists;
  endif;
  nact := nact - 1;
  undefine trk[t];
end;

-- ----------------------------------------------------------------------------
-- T2: compare, hit, victim choice and hold lookup
-- ----------------------------------------------------------------------------

procedure stage_t2(var out : t3_t);
var t    : tid;
    r    : row_t;
    l    : lid;
    foot : mask_t;
    held : array [way_t] of boolean;
    cand : array [way_t] of boolean;
    any  : boolean;
    hit  : boolean;
    lru2 : way_t;
begin
  undefine out;
  if isundefined(p2.t) then
    return;
  endif;
  t := p2.t;
  out.t := t;

  -- B1
  if p2.bypass then
    r := wreg;
    lru2 := wlru;
  else
    r := p2.rd;
    lru2 := p2.rdlru;
  endif;
  out.view := r;
  for u : tid do
    out.dep[u] := false;
  endfor;
  out.park := false;

  if trk[t].pass != P_REQ then
    return;
  endif;

  out.take := false;

  -- a clean that kept its line hold after its revocation waits for nobody
  if trk[t].nolook & REPLAY_WAITS = 0 then
    for v : way_t do
      if !isundefined(r[v].tag) then
        if r[v].tag = trk[t].line then
          out.hit := v;
        endif;
      endif;
    endfor;
    return;
  endif;

  l := trk[t].line;
  hit := false;
  for v : way_t do
    if !isundefined(r[v].tag) then
      if r[v].tag = l then
        assert !hit "line in two ways";
        hit := true;
        out.hit := v;
      endif;
    endif;
  endfor;

  -- footprint: a miss takes the line, and so does a ReqO that takes a fully owned line
  if !hit then
    foot := all_words();
  else
    foot := trk[t].mask;
    if trk[t].op = OW & (exists w : wid do foot[w] & r[out.hit].own[w] endexists) then
      out.take := (forall w : wid do r[out.hit].own[w] endforall) | wb_line(t, l);
    endif;
    if out.take & LINE_TAKE = 1 then
      foot := all_words();
    endif;
  endif;

  for u : tid do
    if blocks(u, t, l, foot) & !waits_for(u, t) then
      out.dep[u] := true;
      out.park := true;
    endif;
  endfor;

  if hit | trk[t].op = WB | is_mnt(t) then
    return;
  endif;

  -- victim: invalid, then unheld without owned words, then unheld
  for v : way_t do
    held[v] := exists u : tid do keeps(u, t, v) endexists;
    if !isundefined(r[v].tag) then
      for u : tid do
        if blocks(u, t, r[v].tag, all_words()) then
          held[v] := true;
        endif;
      endfor;
    endif;
  endfor;

  for v : way_t do
    cand[v] := isundefined(r[v].tag) & !held[v];
  endfor;
  any := exists v : way_t do cand[v] endexists;
  if !any then
    for v : way_t do
      cand[v] := !held[v] & none(r[v].own);
    endfor;
    any := exists v : way_t do cand[v] endexists;
  endif;
  if !any then
    for v : way_t do
      cand[v] := !held[v];
    endfor;
    any := exists v : way_t do cand[v] endexists;
  endif;

  if !any then
    -- no free way: wait for the holders of the set
    for v : way_t do
      for u : tid do
        if keeps(u, t, v) then
          out.dep[u] := true;
          out.park := true;
        elsif !isundefined(r[v].tag) then
          if blocks(u, t, r[v].tag, all_words()) then
            out.dep[u] := true;
            out.park := true;
          endif;
        endif;
      endfor;
    endfor;
  elsif cand[lru2] then
    out.vict := lru2;
  else
    for v : way_t do
      if cand[v] then
        out.vict := v;
      endif;
    endfor;
  endif;
end;

-- ----------------------------------------------------------------------------
-- T3: decision and writes
-- ----------------------------------------------------------------------------

procedure touch(v : way_t);
begin
  lru := (v = 0 ? 1 : 0);
end;

procedure wait_for_answers(t : tid; m : mask_t);
begin
  trk[t].hold := m;
  trk[t].st := K_WAIT;
end;

procedure done(t : tid);
begin
  effect(t, trk[t].line, trk[t].mask);
  release(t);
end;

-- ----------------------------------------------------------------------------
-- T3: line operations
-- ----------------------------------------------------------------------------

procedure mnt_done(t : tid);
var l : lid;
begin
  l := trk[t].line;
  for v : way_t do
    if !isundefined(row[v].tag) then
      if row[v].tag = l then
        assert trk[t].op = MC "invalidate leaves its line valid";
        assert !row[v].fill & none(row[v].own) "clean leaves an owned word";
      endif;
    endif;
  endfor;
  if trk[t].op = MC then
    assert exists v : way_t do !isundefined(row[v].tag) & row[v].tag = l endexists
      "clean drops its line";
  endif;
  done(t);
end;

-- a write to memory needs a victim buffer, and the line stays held until its B response
procedure mnt_write(t : tid; vbfull : boolean);
begin
  trk[t].hold := all_words();
  if vbfull then
    -- the replay after the victim buffer wait looks up holds again
    trk[t].st := K_PARK;
    trk[t].vbwait := true;
    trk[t].nolook := false;
    trk[t].phold := (PARK_RELEASE = 1);
  else
    trk[t].st := K_WAIT;
    trk[t].bwait := true;
  endif;
end;

procedure t3_maint(t : tid; vbfull : boolean; dirty : boolean);
var v    : way_t;
    l    : lid;
    need : boolean;
begin
  l := trk[t].line;
  trk[t].phold := false;

  if p3.park then
    trk[t].dep := p3.dep;
    trk[t].hold := all_words();
    trk[t].st := K_PARK;
    return;
  endif;

  if isundefined(p3.hit) then
    assert !trk[t].acted "line operation lost its line";
    release(t);
    return;
  endif;
  v := p3.hit;
  if p3.view[v].fill then
    -- acts after the install pass
    assert !trk[t].acted "line operation finds its line being filled";
    trk[t].hold := all_words();
    trk[t].st := K_REPLAY;
    return;
  endif;

  assert row[v].tag = l "hit way holds another line";
  for u : tid do
    if u != t & active(u) then
      assert !holds(u, l, all_words()) "line operation acts on a line another tracker holds";
    endif;
  endfor;

  -- a write that finds no victim buffer parks before it acts
  if trk[t].op = MI then
    need := dirty | !none(row[v].own);
  else
    need := dirty & none(row[v].own);
  endif;
  if !trk[t].acted & vbfull & need then
    mnt_write(t, true);
    return;
  endif;

  if !trk[t].acted then
    order(t, l, all_words());
    trk[t].acted := true;
    trk[t].way := v;
  endif;

  if trk[t].op = MI then
    -- tag written I, then the eviction path of a victim
    undefine row[v];
    row[v].fill := false;
    row[v].own := no_words();
    if need then
      mnt_write(t, false);
    else
      trk[t].hold := all_words();
      mnt_done(t);
    endif;
    return;
  endif;

  if !none(row[v].own) then
    assert !trk[t].again_mc "clean finds owned words after its revocation";
    wait_for_answers(t, all_words());
  elsif trk[t].again_mc | dirty then
    mnt_write(t, vbfull);
  else
    mnt_done(t);
  endif;
end;

procedure t3_request(t : tid; vbfull : boolean; dirty : boolean);
var r    : row_t;
    v    : way_t;
    l    : lid;
    m    : mask_t;
    mine : mask_t;
    foot : mask_t;
begin
  if is_mnt(t) then
    t3_maint(t, vbfull, dirty);
    return;
  endif;

  r := p3.view;
  l := trk[t].line;
  m := trk[t].mask;
  foot := m;
  if isundefined(p3.hit) | (p3.take & LINE_TAKE = 1) then
    foot := all_words();
  endif;

  if p3.park then
    trk[t].dep := p3.dep;
    trk[t].hold := foot;
    trk[t].st := K_PARK;
    return;
  endif;

  -- commit report
  trk[t].hold := no_words();
  order(t, l, m);

  -- hit
  if !isundefined(p3.hit) then
    v := p3.hit;
    trk[t].way := v;
    touch(v);
    assert !isundefined(row[v].tag) "hit way lost its line";
    assert row[v].tag = l "hit way holds another line";
    for u : tid do
      if u != t & active(u) then
        assert !holds(u, l, foot) "request acts on a word another tracker holds";
      endif;
    endfor;

    switch trk[t].op
    case RD:
      if exists w : wid do m[w] & r[v].own[w] endexists then
        wait_for_answers(t, m);
      else
        done(t);
      endif;

    case OW:
      if p3.take then
        -- every owned word is revoked, the unnamed ones included
        for u : tid do
          if u != t & active(u) then
            assert !holds(u, l, r[v].own) "revocation takes a word another tracker holds";
          endif;
        endfor;
        trk[t].take := true;
        wait_for_answers(t, foot);
      elsif exists w : wid do m[w] & r[v].own[w] endexists then
        wait_for_answers(t, m);
      else
        for w : wid do
          if m[w] then
            row[v].own[w] := true;
          endif;
        endfor;
        done(t);
      endif;

    case WB:
      -- owned bits of the named words are cleared now and held until the merge
      for w : wid do
        mine[w] := m[w] & r[v].own[w];
        if mine[w] then
          row[v].own[w] := false;
        endif;
      endfor;
      if none(mine) then
        done(t);
      else
        wait_for_answers(t, mine);
      endif;
    endswitch;
    return;
  endif;

  -- miss
  if trk[t].op = WB then
    done(t);
    return;
  endif;
  v := p3.vict;
  touch(v);
  for u : tid do
    if u != t & busy(u) then
      if trk[u].miss then
        assert trk[u].way != v "two misses pick one way";
      endif;
      if active(u) then
        assert !holds(u, l, all_words()) "miss fills a line another tracker holds";
      endif;
    endif;
  endfor;
  for v2 : way_t do
    if !isundefined(row[v2].tag) then
      assert row[v2].tag != l "miss on a line already in the set";
    endif;
  endfor;
  if !isundefined(row[v].tag) then
    assert !row[v].fill "victim way is being filled";
    for u : tid do
      if u != t & active(u) then
        assert !holds(u, row[v].tag, all_words()) "victim line is held";
      endif;
    endfor;
    trk[t].vline := row[v].tag;
    order(t, row[v].tag, all_words());
  endif;
  undefine row[v];
  row[v].tag := l;
  row[v].fill := true;
  row[v].own := no_words();
  trk[t].way := v;
  trk[t].miss := true;
  wait_for_answers(t, all_words());
end;

procedure t3_commit(t : tid);
var v : way_t;
    m : mask_t;
begin
  v := trk[t].way;
  m := trk[t].mask;
  assert !isundefined(row[v].tag) "commit pass lost its line";
  assert row[v].tag = trk[t].line "commit pass finds another line";
  switch trk[t].op
  case RD:
  case OW:
    for w : wid do
      if m[w] then
        row[v].own[w] := true;
      elsif trk[t].take & trk[t].whole then
        row[v].own[w] := false;
      endif;
    endfor;
  case WB:
    for w : wid do
      if trk[t].again[w] then
        row[v].own[w] := true;
      endif;
    endfor;
  case MC:
    -- revoked words written into the array, then the line is written back by a replay
    row[v].own := no_words();
    trk[t].again_mc := true;
    trk[t].nolook := true;
    trk[t].hold := all_words();
    trk[t].st := K_REPLAY;
    return;
  else
    error "commit pass of an unexpected request";
  endswitch;
  done(t);
end;

procedure t3_install(t : tid);
var v : way_t;
    m : mask_t;
begin
  v := trk[t].way;
  m := trk[t].mask;
  assert !isundefined(row[v].tag) "install pass lost its way";
  assert row[v].tag = trk[t].line & row[v].fill "install pass finds its way taken";
  row[v].fill := false;
  if trk[t].op = OW then
    row[v].own := m;
  endif;
  if !isundefined(trk[t].vline) then
    effect(t, trk[t].vline, all_words());
  endif;
  done(t);
end;

-- ----------------------------------------------------------------------------
-- Issue
-- ----------------------------------------------------------------------------

-- line operations form their own class, with the same order inside it
function eligible(t : tid; s : kst_t) : boolean;
begin
  if !busy(t) then
    return false;
  endif;
  if trk[t].st != s then
    return false;
  endif;
  return forall u : tid do
    (busy(u) & u != t & trk[u].st = s & is_mnt(u) = is_mnt(t)) -> trk[u].age > trk[t].age
  endforall;
end;

function candidate(t : tid) : boolean;
begin
  if !busy(t) then
    return false;
  endif;
  return trk[t].st = K_READY | trk[t].st = K_REPLAY | trk[t].st = K_NEW;
end;

function class_waits(mnt : boolean) : boolean;
begin
  return exists t : tid do candidate(t) & is_mnt(t) = mnt endexists;
end;

procedure pick(var out : t1_t; var got : boolean; mnt : boolean);
begin
  for t : tid do
    if eligible(t, K_READY) & is_mnt(t) = mnt & !got then
      out.t := t;
      got := true;
      trk[t].pass := (trk[t].miss ? P_INSTALL : P_COMMIT);
    endif;
  endfor;
  for t : tid do
    if eligible(t, K_REPLAY) & is_mnt(t) = mnt & !got then
      out.t := t;
      got := true;
      trk[t].pass := P_REQ;
    endif;
  endfor;
  for t : tid do
    if eligible(t, K_NEW) & is_mnt(t) = mnt & !got then
      out.t := t;
      got := true;
      trk[t].pass := P_REQ;
    endif;
  endfor;
end;

-- Issue: passes, then replay, then new requests, oldest first in each, and line
-- operations last. With force set a line operation goes first, which stands for
-- the MAINT_STARVE counter at any count.
procedure issue(var out : t1_t; force : boolean);
var got : boolean;
begin
  undefine out;
  if issued then
    return;
  endif;
  got := false;
  if force then
    pick(out, got, true);
  endif;
  pick(out, got, false);
  pick(out, got, true);
  if got then
    trk[out.t].st := K_PIPE;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  undefine row;
  for v : way_t do
    row[v].fill := false;
    row[v].own := no_words();
  endfor;
  lru := 0;
  undefine trk;
  nact := 0;
  undefine p1;
  undefine p2;
  undefine p3;
  undefine wreg;
  undefine wlru;
  issued := false;
  undefine queue;
  for l : lid do
    for w : wid do
      qlen[l][w] := 0;
    endfor;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

function maint_at_t3() : boolean;
begin
  if isundefined(p3.t) then
    return false;
  endif;
  return is_mnt(p3.t) & trk[p3.t].pass = P_REQ;
end;

-- stall: issue stops for a cycle (S1), only while a line operation is in a tracker
ruleset force : boolean; stall : boolean; vbfull : boolean; dirty : boolean do
rule "clock"
  (force -> class_waits(true) & class_waits(false))
  & (stall -> exists u : tid do busy(u) & is_mnt(u) endexists)
  & (vbfull | dirty -> maint_at_t3())
==>
var n2    : t2_t;
    n3    : t3_t;
    n1    : t1_t;
    wrote : boolean;
    t     : tid;
begin
  -- T2 sees the state at the start of the cycle
  stage_t2(n3);

  -- T1 reads the RAMs before this cycle's T3 write
  undefine n2;
  if !isundefined(p1.t) then
    n2.t := p1.t;
    n2.bypass := !isundefined(p3.t);
    -- the read is kept only when B1 will not replace it
    if !n2.bypass then
      n2.rd := row;
      n2.rdlru := lru;
    endif;
  endif;

  -- T3
  wrote := !isundefined(p3.t);
  if wrote then
    t := p3.t;
    switch trk[t].pass
    case P_REQ:     t3_request(t, vbfull, dirty);
    case P_COMMIT:  t3_commit(t);
    case P_INSTALL: t3_install(t);
    endswitch;
  endif;
  if wrote then
    wreg := row;
    wlru := lru;
  else
    undefine wreg;
    undefine wlru;
  endif;

  -- S3: no request to the set in the cycle after one
  if stall then
    undefine n1;
  else
    issue(n1, force);
  endif;
  issued := !isundefined(n1.t);

  p3 := n3;
  p2 := n2;
  p1 := n1;
end;
endruleset;

-- ----------------------------------------------------------------------------
-- Requests and answers
-- ----------------------------------------------------------------------------

procedure alloc(t : tid; op : op_t; l : lid; m : mask_t);
begin
  undefine trk[t];
  trk[t].st := K_NEW;
  trk[t].op := op;
  trk[t].line := l;
  trk[t].mask := m;
  trk[t].hold := no_words();
  trk[t].again := no_words();
  trk[t].miss := false;
  trk[t].acted := false;
  trk[t].again_mc := false;
  trk[t].nolook := false;
  trk[t].take := false;
  trk[t].whole := false;
  trk[t].vbwait := false;
  trk[t].phold := false;
  trk[t].bwait := false;
  for u : tid do
    trk[t].dep[u] := false;
  endfor;
  trk[t].age := nact;
  nact := nact + 1;
end;

ruleset t : tid; op : op_t; l : lid; w : wid do
  rule "new request"
    !busy(t) & op != MC & op != MI
  ==>
  begin
    alloc(t, op, l, one_word(w));
  end;
endruleset;

ruleset t : tid; inval : boolean; l : lid do
  rule "new line operation"
    MAINT = 1 & !busy(t)
  ==>
  begin
    alloc(t, (inval ? MI : MC), l, all_words());
  end;
endruleset;

ruleset t : tid; whole : boolean do
  rule "answers and fill arrive"
    busy(t) & trk[t].st = K_WAIT & trk[t].op != WB & !trk[t].bwait & (whole -> trk[t].take)
  ==>
  begin
    trk[t].whole := whole;
    trk[t].st := K_READY;
  end;
endruleset;

ruleset t : tid do

  rule "B response of a line operation"
    busy(t) & trk[t].st = K_WAIT & trk[t].bwait
  ==>
  begin
    mnt_done(t);
  end;

  rule "victim buffer free"
    busy(t) & trk[t].st = K_PARK & trk[t].vbwait
  ==>
  begin
    trk[t].vbwait := false;
    trk[t].st := K_REPLAY;
  end;
endruleset;

ruleset t : tid; other : boolean do
  rule "writeback merge result"
    busy(t) & trk[t].st = K_WAIT & trk[t].op = WB
  ==>
  begin
    if other then
      -- a word found owned by another client is set owned again by a commit pass
      trk[t].again := trk[t].hold;
      trk[t].st := K_READY;
    else
      done(t);
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "a line is never in two ways"
  forall v : way_t do forall x : way_t do
    (v != x & !isundefined(row[v].tag) & !isundefined(row[x].tag)) -> row[v].tag != row[x].tag
  endforall endforall;

invariant "two misses never reserve one way"
  forall t : tid do forall u : tid do
    (t != u & busy(t) & busy(u)) -> !(trk[t].miss & trk[u].miss & trk[t].way = trk[u].way)
  endforall endforall;

invariant "two active trackers never hold one word"
  forall t : tid do forall u : tid do
    (t != u & active(t) & active(u)) -> !overlap(t, u)
  endforall endforall;

liveness "every request completes"
  forall t : tid do !busy(t) endforall;
