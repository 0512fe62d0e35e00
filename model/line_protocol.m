-- Texel cache line life cycle, message level

const
  NW: 2;          -- warp slots
  NB: 2;          -- beats per warp
  NA: 2;          -- line addresses, both in one set
  NWAY: 2;
  NFILL: 2;       -- fill entries, plus the refetch entry
  NQ: 2;          -- quads between TAG and RET
  ERRS: 1;        -- injected faults and errors per run
  RETRIES: 2;     -- failed refetches before DATA_ERROR

  -- rule variants, true is the rule as fixed
  FIX_SLOT_PA: true;     -- slot address valid bit, refetch waits for the fill
  FIX_PARK_CMD: true;    -- command waits until FE has taken the park
  FIX_INV_STALL: true;   -- cache invalidate does not wait for a quad stalled at TAG
  FIX_CLEAR_POINT: true; -- clear waits for the sub-pass between lookup and FIFO write,
                         -- a stalled sub-pass gives back its reference

type
  Warp: scalarset(NW);
  Beat: 0..NB-1;
  BeatCnt: 0..NB;
  Addr: scalarset(NA);
  Data: record            -- line whose bytes these are
    ok: boolean;          -- false for bytes of no line
    a: Addr;
  end;
  Way: scalarset(NWAY);
  Ent: scalarset(NFILL+1);  -- miss entry, also its ARID
  Half: 0..1;
  Count: 0..NQ+1;

  LState: enum { L_INV, L_PEND, L_READY, L_ERR };
  EKind: enum { E_BUS, E_XLATE, E_DATA };
  Status: enum { S_OK, S_DESC, S_BUS, S_XLATE, S_DATA };
  MState: enum { M_FREE, M_WALK, M_AR, M_R };
  DState: enum { D_INV, D_FETCH, D_VALID };
  Cmd: enum { C_NONE, C_REPLAY, C_CANCEL };
  Resp: enum { R_OKAY, R_SLVERR, R_DECERR };
  Inv: enum { I_NONE, I_TEXEL, I_DESC, I_TLB };

  Line: record
    st: LState;
    ek: EKind;
    tag: Addr;
    par: boolean;         -- state parity good
    kill: boolean;        -- never hits, INVALID once drained
    pin: boolean;         -- count lost, never a victim
    ref: Count;
    own: Ent;             -- fill or refetch that writes the slot
  end;

  Slot: record
    pav: boolean;
    pa: Data;
    d: Data;              -- not ok while half written
  end;

  Miss: record
    st: MState;
    slot: Way;
    addr: Addr;
    fa: Data;             -- address on AR
    err: boolean;
    drop: boolean;        -- entry lost to an uncorrectable error, drains its beats
  end;

  Mem: record
    busy: boolean;
    fa: Data;
    nb: Half;
  end;

  Quad: record
    w: Warp;
    b: Beat;
    nul: boolean;
    st: Status;           -- null quads
    a: Addr;
    dsc: boolean;
    slot: Way;
    held: boolean;        -- lookup made, FIFO write to come
    stall: boolean;       -- another line of the sub-pass still waits for a way
  end;

  WarpSlot: record
    act: boolean;
    nacc: BeatCnt;
    addr: array [Beat] of Addr;
    ptr: BeatCnt;
    hold: boolean;
    cancel: boolean;
    infl: BeatCnt;
    drop: boolean;
    nret: BeatCnt;
    pk: boolean;          -- park message RET to FE
    pkb: Beat;
  end;

  Park: record
    used: boolean;
    w: Warp;
    b: Beat;
    cmd: Cmd;
  end;

var
  invleft: boolean;     -- invalidate not yet used in this run
  once: array [Warp] of boolean;
  errs: 0..ERRS;
  arrv: boolean;
  arr: Warp;
  wp: array [Warp] of WarpSlot;
  pk: Park;
  tiv: boolean;
  tin: Quad;
  dst: DState;
  line: array [Way] of Line;
  slot: array [Way] of Slot;
  refetch: Ent;         -- miss entry kept for refetches
  miss: array [Ent] of Miss;
  mem: array [Ent] of Mem;
  dmem: Mem;            -- descriptor fetch
  tlb: boolean;
  wkb: boolean;
  fifo: array [0..NQ-1] of Quad;
  fcnt: Count;
  hbad: boolean;
  hretry: 0..RETRIES;
  inv: Inv;
  selfclr: boolean;     -- TAG wants a clear point for a set locked by a lost count

procedure Garbage(var x: Data);
begin
  x.ok := false;
  undefine x.a;
end;

procedure ClearLine(l: Way);
begin
  assert isundefined(line[l].own) "line cleared while a fill owns it";
  line[l].st := L_INV;
  undefine line[l].ek;
  undefine line[l].tag;
  line[l].par := true;
  line[l].kill := false;
  line[l].pin := false;
  line[l].ref := 0;
  undefine line[l].own;
  -- We drop the bytes and address of a free slot because nothing reads them.
  -- Without FIX_SLOT_PA the refetch reads the stale address, so it stays.
  Garbage(slot[l].d);
  if FIX_SLOT_PA then
    slot[l].pav := false;
    Garbage(slot[l].pa);
  endif;
end;

procedure ClearMiss(e: Ent);
begin
  miss[e].st := M_FREE;
  undefine miss[e].slot;
  undefine miss[e].addr;
  undefine miss[e].fa;
  miss[e].err := false;
  miss[e].drop := false;
end;

procedure ClearMem(var m: Mem);
begin
  m.busy := false;
  undefine m.fa;
  undefine m.nb;
end;

procedure ClearWarp(w: Warp);
begin
  wp[w].act := false;
  undefine wp[w].nacc;
  undefine wp[w].addr;
  undefine wp[w].ptr;
  wp[w].hold := false;
  wp[w].cancel := false;
  wp[w].infl := 0;
  wp[w].drop := false;
  undefine wp[w].nret;
  wp[w].pk := false;
  undefine wp[w].pkb;
end;

procedure ClearPark();
begin
  pk.used := false;
  undefine pk.w;
  undefine pk.b;
  pk.cmd := C_NONE;
end;

-- also the start state, which is why there is no reset rule
procedure Reset();
begin
  errs := ERRS;
  for w: Warp do once[w] := false; endfor;
  arrv := false;
  undefine arr;
  for w: Warp do ClearWarp(w); endfor;
  ClearPark();
  tiv := false;
  undefine tin;
  dst := D_INV;
  for l: Way do
    undefine line[l].own;
    ClearLine(l);
    slot[l].pav := false;
  endfor;
  for e: Ent do ClearMiss(e); endfor;
  for e: Ent do ClearMem(mem[e]); endfor;
  ClearMem(dmem);
  tlb := false;
  wkb := false;
  undefine fifo;
  fcnt := 0;
  hbad := false;
  hretry := 0;
  inv := I_NONE;
  selfclr := false;
end;

function Hits(l: Way; a: Addr): boolean;
begin
  return line[l].st != L_INV & line[l].par & !line[l].kill & line[l].tag = a
       & (line[l].st = L_PEND | line[l].st = L_READY);
end;

function NeedsKill(l: Way; a: Addr): boolean;
begin
  return line[l].st != L_INV & !line[l].kill
       & (!line[l].par | (line[l].st = L_ERR & line[l].tag = a));
end;

-- TAG makes no lookup while it waits for a clear point
function Drain(): boolean;
begin
  return inv = I_TEXEL | selfclr;
end;

function NoFill(): boolean;
begin
  return forall l: Way do isundefined(line[l].own) endforall;
end;

function Quiet(): boolean;
begin
  return !tiv & fcnt = 0 & forall w: Warp do wp[w].infl = 0 endforall;
end;

function Refs(l: Way): Count;
var n: Count;
begin
  n := 0;
  for i: 0..NQ-1 do
    if i < fcnt & !fifo[i].nul & fifo[i].slot = l then n := n + 1; endif;
  endfor;
  if tiv & !tin.nul & tin.held then
    if tin.slot = l then n := n + 1; endif;
  endif;
  return n;
end;

procedure Push(q: Quad);
begin
  assert fcnt < NQ "footprint FIFO overflow";
  fifo[fcnt] := q;
  undefine fifo[fcnt].dsc;
  undefine fifo[fcnt].held;
  undefine fifo[fcnt].stall;
  fcnt := fcnt + 1;
  tiv := false;
  undefine tin;
end;

procedure Pop();
var l: Way;
begin
  if !fifo[0].nul then
    l := fifo[0].slot;
    assert line[l].ref > 0 "reference count underflow";
    line[l].ref := line[l].ref - 1;
    if line[l].ref = 0 & line[l].kill & !line[l].pin then ClearLine(l); endif;
  endif;
  for i := 0 to NQ-2 do fifo[i] := fifo[i+1]; endfor;
  undefine fifo[NQ-1];
  fcnt := fcnt - 1;
  hbad := false;
  hretry := 0;
end;

procedure Result(w: Warp; b: Beat; s: Status; fault: boolean);
begin
  assert wp[w].act & wp[w].infl > 0 "result for a warp with no beat in flight";
  wp[w].infl := wp[w].infl - 1;
  if wp[w].drop then
    assert pk.used & pk.w = w & b > pk.b "dropped beat is not after the parked beat";
  elsif fault & !pk.used then
    pk.used := true;
    pk.w := w;
    pk.b := b;
    pk.cmd := C_NONE;
    wp[w].drop := true;
    wp[w].pk := true;
    wp[w].pkb := b;
  else
    assert b = wp[w].nret "result out of order or repeated";
    undefine wp[w].addr[b];
    wp[w].nret := wp[w].nret + 1;
    if wp[w].nret = NB then
      assert wp[w].infl = 0 & !wp[w].hold "warp retired with work left";
      ClearWarp(w);
    endif;
  endif;
end;

-- the fill or refetch of entry e ends, line l gets its final state
procedure EndFill(e: Ent; st: LState; ek: EKind);
var l: Way;
begin
  l := miss[e].slot;
  assert line[l].own = e "fill ends on a slot it does not own";
  line[l].st := st;
  if st = L_ERR then
    line[l].ek := ek;
    Garbage(slot[l].d);
  else
    undefine line[l].ek;
  endif;
  line[l].par := true;
  undefine line[l].own;
  ClearMiss(e);
end;

procedure StartRefetch(l: Way);
begin
  assert miss[refetch].st = M_FREE "refetch entry busy";
  assert isundefined(line[l].own) "refetch of a slot that a fill owns";
  miss[refetch].slot := l;
  miss[refetch].addr := line[l].tag;
  if !FIX_SLOT_PA | slot[l].pav then
    miss[refetch].st := M_AR;
    miss[refetch].fa := slot[l].pa;
  else
    miss[refetch].st := M_WALK;
  endif;
  line[l].st := L_PEND;
  undefine line[l].ek;
  line[l].par := true;
  line[l].own := refetch;
  Garbage(slot[l].d);
end;

ruleset e: Ent do
startstate "reset"
begin
  refetch := e;
  for l: Way do Garbage(slot[l].pa); endfor;
  Reset();
  invleft := true;
end;
endruleset;

-- shader

ruleset w: Warp; a: Addr do
  rule "warp arrives"
    !arrv & !wp[w].act & !once[w]
  ==>
    once[w] := true;
    ClearWarp(w);
    wp[w].act := true;
    wp[w].nacc := 1;
    wp[w].addr[0] := a;
    wp[w].ptr := 0;
    wp[w].nret := 0;
    arrv := true;
    arr := w;
  endrule;
endruleset;

ruleset a: Addr do
  rule "next beat arrives"
    arrv
  ==>
    wp[arr].addr[wp[arr].nacc] := a;
    wp[arr].nacc := wp[arr].nacc + 1;
    if wp[arr].nacc = NB then
      arrv := false;
      undefine arr;
    endif;
  endrule;
endruleset;

-- front end

ruleset w: Warp do
  rule "FE issues a quad"
    wp[w].act & wp[w].ptr < wp[w].nacc & !wp[w].hold & !tiv & inv != I_DESC
  ==>
    tin.w := w;
    tin.b := wp[w].ptr;
    tin.dsc := false;
    undefine tin.slot;
    tin.held := false;
    tin.stall := false;
    if wp[w].cancel then
      tin.nul := true;
      tin.st := S_XLATE;
      undefine tin.a;
    else
      tin.nul := false;
      undefine tin.st;
      tin.a := wp[w].addr[wp[w].ptr];
    endif;
    tiv := true;
    wp[w].ptr := wp[w].ptr + 1;
    wp[w].infl := wp[w].infl + 1;
  endrule;

  rule "FE takes the park"
    wp[w].pk
  ==>
    assert wp[w].pkb < wp[w].ptr "parked beat was never issued";
    wp[w].ptr := wp[w].pkb;
    wp[w].hold := true;
    wp[w].pk := false;
    undefine wp[w].pkb;
  endrule;
endruleset;

rule "FE acts on the park command"
  pk.used & pk.cmd != C_NONE & wp[pk.w].infl = 0
  & (!FIX_PARK_CMD | (wp[pk.w].hold & !wp[pk.w].pk))
==>
  wp[pk.w].hold := false;
  wp[pk.w].drop := false;
  if pk.cmd = C_CANCEL then wp[pk.w].cancel := true; endif;
  ClearPark();
endrule;

-- descriptor cache

rule "DSC hit"
  tiv & !tin.nul & !tin.dsc & dst = D_VALID
==>
  tin.dsc := true;
endrule;

rule "DSC entry parity error"
  tiv & !tin.nul & !tin.dsc & dst = D_VALID & errs > 0
==>
  dst := D_INV;
  errs := errs - 1;
endrule;

rule "DSC miss, fetch"
  tiv & !tin.nul & !tin.dsc & dst = D_INV
==>
  assert !dmem.busy "descriptor fetch ID in use";
  dst := D_FETCH;
  dmem.busy := true;
  dmem.nb := 0;
endrule;

ruleset r: Resp do
  rule "descriptor beat"
    dmem.busy & (r = R_OKAY | errs > 0)
  ==>
    assert dst = D_FETCH "descriptor beat not expected";
    assert tiv & !tin.nul & !tin.dsc "descriptor beat with no quad waiting";
    ClearMem(dmem);
    if r = R_OKAY then
      dst := D_VALID;
    else
      errs := errs - 1;
      dst := D_INV;
      tin.nul := true;
      tin.st := S_DESC;
      undefine tin.a;
    endif;
  endrule;
endruleset;

-- tag stage

rule "TAG passes a null quad"
  tiv & tin.nul & fcnt < NQ
==>
  Push(tin);
endrule;

ruleset l: Way do
  rule "TAG lookup finds a bad or ERROR way"
    tiv & !tin.nul & tin.dsc & !tin.held & !Drain() & NeedsKill(l, tin.a)
  ==>
    line[l].kill := true;
    if line[l].ref = 0 & !line[l].pin then ClearLine(l); endif;
  endrule;
endruleset;

-- a lookup takes its reference and may then wait for another line of its sub-pass;
-- the FIFO write follows at once unless the FIFO is full or the other line waits
procedure Looked(st: boolean);
begin
  tin.held := true;
  tin.stall := st;
  if !st & fcnt < NQ then Push(tin); endif;
end;

ruleset l: Way; st: boolean do
  rule "TAG hit"
    tiv & !tin.nul & tin.dsc & !tin.held & !Drain() & Hits(l, tin.a)
    & forall v: Way do !NeedsKill(v, tin.a) endforall
  ==>
    assert forall v: Way do v = l | !Hits(v, tin.a) endforall "two ways hit";
    line[l].ref := line[l].ref + 1;
    tin.slot := l;
    Looked(st);
  endrule;
endruleset;

ruleset v: Way; e: Ent do
  rule "TAG allocates"
    tiv & !tin.nul & tin.dsc & !tin.held & !Drain() & e != refetch
    & forall x: Way do !NeedsKill(x, tin.a) & !Hits(x, tin.a) endforall
    & line[v].ref = 0 & !line[v].pin & miss[e].st = M_FREE
  ==>
    assert isundefined(line[v].own) "victim owned by a fill";
    line[v].st := L_PEND;
    undefine line[v].ek;
    line[v].tag := tin.a;
    line[v].par := true;
    line[v].kill := false;
    line[v].ref := 1;
    line[v].own := e;
    slot[v].pav := false;
    if FIX_SLOT_PA then Garbage(slot[v].pa); endif;
    Garbage(slot[v].d);
    miss[e].st := M_WALK;
    miss[e].slot := v;
    miss[e].addr := tin.a;
    tin.slot := v;
    Looked(false);
  endrule;
endruleset;

rule "TAG finds a way for the other line"
  tiv & !tin.nul & tin.held & tin.stall & !Drain()
==>
  tin.stall := false;
endrule;

rule "TAG writes the FIFO"
  tiv & !tin.nul & tin.held & !tin.stall & fcnt < NQ
==>
  Push(tin);
endrule;

-- the lookup waits on a set whose every way is locked, one of them by a lost count
rule "TAG asks for a clear point"
  tiv & !tin.nul & tin.dsc & !tin.held & !selfclr
  & forall x: Way do !NeedsKill(x, tin.a) & !Hits(x, tin.a)
                     & (line[x].ref > 0 | line[x].pin) endforall
  & exists x: Way do line[x].pin endexists
==>
  selfclr := true;
endrule;

-- miss table, micro-TLB and MMU

ruleset e: Ent do
  rule "MISS translates"
    miss[e].st = M_WALK & !miss[e].drop & tlb
  ==>
    miss[e].st := M_AR;
    miss[e].fa.ok := true;
    miss[e].fa.a := miss[e].addr;
  endrule;

  rule "MISS starts a walk"
    miss[e].st = M_WALK & !miss[e].drop & !tlb & !wkb & inv != I_TLB
  ==>
    wkb := true;
  endrule;

  rule "MISS entry uncorrectable"
    miss[e].st != M_FREE & !miss[e].drop & errs > 0
  ==>
    errs := errs - 1;
    EndFill(e, L_ERR, E_DATA);
    if mem[e].busy then
      miss[e].st := M_R;
      miss[e].drop := true;
    endif;
  endrule;
endruleset;

rule "MMU answers"
  wkb
==>
  tlb := true;
  wkb := false;
endrule;

rule "MMU answers with a fault"
  wkb & errs > 0
==>
  errs := errs - 1;
  for e: Ent do
    if miss[e].st = M_WALK & !miss[e].drop then
      EndFill(e, L_ERR, E_XLATE);
    endif;
  endfor;
  wkb := false;
endrule;

-- AXI

ruleset e: Ent do
  rule "AR issues"
    miss[e].st = M_AR & (e = refetch | miss[refetch].st != M_AR)
  ==>
    assert !mem[e].busy "ARID reused while outstanding";
    mem[e].busy := true;
    mem[e].fa := miss[e].fa;
    mem[e].nb := 0;
    if e != refetch then
      slot[miss[e].slot].pa := miss[e].fa;
      slot[miss[e].slot].pav := true;
    endif;
    miss[e].st := M_R;
  endrule;
endruleset;

ruleset i: Ent; r: Resp do
  rule "R beat"
    mem[i].busy & (r = R_OKAY | errs > 0)
  ==>
    assert miss[i].st = M_R "R beat for an entry not waiting for it";
    if r != R_OKAY then
      errs := errs - 1;
      miss[i].err := true;
    endif;
    if !miss[i].drop then
      assert line[miss[i].slot].own = i "slot written by a fill that does not own it";
      assert i = refetch | line[miss[i].slot].tag = miss[i].addr "fill into another line's slot";
      if mem[i].nb = 0 then
        Garbage(slot[miss[i].slot].d);
      elsif r = R_OKAY & !miss[i].err then
        slot[miss[i].slot].d := mem[i].fa;
      endif;
    endif;
    if mem[i].nb = 1 then
      ClearMem(mem[i]);
      if miss[i].drop then
        ClearMiss(i);
      elsif miss[i].err then
        EndFill(i, L_ERR, E_BUS);
      else
        EndFill(i, L_READY, E_BUS);
      endif;
    else
      mem[i].nb := 1;
    endif;
  endrule;
endruleset;

-- data store at the FIFO head

rule "DAT head: null quad"
  fcnt > 0 & fifo[0].nul
==>
  Result(fifo[0].w, fifo[0].b, fifo[0].st, false);
  Pop();
endrule;

-- a state flip is injected where the head sees it
rule "DAT head: bad line state"
  fcnt > 0 & !fifo[0].nul & !hbad & errs > 0
==>
  errs := errs - 1;
  line[fifo[0].slot].par := false;
  hbad := true;
endrule;

rule "DAT head: refetch"
  fcnt > 0 & !fifo[0].nul & hbad
  & (!FIX_SLOT_PA | isundefined(line[fifo[0].slot].own))
==>
  if FIX_SLOT_PA then
    StartRefetch(fifo[0].slot);
  else
    undefine line[fifo[0].slot].own;
    ClearMiss(refetch);
    StartRefetch(fifo[0].slot);
  endif;
  hbad := false;
endrule;

rule "DAT head: READY"
  fcnt > 0 & !fifo[0].nul & !hbad & line[fifo[0].slot].par & line[fifo[0].slot].st = L_READY
==>
  assert slot[fifo[0].slot].d.ok & slot[fifo[0].slot].d.a = fifo[0].a "data of another line delivered as OK";
  Result(fifo[0].w, fifo[0].b, S_OK, false);
  Pop();
endrule;

rule "DAT head: double-bit error"
  fcnt > 0 & !fifo[0].nul & !hbad & line[fifo[0].slot].par & line[fifo[0].slot].st = L_READY
  & errs > 0
==>
  errs := errs - 1;
  if hretry = RETRIES then
    Result(fifo[0].w, fifo[0].b, S_DATA, false);
    Pop();
  else
    assert !FIX_SLOT_PA | slot[fifo[0].slot].pav "READY line without its address";
    hretry := hretry + 1;
    StartRefetch(fifo[0].slot);
  endif;
endrule;

rule "DAT head: ERROR"
  fcnt > 0 & !fifo[0].nul & !hbad & line[fifo[0].slot].par & line[fifo[0].slot].st = L_ERR
==>
  switch line[fifo[0].slot].ek
    case E_BUS: Result(fifo[0].w, fifo[0].b, S_BUS, false);
    case E_XLATE: Result(fifo[0].w, fifo[0].b, S_XLATE, true);
    case E_DATA: Result(fifo[0].w, fifo[0].b, S_DATA, false);
  endswitch;
  Pop();
endrule;

-- soft errors on line state and counts

ruleset l: Way do
  rule "reference count uncorrectable"
    line[l].st != L_INV & !line[l].pin & errs > 0
  ==>
    errs := errs - 1;
    line[l].pin := true;
  endrule;
endruleset;

-- software

ruleset c: Cmd do
  rule "software writes REPLAY or CANCEL"
    pk.used & pk.cmd = C_NONE & c != C_NONE
  ==>
    pk.cmd := c;
  endrule;
endruleset;

ruleset i: Inv do
  rule "software writes an invalidate"
    inv = I_NONE & i != I_NONE & invleft
  ==>
    inv := i;
    invleft := false;
  endrule;
endruleset;

rule "texel cache clear point"
  Drain()
  & (FIX_INV_STALL ? fcnt = 0 : Quiet())
  & (!FIX_CLEAR_POINT | (NoFill() & !(tiv & !tin.nul & tin.held & !tin.stall)))
==>
  for e: Ent do
    assert miss[e].st = M_FREE | miss[e].drop "fill in flight at texel cache clear";
  endfor;
  for l: Way do
    assert line[l].ref = 0 | (tiv & !tin.nul & tin.held & tin.slot = l)
      "reference of a FIFO entry at texel cache clear";
    ClearLine(l);
  endfor;
  -- the stalled sub-pass gets its reference back and looks up again
  if FIX_CLEAR_POINT & tiv & !tin.nul then
    tin.held := false;
    tin.stall := false;
    undefine tin.slot;
  endif;
  if inv = I_TEXEL then inv := I_NONE; endif;
  selfclr := false;
endrule;

rule "descriptor invalidate completes"
  inv = I_DESC & Quiet()
==>
  assert dst != D_FETCH "descriptor fetch in flight at invalidate";
  dst := D_INV;
  inv := I_NONE;
endrule;

rule "TLB invalidate completes"
  inv = I_TLB & !wkb
==>
  tlb := false;
  inv := I_NONE;
endrule;

rule "run complete, start again"
  forall w: Warp do once[w] & !wp[w].act endforall & inv = I_NONE & !selfclr
==>
  Reset();
  invleft := true;
endrule;

-- checks

invariant "entry line holds its address"
  forall i: 0..NQ-1 do
    i >= fcnt | fifo[i].nul
    | (line[fifo[i].slot].st != L_INV & line[fifo[i].slot].tag = fifo[i].a)
  endforall;

invariant "reference count matches the FIFO"
  forall l: Way do line[l].ref = Refs(l) endforall;

invariant "fill owner is a busy entry"
  forall l: Way do
    isundefined(line[l].own)
    | (miss[line[l].own].st != M_FREE & !miss[line[l].own].drop & miss[line[l].own].slot = l)
  endforall;

invariant "PENDING line has an owner"
  forall l: Way do
    line[l].st != L_PEND | !isundefined(line[l].own)
  endforall;
