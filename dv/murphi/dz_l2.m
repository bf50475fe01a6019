-- Message-level model of the Duzce-CC L2 with its L1s on the inner port.

const
  NUM_L1: 2;
  NUM_VALUES: 2;

  -- Fix switches. Each is true in the shipped model. The Makefile builds a
  -- copy with one switch false and expects rumur to find a counterexample.
  FIX_VICTIM_DIR: true;           -- a victim keeps its directory bits and raises AW after its probes
  FIX_VICTIM_SNOOP: true;         -- a snoop that hits a victim waits for the victim's probes
  FIX_PUT_FIRST: true;            -- an L1 sends a pending Put ahead of its probe answer
  FIX_REPROBE: true;              -- a snoop probes again an L1 granted the line since its early probe
  FIX_RELEASE_FIRST: true;        -- an L1's releases are taken before its later acquire
  FIX_GRANT_AFTER_ANSWER: true;   -- no grant to an L1 whose probe answer is still awaited

type
  L1Id: scalarset(NUM_L1);
  Value: scalarset(NUM_VALUES);

  L1State: enum { L1_I, L1_S, L1_E, L1_M };
  LineState: enum { LS_I, LS_SC, LS_SD, LS_UC, LS_UD };
  AcqKind: enum { AQ_NONE, AQ_GETS, AQ_GETU, AQ_UPG };
  RelKind: enum { RL_PUTC, RL_PUTD, RL_ACK, RL_ACKD };
  PrbKind: enum { PB_NONE, PB_INV, PB_SHR };
  PrbOwner: enum { PO_NONE, PO_MSHR, PO_SNOOP, PO_ENTRY };
  GntKind: enum { GT_NONE, GT_S, GT_E };
  SnpKind: enum { SN_NONE, SN_RS, SN_RU, SN_CI, SN_MI };
  EntryPhase: enum { EP_NONE, EP_OWN, EP_WAITB };
  ExtState: enum { EX_I, EX_S, EX_U };

  RelMsg: record
    kind: RelKind;
    data: Value;
  end;

  L1: record
    st: L1State;
    data: Value;
    acq: AcqKind;                 -- acquire sent, grant not yet received
    acqTaken: boolean;            -- the L2 has accepted the acquire
    gnt: GntKind;                 -- grant on its way to the L1
    gntData: Value;
    ackOwed: boolean;             -- grant received, acknowledge not yet sent
    prb: PrbKind;                 -- probe on its way to the L1
    rel: array [0..1] of RelMsg;  -- release channel, in order
    relCount: 0..2;
  end;

var
  l1: array [L1Id] of L1;

  -- L2 line, directory and probe slots
  st: LineState;
  data: Value;
  pres: array [L1Id] of boolean;
  uniq: array [L1Id] of boolean;
  prbOwner: array [L1Id] of PrbOwner;
  prbKind: array [L1Id] of PrbKind;

  -- MSHR serving one acquire
  mBusy: boolean;
  mReq: L1Id;
  mKind: AcqKind;

  -- snoop from the interconnect
  snp: SnpKind;
  snpValue: Value;              -- the line a MakeInvalid requester writes
  early: array [L1Id] of boolean;   -- probed from the snoop queue after AC
  answered: array [L1Id] of boolean; -- probe answered since the last grant

  -- eviction entry
  eph: EntryPhase;
  est: LineState;
  edata: Value;
  epres: array [L1Id] of boolean;   -- directory bits kept in the entry
  eneed: array [L1Id] of boolean;   -- probe still to be sent

  -- master outside the model and memory
  ext: ExtState;
  extData: Value;
  extDirty: boolean;
  mem: Value;
  latest: Value;                -- ghost, value of the last performed store
  lostData: boolean;            -- ghost, dirty data arrived at nothing
  draining: boolean;

-- HELPERS

function isValid(s: LineState): boolean;
begin
  return s != LS_I;
end;

function isUnique(s: LineState): boolean;
begin
  return s = LS_UC | s = LS_UD;
end;

function isDirty(s: LineState): boolean;
begin
  return s = LS_UD | s = LS_SD;
end;

function dirtyOf(s: LineState): LineState;
begin
  if isUnique(s) then return LS_UD; endif;
  return LS_SD;
end;

function needUnique(k: AcqKind): boolean;
begin
  return k = AQ_GETU | k = AQ_UPG;
end;

function invalidating(k: SnpKind): boolean;
begin
  return k = SN_RU | k = SN_CI | k = SN_MI;
end;

-- A probe may go to an L1 whose slot is free and which owes no acknowledge.
function canProbe(j: L1Id): boolean;
begin
  return prbOwner[j] = PO_NONE & l1[j].gnt = GT_NONE & !l1[j].ackOwed;
end;

procedure sendProbe(j: L1Id; o: PrbOwner; k: PrbKind);
begin
  prbOwner[j] := o;
  prbKind[j] := k;
  l1[j].prb := k;
end;

-- Another L1 the MSHR must probe before it grants
function mshrNeeds(j: L1Id): boolean;
begin
  return mBusy & j != mReq & pres[j] & (needUnique(mKind) | uniq[j]);
end;

-- An L1 the snoop must have probed before it answers
function snoopNeeds(j: L1Id): boolean;
begin
  return snp != SN_NONE & pres[j] & (invalidating(snp) | uniq[j]);
end;

function snoopProbeKind(): PrbKind;
begin
  if invalidating(snp) then return PB_INV; endif;
  return PB_SHR;
end;

procedure clearRel(var c: L1);
begin
  c.relCount := 0;
  for n: 0..1 do
    undefine c.rel[n];
  end;
end;

procedure pushRel(var c: L1; k: RelKind; v: Value; atHead: boolean);
begin
  if atHead & c.relCount = 1 then
    c.rel[1] := c.rel[0];
    c.rel[0].kind := k;
    if k = RL_PUTD | k = RL_ACKD then c.rel[0].data := v; else undefine c.rel[0].data; endif;
  else
    c.rel[c.relCount].kind := k;
    if k = RL_PUTD | k = RL_ACKD then
      c.rel[c.relCount].data := v;
    else
      undefine c.rel[c.relCount].data;
    endif;
  endif;
  c.relCount := c.relCount + 1;
end;

procedure popRel(var c: L1);
begin
  if c.relCount = 2 then
    c.rel[0] := c.rel[1];
  endif;
  undefine c.rel[c.relCount - 1];
  c.relCount := c.relCount - 1;
end;

procedure setL1(var c: L1; s: L1State; v: Value);
begin
  c.st := s;
  if s = L1_I then undefine c.data; else c.data := v; endif;
end;

procedure setLine(s: LineState; v: Value);
begin
  st := s;
  if s = LS_I then undefine data; else data := v; endif;
end;

procedure setExt(s: ExtState; v: Value; dirty: boolean);
begin
  ext := s;
  if s = EX_I then undefine extData; else extData := v; endif;
  extDirty := dirty;
end;

procedure clearEntry();
begin
  eph := EP_NONE;
  undefine est;
  undefine edata;
  for j: L1Id do
    epres[j] := false;
    eneed[j] := false;
  end;
end;

procedure clearSnoop();
begin
  snp := SN_NONE;
  undefine snpValue;
  for j: L1Id do
    early[j] := false;
    answered[j] := false;
  end;
end;

-- A dirty release merges into the L2 line, which must be Unique for an L1
-- to have held it dirty.
procedure mergeDirty(v: Value);
begin
  assert isUnique(st) "dirty data from an L1 for a line the L2 holds Shared";
  setLine(LS_UD, v);
end;

-- START

ruleset initial: Value do
startstate "reset"
begin
  for i: L1Id do
    setL1(l1[i], L1_I, initial);
    l1[i].acq := AQ_NONE;
    l1[i].acqTaken := false;
    l1[i].gnt := GT_NONE;
    undefine l1[i].gntData;
    l1[i].ackOwed := false;
    l1[i].prb := PB_NONE;
    clearRel(l1[i]);
    pres[i] := false;
    uniq[i] := false;
    prbOwner[i] := PO_NONE;
    prbKind[i] := PB_NONE;
  end;
  setLine(LS_I, initial);
  mBusy := false;
  undefine mReq;
  mKind := AQ_NONE;
  clearSnoop();
  clearEntry();
  setExt(EX_I, initial, false);
  mem := initial;
  latest := initial;
  lostData := false;
  draining := false;
end;
endruleset;

-- L1 SIDE

ruleset i: L1Id do

  rule "L1 load miss"
    !draining & l1[i].st = L1_I & l1[i].acq = AQ_NONE & !l1[i].ackOwed
  ==>
  begin
    l1[i].acq := AQ_GETS;
  end;

  rule "L1 store miss or upgrade"
    !draining & (l1[i].st = L1_I | l1[i].st = L1_S) & l1[i].acq = AQ_NONE &
    !l1[i].ackOwed
  ==>
  begin
    if l1[i].st = L1_I then l1[i].acq := AQ_GETU; else l1[i].acq := AQ_UPG; endif;
  end;

  ruleset v: Value do
    rule "L1 store hit"
      !draining & (l1[i].st = L1_E | l1[i].st = L1_M)
    ==>
    begin
      setL1(l1[i], L1_M, v);
      latest := v;
    end;
  end;

  -- L1s report every eviction, so the presence bits stay exact.
  rule "L1 evicts"
    !draining & l1[i].st != L1_I & l1[i].acq = AQ_NONE & !l1[i].ackOwed &
    l1[i].relCount = 0 & l1[i].prb = PB_NONE
  ==>
  begin
    if l1[i].st = L1_M then
      pushRel(l1[i], RL_PUTD, l1[i].data, false);
    else
      pushRel(l1[i], RL_PUTC, latest, false);
    endif;
    setL1(l1[i], L1_I, latest);
  end;

  rule "L1 receives grant"
    l1[i].gnt != GT_NONE
  ==>
  begin
    if l1[i].gnt = GT_E then
      setL1(l1[i], L1_E, l1[i].gntData);
    else
      setL1(l1[i], L1_S, l1[i].gntData);
    endif;
    l1[i].gnt := GT_NONE;
    undefine l1[i].gntData;
    l1[i].acq := AQ_NONE;
    l1[i].acqTaken := false;
    l1[i].ackOwed := true;
  end;

  rule "L1 acknowledges grant"
    l1[i].ackOwed
  ==>
  begin
    l1[i].ackOwed := false;
  end;

  -- A pending Put stays ahead of the answer on the release channel.
  rule "L1 answers probe"
    l1[i].prb != PB_NONE & l1[i].relCount < 2
  ==>
  var
    s: L1State;
  begin
    s := l1[i].st;
    if s = L1_M then
      pushRel(l1[i], RL_ACKD, l1[i].data, !FIX_PUT_FIRST);
    else
      pushRel(l1[i], RL_ACK, latest, !FIX_PUT_FIRST);
    endif;
    if l1[i].prb = PB_INV then
      setL1(l1[i], L1_I, latest);
    elsif s = L1_E | s = L1_M then
      setL1(l1[i], L1_S, l1[i].data);
    endif;
    l1[i].prb := PB_NONE;
  end;

endruleset;

-- L2 SIDE

ruleset i: L1Id do

  rule "L2 takes a release"
    l1[i].relCount > 0
  ==>
  var
    m: RelMsg;
    o: PrbOwner;
  begin
    m := l1[i].rel[0];
    popRel(l1[i]);
    switch m.kind
    case RL_PUTC, RL_PUTD:
      if isValid(st) & pres[i] then
        if m.kind = RL_PUTD then mergeDirty(m.data); endif;
        pres[i] := false;
        uniq[i] := false;
      elsif eph != EP_NONE & epres[i] then
        if m.kind = RL_PUTD then
          edata := m.data;
          est := LS_UD;
        endif;
        epres[i] := false;
      else
        error "Put from an L1 the directory shows absent";
      endif;
    case RL_ACK, RL_ACKD:
      o := prbOwner[i];
      if o = PO_NONE then
        error "probe answer with no probe";
      elsif o = PO_ENTRY then
        if eph = EP_NONE then
          -- The entry has left. Its dirty data has nowhere to go.
          if m.kind = RL_ACKD then lostData := true; endif;
        else
          if m.kind = RL_ACKD then
            edata := m.data;
            est := LS_UD;
          endif;
          epres[i] := false;
        endif;
      else
        if m.kind = RL_ACKD then mergeDirty(m.data); endif;
        if prbKind[i] = PB_INV then
          pres[i] := false;
        endif;
        uniq[i] := false;
        if o = PO_SNOOP then answered[i] := true; endif;
      endif;
      prbOwner[i] := PO_NONE;
      prbKind[i] := PB_NONE;
    endswitch;
  end;

  -- A request whose line waits in the eviction buffer is taken after its B.
  rule "L2 accepts an acquire"
    l1[i].acq != AQ_NONE & !l1[i].acqTaken & !mBusy & eph = EP_NONE &
    (!FIX_RELEASE_FIRST | l1[i].relCount = 0)
  ==>
  begin
    mBusy := true;
    mReq := i;
    mKind := l1[i].acq;
    l1[i].acqTaken := true;
  end;

  rule "MSHR probes another L1"
    mshrNeeds(i) & canProbe(i)
  ==>
  begin
    if needUnique(mKind) then
      sendProbe(i, PO_MSHR, PB_INV);
    else
      sendProbe(i, PO_MSHR, PB_SHR);
    endif;
  end;

  rule "snoop probes an L1"
    snoopNeeds(i) & !answered[i] & (early[i] | FIX_REPROBE) & canProbe(i)
  ==>
  begin
    sendProbe(i, PO_SNOOP, snoopProbeKind());
  end;

  rule "eviction entry probes an L1"
    eph != EP_NONE & eneed[i] & canProbe(i)
  ==>
  begin
    eneed[i] := false;
    sendProbe(i, PO_ENTRY, PB_INV);
  end;

endruleset;

-- The L2's own read on ACE, with the snoop of the outside master, in one step.
rule "L2 reads the line on ACE"
  mBusy & snp = SN_NONE &
  (forall j: L1Id do !mshrNeeds(j) & prbOwner[j] != PO_MSHR end) &
  (!isValid(st) | (needUnique(mKind) & !isUnique(st)))
==>
var
  v: Value;
  pass: boolean;
begin
  if !isValid(st) & !needUnique(mKind) then
    -- ReadShared
    if ext = EX_I then
      setLine(LS_UC, mem);
    else
      setLine(LS_SC, extData);
      setExt(EX_S, extData, extDirty);
    endif;
  elsif !isValid(st) then
    -- ReadUnique
    if ext = EX_I then
      v := mem;
      pass := false;
    else
      v := extData;
      pass := extDirty;
    endif;
    setExt(EX_I, v, false);
    if pass then setLine(LS_UD, v); else setLine(LS_UC, v); endif;
  else
    -- CleanUnique, whose CleanInvalid snoop writes dirty data to memory
    if ext != EX_I & extDirty then
      mem := extData;
    endif;
    setExt(EX_I, latest, false);
    if isDirty(st) then setLine(LS_UD, data); else setLine(LS_UC, data); endif;
  endif;
end;

rule "MSHR grants"
  mBusy & (!FIX_GRANT_AFTER_ANSWER | prbOwner[mReq] = PO_NONE) &
  (forall j: L1Id do !mshrNeeds(j) & prbOwner[j] != PO_MSHR end) &
  isValid(st) & (!needUnique(mKind) | isUnique(st))
==>
var
  r: L1Id;
  alone: boolean;
begin
  r := mReq;
  alone := forall j: L1Id do j = r | !pres[j] end;
  if needUnique(mKind) | (isUnique(st) & alone) then
    l1[r].gnt := GT_E;
    uniq[r] := true;
  else
    l1[r].gnt := GT_S;
  endif;
  l1[r].gntData := data;
  pres[r] := true;
  answered[r] := false;
  mBusy := false;
  undefine mReq;
  mKind := AQ_NONE;
end;

-- The victim moves to the eviction buffer with its directory bits, and the
-- L1s that hold it are probed before its AW.
rule "L2 replaces the line"
  !draining & isValid(st) & !mBusy & snp = SN_NONE & eph = EP_NONE
==>
begin
  eph := EP_OWN;
  est := st;
  edata := data;
  for j: L1Id do
    epres[j] := FIX_VICTIM_DIR & pres[j];
    eneed[j] := pres[j];
    pres[j] := false;
    uniq[j] := false;
  end;
  setLine(LS_I, latest);
end;

function entryWaits(): boolean;
begin
  return exists j: L1Id do epres[j] | eneed[j] | prbOwner[j] = PO_ENTRY end;
end;

-- AW, W and the B handshake are two steps here.
rule "eviction entry raises AWVALID"
  eph = EP_OWN & (!FIX_VICTIM_DIR | !entryWaits())
==>
begin
  eph := EP_WAITB;
end;

rule "eviction entry gets B"
  eph = EP_WAITB
==>
begin
  if isDirty(est) then mem := edata; endif;
  clearEntry();
end;

-- OUTSIDE MASTER AND SNOOPS

ruleset k: SnpKind; v: Value do
  rule "outside master issues a request"
    !draining & k != SN_NONE & snp = SN_NONE &
    ((k = SN_RS & ext = EX_I) | (k = SN_RU & ext != EX_U) |
     (k = SN_CI & ext = EX_I) | (k = SN_MI & ext != EX_U))
  ==>
  begin
    snp := k;
    if k = SN_MI then snpValue := v; endif;
    -- Early probes in the cycle after AC
    for j: L1Id do
      early[j] := snoopNeeds(j);
      answered[j] := false;
    end;
  end;
end;

ruleset v: Value do
  rule "outside master stores"
    !draining & ext = EX_U
  ==>
  begin
    extData := v;
    latest := v;
    extDirty := true;
  end;
end;

rule "outside master evicts"
  !draining & ext != EX_I
==>
begin
  if extDirty then mem := extData; endif;
  setExt(EX_I, latest, false);
end;

function snoopReady(): boolean;
begin
  if FIX_REPROBE then
    return forall j: L1Id do (!snoopNeeds(j) | answered[j]) & prbOwner[j] != PO_SNOOP end;
  else
    return forall j: L1Id do (!early[j] | answered[j]) & prbOwner[j] != PO_SNOOP end;
  endif;
end;

-- The snoop is answered once its probes are in. A snoop that meets the
-- eviction entry after AWVALID waits for B.
rule "L2 answers the snoop"
  snp != SN_NONE & snoopReady() & eph != EP_WAITB &
  (!FIX_VICTIM_SNOOP | eph = EP_NONE | !entryWaits())
==>
var
  s: LineState;
  v: Value;
  fromEntry: boolean;
begin
  fromEntry := eph = EP_OWN;
  if fromEntry then
    s := est;
    v := edata;
  else
    s := st;
    if isValid(st) then v := data; else v := mem; endif;
  endif;
  if !isValid(s) then v := mem; endif;

  switch snp
  case SN_RS:
    setExt(EX_S, v, false);
    if fromEntry then
      if s = LS_UC then est := LS_SC; elsif s = LS_UD then est := LS_SD; endif;
    else
      if s = LS_UC then setLine(LS_SC, data); elsif s = LS_UD then setLine(LS_SD, data); endif;
      for j: L1Id do uniq[j] := false; end;
    endif;
  case SN_RU:
    -- An outside master that held the line SharedDirty keeps its dirtiness
    if ext = EX_S then v := extData; endif;
    setExt(EX_U, v, isDirty(s) | (ext = EX_S & extDirty));
  case SN_CI:
    if isDirty(s) then mem := v; endif;
  case SN_MI:
    setExt(EX_U, snpValue, true);
    latest := snpValue;
  endswitch;

  if invalidating(snp) then
    if fromEntry then
      clearEntry();
    else
      setLine(LS_I, latest);
      for j: L1Id do
        pres[j] := false;
        uniq[j] := false;
      end;
    endif;
  endif;
  clearSnoop();
end;

-- INVARIANTS

function l1Unique(i: L1Id): boolean;
begin
  return l1[i].st = L1_E | l1[i].st = L1_M;
end;

invariant "at most one Unique holder, never beside another holder"
  (forall i: L1Id do
     l1Unique(i) -> (ext = EX_I & forall j: L1Id do j = i | l1[j].st = L1_I end)
   end) &
  (ext = EX_U -> (!isValid(st) & eph = EP_NONE &
                  forall j: L1Id do l1[j].st = L1_I end)) &
  (isUnique(st) -> ext = EX_I);

invariant "every L1 copy is tracked by the L2"
  forall i: L1Id do
    l1[i].st != L1_I ->
      ((isValid(st) & pres[i] & (l1Unique(i) -> (uniq[i] & isUnique(st)))) |
       (eph != EP_NONE & epres[i]) |
       (!FIX_VICTIM_DIR & (eneed[i] | prbOwner[i] = PO_ENTRY)))
  end;

invariant "at most one owner of dirty data on ACE"
  (isDirty(st) -> !extDirty) &
  (eph != EP_NONE & isDirty(est) -> (!extDirty & !isDirty(st)));

invariant "every valid copy holds the latest value"
  (forall i: L1Id do
     (l1[i].st != L1_I -> l1[i].data = latest)
   end) &
  (ext != EX_I -> extData = latest) &
  (isValid(st) & !exists i: L1Id do l1[i].st = L1_M |
     exists n: 0..1 do n < l1[i].relCount &
       (l1[i].rel[n].kind = RL_PUTD | l1[i].rel[n].kind = RL_ACKD) end end
   -> data = latest);

invariant "dirty data is never dropped"
  !lostData;

invariant "the latest value is never lost"
  (!isDirty(st) & !extDirty & !(eph != EP_NONE & isDirty(est)) &
   forall i: L1Id do
     l1[i].st != L1_M &
     forall n: 0..1 do
       n < l1[i].relCount -> (l1[i].rel[n].kind != RL_PUTD & l1[i].rel[n].kind != RL_ACKD)
     end
   end)
  -> (mem = latest | (isValid(st) & data = latest) | (ext != EX_I & extData = latest));

-- Deadlock freedom, as in the L1 message model
rule "L1s and the outside master stop issuing requests"
  !draining
==>
begin
  draining := true;
end;

rule "drained"
  draining & !mBusy & snp = SN_NONE & eph = EP_NONE &
  forall i: L1Id do
    l1[i].acq = AQ_NONE & l1[i].gnt = GT_NONE & !l1[i].ackOwed &
    l1[i].prb = PB_NONE & l1[i].relCount = 0 & prbOwner[i] = PO_NONE
  end
==>
begin
end;

-- REACHABILITY

cover "snoop answered from a victim after its L1 probe returned dirty data"
  eph = EP_OWN & snp != SN_NONE & isDirty(est) &
  exists i: L1Id do epres[i] = false & prbOwner[i] = PO_NONE end;

cover "Put ahead of a probe answer on the release channel"
  exists i: L1Id do l1[i].relCount = 2 &
    (l1[i].rel[0].kind = RL_PUTD | l1[i].rel[0].kind = RL_PUTC) end;

cover "grant made after an early probe, probed again"
  exists i: L1Id do snp != SN_NONE & !early[i] & prbOwner[i] = PO_SNOOP end;

cover "invalidating snoop with both L1s probed"
  invalidating(snp) & forall i: L1Id do prbOwner[i] = PO_SNOOP end;

cover "L1 answers a probe with dirty data"
  exists i: L1Id do l1[i].relCount > 0 & l1[i].rel[0].kind = RL_ACKD end;

cover "acquire waits behind its own Put"
  exists i: L1Id do l1[i].acq != AQ_NONE & !l1[i].acqTaken & l1[i].relCount > 0 end;

cover "Upgrade of a copy lost to a probe"
  exists i: L1Id do l1[i].acq = AQ_UPG & l1[i].st = L1_I end;
