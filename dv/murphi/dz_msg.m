-- Message-level model of Duzce-CC caches on a snoop interconnect.

const
  NUM_CACHES: 3;
  NUM_VALUES: 2;

  -- Double-bit errors, a ReadClean master outside the model and a reset in
  -- mid-traffic. The Makefile checks them in a second run with two caches,
  -- because they multiply the state space.
  ENABLE_EXTRA: false;

  -- Fix switches. Each is true in the shipped model. The Makefile builds a
  -- copy with one switch false and expects rumur to find a counterexample.
  FIX_MAKEUNIQUE_INSTALL: true;   -- install writes the line in the same step
  FIX_AWVALID_COMMIT: true;       -- no AWVALID while a snoop to the line is in the pipe
  FIX_WRITECLEAN_DIRTY: true;     -- line stays dirty until the WriteClean B
  FIX_MAKEUNIQUE_SHARED: true;    -- MakeUnique from Shared acts like CleanUnique for snoops
  FIX_POISON_KEEP: true;          -- poisoned dirty data is never written back as good

type
  CacheId: scalarset(NUM_CACHES);
  Value: scalarset(NUM_VALUES);

  LineState: enum { LS_I, LS_SC, LS_SD, LS_UC, LS_UD, LS_PD };
  ReqKind: enum { RQ_NONE, RQ_RS, RQ_RU, RQ_CU, RQ_MU, RQ_CS, RQ_CI };
  ReqPhase: enum { RP_AR, RP_WAIT };
  SnpKind: enum { SN_NONE, SN_RS, SN_RC, SN_RU, SN_CI, SN_MI, SN_CS };
  SnpPhase: enum { SP_QUEUE, SP_PIPE, SP_HELD };
  EvKind: enum { EV_NONE, EV_WB, EV_WC, EV_EVICT };
  EvPhase: enum { EP_OWN, EP_WAITB };

  Cache: record
    st: LineState;
    data: Value;
    cleaning: boolean;            -- WriteClean of this line waits for B

    -- MSHR
    req: ReqKind;
    rph: ReqPhase;
    upgrade: boolean;             -- store merged into a pending ReadShared
    lost: boolean;                -- Shared copy invalidated under CleanUnique or MakeUnique
    wasShared: boolean;           -- MakeUnique issued while the line is held Shared
    rack: boolean;                -- RACK owed

    -- store-merge buffer, one entry
    sbValid: boolean;
    sbValue: Value;
    sbFull: boolean;

    -- eviction buffer, one entry
    ev: EvKind;
    evPhase: EvPhase;
    evState: LineState;
    evData: Value;
    evOwn: boolean;               -- entry carries the dirty ownership

    -- snoop
    snp: SnpKind;
    sph: SnpPhase;
    snpEntry: boolean;            -- lookup hit the eviction entry before AWVALID

    -- reservation
    resv: boolean;
  end;

  Txn: record
    active: boolean;
    external: boolean;            -- ReadClean from a master outside the model
    req: CacheId;
    kind: ReqKind;
    snp: SnpKind;
    done: array [CacheId] of boolean;
    hasData: boolean;
    data: Value;
    dirty: boolean;
    shared: boolean;
    failed: boolean;
    discarded: boolean;           -- MakeInvalid dropped dirty data
    responded: boolean;           -- R sent, RACK awaited
    wroteBack: boolean;           -- ghost, snoop data written to memory
    lostSeen: boolean;            -- ghost, a CleanUnique requester lost its copy
  end;

  WriteTxn: record
    active: boolean;
    kind: EvKind;
    data: Value;
    own: boolean;
  end;

var
  cache: array [CacheId] of Cache;
  txn: Txn;
  wr: array [CacheId] of WriteTxn;
  mem: Value;
  memBad: boolean;
  latest: Value;                  -- ghost, value of the last performed store
  latestBad: boolean;             -- ghost, the latest value is poisoned
  injected: boolean;              -- ghost, one double-bit error per run
  poisonFlushed: boolean;         -- ghost, one flush of a poisoned line per run
  draining: boolean;              -- no new core requests from here on
  resetDone: boolean;             -- ghost, one reset in mid-traffic per run

-- HELPERS

function isValid(s: LineState): boolean;
begin
  return s != LS_I;
end;

function isUnique(s: LineState): boolean;
begin
  return s = LS_UC | s = LS_UD | s = LS_PD;
end;

function isDirty(s: LineState): boolean;
begin
  return s = LS_UD | s = LS_SD | s = LS_PD;
end;

function snoopFor(k: ReqKind): SnpKind;
begin
  switch k
  case RQ_RS: return SN_RS;
  case RQ_RU: return SN_RU;
  case RQ_CU: return SN_CI;
  case RQ_MU: return SN_MI;
  case RQ_CS: return SN_CS;
  case RQ_CI: return SN_CI;
  else error "no snoop for request";
  endswitch;
end;

-- State a line is left in by a snoop, and what the response carries.
function snoopNext(k: SnpKind; s: LineState): LineState;
begin
  if s = LS_I then return LS_I; endif;
  if s = LS_PD then
    -- Only ReadShared and ReadUnique take a poisoned line, MakeInvalid drops it
    if k = SN_RS | k = SN_RU | k = SN_MI then return LS_I; endif;
    return LS_PD;
  endif;
  switch k
  case SN_RS, SN_RC:
    switch s
    case LS_UC: return LS_SC;
    case LS_UD: return LS_SD;
    else return s;
    endswitch;
  case SN_CS:
    switch s
    case LS_UD: return LS_UC;
    case LS_SD: return LS_SC;
    else return s;
    endswitch;
  case SN_RU, SN_CI, SN_MI:
    return LS_I;
  else
    error "unexpected snoop kind";
  endswitch;
end;

function snoopData(k: SnpKind; s: LineState): boolean;
begin
  if s = LS_I | k = SN_MI then return false; endif;
  if s = LS_PD then return k != SN_CI; endif;
  switch k
  case SN_RS, SN_RC, SN_RU: return true;
  case SN_CI, SN_CS: return isDirty(s);
  else return false;
  endswitch;
end;

function snoopPassDirty(k: SnpKind; s: LineState): boolean;
begin
  return snoopData(k, s) & isDirty(s) & !isDirty(snoopNext(k, s));
end;

procedure clearMshr(var c: Cache);
begin
  c.req := RQ_NONE;
  undefine c.rph;
  c.upgrade := false;
  c.lost := false;
  c.wasShared := false;
end;

procedure clearEntry(var c: Cache);
begin
  c.ev := EV_NONE;
  undefine c.evPhase;
  undefine c.evState;
  undefine c.evData;
  c.evOwn := false;
end;

procedure clearSnoop(var c: Cache);
begin
  c.snp := SN_NONE;
  undefine c.sph;
  c.snpEntry := false;
end;

procedure setLine(var c: Cache; s: LineState; v: Value);
begin
  c.st := s;
  if s = LS_I then
    undefine c.data;
  else
    c.data := v;
  endif;
  if !isUnique(s) & c.resv then
    c.resv := false;
  endif;
end;

procedure allocate(var c: Cache; k: ReqKind);
begin
  c.req := k;
  c.rph := RP_AR;
  c.upgrade := false;
  c.lost := false;
  c.wasShared := false;
end;

procedure moveVictim(var c: Cache);
begin
  if isDirty(c.st) then
    c.ev := EV_WB;
    c.evData := c.data;
    c.evOwn := true;
  else
    c.ev := EV_EVICT;
    undefine c.evData;
    c.evOwn := false;
  endif;
  c.evPhase := EP_OWN;
  c.evState := c.st;
  c.resv := false;
  setLine(c, LS_I, latest);
end;

-- Record one snoop response in the interconnect.
procedure respond(id: CacheId; k: SnpKind; s: LineState; v: Value; hasData: boolean);
begin
  txn.done[id] := true;
  if hasData & snoopData(k, s) then
    if txn.hasData then
      assert txn.data = v "two snoop responses carry different data";
    endif;
    txn.hasData := true;
    txn.data := v;
  endif;
  if snoopPassDirty(k, s) then
    if txn.external | txn.kind = RQ_CU | txn.kind = RQ_CS | txn.kind = RQ_CI then
      -- The interconnect writes it back ahead of any later write of the line.
      mem := v;
      memBad := s = LS_PD;
      txn.wroteBack := true;
    else
      assert !txn.dirty "second PassDirty in one transaction";
      txn.dirty := true;
    endif;
  endif;
  -- Only a read that takes data from a poisoned line fails, cleans are answered OKAY
  if s = LS_PD & (k = SN_RS | k = SN_RC | k = SN_RU) then
    txn.failed := true;
  endif;
  if k = SN_MI & isDirty(s) then
    txn.discarded := true;
  endif;
  if isValid(snoopNext(k, s)) then
    txn.shared := true;
  endif;
end;

function snoopBlocked(c: CacheId): boolean;
begin
  return cache[c].rack |
         (cache[c].ev != EV_NONE & cache[c].evPhase != EP_OWN);
end;

procedure snoopAct(c: CacheId);
var
  k: SnpKind;
  s: LineState;
  v: Value;
  seen: LineState;
begin
  k := cache[c].snp;
  assert txn.active "snoop response with no transaction";

  if cache[c].snpEntry & cache[c].ev = EV_WC & cache[c].evOwn = false then
    -- A snoop before AWVALID cancels the WriteClean and sees the line dirty.
    assert cache[c].evPhase = EP_OWN "WriteClean committed under a snoop";
    cache[c].cleaning := false;
    clearEntry(cache[c]);
    cache[c].snpEntry := false;
  endif;

  if cache[c].snpEntry then
    -- Answered from the eviction entry.
    s := cache[c].evState;
    if cache[c].ev = EV_WB | cache[c].ev = EV_WC then
      v := cache[c].evData;
    else
      v := latest;
    endif;
    respond(c, k, s, v, cache[c].ev != EV_EVICT);
    seen := snoopNext(k, s);
    if cache[c].ev = EV_NONE then
      error "snoop hit on a cancelled entry";
    endif;
    if !isValid(seen) then
      clearEntry(cache[c]);
    elsif !isDirty(seen) then
      cache[c].ev := EV_EVICT;
      cache[c].evState := seen;
      undefine cache[c].evData;
      cache[c].evOwn := false;
    else
      cache[c].evState := seen;
    endif;
  else
    s := cache[c].st;
    -- A pending MakeUnique from Shared without the fix hides the copy.
    if cache[c].req = RQ_MU & cache[c].wasShared & !FIX_MAKEUNIQUE_SHARED then
      s := LS_I;
    endif;
    if isValid(s) then
      v := cache[c].data;
    else
      v := latest;
    endif;
    respond(c, k, s, v, true);
    if s != LS_I | cache[c].st = LS_I then
      seen := snoopNext(k, s);
      if cache[c].st != LS_I & seen = LS_I &
         (cache[c].req = RQ_CU | cache[c].req = RQ_MU) then
        cache[c].lost := true;
        if cache[c].req = RQ_CU then txn.lostSeen := true; endif;
      endif;
      if isValid(cache[c].st) then
        setLine(cache[c], seen, cache[c].data);
      endif;
      if seen = LS_I then
        cache[c].resv := false;
      endif;
    endif;
  endif;
  clearSnoop(cache[c]);
end;

-- START

-- Every cache and the interconnect reset together, so every open transaction
-- is dropped on both sides. Memory keeps what it holds.
procedure resetAll();
begin
  for c: CacheId do
    cache[c].st := LS_I;
    undefine cache[c].data;
    cache[c].cleaning := false;
    clearMshr(cache[c]);
    cache[c].rack := false;
    cache[c].sbValid := false;
    undefine cache[c].sbValue;
    cache[c].sbFull := false;
    clearEntry(cache[c]);
    clearSnoop(cache[c]);
    cache[c].resv := false;
    wr[c].active := false;
    undefine wr[c].kind;
    undefine wr[c].data;
    wr[c].own := false;
  end;
  undefine txn;
  txn.active := false;
  latest := mem;
  latestBad := memBad;
  injected := false;
  poisonFlushed := false;
  draining := false;
end;

ruleset initial: Value do
startstate "reset"
begin
  mem := initial;
  memBad := false;
  resetDone := false;
  resetAll();
end;
endruleset;

-- One reset in mid-traffic per run, in the two-cache configuration only
rule "reset under traffic"
  ENABLE_EXTRA & !draining & !resetDone &
  (txn.active | exists c: CacheId do
     cache[c].req != RQ_NONE | cache[c].ev != EV_NONE | cache[c].sbValid
   end)
==>
begin
  resetDone := true;
  resetAll();
end;

-- CORE SIDE

ruleset c: CacheId do

  rule "load miss"
    !draining &
    cache[c].st = LS_I & cache[c].req = RQ_NONE & cache[c].ev = EV_NONE &
    !cache[c].rack
  ==>
  begin
    allocate(cache[c], RQ_RS);
  end;

  ruleset v: Value; full: boolean do
    rule "store"
      !draining &
      !cache[c].sbValid & !cache[c].cleaning &
      ((cache[c].req = RQ_NONE & !full & (cache[c].st = LS_UC | cache[c].st = LS_UD)) |
       (cache[c].req = RQ_NONE & full & cache[c].st = LS_PD) |
       (cache[c].req = RQ_RS & !full) |
       (cache[c].req = RQ_NONE & cache[c].ev = EV_NONE & !cache[c].rack &
        (cache[c].st = LS_I | cache[c].st = LS_SC | cache[c].st = LS_SD)))
    ==>
    begin
      if cache[c].req = RQ_NONE & isUnique(cache[c].st) then
        -- Hit on a Unique line. A whole-line store is the only way to clear
        -- a poisoned line.
        setLine(cache[c], LS_UD, v);
        latest := v;
        latestBad := false;
      else
        cache[c].sbValid := true;
        cache[c].sbValue := v;
        cache[c].sbFull := full;
        if cache[c].req = RQ_RS then
          cache[c].upgrade := true;
        elsif full then
          allocate(cache[c], RQ_MU);
          cache[c].wasShared := cache[c].st != LS_I;
        elsif cache[c].st = LS_I then
          allocate(cache[c], RQ_RU);
        else
          allocate(cache[c], RQ_CU);
        endif;
      endif;
    end;
  end;

  -- The line can be lost to a snoop or a replacement between the fill and
  -- the drain. The entry then requests it again.
  rule "store requests its line again"
    cache[c].sbValid & cache[c].req = RQ_NONE & cache[c].ev = EV_NONE &
    !cache[c].rack & !cache[c].cleaning &
    (cache[c].st = LS_I | cache[c].st = LS_SC | cache[c].st = LS_SD)
  ==>
  begin
    if cache[c].sbFull then
      allocate(cache[c], RQ_MU);
      cache[c].wasShared := cache[c].st != LS_I;
    elsif cache[c].st = LS_I then
      allocate(cache[c], RQ_RU);
    else
      allocate(cache[c], RQ_CU);
    endif;
  end;

  -- A waiting store whose fill installed the line poisoned. A whole-line
  -- store clears the poison, a partial one is dropped with a bus error.
  rule "store meets a poisoned line"
    cache[c].sbValid & cache[c].st = LS_PD & cache[c].req = RQ_NONE
  ==>
  begin
    if cache[c].sbFull then
      setLine(cache[c], LS_UD, cache[c].sbValue);
      latest := cache[c].sbValue;
      latestBad := false;
    endif;
    cache[c].sbValid := false;
    undefine cache[c].sbValue;
    cache[c].sbFull := false;
  end;

  rule "store drains to a Unique line"
    cache[c].sbValid & (cache[c].st = LS_UC | cache[c].st = LS_UD) &
    cache[c].req = RQ_NONE & !cache[c].cleaning
  ==>
  begin
    setLine(cache[c], LS_UD, cache[c].sbValue);
    latest := cache[c].sbValue;
    cache[c].sbValid := false;
    undefine cache[c].sbValue;
    cache[c].sbFull := false;
  end;

  rule "LR hit"
    !draining &
    isUnique(cache[c].st) & cache[c].st != LS_PD & cache[c].req = RQ_NONE &
    !cache[c].resv
  ==>
  begin
    cache[c].resv := true;
  end;

  ruleset v: Value do
    rule "SC"
      !draining &
      !cache[c].sbValid & cache[c].req = RQ_NONE & cache[c].snp = SN_NONE &
      !cache[c].cleaning & cache[c].resv
    ==>
    begin
      if cache[c].resv & (cache[c].st = LS_UC | cache[c].st = LS_UD) then
        setLine(cache[c], LS_UD, v);
        latest := v;
      endif;
      cache[c].resv := false;
    end;
  end;

  rule "victim moves to eviction buffer"
    !draining &
    isValid(cache[c].st) & cache[c].st != LS_PD & cache[c].req = RQ_NONE &
    cache[c].ev = EV_NONE & !cache[c].cleaning &
    !(cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE)
  ==>
  begin
    moveVictim(cache[c]);
  end;

  rule "clean line dropped silently"
    !draining &
    (cache[c].st = LS_SC | cache[c].st = LS_UC) & cache[c].req = RQ_NONE &
    !(cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE)
  ==>
  begin
    setLine(cache[c], LS_I, latest);
    cache[c].resv := false;
  end;

  rule "cbo.clean of a dirty line"
    !draining &
    (cache[c].st = LS_UD | cache[c].st = LS_SD) &
    cache[c].req = RQ_NONE & cache[c].ev = EV_NONE &
    !(cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE)
  ==>
  begin
    cache[c].ev := EV_WC;
    cache[c].evPhase := EP_OWN;
    cache[c].evState := cache[c].st;
    cache[c].evData := cache[c].data;
    if FIX_WRITECLEAN_DIRTY then
      cache[c].cleaning := true;
      cache[c].evOwn := false;
    else
      cache[c].evOwn := true;
      if cache[c].st = LS_UD then
        setLine(cache[c], LS_UC, cache[c].data);
      else
        setLine(cache[c], LS_SC, cache[c].data);
      endif;
    endif;
  end;

  -- Clean and flush of a poisoned line return an error and leave it resident.
  rule "cbo.flush of a poisoned line"
    !draining &
    cache[c].st = LS_PD & cache[c].req = RQ_NONE & cache[c].ev = EV_NONE &
    !poisonFlushed
  ==>
  begin
    poisonFlushed := true;
    if !FIX_POISON_KEEP then
      moveVictim(cache[c]);
      cache[c].evState := LS_UD;
    endif;
  end;

  rule "cbo.clean of a Shared or absent line"
    !draining &
    (cache[c].st = LS_SC | cache[c].st = LS_I) & cache[c].req = RQ_NONE &
    cache[c].ev = EV_NONE & !cache[c].rack
  ==>
  begin
    allocate(cache[c], RQ_CS);
  end;

  rule "cbo.flush after the victim left"
    !draining &
    cache[c].st = LS_I & cache[c].req = RQ_NONE & cache[c].ev = EV_NONE &
    !cache[c].rack
  ==>
  begin
    allocate(cache[c], RQ_CI);
  end;

  rule "double-bit error in a dirty line"
    !draining &
    ENABLE_EXTRA & !injected & cache[c].st = LS_UD & !cache[c].cleaning
  ==>
  begin
    injected := true;
    cache[c].st := LS_PD;
    latestBad := true;
    cache[c].resv := false;
  end;

  rule "send RACK"
    cache[c].rack
  ==>
  begin
    cache[c].rack := false;
    if txn.active & !txn.external then
      if txn.req = c then
        undefine txn;
        txn.active := false;
      endif;
    endif;
  end;

  -- AWVALID and the AW and W handshakes are one step here.
  rule "eviction entry raises AWVALID"
    cache[c].ev != EV_NONE & cache[c].evPhase = EP_OWN & !wr[c].active &
    (!FIX_AWVALID_COMMIT | !(cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE))
  ==>
  begin
    wr[c].active := true;
    wr[c].kind := cache[c].ev;
    if cache[c].ev != EV_EVICT then
      wr[c].data := cache[c].evData;
    else
      undefine wr[c].data;
    endif;
    wr[c].own := cache[c].evOwn;
    cache[c].evPhase := EP_WAITB;
  end;

endruleset;

-- SNOOP SIDE

ruleset c: CacheId do

  -- A snoop that meets no eviction entry is looked up and answered in one
  -- step. One that hits an entry before AWVALID keeps its decision across
  -- the pipe, which is where the AWVALID race lives.
  rule "snoop lookup"
    cache[c].snp != SN_NONE &
    (cache[c].sph = SP_QUEUE | (cache[c].sph = SP_HELD & !snoopBlocked(c)))
  ==>
  begin
    if snoopBlocked(c) then
      cache[c].sph := SP_HELD;
    elsif cache[c].ev != EV_NONE then
      cache[c].sph := SP_PIPE;
      cache[c].snpEntry := true;
    else
      snoopAct(c);
    endif;
  end;

  rule "snoop acts and responds"
    cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE
  ==>
  begin
    snoopAct(c);
  end;

endruleset;

-- INTERCONNECT

ruleset c: CacheId do

  rule "interconnect accepts AR"
    !txn.active & cache[c].req != RQ_NONE & cache[c].rph = RP_AR &
    !cache[c].rack
  ==>
  begin
    undefine txn;
    txn.active := true;
    txn.external := false;
    txn.req := c;
    txn.kind := cache[c].req;
    txn.snp := snoopFor(cache[c].req);
    for d: CacheId do
      txn.done[d] := d = c;
      if d != c then
        assert cache[d].snp = SN_NONE "snoop queue busy at a new transaction";
        cache[d].snp := txn.snp;
        cache[d].sph := SP_QUEUE;
        cache[d].snpEntry := false;
      endif;
    end;
    txn.hasData := false;
    txn.dirty := false;
    txn.shared := false;
    txn.failed := false;
    txn.discarded := false;
    txn.responded := false;
    txn.wroteBack := false;
    txn.lostSeen := false;
    cache[c].rph := RP_WAIT;
  end;

  rule "interconnect writes memory and sends B"
    wr[c].active
  ==>
  begin
    if wr[c].kind != EV_EVICT then
      mem := wr[c].data;
      memBad := false;
    endif;
    undefine wr[c];
    wr[c].active := false;
    wr[c].own := false;

    -- B
    if cache[c].ev = EV_NONE | cache[c].evPhase != EP_WAITB then
      error "B with no write waiting for it";
    endif;
    if cache[c].ev = EV_WC & cache[c].cleaning then
      cache[c].cleaning := false;
      if cache[c].st = LS_UD then
        setLine(cache[c], LS_UC, cache[c].data);
      elsif cache[c].st = LS_SD then
        setLine(cache[c], LS_SC, cache[c].data);
      endif;
    endif;
    clearEntry(cache[c]);
    -- WACK goes out with the B handshake
  end;

endruleset;

rule "external master issues ReadClean"
  !draining & ENABLE_EXTRA &
  !txn.active
==>
begin
  undefine txn;
  txn.active := true;
  txn.external := true;
  txn.kind := RQ_NONE;
  txn.snp := SN_RC;
  for d: CacheId do
    txn.done[d] := false;
    assert cache[d].snp = SN_NONE "snoop queue busy at a new transaction";
    cache[d].snp := SN_RC;
    cache[d].sph := SP_QUEUE;
    cache[d].snpEntry := false;
  end;
  txn.hasData := false;
  txn.dirty := false;
  txn.shared := false;
  txn.failed := false;
  txn.discarded := false;
  txn.responded := false;
  txn.wroteBack := false;
  txn.lostSeen := false;
end;

rule "external ReadClean completes"
  txn.active & txn.external & forall d: CacheId do txn.done[d] end
==>
begin
  undefine txn;
  txn.active := false;
end;

-- The R response is installed in the same step, so RACK is owed at once.
rule "interconnect sends R"
  txn.active & !txn.external & !txn.responded &
  forall d: CacheId do txn.done[d] end
==>
var
  r: CacheId;
  v: Value;
  err: boolean;
  passDirty: boolean;
begin
  r := txn.req;
  if cache[r].req = RQ_NONE then
    error "R with no MSHR waiting for it";
  endif;
  err := txn.failed;
  passDirty := false;

  switch txn.kind
  case RQ_RS, RQ_RU:
    if txn.hasData then
      v := txn.data;
      passDirty := txn.dirty;
    else
      v := mem;
      err := memBad;
    endif;
    if cache[r].st != LS_I then
      error "fill for a line already held";
    endif;
    if err & !passDirty then
      -- R error installs nothing.
      clearMshr(cache[r]);
    elsif err & passDirty then
      if FIX_POISON_KEEP then
        setLine(cache[r], LS_PD, v);
      endif;
      clearMshr(cache[r]);
    else
      if txn.kind = RQ_RS & txn.shared then
        if passDirty then setLine(cache[r], LS_SD, v); else setLine(cache[r], LS_SC, v); endif;
      else
        if passDirty then setLine(cache[r], LS_UD, v); else setLine(cache[r], LS_UC, v); endif;
      endif;
      if txn.kind = RQ_RS & cache[r].upgrade & !isUnique(cache[r].st) then
        -- Upgrade before the merged store wakes.
        allocate(cache[r], RQ_CU);
      else
        clearMshr(cache[r]);
      endif;
    endif;

  case RQ_CU:
    if cache[r].lost | cache[r].st = LS_I then
      -- The Shared copy was invalidated under the CleanUnique.
      allocate(cache[r], RQ_RU);
    else
      if cache[r].st = LS_SD then
        setLine(cache[r], LS_UD, cache[r].data);
      elsif cache[r].st = LS_SC then
        setLine(cache[r], LS_UC, cache[r].data);
      else
        error "CleanUnique response in an unexpected state";
      endif;
      clearMshr(cache[r]);
    endif;

  case RQ_MU:
    if !cache[r].sbValid | !cache[r].sbFull then
      error "MakeUnique response with no whole-line store";
    endif;
    if FIX_MAKEUNIQUE_INSTALL then
      setLine(cache[r], LS_UD, cache[r].sbValue);
      latest := cache[r].sbValue;
      latestBad := false;
      cache[r].sbValid := false;
      undefine cache[r].sbValue;
      cache[r].sbFull := false;
    else
      -- Tag written before the data, the way still holds the victim bytes.
      for w: Value do
        if w != cache[r].sbValue then v := w; endif;
      end;
      setLine(cache[r], LS_UC, v);
    endif;
    clearMshr(cache[r]);

  case RQ_CS, RQ_CI:
    clearMshr(cache[r]);

  else
    error "R for an unknown request";
  endswitch;

  cache[r].rack := true;
  txn.responded := true;
  txn.dirty := false;
  txn.failed := false;
  txn.discarded := false;
end;

-- INVARIANTS

function heldState(c: CacheId): LineState;
begin
  if cache[c].st != LS_I then return cache[c].st; endif;
  if cache[c].ev = EV_WB | cache[c].ev = EV_EVICT then return cache[c].evState; endif;
  return LS_I;
end;

function owners(): 0..8;
var n: 0..8;
begin
  n := 0;
  for c: CacheId do
    if isDirty(cache[c].st) then n := n + 1; endif;
    if cache[c].ev != EV_NONE & cache[c].evOwn & cache[c].evPhase != EP_WAITB then n := n + 1; endif;
    if wr[c].active & wr[c].own then n := n + 1; endif;
  end;
  if txn.active then
    if txn.dirty then n := n + 1; endif;
  endif;
  return n;
end;

invariant "at most one Unique holder, never beside a Shared one"
  forall c: CacheId do
    isUnique(heldState(c)) ->
      forall d: CacheId do d = c | heldState(d) = LS_I end
  end;

invariant "at most one owner of dirty data"
  owners() <= 1;

invariant "every valid copy holds the latest value"
  forall c: CacheId do
    (isValid(cache[c].st) -> cache[c].data = latest) &
    ((cache[c].ev = EV_WB | cache[c].ev = EV_WC) & cache[c].evPhase != EP_WAITB ->
       cache[c].evData = latest)
  end;

invariant "dirty data in flight is the latest value"
  forall c: CacheId do
    (wr[c].active & wr[c].own -> wr[c].data = latest)
  end &
  (txn.active -> (txn.dirty -> txn.data = latest));

invariant "the latest value is never lost"
  owners() = 0 ->
    (mem = latest | (txn.active & txn.discarded));

invariant "poisoned data never becomes good"
  latestBad ->
    (memBad | exists c: CacheId do cache[c].st = LS_PD end |
     (txn.active & (txn.failed | txn.discarded)));

-- Deadlock freedom. From any state the core may stop issuing requests, and
-- rumur (deadlock detection "stuck") then requires that some rule stays
-- enabled until every request, write and snoop has finished.
rule "core stops issuing requests"
  !draining
==>
begin
  draining := true;
end;

rule "drained"
  draining & !txn.active &
  forall c: CacheId do
    cache[c].req = RQ_NONE & cache[c].ev = EV_NONE & cache[c].snp = SN_NONE &
    !cache[c].sbValid & !cache[c].rack & !wr[c].active
  end
==>
begin
end;

-- REACHABILITY

cover "snoop to a line whose WriteBack is in flight"
  exists c: CacheId do
    cache[c].ev = EV_WB & cache[c].evPhase = EP_WAITB &
    cache[c].snp != SN_NONE & cache[c].sph = SP_HELD
  end;

cover "snoop answered from an eviction entry before AWVALID"
  exists c: CacheId do
    cache[c].snp != SN_NONE & cache[c].sph = SP_PIPE & cache[c].snpEntry &
    cache[c].ev = EV_WB
  end;

cover "CleanUnique loses its Shared copy and refetches with ReadUnique"
  txn.active & !txn.external & txn.kind = RQ_CU & txn.lostSeen &
  forall d: CacheId do txn.done[d] end;

cover "snoop that takes the line meets a live reservation"
  exists c: CacheId do cache[c].resv & cache[c].snp = SN_RU end;

cover "store merged into a pending ReadShared"
  exists c: CacheId do cache[c].req = RQ_RS & cache[c].upgrade & cache[c].rph = RP_WAIT end;

cover "upgrade by CleanUnique after a Shared fill"
  exists c: CacheId do cache[c].req = RQ_CU & cache[c].upgrade = false &
    cache[c].sbValid & cache[c].rack end;

cover "MakeUnique issued from Shared"
  exists c: CacheId do cache[c].req = RQ_MU & cache[c].wasShared & cache[c].rph = RP_WAIT end;

cover "MakeUnique from Shared loses its copy"
  exists c: CacheId do cache[c].req = RQ_MU & cache[c].lost end;

cover "snoop cancels a WriteClean before AWVALID"
  exists c: CacheId do cache[c].ev = EV_WC & cache[c].snp != SN_NONE &
    cache[c].sph = SP_PIPE & cache[c].snpEntry end;

cover "snoop held behind a WriteClean after AWVALID"
  exists c: CacheId do cache[c].ev = EV_WC & cache[c].evPhase != EP_OWN &
    cache[c].snp != SN_NONE & cache[c].sph = SP_HELD end;

cover "poisoned line taken by a snoop and installed poisoned"
  !ENABLE_EXTRA | exists c: CacheId do cache[c].st = LS_PD & cache[c].rack end;

cover "flush refused on a poisoned line"
  !ENABLE_EXTRA | (poisonFlushed & exists c: CacheId do cache[c].st = LS_PD end);

cover "PassDirty on a ReadUnique"
  txn.active & !txn.external & txn.kind = RQ_RU & txn.dirty;

cover "ReadClean snoop leaves a dirty line dirty and Shared"
  !ENABLE_EXTRA | (txn.active & txn.external & txn.hasData &
                   exists c: CacheId do cache[c].st = LS_SD end);

cover "ReadClean snoop reads a poisoned line and leaves it poisoned"
  !ENABLE_EXTRA | (txn.active & txn.external & txn.failed &
                   exists c: CacheId do cache[c].st = LS_PD end);

cover "CleanShared snoop leaves a poisoned line poisoned"
  !ENABLE_EXTRA | (txn.active & !txn.external & txn.kind = RQ_CS &
                   exists c: CacheId do cache[c].st = LS_PD & txn.done[c] end);

cover "CleanShared snoop cleans a dirty line"
  txn.active & !txn.external & txn.kind = RQ_CS & txn.wroteBack;

cover "CleanInvalid snoop takes dirty data to memory"
  txn.active & !txn.external & txn.kind = RQ_CI & txn.wroteBack;

cover "MakeInvalid snoop discards dirty data"
  txn.active & txn.discarded;

cover "a request issued after a reset in mid-traffic"
  !ENABLE_EXTRA | (resetDone & txn.active);

cover "three sharers"
  forall c: CacheId do cache[c].st = LS_SC | cache[c].st = LS_SD end;
