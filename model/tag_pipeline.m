-- TAG to footprint FIFO to DAT, with the miss table's update path, one rule firing per clock

const
  NWAY: 2;
  NA: 3;
  NFILL: 2;        -- fill entries, entry NFILL is the refetch entry
  DEPTH: 4;        -- footprint FIFO entries
  NSUB: 5;         -- sub-passes per run
  ERRS: 1;         -- injected errors per run
  RETRIES: 2;
  INVALS: 0;       -- texel cache invalidates per run (1 in the invalidate run)
  WAITS: 0;        -- sub-passes per run that allocate, then wait in the tag stage (1 in the wait run)

  -- rule variants, true is the rule as fixed
  FIX_EOQ_SIDE: true;         -- end-of-quad mark kept in the side array
  FIX_STALL_VIEW: true;       -- a stalled compare keeps its bypassed read
  FIX_BYPASS_KILL: true;      -- the bypass also carries the compare's kill marks
  FIX_REFETCH_WATCH: true;    -- after a rewind the head waits for its refetch to start or close
  FIX_WATCH_MARK: true;       -- a READY or ERROR ends the watch only after the refetch's PENDING
  FIX_WATCH_FREE: true;       -- an ERROR with the data flag and no PENDING needs the refetch entry free first
  FIX_RELEASE_ON_SEND: true;  -- a closed fill frees its slot as its ERROR leaves the held register
  EARLY_READY: true;          -- DAT reads a line whose READY is in the update register
  FIX_CLEAR_WAITS_UPD: true;  -- the clear point also waits for an empty update register
  FIX_CLEAR_MISS_IDLE: true;  -- the clear point waits for the miss table's idle flag, not line states
  FIX_HELD_CLOSE: true;       -- the refetch entry is not ready while its own close is held
  CLOSE_WAITS_BEAT: true;     -- a held refetch close leaves only in a clock without an R beat

type
  Way: 0..NWAY-1;
  Addr: scalarset(NA);
  Ent: 0..NFILL;
  FillEnt: 0..NFILL-1;
  Beat: 0..NFILL+2;    -- none, the last beat of fill 0 or 1, a refetch beat, or a burst of another set
  Pos: 0..DEPTH-1;
  Count: 0..DEPTH;
  Sub: 0..NSUB;
  LState: enum { L_INV, L_PEND, L_READY, L_ERR };
  Status: enum { S_OK, S_BUS, S_DATA };
  Err: enum { X_NONE, X_DBE, X_FLIP, X_PAYLOAD, X_SLVERR, X_FILL_LOST, X_REFETCH_LOST };
  FState: enum { F_FREE, F_OUT, F_CLOSE, F_BUS };
  RState: enum { R_FREE, R_OWNER, R_DATA0, R_DATA1, R_CLOSE };
  EState: enum { E_IDLE, E_DECODE, E_SEND };
  Read: enum { D_READY, D_ERR, D_BAD };
  Phase: enum { P_NONE, P_TAKEN, P_SENT, P_LANDED };

  Data: record
    ok: boolean;
    a: Addr;
  end;

  Line: record
    st: LState;
    tag: Addr;
    par: boolean;
    kill: boolean;
    ref: Count;
    own: Ent;            -- entry whose update lands next
    data: Data;
    dbe: boolean;        -- stored words fail the check
  end;

  View: record           -- tag read of one way
    st: LState;
    tag: Addr;
    par: boolean;
    kill: boolean;
  end;

  Entry: record
    way: Way;            -- side array
    q: Sub;              -- side array
    eoq: boolean;        -- side array when fixed
    a: Addr;             -- requested line, checker only
    pbad: boolean;       -- payload double-bit error
  end;

  Update: record
    v: boolean;
    w: Way;
    st: LState;
    f: Ent;
    dflag: boolean;
    g: boolean;          -- refetch round, checker only
  end;

var
  line: array [Way] of Line;
  -- miss table
  fill: array [FillEnt] of record st: FState; way: Way; end;
  rf: record st: RState; way: Way; lost: boolean; end;
  eng: record st: EState; ent: Ent; end;           -- close engine
  ph: record v: boolean; w: Way; end;              -- held PENDING
  ch: record v: boolean; w: Way; f: Ent; g: boolean; end;   -- held close, ERROR with the data flag
  upd: Update;         -- output register, lands on the line at the end of the next clock
  midle: boolean;      -- registered flag: no fill or refetch entry busy
  -- texel cache invalidate
  ninval: 0..1;
  drain: boolean;
  -- tag stage
  t2v: boolean;
  t2a: Addr;
  t2eoq: boolean;
  t2q: Sub;
  t2view: array [Way] of View;
  t2wait: boolean;     -- allocated its line and waits for its other line
  t2w: Way;
  nwait: 0..WAITS;
  byp: array [Way] of boolean;   -- ways the compare wrote last clock
  -- footprint FIFO, entry 0 at the retire pointer
  fifo: array [Pos] of Entry;
  fcnt: Count;
  rd: 0..1;            -- read pointer minus retire pointer
  -- data store
  d2v: boolean;
  d2rd: Read;
  d2data: Data;
  d2dbe: boolean;
  req: record v: boolean; w: Way; end;             -- refetch request register
  hretry: 0..RETRIES;
  -- the head's watch; mark: the refetch's PENDING has passed the update register,
  -- free: the refetch entry has been free in an earlier clock of the watch
  wt: record v: boolean; w: Way; mark: boolean; free: boolean; end;
  qst: Status;
  -- stream and checker
  nsub: Sub;
  qin: Sub;
  qout: Sub;
  errs: 0..ERRS;
  rphase: Phase;       -- the open refetch, from its request to its own close landing
  rpw: Way;
  rgen: boolean;       -- refetch round, flips with every request taken

procedure Garbage(var x: Data);
begin
  x.ok := false;
  undefine x.a;
end;

procedure ClearLine(l: Way);
begin
  assert isundefined(line[l].own) "line cleared while a fill owns it";
  line[l].st := L_INV;
  undefine line[l].tag;
  line[l].par := true;
  line[l].kill := false;
  line[l].ref := 0;
  undefine line[l].own;
end;

procedure NoUpdate(var u: Update);
begin
  u.v := false;
  undefine u.w;
  undefine u.st;
  undefine u.f;
  undefine u.dflag;
  undefine u.g;
end;

procedure Init();
begin
  for l: Way do
    undefine line[l].own;
    ClearLine(l);
    Garbage(line[l].data);
    line[l].dbe := false;
  endfor;
  for f: FillEnt do fill[f].st := F_FREE; undefine fill[f].way; endfor;
  rf.st := R_FREE;
  undefine rf.way;
  rf.lost := false;
  eng.st := E_IDLE;
  undefine eng.ent;
  ph.v := false;
  undefine ph.w;
  ch.v := false;
  undefine ch.w;
  undefine ch.f;
  undefine ch.g;
  NoUpdate(upd);
  midle := false;
  ninval := INVALS;
  drain := false;
  t2v := false;
  undefine t2a; undefine t2eoq; undefine t2q; undefine t2view;
  t2wait := false;
  undefine t2w;
  nwait := WAITS;
  for w: Way do byp[w] := false; endfor;
  undefine fifo;
  fcnt := 0;
  rd := 0;
  d2v := false;
  undefine d2rd;
  undefine d2data;
  undefine d2dbe;
  req.v := false;
  undefine req.w;
  hretry := 0;
  wt.v := false;
  undefine wt.w;
  wt.mark := false;
  wt.free := false;
  qst := S_OK;
  nsub := 0;
  qin := 0;
  qout := 0;
  errs := ERRS;
  rphase := P_NONE;
  undefine rpw;
  rgen := false;
end;

function Refs(l: Way): Count;
var n: Count;
begin
  n := 0;
  for i: Pos do
    if i < fcnt & fifo[i].way = l then n := n + 1; endif;
  endfor;
  if t2v & t2wait & t2w = l then n := n + 1; endif;
  return n;
end;

function Worse(x: Status; y: Status): Status;
begin
  if x = S_DATA | y = S_DATA then return S_DATA; endif;
  if x = S_BUS | y = S_BUS then return S_BUS; endif;
  return S_OK;
end;

-- A fill's update for the slot is still to enter the update register
function FillUpdateDue(w: Way): boolean;
begin
  for f: FillEnt do
    if (fill[f].st = F_OUT | fill[f].st = F_CLOSE) & fill[f].way = w then return true; endif;
  endfor;
  return ch.v & ch.f != NFILL & ch.w = w;
end;

-- The miss table's slot owner bit, which the refetch entry waits on
function Owned(w: Way): boolean;
begin
  for f: FillEnt do
    if (fill[f].st = F_OUT | fill[f].st = F_CLOSE) & fill[f].way = w then return true; endif;
  endfor;
  return FIX_RELEASE_ON_SEND & ch.v & ch.f != NFILL & ch.w = w;
end;

-- The victim choice only matters when both ways could be taken
function TwoVictims(): boolean;
begin
  return t2v & !t2wait
    & forall w: Way do line[w].ref = 0 & isundefined(line[w].own) endforall;
end;

-- One clock. The choices are the next sub-pass (none, or its line and end-of-quad
-- mark), which R beat arrives, at most one injected error, the victim or flipped way,
-- and whether an allocating sub-pass goes on waiting for its other line.
function Allowed(inv: boolean; beat: Beat; x: Err; vpref: Way; hold: 0..WAITS): boolean;
begin
  return (hold > 0 -> t2v & (t2wait | (nwait > 0 & !drain)))
  & (drain -> !inv)
  & (x = X_NONE | errs > 0)
  & (vpref = 0 | x = X_FLIP | TwoVictims())
  & (beat = 0
     | (beat <= NFILL & fill[beat-1].st = F_OUT)
     | (beat = NFILL+1 & (rf.st = R_DATA0 | rf.st = R_DATA1))
     | (beat = NFILL+2 & (ph.v | ch.v | eng.st = E_SEND)))
  & (x != X_SLVERR | (beat > 0 & (beat <= NFILL | (rf.st = R_DATA1 & !rf.lost))))
  & (x != X_FILL_LOST | (beat > 0 & beat <= NFILL))
  & (x != X_REFETCH_LOST | ((rf.st = R_OWNER | rf.st = R_DATA0 | (rf.st = R_DATA1 & beat != NFILL+1))
                             & !rf.lost))
  & (x != X_FLIP | line[vpref].st != L_INV | t2v)
  & (x != X_DBE | (fcnt > 0 & !req.v & !wt.v))
  & (x != X_PAYLOAD | d2v);
end;

procedure Clock(inv: boolean; var ina: Addr; ineoq: boolean; beat: Beat;
                x: Err; vpref: Way; hold: 0..WAITS);
var
  nline: array [Way] of Line;
  nfill: array [FillEnt] of record st: FState; way: Way; end;
  nrf: record st: RState; way: Way; lost: boolean; end;
  neng: record st: EState; ent: Ent; end;
  nph: record v: boolean; w: Way; end;
  nch: record v: boolean; w: Way; f: Ent; g: boolean; end;
  nupd: Update;
  nreq: record v: boolean; w: Way; end;
  nwt: record v: boolean; w: Way; mark: boolean; free: boolean; end;
  burst: boolean;
  close_free: boolean;
  ready: boolean;
  bw: Way;
  bst: LState;
  bf: Ent;
  pend_taken: boolean;
  close_taken: boolean;
  has_update: boolean;
  done: boolean;
  found: boolean;
  phase: Phase;
  view: array [Way] of View;
  hit: boolean;
  hw: Way;
  killed: array [Way] of boolean;
  vict: boolean;
  vw: Way;
  fe: Ent;
  ffree: boolean;
  t2go: boolean;
  twrite: boolean;
  retire: boolean;
  rewind: boolean;
  d1go: boolean;
  d1rd: Read;
  seen: boolean;
  closed: boolean;
  lost_end: boolean;
  l: Way;
  f: FillEnt;
  e: Entry;
  st: Status;
  ncnt: Count;
begin
  nline := line;
  nfill := fill;
  nrf := rf;
  neng := eng;
  nph := ph;
  nch := ch;
  NoUpdate(nupd);
  nreq := req;
  nwt := wt;
  phase := rphase;

  -- update register lands
  if upd.v then
    assert !isundefined(line[upd.w].own) & line[upd.w].own = upd.f
      "update lands on a line that was cleared or handed to another fill";
    nline[upd.w].st := upd.st;
    nline[upd.w].par := true;
    -- an earlier refetch round's close leaves the slot with the refetch entry
    if upd.st != L_PEND & (upd.f != NFILL | upd.g = rgen) then undefine nline[upd.w].own; endif;
    if upd.f = NFILL & upd.g = rgen then
      if upd.st = L_PEND then
        rphase := P_LANDED;
      else
        assert rphase != P_SENT "refetch READY or ERROR reaches the tag stage ahead of its PENDING";
        rphase := P_NONE;
        undefine rpw;
      endif;
    endif;
  endif;

  -- R beat: a fill's last beat writes the data and completes its burst, and a dropped
  -- burst closes the fill with the data flag
  burst := false;
  undefine bw; undefine bst; undefine bf;
  if beat > 0 & beat <= NFILL then
    f := beat - 1;
    l := fill[f].way;
    assert line[l].own = f "fill ends on a slot it does not own";
    if x = X_FILL_LOST then
      errs := errs - 1;
      nfill[f].st := F_CLOSE;
    else
      burst := true;
      bw := l;
      bf := f;
      if x = X_SLVERR then
        errs := errs - 1;
        bst := L_ERR;
        Garbage(nline[l].data);
        nfill[f].st := F_BUS;
      else
        bst := L_READY;
        nline[l].data.ok := true;
        nline[l].data.a := line[l].tag;
        nfill[f].st := F_FREE;
      endif;
      undefine nfill[f].way;
      nline[l].dbe := false;
    endif;
  elsif beat = NFILL+2 then
    -- a fill of another set takes the update path, and nothing here reads its update
    burst := true;
  elsif beat = NFILL+1 then
    l := rf.way;
    if rf.st = R_DATA0 then
      -- first beat, which completes no burst
      if !rf.lost then
        assert line[l].own = NFILL "refetch writes a slot it does not own";
        Garbage(nline[l].data);
        nline[l].dbe := false;
      endif;
      nrf.st := R_DATA1;
    elsif rf.lost then
      nrf.st := R_CLOSE;
    else
      assert line[l].own = NFILL "refetch ends on a slot it does not own";
      burst := true;
      bw := l;
      bf := NFILL;
      if x = X_SLVERR then
        errs := errs - 1;
        bst := L_ERR;
        Garbage(nline[l].data);
        nrf.st := R_CLOSE;
      else
        bst := L_READY;
        nline[l].data.ok := true;
        nline[l].data.a := line[l].tag;
        nrf.st := R_FREE;
        undefine nrf.way;
      endif;
      nline[l].dbe := false;
    endif;
  endif;

  -- refetch entry: waits for the slot, then takes its PENDING at once. A lost request
  -- word closes it once the slot is free, or before its AR.
  pend_taken := false;
  if x = X_REFETCH_LOST then
    errs := errs - 1;
    nrf.lost := true;
  endif;
  if rf.st = R_OWNER & !Owned(rf.way) then
    nline[rf.way].own := NFILL;
    if rf.lost then
      nrf.st := R_CLOSE;
    else
      assert !ph.v "refetch PENDING not taken at once";
      pend_taken := true;
      nrf.st := R_DATA0;
      rphase := P_SENT;
    endif;
  elsif rf.st = R_DATA0 & rf.lost & beat != NFILL+1 then
    nrf.st := R_CLOSE;
  endif;

  -- A held close leaves, and the engine hands over a close, in a clock without a
  -- completed burst or a held PENDING. A held refetch close also waits while any R beat
  -- is in, so that the entry's ready can come from a flop. The ready is low in every
  -- clock in which the refetch's own close is held and stays.
  close_free := !burst & !ph.v & !(CLOSE_WAITS_BEAT & ch.v & ch.f = NFILL & beat != 0);
  ready := rf.st = R_FREE & !(FIX_HELD_CLOSE & ch.v & ch.f = NFILL & !close_free);

  -- close engine, the refetch first
  close_taken := false;
  if eng.st = E_IDLE then
    found := false;
    if rf.st = R_CLOSE then
      found := true;
      neng.ent := NFILL;
    else
      for g: FillEnt do
        if !found & (fill[g].st = F_CLOSE | fill[g].st = F_BUS) then
          found := true;
          neng.ent := g;
        endif;
      endfor;
    endif;
    if found then neng.st := E_DECODE; endif;
  elsif eng.st = E_DECODE then
    neng.st := E_SEND;
  else
    if eng.ent = NFILL then
      has_update := rf.lost;
    else
      has_update := fill[eng.ent].st = F_CLOSE;
    endif;
    done := !has_update | close_free;
    if has_update & done then
      close_taken := true;
    endif;
    if done then
      if eng.ent = NFILL then
        nrf.st := R_FREE;
        undefine nrf.way;
        nrf.lost := false;
      else
        nfill[eng.ent].st := F_FREE;
        undefine nfill[eng.ent].way;
      endif;
      neng.st := E_IDLE;
      undefine neng.ent;
    endif;
  endif;

  -- update path: a completed burst, else the held PENDING, else the held close
  if burst then
    if beat != NFILL+2 then
      nupd.v := true;
      nupd.w := bw;
      nupd.st := bst;
      nupd.f := bf;
      nupd.dflag := false;
      if bf = NFILL then nupd.g := rgen; endif;
    endif;
  elsif ph.v then
    nupd.v := true;
    nupd.w := ph.w;
    nupd.st := L_PEND;
    nupd.f := NFILL;
    nupd.dflag := false;
    nupd.g := rgen;
    nph.v := false;
    undefine nph.w;
  elsif ch.v & close_free then
    if ch.f = NFILL & ch.g = rgen & phase = P_TAKEN then
      assert ready "refetch closing without PENDING is not ready as its ERROR goes out";
    endif;
    nupd.v := true;
    nupd.w := ch.w;
    nupd.st := L_ERR;
    nupd.f := ch.f;
    nupd.dflag := true;
    if ch.f = NFILL then nupd.g := ch.g; endif;
    nch.v := false;
    undefine nch.w;
    undefine nch.f;
    undefine nch.g;
  endif;
  if pend_taken then
    nph.v := true;
    nph.w := rf.way;
  endif;
  if close_taken then
    nch.v := true;
    nch.f := eng.ent;
    if eng.ent = NFILL then
      nch.w := rf.way;
      nch.g := rgen;
    else
      nch.w := fill[eng.ent].way;
    endif;
  endif;

  -- DAT check stage, holds entry 0
  retire := false;
  rewind := false;
  if d2v then
    e := fifo[0];
    l := e.way;
    if x = X_PAYLOAD then
      errs := errs - 1;
      e.pbad := true;
      fifo[0].pbad := true;
    endif;
    if !e.pbad & (d2rd = D_BAD | (d2rd = D_READY & d2dbe)) then
      if hretry = RETRIES then
        retire := true;
        st := S_DATA;
      else
        hretry := hretry + 1;
        rewind := true;
        nreq.v := true;
        nreq.w := l;
      endif;
    else
      retire := true;
      if e.pbad then
        st := S_DATA;
      elsif d2rd = D_ERR then
        st := S_BUS;
      else
        assert d2data.ok & d2data.a = e.a "data of another line delivered as OK";
        st := S_OK;
      endif;
    endif;
    if retire then
      qst := Worse(qst, st);
      assert nline[l].ref > 0 "reference count underflow";
      nline[l].ref := nline[l].ref - 1;
      if nline[l].ref = 0 & nline[l].kill & isundefined(nline[l].own) then
        nline[l].st := L_INV;
        undefine nline[l].tag;
        nline[l].par := true;
        nline[l].kill := false;
        Garbage(nline[l].data);
        nline[l].dbe := false;
      endif;
      if e.eoq & (FIX_EOQ_SIDE | !e.pbad) then
        assert e.q = qout "result out of order or repeated";
        qout := qout + 1;
        qst := S_OK;
      endif;
      hretry := 0;
    endif;
  endif;

  -- DAT head at the read pointer. An update in the register decides for its line, READY
  -- a clock early and anything else only once it has landed.
  d1go := false;
  undefine d1rd;
  if !rewind & !req.v & !wt.v & (rd = 0 | retire) then
    if rd = 0 then ncnt := 0; else ncnt := 1; endif;
    if ncnt < fcnt then
      e := fifo[ncnt];
      l := e.way;
      if upd.v & upd.w = l then
        if EARLY_READY & upd.st = L_READY then
          d1go := true;
          d1rd := D_READY;
        endif;
      elsif !line[l].par then
        d1go := true;
        d1rd := D_BAD;
      elsif line[l].st = L_READY then
        d1go := true;
        d1rd := D_READY;
      elsif line[l].st = L_ERR then
        d1go := true;
        d1rd := D_ERR;
      endif;
      if d1go & d1rd != D_BAD & rphase != P_NONE & rpw = l then
        assert upd.v & upd.w = l & upd.f = NFILL & upd.st = L_READY
          "rewound entry reads its line before the refetch's own update";
      endif;
      if d1go & d1rd = D_READY & x = X_DBE then
        errs := errs - 1;
        nline[l].dbe := true;
      endif;
    endif;
  endif;

  -- the miss table's second rule for the watch
  assert !(wt.v & ready) | !FillUpdateDue(wt.w)
    "fill update for the watched slot after the refetch entry is free";

  -- refetch request and the head's watch
  if req.v & ready then
    nrf.st := R_OWNER;
    nrf.way := req.w;
    nrf.lost := false;
    nreq.v := false;
    undefine nreq.w;
    rphase := P_TAKEN;
    rpw := req.w;
    rgen := !rgen;
    nwt.v := FIX_REFETCH_WATCH;
    if FIX_REFETCH_WATCH then nwt.w := req.w; endif;
    nwt.mark := false;
    nwt.free := false;
  elsif wt.v then
    seen := rd = 0 & fcnt > 0 & fifo[0].way = wt.w
            & line[wt.w].par & line[wt.w].st = L_PEND;
    closed := upd.v & upd.w = wt.w & (upd.st = L_READY | upd.st = L_ERR)
              & (wt.mark | !FIX_WATCH_MARK);
    lost_end := upd.v & upd.w = wt.w & upd.st = L_ERR & upd.dflag & !wt.mark
                & (wt.free | !FIX_WATCH_FREE);
    if seen then
      assert phase = P_LANDED "watch ends on a PENDING that is not its refetch's";
    endif;
    if !seen & (closed | lost_end) then
      assert upd.f = NFILL & upd.g = rgen "watch ends on an update that is not its refetch's own";
    endif;
    if seen | closed | lost_end then
      nwt.v := false;
      undefine nwt.w;
      nwt.mark := false;
      nwt.free := false;
    else
      if upd.v & upd.w = wt.w & upd.st = L_PEND then nwt.mark := true; endif;
      if ready then nwt.free := true; endif;
    endif;
  endif;

  -- tag stage, second cycle: compare with the read and the bypass. A sub-pass that
  -- waits for its other line makes no lookup, and none while lookups are stopped.
  t2go := false;
  twrite := false;
  hit := false;
  for w: Way do killed[w] := false; endfor;
  if t2v & t2wait then
    view := t2view;
    if hold = 0 & !drain & fcnt < DEPTH then
      t2go := true;
      fifo[fcnt].way := t2w;
      fifo[fcnt].q := t2q;
      fifo[fcnt].eoq := t2eoq;
      fifo[fcnt].a := t2a;
      fifo[fcnt].pbad := false;
      fcnt := fcnt + 1;
    endif;
  elsif t2v then
    view := t2view;
    for w: Way do
      if byp[w] then
        view[w].st := line[w].st;
        if line[w].st = L_INV then undefine view[w].tag; else view[w].tag := line[w].tag; endif;
        view[w].par := line[w].par;
        view[w].kill := line[w].kill;
      endif;
    endfor;
    undefine hw;
    for w: Way do
      if view[w].st != L_INV & !view[w].kill then
        if !view[w].par | (view[w].st = L_ERR & view[w].tag = t2a) then
          killed[w] := true;
          nline[w].kill := true;
          if nline[w].ref = 0 & isundefined(nline[w].own) then
            nline[w].st := L_INV;
            undefine nline[w].tag;
            nline[w].par := true;
            nline[w].kill := false;
            Garbage(nline[w].data);
            nline[w].dbe := false;
          endif;
        elsif view[w].tag = t2a & (view[w].st = L_PEND | view[w].st = L_READY) then
          assert !hit "two ways hit";
          hit := true;
          hw := w;
        endif;
      endif;
    endfor;
    vict := false;
    undefine vw;
    ffree := false;
    undefine fe;
    for w: Way do
      if (!vict | w = vpref) & line[w].ref = 0
         & isundefined(line[w].own) & isundefined(nline[w].own) then
        vict := true;
        vw := w;
      endif;
    endfor;
    for g: FillEnt do
      if !ffree & fill[g].st = F_FREE & nfill[g].st = F_FREE then
        ffree := true;
        fe := g;
      endif;
    endfor;
    if fcnt < DEPTH & (hit | (vict & ffree)) then
      t2go := hold = 0 | hit;
      twrite := !hit;
      if hit then
        assert line[hw].tag = t2a "hit on a way that holds another line";
        nline[hw].ref := nline[hw].ref + 1;
        fifo[fcnt].way := hw;
      else
        assert line[vw].ref = 0 "victim has a nonzero reference count";
        nline[vw].st := L_PEND;
        nline[vw].tag := t2a;
        nline[vw].par := true;
        nline[vw].kill := false;
        nline[vw].ref := 1;
        nline[vw].own := fe;
        nline[vw].dbe := false;
        Garbage(nline[vw].data);
        nfill[fe].st := F_OUT;
        nfill[fe].way := vw;
        fifo[fcnt].way := vw;
      endif;
      if t2go then
        fifo[fcnt].q := t2q;
        fifo[fcnt].eoq := t2eoq;
        fifo[fcnt].a := t2a;
        fifo[fcnt].pbad := false;
        fcnt := fcnt + 1;
      else
        -- the allocation holds its reference while the sub-pass waits
        undefine fifo[fcnt];
        t2wait := true;
        t2w := vw;
        nwait := nwait - 1;
      endif;
    endif;
  endif;

  -- a state bit flips, after this clock's writes
  if x = X_FLIP & nline[vpref].st != L_INV then
    errs := errs - 1;
    nline[vpref].par := false;
  endif;

  -- bypass of this clock's tag writes into the next compare
  for w: Way do
    byp[w] := (twrite & w = vw) | (FIX_BYPASS_KILL & t2v & killed[w]);
  endfor;

  -- footprint FIFO pointers
  if retire then
    for i := 0 to DEPTH-2 do fifo[i] := fifo[i+1]; endfor;
    undefine fifo[DEPTH-1];
    fcnt := fcnt - 1;
  endif;
  if rewind then
    rd := 0;
  elsif d1go then
    rd := 1;
  elsif retire then
    rd := 0;
  endif;
  d2v := d1go;
  if d1go then
    d2rd := d1rd;
    d2data := line[l].data;
    d2dbe := line[l].dbe | nline[l].dbe;
  else
    undefine d2rd;
    undefine d2data;
    undefine d2dbe;
  endif;

  -- tag stage, first cycle: the next sub-pass reads the set
  if t2v & !t2go then
    if FIX_STALL_VIEW then t2view := view; endif;
  else
    t2wait := false;
    undefine t2w;
    t2v := inv;
    if inv then
      t2a := ina;
      t2eoq := ineoq;
      t2q := qin;
      for w: Way do
        t2view[w].st := line[w].st;
        if line[w].st = L_INV then undefine t2view[w].tag; else t2view[w].tag := line[w].tag; endif;
        t2view[w].par := line[w].par;
        t2view[w].kill := line[w].kill;
      endfor;
      nsub := nsub + 1;
      if ineoq then qin := qin + 1; endif;
    else
      undefine t2a; undefine t2eoq; undefine t2q; undefine t2view;
    endif;
  endif;

  -- idle flag from this clock's registers, with this clock's allocation
  midle := (forall g: FillEnt do fill[g].st = F_FREE & nfill[g].st = F_FREE endforall)
           & rf.st = R_FREE & !req.v & !ph.v & !ch.v;

  line := nline;
  fill := nfill;
  rf := nrf;
  eng := neng;
  ph := nph;
  ch := nch;
  upd := nupd;
  req := nreq;
  wt := nwt;
end;

startstate "reset"
begin
  Init();
end;

-- A clock without a new sub-pass leaves the address choice out
ruleset beat: Beat; x: Err; vpref: Way; hold: 0..WAITS do
rule "clock"
  Allowed(false, beat, x, vpref, hold)
==>
var
  none: Addr;
begin
  undefine none;
  Clock(false, none, false, beat, x, vpref, hold);
endrule;
endruleset;

ruleset ina: Addr; ineoq: boolean; beat: Beat; x: Err; vpref: Way; hold: 0..WAITS do
rule "clock with a sub-pass"
  Allowed(true, beat, x, vpref, hold)
  & nsub < NSUB & (ineoq | nsub < NSUB-1)
==>
var
  sub: Addr;
begin
  sub := ina;
  Clock(true, sub, ineoq, beat, x, vpref, hold);
endrule;
endruleset;

-- Asked only while a fill or an update is in flight, the window this checks
rule "texel cache invalidate"
  ninval > 0 & !drain
  & (exists w: Way do line[w].st = L_PEND endexists | upd.v)
==>
  drain := true;
  ninval := 0;
endrule;

-- The clear point waits for an empty FIFO, a tag stage that is empty or holds a
-- waiting sub-pass, an idle data store, the miss table's idle flag and, when fixed,
-- an empty update register. Unfixed, it waits instead for no PENDING line with good
-- parity. A waiting sub-pass gives back its reference and looks up again.
rule "clear point"
  drain & fcnt = 0 & (!t2v | t2wait) & !d2v & !wt.v & !req.v
  & (FIX_CLEAR_MISS_IDLE -> midle)
  & (!FIX_CLEAR_MISS_IDLE -> forall w: Way do !(line[w].st = L_PEND & line[w].par) endforall)
  & (FIX_CLEAR_WAITS_UPD -> !upd.v)
==>
  for w: Way do
    ClearLine(w);
    Garbage(line[w].data);
    line[w].dbe := false;
  endfor;
  for w: Way do byp[w] := false; endfor;
  drain := false;
  if t2v then
    t2wait := false;
    undefine t2w;
    for w: Way do
      t2view[w].st := L_INV;
      undefine t2view[w].tag;
      t2view[w].par := true;
      t2view[w].kill := false;
    endfor;
  endif;
endrule;

-- Reset leads back to the start state, so leaving it out while the head waits loses no
-- state and keeps it from ending every wait in the liveness check
rule "reset with an update in flight"
  upd.v & !wt.v & !req.v
==>
  Init();
endrule;

rule "run complete, start again"
  nsub = NSUB & qout = qin & fcnt = 0 & !t2v
  & (forall f: FillEnt do fill[f].st = F_FREE endforall)
  & rf.st = R_FREE & eng.st = E_IDLE & !ph.v & !ch.v & !upd.v
==>
  Init();
endrule;

invariant "entry line holds its address"
  forall i: Pos do
    i >= fcnt | (line[fifo[i].way].st != L_INV & line[fifo[i].way].tag = fifo[i].a)
  endforall;

invariant "reference count matches the FIFO"
  forall l: Way do line[l].ref = Refs(l) endforall;

invariant "an update in the register belongs to its line's owner"
  !upd.v | (!isundefined(line[upd.w].own) & line[upd.w].own = upd.f);

invariant "waiting sub-pass holds its line"
  !(t2v & t2wait) | (line[t2w].st != L_INV & line[t2w].tag = t2a);

invariant "idle flag only with no entry busy"
  !midle | ((forall f: FillEnt do fill[f].st = F_FREE endforall) & rf.st = R_FREE);

invariant "PENDING line has an owner"
  forall l: Way do line[l].st != L_PEND | !isundefined(line[l].own) endforall;

liveness "the head never waits forever"
  !wt.v & !req.v;
