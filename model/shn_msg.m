-- ============================================================================
-- shn_msg.m : home and client message protocol on one line
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and client kinds
-- ----------------------------------------------------------------------------

const
  NUM_CLIENTS : 3;
  NUM_WORDS   : 2;
  NUM_WRITES  : 1;

  -- K_OWNER: an accelerator that only takes words with ReqO+data and writes them back
  K_MESI      : 0;
  K_ACC       : 1;
  K_GPU       : 2;
  K_OWNER     : 3;
  KIND_0      : K_MESI;
  KIND_1      : K_ACC;
  KIND_2      : K_GPU;

  -- an accelerator may send a part-line write behind its own ReqS
  SECOND_REQ  : 1;

  -- a GPU client sends ReqWT+data
  ATOMIC      : 1;

  -- a maintenance agent works on the line at any time: 0 none, 1 clean, 2 invalidate,
  -- 3 both
  MAINT       : 0;
  -- the home evicts the line when no tracker is busy
  EVICT       : 1;

  -- 1 lets a clean that waits for a victim buffer after its revocation drop its
  -- line hold from the view of other passes
  PARK_RELEASE : 0;

  -- trackers: general slot 0, general slot 1, writeback, per client, then eviction
  -- and maintenance
  NUM_TRK     : 3 * NUM_CLIENTS + 2;
  TRK_EVICT   : 3 * NUM_CLIENTS;
  TRK_MNT     : 3 * NUM_CLIENTS + 1;

type
  cid    : 0..NUM_CLIENTS-1;
  wid    : 0..NUM_WORDS-1;
  tid    : 0..NUM_TRK-1;
  value  : 0..NUM_WRITES;
  mcode  : 1..3;
  slot_t : 0..1;
  mask_t : array [wid] of boolean;
  data_t : array [wid] of value;

  op_t   : enum { OP_V, OP_S, OP_WT, OP_AT, OP_O, OP_OD, OP_WB, OP_EVICT, OP_CLEAN,
                  OP_INVAL };
  fwd_t  : enum { F_REQV, F_REQO, F_REQOD, F_REQS, F_RVKO, F_INV };
  ans_t  : enum { A_DATA, A_FWDACK, A_INVACK, A_NOTOWNER };
  rsp_t  : enum { R_V, R_S, R_O, R_OD, R_WT, R_AT, R_WB, R_ERR };
  -- T_AGAIN: a clean after its revocation commit, T_VB: the same clean waiting for a
  -- victim buffer, T_WRITE: waiting for the B response
  tst_t  : enum { T_PARK, T_REPLAY, T_WAIT, T_FILL, T_AGAIN, T_VB, T_WRITE };
  cst_t  : enum { C_I, C_S, C_O };

  -- client request, undefined when the slot is free
  creq_t : record
    op     : op_t;
    mask   : mask_t;
    val    : value;
    drop_s : boolean;
  end;

  -- writeback copy, undefined when no ReqWB is outstanding
  cwb_t : record
    on   : boolean;
    mask : mask_t;
    data : data_t;
  end;

  client_t : record
    st  : array [wid] of cst_t;
    dat : data_t;
    req : array [slot_t] of creq_t;
    wb  : cwb_t;
  end;

  -- tracker, undefined when idle
  trk_t : record
    st     : tst_t;
    op     : op_t;
    mask   : mask_t;
    pay    : data_t;
    hold   : mask_t;
    dep    : array [tid] of boolean;
    want   : array [cid] of fwd_t;
    buf    : data_t;
    keeper : cid;
    vbuf   : data_t;
  end;

  fmsg_t : record
    op   : fwd_t;
    mask : mask_t;
  end;

  amsg_t : record
    op   : ans_t;
    data : data_t;
    keep : boolean;
  end;

  rmsg_t : record
    op   : rsp_t;
    data : data_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  cl     : array [cid] of client_t;
  trk    : array [tid] of trk_t;
  age    : array [tid] of 0..NUM_TRK-1;
  nact   : 0..NUM_TRK;

  -- network, one slot per tracker and client, delivered in any order
  fwd    : array [tid] of array [cid] of fmsg_t;
  ans    : array [tid] of array [cid] of amsg_t;
  rsp    : array [tid] of rmsg_t;

  -- home line
  valid  : boolean;
  owner  : array [wid] of cid;
  arr    : data_t;
  dirty  : boolean;
  shr    : array [cid] of boolean;
  mem    : data_t;

  -- ghost
  latest : data_t;
  writes : 0..NUM_WRITES;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function kind(c : cid) : 0..3;
begin
  if c = 0 then
    return KIND_0;
  elsif c = 1 then
    return KIND_1;
  else
    return KIND_2;
  endif;
end;

function mk(m : mcode) : mask_t;
var r : mask_t;
begin
  r[0] := (m % 2 = 1);
  r[1] := (m >= 2);
  return r;
end;

function src_of(t : tid) : cid;
begin
  return t % NUM_CLIENTS;
end;

function busy(t : tid) : boolean;
begin
  return !isundefined(trk[t].st);
end;

function has_wb(c : cid) : boolean;
begin
  return !isundefined(cl[c].wb.on);
end;

function has_req(c : cid; k : slot_t) : boolean;
begin
  return !isundefined(cl[c].req[k].op);
end;

function in_wb(c : cid; w : wid) : boolean;
begin
  if has_wb(c) then
    return cl[c].wb.mask[w];
  endif;
  return false;
end;

function owns(c : cid; w : wid) : boolean;
begin
  return cl[c].st[w] = C_O | in_wb(c, w);
end;

-- ownership requested and not yet granted
function wants(c : cid; w : wid) : boolean;
begin
  for k : slot_t do
    if has_req(c, k) then
      if (cl[c].req[k].op = OP_O | cl[c].req[k].op = OP_OD) & cl[c].req[k].mask[w] then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

-- a client never names a word it owns or is writing back
function nameable(c : cid; m : mcode) : boolean;
var mask : mask_t;
begin
  mask := mk(m);
  for w : wid do
    if mask[w] & owns(c, w) then
      return false;
    endif;
  endfor;
  return true;
end;

function all_owned(c : cid; m : mcode) : boolean;
var mask : mask_t;
begin
  mask := mk(m);
  return forall w : wid do mask[w] -> cl[c].st[w] = C_O endforall;
end;

function any_st(c : cid; s : cst_t) : boolean;
begin
  return exists w : wid do cl[c].st[w] = s endexists;
end;

function all_st(c : cid; s : cst_t) : boolean;
begin
  return forall w : wid do cl[c].st[w] = s endforall;
end;

function owned(w : wid) : boolean;
begin
  return !isundefined(owner[w]);
end;

-- memory as a fill would read it once the maintenance write has its B response
function mem_word(w : wid) : value;
begin
  if busy(TRK_MNT) then
    if trk[TRK_MNT].st = T_WRITE then
      return trk[TRK_MNT].vbuf[w];
    endif;
  endif;
  return mem[w];
end;

function quiet() : boolean;
begin
  for c : cid do
    if has_wb(c) then return false; endif;
    for k : slot_t do
      if has_req(c, k) then return false; endif;
    endfor;
  endfor;
  for t : tid do
    if busy(t) then return false; endif;
  endfor;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Home
-- ----------------------------------------------------------------------------

-- array read, checked against the word order
function rd(w : wid) : value;
begin
  assert valid "array read of a missing line";
  assert !owned(w) "array read of an owned word";
  assert arr[w] = latest[w] "read or atomic sees a stale value";
  return arr[w];
end;

procedure respond(t : tid; op : rsp_t; d : data_t);
begin
  assert isundefined(rsp[t].op) "second response for one tracker";
  rsp[t].op := op;
  for w : wid do
    if !isundefined(d[w]) then
      rsp[t].data[w] := d[w];
    endif;
  endfor;
end;

procedure respond_nodata(t : tid; op : rsp_t);
begin
  assert isundefined(rsp[t].op) "second response for one tracker";
  rsp[t].op := op;
end;

procedure send_fwd(t : tid; c : cid; op : fwd_t; w : wid);
begin
  if isundefined(fwd[t][c].op) then
    assert isundefined(trk[t].want[c]) "second forward to one client";
    fwd[t][c].op := op;
    for v : wid do
      fwd[t][c].mask[v] := false;
    endfor;
    trk[t].want[c] := op;
  endif;
  assert fwd[t][c].op = op "mixed forwards to one client";
  fwd[t][c].mask[w] := true;
end;

procedure hold_all(t : tid);
begin
  for w : wid do
    trk[t].hold[w] := true;
  endfor;
end;

procedure start(t : tid; op : op_t; mask : mask_t);
begin
  assert !busy(t) "tracker already busy";
  undefine trk[t];
  trk[t].op := op;
  trk[t].mask := mask;
  for w : wid do
    trk[t].hold[w] := false;
  endfor;
  for u : tid do
    trk[t].dep[u] := false;
  endfor;
  age[t] := nact;
  nact := nact + 1;
end;

procedure release(t : tid);
var empty : boolean;
begin
  for u : tid do
    if busy(u) & u != t then
      if age[u] > age[t] then
        age[u] := age[u] - 1;
      endif;
      trk[u].dep[t] := false;
      if trk[u].st = T_PARK then
        empty := forall v : tid do !trk[u].dep[v] endforall;
        if empty then
          trk[u].st := T_REPLAY;
        endif;
      endif;
    endif;
  endfor;
  nact := nact - 1;
  undefine age[t];
  undefine trk[t];
end;

-- Only runs with maintenance read the dirty bit, so other runs leave it undefined
-- and keep their state count.
procedure mark_dirty();
begin
  if MAINT != 0 then
    dirty := true;
  endif;
end;

-- merge revoked or forwarded data into the array; the words become unowned
procedure take_answers(t : tid);
begin
  for w : wid do
    if !isundefined(trk[t].buf[w]) then
      arr[w] := trk[t].buf[w];
      undefine owner[w];
      mark_dirty();
    endif;
  endfor;
end;

procedure clear_sharers();
begin
  for c : cid do
    shr[c] := false;
  endfor;
end;

procedure maint_done(t : tid);
begin
  if trk[t].op = OP_CLEAN then
    assert valid "clean drops the line";
    assert !dirty "clean leaves the line dirty";
    for w : wid do
      assert !owned(w) "clean leaves an owned word";
      assert arr[w] = latest[w] "clean leaves a stale word in the array";
      assert mem[w] = latest[w] "clean leaves memory stale";
    endfor;
  else
    assert !valid "invalidate leaves the line valid";
    for w : wid do
      assert !owned(w) "invalidate leaves an owned word";
      assert mem[w] = latest[w] "invalidate loses a write";
    endfor;
    for c : cid do
      assert !shr[c] "invalidate leaves a sharer bit";
      for w : wid do
        assert cl[c].st[w] = C_I "invalidate leaves a client copy";
      endfor;
    endfor;
  endif;
  release(t);
end;

-- The victim buffer reaches memory with the B response, and the line stays held
-- until then. A fill that overtook the write would read the old data.
procedure write_back(t : tid);
begin
  for w : wid do
    assert !isundefined(trk[t].vbuf[w]) "owned word written back without its answer";
  endfor;
  undefine trk[t].buf;
  trk[t].st := T_WRITE;
end;

-- acting pass of a line operation, and the replay of a clean after its revocation
procedure maint(t : tid);
var need : boolean;
begin
  if !valid then
    release(t);
    return;
  endif;
  hold_all(t);

  if trk[t].op = OP_CLEAN then
    if exists w : wid do owned(w) endexists then
      for w : wid do
        if owned(w) then
          send_fwd(t, owner[w], F_RVKO, w);
        endif;
      endfor;
      trk[t].st := T_WAIT;
    elsif dirty then
      -- tag written clean with state and sharers kept
      for w : wid do
        trk[t].vbuf[w] := rd(w);
      endfor;
      dirty := false;
      write_back(t);
    else
      maint_done(t);
    endif;
    return;
  endif;

  -- invalidate: tag written I, then the eviction path of a victim
  need := dirty | exists w : wid do owned(w) endexists;
  for w : wid do
    if need & !owned(w) then
      trk[t].vbuf[w] := rd(w);
    endif;
    if owned(w) then
      send_fwd(t, owner[w], F_RVKO, w);
    endif;
  endfor;
  for c : cid do
    if shr[c] then
      send_fwd(t, c, F_INV, 0);
    endif;
  endfor;
  valid := false;
  undefine arr;
  undefine dirty;
  clear_sharers();
  if exists c : cid do !isundefined(trk[t].want[c]) endexists then
    trk[t].st := T_WAIT;
  elsif need then
    write_back(t);
  else
    maint_done(t);
  endif;
end;

-- every answer in: a clean writes them into the array and replays, an invalidate
-- merges them in the victim buffer and writes the line back
procedure maint_commit(t : tid);
var need : boolean;
begin
  if trk[t].op = OP_CLEAN then
    take_answers(t);
    undefine trk[t].buf;
    trk[t].st := T_AGAIN;
    return;
  endif;
  for w : wid do
    if owned(w) then
      assert !isundefined(trk[t].buf[w]) "revoked word without an answer";
      trk[t].vbuf[w] := trk[t].buf[w];
      undefine owner[w];
    endif;
  endfor;
  need := exists w : wid do !isundefined(trk[t].vbuf[w]) endexists;
  if need then
    write_back(t);
  else
    maint_done(t);
  endif;
end;

-- final state and response, at the pipeline pass or at the commit pass
procedure commit(t : tid);
var src : cid;
    d   : data_t;
    m   : mask_t;
begin
  src := src_of(t);
  m := trk[t].mask;
  undefine d;

  switch trk[t].op
  case OP_V:
    -- the owners keep their words, so their data goes to the requester only
    for w : wid do
      if m[w] then
        if !isundefined(trk[t].buf[w]) then
          d[w] := trk[t].buf[w];
        else
          d[w] := rd(w);
        endif;
      endif;
    endfor;
    respond(t, R_V, d);

  case OP_S:
    take_answers(t);
    shr[src] := true;
    if !isundefined(trk[t].keeper) then
      shr[trk[t].keeper] := true;
    endif;
    for w : wid do
      d[w] := rd(w);
    endfor;
    respond(t, R_S, d);

  case OP_WT:
    take_answers(t);
    clear_sharers();
    mark_dirty();
    for w : wid do
      if m[w] then
        arr[w] := trk[t].pay[w];
        latest[w] := trk[t].pay[w];
      endif;
    endfor;
    respond_nodata(t, R_WT);

  case OP_AT:
    take_answers(t);
    clear_sharers();
    mark_dirty();
    for w : wid do
      if m[w] then
        d[w] := rd(w);
        arr[w] := trk[t].pay[w];
        latest[w] := trk[t].pay[w];
      endif;
    endfor;
    respond(t, R_AT, d);

  case OP_O:
    clear_sharers();
    for w : wid do
      if m[w] then
        owner[w] := src;
        undefine arr[w];
      endif;
    endfor;
    respond_nodata(t, R_O);

  case OP_OD:
    clear_sharers();
    for w : wid do
      if m[w] then
        if !isundefined(trk[t].buf[w]) then
          assert trk[t].buf[w] = latest[w] "forwarded data is stale";
          d[w] := trk[t].buf[w];
        else
          d[w] := rd(w);
        endif;
        owner[w] := src;
        undefine arr[w];
      endif;
    endfor;
    respond(t, R_OD, d);

  case OP_EVICT:
    take_answers(t);
    for w : wid do
      mem[w] := rd(w);
    endfor;
    valid := false;
    undefine arr;
    undefine dirty;
    clear_sharers();

  else
    error "commit of an unexpected request";
  endswitch;

  release(t);
end;

-- the T3 decision, once no other tracker holds the footprint
procedure decide(t : tid);
var src    : cid;
    m      : mask_t;
    d      : data_t;
    inv    : boolean;
    fw     : boolean;
    single : boolean;
    first  : cid;
    fop    : fwd_t;
begin
  src := src_of(t);
  m := trk[t].mask;
  undefine d;

  if trk[t].op = OP_CLEAN | trk[t].op = OP_INVAL then
    maint(t);
    return;
  endif;

  if trk[t].op = OP_EVICT then
    hold_all(t);
    for c : cid do
      if shr[c] then
        send_fwd(t, c, F_INV, 0);
      endif;
    endfor;
    for w : wid do
      if owned(w) then
        send_fwd(t, owner[w], F_RVKO, w);
      endif;
    endfor;
    trk[t].st := T_WAIT;
    return;
  endif;

  if !valid then
    if trk[t].op = OP_WB then
      respond_nodata(t, R_WB);
      release(t);
      return;
    endif;
    hold_all(t);
    trk[t].st := T_FILL;
    return;
  endif;

  if trk[t].op != OP_WB then
    for w : wid do
      if m[w] & owned(w) then
        assert owner[w] != src "request names a word its sender owns";
      endif;
    endfor;
  endif;

  switch trk[t].op
  case OP_V:
    fw := exists w : wid do m[w] & owned(w) endexists;
    if !fw then
      commit(t);
      return;
    endif;
    for w : wid do
      if m[w] then
        trk[t].hold[w] := true;
        if owned(w) then
          send_fwd(t, owner[w], F_REQV, w);
        endif;
      endif;
    endfor;
    trk[t].st := T_WAIT;

  case OP_S:
    fw := exists w : wid do owned(w) endexists;
    if !fw then
      commit(t);
      return;
    endif;
    hold_all(t);
    single := true;
    undefine first;
    for w : wid do
      if owned(w) then
        if isundefined(first) then
          first := owner[w];
        elsif owner[w] != first then
          single := false;
        endif;
      endif;
    endfor;
    if single & kind(first) = K_MESI then
      fop := F_REQS;
    else
      fop := F_RVKO;
    endif;
    for w : wid do
      if owned(w) then
        send_fwd(t, owner[w], fop, w);
      endif;
    endfor;
    trk[t].st := T_WAIT;

  case OP_WT, OP_AT, OP_O, OP_OD:
    inv := exists c : cid do c != src & shr[c] endexists;
    fw := exists w : wid do m[w] & owned(w) endexists;
    if !inv & !fw then
      commit(t);
      return;
    endif;
    if inv then
      hold_all(t);
    else
      trk[t].hold := m;
    endif;
    for c : cid do
      if c != src & shr[c] then
        send_fwd(t, c, F_INV, 0);
      endif;
    endfor;
    switch trk[t].op
    case OP_O:  fop := F_REQO;
    case OP_OD: fop := F_REQOD;
    else        fop := F_RVKO;
    endswitch;
    for w : wid do
      if m[w] & owned(w) then
        send_fwd(t, owner[w], fop, w);
      endif;
    endfor;
    trk[t].st := T_WAIT;

  case OP_WB:
    -- only words whose owner ID is the sender are written, but any owned
    -- word sets dirty, because the pass sets it before the IDs are read
    for w : wid do
      if m[w] & owned(w) then
        mark_dirty();
        if owner[w] = src then
          assert trk[t].pay[w] = latest[w] "writeback data is stale";
          arr[w] := trk[t].pay[w];
          undefine owner[w];
        endif;
      endif;
    endfor;
    respond_nodata(t, R_WB);
    release(t);

  else
    error "unexpected request at T3";
  endswitch;
end;

-- words the request must find unheld at T3
function footprint(t : tid) : mask_t;
var all : mask_t;
    src : cid;
begin
  for w : wid do
    all[w] := true;
  endfor;
  switch trk[t].op
  case OP_S, OP_EVICT, OP_CLEAN, OP_INVAL:
    return all;
  case OP_WB:
    return trk[t].mask;
  else
    if !valid then
      return all;
    endif;
    src := src_of(t);
    if trk[t].op != OP_V & (exists c : cid do c != src & shr[c] endexists) then
      return all;
    endif;
    return trk[t].mask;
  endswitch;
end;

-- T3 pass: park behind the holders of the footprint, or act. The held words of a
-- younger parked request are passed over, because parking behind them can close a
-- cycle when the replaying request now needs the whole line.
procedure pass(t : tid);
var foot : mask_t;
    hit  : boolean;
begin
  foot := footprint(t);
  hit := false;
  for u : tid do
    trk[t].dep[u] := false;
    if u != t & busy(u) then
      if trk[u].st = T_WAIT | trk[u].st = T_FILL | age[u] < age[t] then
        for w : wid do
          if foot[w] & trk[u].hold[w] then
            trk[t].dep[u] := true;
            hit := true;
          endif;
        endfor;
      endif;
    endif;
  endfor;
  if hit then
    trk[t].hold := foot;
    trk[t].st := T_PARK;
  else
    for w : wid do
      trk[t].hold[w] := false;
    endfor;
    undefine trk[t].st;
    decide(t);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Client actions
-- ----------------------------------------------------------------------------

procedure drop_s_copy(c : cid);
begin
  for w : wid do
    if cl[c].st[w] = C_S then
      cl[c].st[w] := C_I;
      undefine cl[c].dat[w];
    endif;
  endfor;
end;

-- the home accepts a request in the step that sends it, with its payload pulled
procedure issue(c : cid; k : slot_t; op : op_t; m : mcode);
var t : tid;
begin
  assert !has_req(c, k) "request slot busy";
  undefine cl[c].req[k];
  cl[c].req[k].op := op;
  cl[c].req[k].mask := mk(m);
  cl[c].req[k].drop_s := false;
  if op = OP_WT | op = OP_AT | op = OP_O then
    writes := writes + 1;
    cl[c].req[k].val := writes;
  endif;

  t := k * NUM_CLIENTS + c;
  start(t, op, mk(m));
  if op = OP_WT | op = OP_AT then
    for w : wid do
      if cl[c].req[k].mask[w] then
        trk[t].pay[w] := cl[c].req[k].val;
      endif;
    endfor;
  endif;
  pass(t);
end;

-- the writeback copy is kept until RspWB
procedure send_wb(c : cid; m : mask_t);
var t : tid;
begin
  assert !has_wb(c) "second writeback";
  undefine cl[c].wb;
  cl[c].wb.on := true;
  for w : wid do
    cl[c].wb.mask[w] := m[w];
    if m[w] then
      assert cl[c].st[w] = C_O "writeback of a word not owned";
      cl[c].wb.data[w] := cl[c].dat[w];
      cl[c].st[w] := C_I;
      undefine cl[c].dat[w];
    endif;
  endfor;

  t := 2 * NUM_CLIENTS + c;
  start(t, OP_WB, m);
  for w : wid do
    if m[w] then
      trk[t].pay[w] := cl[c].wb.data[w];
    endif;
  endfor;
  pass(t);
end;

-- a client that writes part of the line gives up its S copy first
procedure part_write(c : cid; k : slot_t);
begin
  drop_s_copy(c);
  if k = 1 then
    cl[c].req[0].drop_s := true;
  endif;
end;

-- give up owned words; a MESI client also writes back the rest of the line
procedure give_up(c : cid; m : mask_t);
var rest : mask_t;
begin
  for w : wid do
    if m[w] & cl[c].st[w] = C_O then
      cl[c].st[w] := C_I;
      undefine cl[c].dat[w];
    endif;
  endfor;
  if kind(c) = K_MESI & any_st(c, C_O) then
    for w : wid do
      rest[w] := cl[c].st[w] = C_O;
    endfor;
    send_wb(c, rest);
  endif;
end;

function word_of(c : cid; w : wid) : value;
begin
  if cl[c].st[w] = C_O then
    return cl[c].dat[w];
  endif;
  return cl[c].wb.data[w];
end;

-- the client holds a forward that names a word whose grant is still in flight
function held(t : tid; c : cid) : boolean;
begin
  if fwd[t][c].op = F_INV then
    return false;
  endif;
  for w : wid do
    if fwd[t][c].mask[w] & wants(c, w) then
      return true;
    endif;
  endfor;
  return false;
end;

function gen_free(c : cid) : boolean;
begin
  return !has_req(c, 0) & !has_req(c, 1);
end;

function second_ok(c : cid) : boolean;
begin
  if SECOND_REQ = 1 & has_req(c, 0) & !has_req(c, 1) then
    return cl[c].req[0].op = OP_S;
  endif;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  undefine cl;
  undefine trk;
  undefine age;
  undefine fwd;
  undefine ans;
  undefine rsp;
  undefine owner;
  undefine arr;
  undefine dirty;
  for c : cid do
    for w : wid do
      cl[c].st[w] := C_I;
    endfor;
    shr[c] := false;
  endfor;
  for w : wid do
    mem[w] := 0;
    latest[w] := 0;
  endfor;
  nact := 0;
  valid := false;
  writes := 0;
end;

-- ----------------------------------------------------------------------------
-- Client requests
-- ----------------------------------------------------------------------------

ruleset c : cid; m : mcode do

  rule "ReqV"
    kind(c) = K_GPU & gen_free(c) & m = 3
  ==>
  begin
    issue(c, 0, OP_V, m);
  end;

  rule "ReqWT"
    kind(c) = K_GPU & gen_free(c) & writes < NUM_WRITES & m != 3
  ==>
  begin
    issue(c, 0, OP_WT, m);
  end;

  rule "ReqWT+data"
    ATOMIC = 1 & kind(c) = K_GPU & gen_free(c) & writes < NUM_WRITES & m != 3
  ==>
  begin
    issue(c, 0, OP_AT, m);
  end;

  rule "ReqO (accelerator)"
    kind(c) = K_ACC & (gen_free(c) | second_ok(c)) & nameable(c, m) & writes < NUM_WRITES
    & m != 3
  ==>
  var k : slot_t;
  begin
    k := (gen_free(c) ? 0 : 1);
    part_write(c, k);
    issue(c, k, OP_O, m);
  end;

  rule "ReqO+data (accelerator)"
    (kind(c) = K_ACC & (gen_free(c) | second_ok(c)) | kind(c) = K_OWNER & gen_free(c))
    & nameable(c, m) & m != 3
  ==>
  var k : slot_t;
  begin
    k := (gen_free(c) ? 0 : 1);
    part_write(c, k);
    issue(c, k, OP_OD, m);
  end;

  rule "ReqWB (accelerator)"
    (kind(c) = K_ACC | kind(c) = K_OWNER) & !has_wb(c) & all_owned(c, m) & m != 3
  ==>
  begin
    send_wb(c, mk(m));
  end;

endruleset;

ruleset c : cid do

  rule "ReqS"
    (kind(c) = K_MESI | kind(c) = K_ACC) & gen_free(c) & !has_wb(c) & all_st(c, C_I)
  ==>
  begin
    issue(c, 0, OP_S, 3);
  end;

  rule "ReqO+data (MESI line)"
    kind(c) = K_MESI & gen_free(c) & !has_wb(c) & !any_st(c, C_O)
  ==>
  begin
    issue(c, 0, OP_OD, 3);
  end;

  rule "ReqWB (MESI line)"
    kind(c) = K_MESI & gen_free(c) & !has_wb(c) & all_st(c, C_O)
  ==>
  var all : mask_t;
  begin
    for w : wid do
      all[w] := true;
    endfor;
    send_wb(c, all);
  end;

  rule "silent drop of S"
    any_st(c, C_S)
  ==>
  begin
    drop_s_copy(c);
  end;

endruleset;

ruleset c : cid; w : wid do

  rule "store to an owned word"
    cl[c].st[w] = C_O & writes < NUM_WRITES
  ==>
  begin
    writes := writes + 1;
    cl[c].dat[w] := writes;
    latest[w] := writes;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Home rules
-- ----------------------------------------------------------------------------

rule "evict the line"
  EVICT = 1 & valid & (forall t : tid do !busy(t) endforall)
==>
var all : mask_t;
begin
  for w : wid do
    all[w] := true;
  endfor;
  start(TRK_EVICT, OP_EVICT, all);
  decide(TRK_EVICT);
end;

ruleset t : tid do

  rule "replay, oldest first"
    busy(t) & trk[t].st = T_REPLAY
    & (forall u : tid do (busy(u) & trk[u].st = T_REPLAY) -> age[u] >= age[t] endforall)
  ==>
  begin
    pass(t);
  end;

  rule "fill and install"
    busy(t) & trk[t].st = T_FILL
  ==>
  begin
    valid := true;
    arr := mem;
    if MAINT != 0 then
      dirty := false;
    endif;
    clear_sharers();
    undefine trk[t].st;
    decide(t);
  end;

  rule "commit pass"
    busy(t) & trk[t].st = T_WAIT
    & (forall c : cid do isundefined(trk[t].want[c]) endforall)
  ==>
  begin
    undefine trk[t].st;
    if trk[t].op = OP_CLEAN | trk[t].op = OP_INVAL then
      maint_commit(t);
    else
      commit(t);
    endif;
  end;

endruleset;

ruleset t : tid; c : cid do
  rule "home takes answer"
    !isundefined(ans[t][c].op)
  ==>
  begin
    assert busy(t) "answer for an idle tracker";
    assert trk[t].st = T_WAIT "answer for a tracker that waits for none";
    assert !isundefined(trk[t].want[c]) "answer from a client not asked";
    switch trk[t].want[c]
    case F_INV:
      assert ans[t][c].op = A_INVACK "Inv answered with data";
    case F_REQO:
      assert ans[t][c].op = A_FWDACK "forwarded ReqO answered with data";
    else
      assert ans[t][c].op != A_NOTOWNER "NotOwner from a recorded owner";
      assert ans[t][c].op = A_DATA "forward answered without data";
      for w : wid do
        if !isundefined(ans[t][c].data[w]) then
          trk[t].buf[w] := ans[t][c].data[w];
        endif;
      endfor;
      if trk[t].want[c] = F_REQS & ans[t][c].keep then
        trk[t].keeper := c;
      endif;
    endswitch;
    undefine trk[t].want[c];
    undefine ans[t][c];
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Maintenance agent
-- ----------------------------------------------------------------------------

ruleset inval : boolean do
  rule "maintenance line operation"
    (inval ? MAINT >= 2 : MAINT % 2 = 1) & !busy(TRK_MNT)
  ==>
  var all : mask_t;
  begin
    for w : wid do
      all[w] := true;
    endfor;
    start(TRK_MNT, (inval ? OP_INVAL : OP_CLEAN), all);
    pass(TRK_MNT);
  end;
endruleset;

-- the clean keeps its line hold, so its replay waits for nobody
ruleset vbfull : boolean do
  rule "clean replays after its revocation"
    busy(TRK_MNT) & trk[TRK_MNT].st = T_AGAIN & (vbfull -> PARK_RELEASE = 1)
  ==>
  begin
    if vbfull then
      for w : wid do
        trk[TRK_MNT].hold[w] := false;
      endfor;
      trk[TRK_MNT].st := T_VB;
    else
      undefine trk[TRK_MNT].st;
      maint(TRK_MNT);
    endif;
  end;
endruleset;

rule "victim buffer free"
  busy(TRK_MNT) & trk[TRK_MNT].st = T_VB
==>
begin
  undefine trk[TRK_MNT].st;
  maint(TRK_MNT);
end;

rule "B response of a maintenance write"
  busy(TRK_MNT) & trk[TRK_MNT].st = T_WRITE
==>
begin
  mem := trk[TRK_MNT].vbuf;
  undefine trk[TRK_MNT].vbuf;
  maint_done(TRK_MNT);
end;

-- ----------------------------------------------------------------------------
-- Client message handlers
-- ----------------------------------------------------------------------------

ruleset t : tid; c : cid; keep : boolean do
  rule "client takes forward"
    !isundefined(fwd[t][c].op) & !held(t, c)
    & (keep -> (fwd[t][c].op = F_REQS & kind(c) = K_MESI & all_st(c, C_O)))
  ==>
  var m    : mask_t;
      a    : amsg_t;
      none : boolean;
  begin
    m := fwd[t][c].mask;
    undefine a;
    switch fwd[t][c].op
    case F_INV:
      -- never held: drop S, and a pending ReqS uses its data once only
      drop_s_copy(c);
      if has_req(c, 0) then
        if cl[c].req[0].op = OP_S then
          cl[c].req[0].drop_s := true;
        endif;
      endif;
      a.op := A_INVACK;

    else
      none := forall w : wid do m[w] -> !owns(c, w) endforall;
      if none & fwd[t][c].op = F_RVKO then
        a.op := A_NOTOWNER;
      else
        for w : wid do
          if m[w] then
            assert owns(c, w) "forward names a word the client does not own";
            a.data[w] := word_of(c, w);
            assert a.data[w] = latest[w] "owner answers a stale value";
          endif;
        endfor;
        a.op := A_DATA;
        switch fwd[t][c].op
        case F_REQV:
        case F_REQO:
          undefine a.data;
          a.op := A_FWDACK;
          give_up(c, m);
        case F_REQOD, F_RVKO:
          give_up(c, m);
        case F_REQS:
          a.keep := keep;
          if keep then
            for w : wid do
              cl[c].st[w] := C_S;
            endfor;
          else
            give_up(c, m);
          endif;
        endswitch;
      endif;
    endswitch;
    assert isundefined(ans[t][c].op) "second answer in flight";
    ans[t][c] := a;
    undefine fwd[t][c];
  end;
endruleset;

ruleset t : tid do
  rule "client takes response"
    !isundefined(rsp[t].op)
  ==>
  var c : cid;
      k : slot_t;
  begin
    assert t != TRK_EVICT "response from the eviction tracker";
    c := src_of(t);
    if t >= 2 * NUM_CLIENTS then
      assert rsp[t].op = R_WB "writeback answered with another response";
      assert has_wb(c) "RspWB without a writeback";
      undefine cl[c].wb;
    else
      k := t / NUM_CLIENTS;
      assert has_req(c, k) "response without a request";
      alias r : cl[c].req[k] do
        switch rsp[t].op
        case R_V:
          -- V copies self-invalidate and are never checked, so none is kept
          assert r.op = OP_V "unexpected RspV";
          for w : wid do
            if r.mask[w] then
              assert cl[c].st[w] = C_I "RspV for a word held in S or O";
            endif;
          endfor;
        case R_S:
          assert r.op = OP_S "unexpected RspS";
          if !r.drop_s then
            for w : wid do
              assert cl[c].st[w] != C_O "RspS over an owned word";
              cl[c].st[w] := C_S;
              cl[c].dat[w] := rsp[t].data[w];
            endfor;
          endif;
        case R_O:
          assert r.op = OP_O "unexpected RspO";
          -- a ReqO is taken for a whole-word store, done on the grant
          for w : wid do
            if r.mask[w] then
              cl[c].st[w] := C_O;
              cl[c].dat[w] := r.val;
              latest[w] := r.val;
            endif;
          endfor;
        case R_OD:
          assert r.op = OP_OD "unexpected RspO+data";
          for w : wid do
            if r.mask[w] then
              cl[c].st[w] := C_O;
              cl[c].dat[w] := rsp[t].data[w];
            endif;
          endfor;
        case R_WT:
          assert r.op = OP_WT "unexpected RspWT";
        case R_AT:
          assert r.op = OP_AT "unexpected RspWT+data";
        else
          error "unexpected response";
        endswitch;
      endalias;
      undefine cl[c].req[k];
    endif;
    undefine rsp[t];
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "one owner per word"
  forall w : wid do forall c : cid do forall d : cid do
    (c != d & cl[c].st[w] = C_O) -> cl[d].st[w] != C_O
  endforall endforall endforall;

invariant "no S copy beside an owner"
  forall c : cid do forall d : cid do forall w : wid do forall v : wid do
    (c != d & cl[c].st[w] = C_S) -> cl[d].st[v] != C_O
  endforall endforall endforall endforall;

invariant "S and O copies hold the latest value"
  forall c : cid do forall w : wid do
    (cl[c].st[w] = C_S | cl[c].st[w] = C_O) -> cl[c].dat[w] = latest[w]
  endforall endforall;

invariant "sharers and owned words never together"
  (exists c : cid do shr[c] endexists) -> (forall w : wid do !owned(w) endforall);

invariant "a clean line equals memory or its write in flight"
  (MAINT != 0 & valid) -> (!dirty -> forall w : wid do !owned(w) -> arr[w] = mem_word(w) endforall);

invariant "quiescent line holds every write"
  quiet() ->
  forall w : wid do
    (exists c : cid do cl[c].st[w] = C_O endexists)
      ? (owned(w) & cl[owner[w]].st[w] = C_O)
      : (!owned(w) & (valid ? arr[w] = latest[w] : mem[w] = latest[w]))
  endforall;

liveness "every request completes"
  quiet();
