const
  WaveCount : 2;
  LineCount : 2;                     -- one line per set
  MshrCount : 2;
  WcCount : 1;
  CmbCount : 1;
  EntryCount : WcCount + CmbCount;
  QueueDepth : 2;
  WriteTagCount : 1;
  RetDepth : 1;
  RelDepth : 2;

  -- epochs: range R = 2^EpochW, half range H, retire threshold T = H/2
  EpochW : 2;
  EpochRange : 1 << EpochW;
  Half : EpochRange / 2;
  Retire : Half / 2;

  -- the sweeper owes one pass of the sets per H - T advances, rounded up to whole
  -- visits per advance; loads and stores wait while it owes more than SweepUrgent
  SweepGrow : (LineCount + Half - Retire - 1) / (Half - Retire);
  SweepUrgent : 0;
  MaxDebt : 4 * LineCount;
  MaxCount : 7;

  -- 1 keeps the current epoch at zero by rotating every stored epoch on an advance;
  -- every compare is relative to the current epoch, so this only merges equivalent states
  EpochAtZero : 1;

  -- operation mix of a run
  UseLoads : 1;
  UseStores : 1;
  UseReductions : 1;
  UseReleases : 0;
  ReleaseWaves : 1;
  UseSystem : 1;
  UseRemote : 1;
  L2Reorder : 1;

  -- 1 selects the plan as first written: workgroup acquires and releases complete
  -- at once and change nothing
  PlanWorkgroup : 0;
  -- 1 selects the plan as first written: per-wave done bits and a count of deferred
  -- releases without their scope; 2 keeps every completion but still drops the scope
  PlanReleaseBits : 0;

  -- faults that the checker must find
  MutNoFlush : 0;
  MutStoreKeepsMshr : 0;
  MutAlwaysReuse : 0;
  MutNoClamp : 0;
  MutNoUrgent : 0;

type
  Wave : 0..WaveCount-1;
  Line : 0..LineCount-1;
  Mshr : 0..MshrCount-1;
  Entry : 0..EntryCount-1;
  EntryOpt : 0..EntryCount;
  Slot : 0..QueueDepth-1;
  QLen : 0..QueueDepth;
  WTag : 0..WriteTagCount-1;
  WTagOpt : 0..WriteTagCount;
  RetIdx : 0..RetDepth-1;
  RelIdx : 0..RelDepth-1;
  RelLen : 0..RelDepth;
  Epoch : 0..EpochRange-1;
  Phase : 0..1;
  Count : 0..MaxCount;
  Scope : enum { S_WG, S_DEV, S_SYS };

  -- ghost view of one copy of a line's data, as seen by the observed wave (wave 0);
  -- the waves are symmetric, so the other wave needs no ghost of its own
  DataTag : record
    cur : boolean;                   -- not older than what L2 holds now
    facq : boolean;                  -- not older than L2 at the observed wave's last acquire
    fwr : boolean;                   -- not older than the last write the L1 accepted to the line
    pend : Entry;                    -- value of a write that L2 has not applied yet
  end;

  LineRec : record
    valid : boolean;
    epoch : Epoch;
    data : DataTag;
  end;

  MshrState : enum { M_FREE, M_OPEN, M_CLOSED };
  MshrRec : record
    st : MshrState;
    line : Line;
    epoch : Epoch;
    read : boolean;                  -- L2 has read the line, fill on its way
    data : DataTag;
  end;

  Waiter : record
    mshr : Mshr;
    ready : boolean;
    bound : boolean;
    ok : boolean;
    need : Entry;                    -- accepted write that L2 must apply before the read
  end;

  RetQueue : record
    len : 0..RetDepth;
    e : array[RetIdx] of Waiter;
  end;

  EntState : enum { E_FREE, E_OPEN, E_CLOSED, E_PUSHED };
  EntRec : record
    st : EntState;
    line : Line;
    waves : array[Wave] of boolean;
    ph : array[Wave] of Phase;
    odd : boolean;                   -- ghost: parity of the writes it holds
    blk : RelLen;                    -- ghost: first release of the observed wave it must precede
  end;

  MsgKind : enum { K_READ, K_WRITE, K_RED, K_SYSREL, K_SYSACQ };
  Msg : record
    kind : MsgKind;
    line : Line;
    mshr : Mshr;
    entry : Entry;
    tag : WTag;
    wave : Wave;
  end;

  Track : record
    busy : boolean;
    acked : boolean;
    sysrel : boolean;
    wave : Wave;
    waves : array[Wave] of boolean;
    ph : array[Wave] of Phase;
  end;

  RelState : enum { R_DEFER, R_DRAIN, R_SENT };
  RelEnt : record
    sys : boolean;
    st : RelState;
    ph : Phase;
  end;
  RelQueue : record
    len : RelLen;
    e : array[RelIdx] of RelEnt;
  end;

  PlainRel : record
    active : boolean;
    sys : boolean;
    st : RelState;
    ph : Phase;
    group : RelLen;
    deferred : RelLen;
    done : RelLen;                   -- completions not yet sent
  end;

  GhostRel : record
    len : RelLen;
    sys : array[RelIdx] of boolean;
    acked : array[RelIdx] of boolean;
  end;

var
  -- epoch manager
  epoch : Epoch;
  missed : boolean;                  -- a miss was tagged with the current epoch
  debt : 0..MaxDebt;
  sweep : Line;                      -- one line per set
  acq : array[Wave] of Epoch;
  phase : array[Wave] of Phase;
  cnt : array[Wave] of array[Phase] of Count;
  relq : array[Wave] of RelQueue;
  plain : array[Wave] of PlainRel;

  -- cache state
  lines : array[Line] of LineRec;
  mshr : array[Mshr] of MshrRec;
  retq : array[Wave] of RetQueue;
  ent : array[Entry] of EntRec;
  q : array[Slot] of Msg;
  qlen : QLen;
  track : array[WTag] of Track;

  -- ghost
  odd : array[Line] of boolean;
  grel : array[Wave] of GhostRel;

-- corner cases that every run must reach; the start state marks those that its
-- operation mix cannot reach
procedure SeenWrap(b : boolean);
begin cover "advance with a resident line across the wrap point" b; end;
procedure SeenPendingReduction(b : boolean);
begin cover "load to a line with a pending combined reduction" b; end;
procedure SeenNewerSecondary(b : boolean);
begin cover "secondary miss from a newer epoch on an older MSHR" b; end;
procedure SeenStoreOnFill(b : boolean);
begin cover "store to a line whose fill is in flight" b; end;
procedure SeenAcquireOnFill(b : boolean);
begin cover "acquire while a fill is in flight" b; end;
procedure SeenOldFillInstalls(b : boolean);
begin cover "fill issued before an advance installs after it" b; end;
procedure SeenDeferredBehindSystem(b : boolean);
begin cover "release deferred behind a system release" b; end;
procedure SeenSharedFlip(b : boolean);
begin cover "two releases of a wave complete from one phase flip" b; end;

function Age(e : Epoch) : Epoch;
begin
  return (epoch + EpochRange - e) % EpochRange;
end;

function IsWc(e : Entry) : boolean;
begin
  return e < WcCount;
end;

function FreeTags() : WTagOpt;
var n : WTagOpt;
begin
  n := 0;
  for t : WTag do
    if !track[t].busy then n := n + 1; end;
  end;
  return n;
end;

function FirstFreeTag() : WTag;
begin
  for t : WTag do
    if !track[t].busy then return t; end;
  end;
  error "no write tag";
end;

function FreeMshrs() : 0..MshrCount;
var n : 0..MshrCount;
begin
  n := 0;
  for m : Mshr do
    if mshr[m].st = M_FREE then n := n + 1; end;
  end;
  return n;
end;

-- the unpushed buffer entry of a line, if any
function Unpushed(l : Line) : EntryOpt;
begin
  for e : Entry do
    if (ent[e].st = E_OPEN | ent[e].st = E_CLOSED) & ent[e].line = l then
      return e;
    end;
  end;
  return EntryCount;
end;

function FreeEntry(wc : boolean) : EntryOpt;
begin
  for e : Entry do
    if ent[e].st = E_FREE & IsWc(e) = wc then return e; end;
  end;
  return EntryCount;
end;

function OpenMshr(l : Line) : 0..MshrCount;
begin
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l then return m; end;
  end;
  return MshrCount;
end;

-- ghost: the line has a write that L2 has not applied
function HasUnapplied(l : Line) : boolean;
begin
  return exists e : Entry do
    ent[e].st != E_FREE & ent[e].line = l
  end;
end;

-- ghost: the line's last write that L2 has not applied (per-line order is FIFO)
function LastUnapplied(l : Line) : EntryOpt;
var e : EntryOpt;
begin
  e := Unpushed(l);
  if e != EntryCount then return e; end;
  for i := QueueDepth - 1 to 0 by -1 do
    if i < qlen then
      if (q[i].kind = K_WRITE | q[i].kind = K_RED) & q[i].line = l then
        return q[i].entry;
      end;
    end;
  end;
  return EntryCount;
end;

-- resources a load may need: the line's entry and the read
function LoadFits(l : Line) : boolean;
begin
  if Unpushed(l) = EntryCount then
    return qlen < QueueDepth;
  end;
  return qlen + 2 <= QueueDepth & FreeTags() > 0;
end;

procedure PushMsg(m : Msg);
begin
  assert qlen < QueueDepth "outbound queue overflow";
  q[qlen] := m;
  qlen := qlen + 1;
end;

procedure PushEntry(e : Entry);
var m : Msg; t : WTag;
begin
  t := FirstFreeTag();
  undefine m;
  if IsWc(e) then m.kind := K_WRITE; else m.kind := K_RED; end;
  m.line := ent[e].line;
  m.entry := e;
  m.tag := t;
  PushMsg(m);
  ent[e].st := E_PUSHED;
  undefine track[t];
  track[t].busy := true;
  track[t].acked := false;
  track[t].sysrel := false;
  track[t].waves := ent[e].waves;
  track[t].ph := ent[e].ph;
end;

-- close and push whatever unpushed entry the line has
procedure FlushLine(l : Line);
var e : EntryOpt;
begin
  e := Unpushed(l);
  if e != EntryCount then
    PushEntry(e);
  end;
end;

procedure CloseEntriesOf(w : Wave);
begin
  for e : Entry do
    if ent[e].st = E_OPEN & ent[e].waves[w] then
      ent[e].st := E_CLOSED;
    end;
  end;
end;

-- a resident line that lookups can still hit; a retired line keeps only its epoch
function Live(l : Line) : boolean;
begin
  if !lines[l].valid then return false; end;
  return Age(lines[l].epoch) < Retire;
end;

-- a closed MSHR only serves its waiters, so its line, epoch and data no longer matter
procedure CloseMshr(m : Mshr);
begin
  mshr[m].st := M_CLOSED;
  undefine mshr[m].line;
  undefine mshr[m].epoch;
  undefine mshr[m].data;
end;

procedure FreeLine(l : Line);
begin
  lines[l].valid := false;
  undefine lines[l].epoch;
  undefine lines[l].data;
end;

-- ghost: a write accepted by the L1 is newer than every copy of its line
procedure GhostWrite(l : Line);
begin
  if Live(l) then
    lines[l].data.fwr := false;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read then
      mshr[m].data.fwr := false;
    end;
  end;
end;

-- a remote write changes nothing the model tracks unless some copy is current
function RemoteVisible(l : Line) : boolean;
begin
  if Live(l) then
    if isundefined(lines[l].data.pend) then
      if lines[l].data.cur then return true; end;
    end;
  end;
  return exists m : Mshr do
    mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read & mshr[m].data.cur
  end;
end;

procedure GhostRemoteWrite(l : Line);
begin
  if Live(l) then
    if isundefined(lines[l].data.pend) then
      lines[l].data.cur := false;
    end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read then
      mshr[m].data.cur := false;
    end;
  end;
end;

procedure GhostAcquire(w : Wave);
begin
  if w = 0 then
    for l : Line do
      if Live(l) then
        lines[l].data.facq := lines[l].data.cur | !isundefined(lines[l].data.pend);
      end;
    end;
    for m : Mshr do
      if mshr[m].st = M_OPEN & mshr[m].read then
        mshr[m].data.facq := mshr[m].data.cur;
      end;
    end;
  end;
end;

procedure GhostRelease(w : Wave; sys : boolean);
begin
  assert grel[w].len < RelDepth "ghost release queue overflow";
  grel[w].sys[grel[w].len] := sys;
  grel[w].acked[grel[w].len] := false;
  grel[w].len := grel[w].len + 1;
end;

-- ghost checks of a release completion, oldest release of the wave first
procedure GhostComplete(w : Wave);
begin
  assert grel[w].len > 0 "release completion without a pending release";
  if grel[w].sys[0] then
    assert grel[w].acked[0] "system release completed before its acknowledgement";
  end;
  if w = 0 then
    for e : Entry do
      if ent[e].st != E_FREE then
        if ent[e].waves[w] then
          assert ent[e].blk > 0 "release completed before an earlier write was applied";
          ent[e].blk := ent[e].blk - 1;
        end;
      end;
    end;
  end;
  for i : RelIdx do
    if i + 1 < grel[w].len then
      grel[w].sys[i] := grel[w].sys[i + 1];
      grel[w].acked[i] := grel[w].acked[i + 1];
    end;
  end;
  grel[w].len := grel[w].len - 1;
  undefine grel[w].sys[grel[w].len];
  undefine grel[w].acked[grel[w].len];
end;

-- a write of wave w joins entry e at the commit point
procedure JoinEntry(w : Wave; e : Entry);
begin
  if !ent[e].waves[w] then
    ent[e].waves[w] := true;
    if UseReleases = 1 then
      ent[e].ph[w] := phase[w];
      cnt[w][phase[w]] := cnt[w][phase[w]] + 1;
      if w = 0 then ent[e].blk := grel[w].len; end;
    end;
  end;
  ent[e].odd := !ent[e].odd;
end;

procedure OpenEntry(e : Entry; l : Line);
begin
  undefine ent[e];
  ent[e].st := E_OPEN;
  ent[e].line := l;
  for v : Wave do ent[e].waves[v] := false; end;
  ent[e].odd := false;
end;

procedure Advance();
begin
  epoch := (epoch + 1) % EpochRange;
  missed := false;
  -- clamp and MSHR close are equality compares with epoch - Retire
  if MutNoClamp = 0 then
    for v : Wave do
      if acq[v] = (epoch + EpochRange - Retire) % EpochRange then
        acq[v] := (epoch + EpochRange - (Retire - 1)) % EpochRange;
      end;
    end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].epoch = (epoch + EpochRange - Retire) % EpochRange then
      CloseMshr(m);
    end;
  end;
  for l : Line do
    if lines[l].valid then
      if Age(lines[l].epoch) = Retire then
        undefine lines[l].data;
      end;
    end;
  end;
  debt := debt + SweepGrow;

  -- rotate every stored epoch so that the current one is zero again
  if EpochAtZero = 1 then
    for v : Wave do
      acq[v] := (acq[v] + EpochRange - 1) % EpochRange;
    end;
    for l : Line do
      if lines[l].valid then
        lines[l].epoch := (lines[l].epoch + EpochRange - 1) % EpochRange;
      end;
    end;
    for m : Mshr do
      if mshr[m].st = M_OPEN then
        mshr[m].epoch := (mshr[m].epoch + EpochRange - 1) % EpochRange;
      end;
    end;
    epoch := 0;
  end;
  SeenWrap(exists l : Line do lines[l].valid & lines[l].epoch > epoch end);
end;

procedure CompleteHead(w : Wave);
begin
  GhostComplete(w);
  for i : RelIdx do
    if i + 1 < relq[w].len then
      relq[w].e[i] := relq[w].e[i + 1];
    end;
  end;
  relq[w].len := relq[w].len - 1;
  undefine relq[w].e[relq[w].len];
end;

procedure FlipPhase(w : Wave);
begin
  CloseEntriesOf(w);
  phase[w] := 1 - phase[w];
end;

procedure PlainGroupDone(w : Wave);
begin
  -- the done bit holds one completion
  if PlanReleaseBits = 1 then
    assert plain[w].done = 0 & plain[w].group = 1 "release completion lost";
    plain[w].done := 1;
  else
    plain[w].done := plain[w].done + plain[w].group;
  end;
  undefine plain[w].group;
  plain[w].active := false;
  undefine plain[w].sys;
  undefine plain[w].st;
  undefine plain[w].ph;
end;

startstate "reset"
begin
  SeenWrap(UseLoads = 0);
  SeenPendingReduction(UseLoads = 0 | UseReductions = 0);
  SeenNewerSecondary(UseLoads = 0 | Retire < 2);
  SeenStoreOnFill(UseLoads = 0 | UseStores = 0);
  SeenAcquireOnFill(UseLoads = 0);
  SeenOldFillInstalls(UseLoads = 0 | Retire < 2);
  SeenDeferredBehindSystem(UseReleases = 0 | UseSystem = 0 | PlanReleaseBits > 0);
  SeenSharedFlip(UseReleases = 0 | PlanReleaseBits > 0);

  epoch := 0;
  missed := false;
  debt := 0;
  sweep := 0;
  for w : Wave do
    acq[w] := 0;
    phase[w] := 0;
    cnt[w][0] := 0;
    cnt[w][1] := 0;
    undefine relq[w];
    relq[w].len := 0;
    undefine plain[w];
    if PlanReleaseBits > 0 then
      plain[w].active := false;
      plain[w].deferred := 0;
      plain[w].done := 0;
    end;
    undefine retq[w];
    retq[w].len := 0;
    undefine grel[w];
    grel[w].len := 0;
  end;
  for l : Line do
    undefine lines[l];
    lines[l].valid := false;
    odd[l] := false;
  end;
  for m : Mshr do
    undefine mshr[m];
    mshr[m].st := M_FREE;
  end;
  for e : Entry do
    undefine ent[e];
    ent[e].st := E_FREE;
  end;
  undefine q;
  qlen := 0;
  for t : WTag do
    undefine track[t];
    track[t].busy := false;
  end;
end;

-- front side, taken at the commit point

ruleset w : Wave; l : Line; sys : boolean do
  rule "load"
    UseLoads = 1
    & (!sys | UseSystem = 1)
    & retq[w].len < RetDepth
    & FreeMshrs() > 0
    & (debt <= SweepUrgent | MutNoUrgent = 1)
    & LoadFits(l)
  ==>
  var wt : Waiter; m : 0..MshrCount; age : Epoch; msg : Msg; hit : boolean; e : EntryOpt;
  begin
    e := Unpushed(l);
    if e != EntryCount & !IsWc(e) then
      SeenPendingReduction(true);
    end;

    -- any access other than a compatible merge closes the line's entry; push it ahead
    if MutNoFlush = 0 then
      FlushLine(l);
    end;

    undefine wt;
    hit := false;
    if lines[l].valid then
      age := Age(lines[l].epoch);
      if age >= Retire then
        FreeLine(l);
      elsif !sys & age <= Age(acq[w]) then
        hit := true;
        wt.ready := true;
        wt.bound := true;
        if w = 0 then wt.ok := lines[l].data.facq & lines[l].data.fwr; end;
      end;
    end;

    if !hit then
      m := OpenMshr(l);
      if sys then
        m := MshrCount;
      elsif m != MshrCount then
        if Age(mshr[m].epoch) > Age(acq[w]) then
          SeenNewerSecondary(true);
          m := MshrCount;
        end;
      end;

      if m != MshrCount then
        -- merge
        wt.mshr := m;
        wt.ready := false;
        if mshr[m].read then
          wt.bound := true;
          if w = 0 then wt.ok := mshr[m].data.facq & mshr[m].data.fwr; end;
        else
          wt.bound := false;
          if w = 0 then
            e := LastUnapplied(l);
            if e != EntryCount then wt.need := e; end;
          end;
        end;
      else
        -- allocate, closing any older open MSHR of the line
        if !sys then
          m := OpenMshr(l);
          if m != MshrCount then
            CloseMshr(m);
          end;
        end;
        for f : Mshr do
          if mshr[f].st = M_FREE then m := f; end;
        end;
        undefine mshr[m];
        mshr[m].st := M_OPEN;
        mshr[m].line := l;
        mshr[m].epoch := epoch;
        mshr[m].read := false;
        if sys then CloseMshr(m); end;
        if !sys then missed := true; end;
        undefine msg;
        msg.kind := K_READ;
        msg.line := l;
        msg.mshr := m;
        PushMsg(msg);
        wt.mshr := m;
        wt.ready := false;
        wt.bound := false;
        if w = 0 then
          e := LastUnapplied(l);
          if e != EntryCount then wt.need := e; end;
        end;
      end;
    end;

    retq[w].e[retq[w].len] := wt;
    retq[w].len := retq[w].len + 1;
  end;
end;

ruleset w : Wave; l : Line do
  rule "store"
    UseStores = 1
    & (debt <= SweepUrgent | MutNoUrgent = 1)
    & (  (Unpushed(l) != EntryCount & IsWc(Unpushed(l)) & ent[Unpushed(l)].st = E_OPEN)
       | (FreeEntry(true) != EntryCount
          & (Unpushed(l) = EntryCount | (qlen < QueueDepth & FreeTags() > 0))))
  ==>
  var e : EntryOpt; m : 0..MshrCount; nd : DataTag;
  begin
    if OpenMshr(l) != MshrCount then
      SeenStoreOnFill(true);
    end;

    e := Unpushed(l);
    if e != EntryCount then
      if !(IsWc(e) & ent[e].st = E_OPEN) then
        PushEntry(e);
        e := EntryCount;
      end;
    end;
    if e = EntryCount then
      e := FreeEntry(true);
      OpenEntry(e, l);
    end;
    JoinEntry(w, e);

    -- the store's value is newer than every copy of the line
    GhostWrite(l);
    if lines[l].valid then
      if Age(lines[l].epoch) >= Retire then
        FreeLine(l);
      else
        undefine nd;
        nd.cur := true;
        nd.facq := true;
        nd.fwr := true;
        nd.pend := e;
        lines[l].data := nd;
      end;
    end;

    -- a write closes the open MSHR of its line: that read was sent before it
    if MutStoreKeepsMshr = 0 then
      m := OpenMshr(l);
      if m != MshrCount then CloseMshr(m); end;
    end;

    odd[l] := !odd[l];
  end;
end;

ruleset w : Wave; l : Line do
  rule "device reduction"
    UseReductions = 1
    & (  (Unpushed(l) != EntryCount & !IsWc(Unpushed(l)) & ent[Unpushed(l)].st = E_OPEN)
     | (FreeEntry(false) != EntryCount
        & (Unpushed(l) = EntryCount | (qlen < QueueDepth & FreeTags() > 0))))
  ==>
  var e : EntryOpt; m : 0..MshrCount;
  begin
    e := Unpushed(l);
    if e != EntryCount then
      if !(!IsWc(e) & ent[e].st = E_OPEN) then
        PushEntry(e);
        e := EntryCount;
      end;
    end;
    if e = EntryCount then
      e := FreeEntry(false);
      OpenEntry(e, l);
    end;
    JoinEntry(w, e);

    GhostWrite(l);
    if lines[l].valid then
      FreeLine(l);
    end;
    m := OpenMshr(l);
    if m != MshrCount then CloseMshr(m); end;

    odd[l] := !odd[l];
  end;
end;

ruleset w : Wave; s : Scope do
  -- with the workgroup fix, a workgroup acquire takes exactly the device path
  rule "acquire"
    (s != S_WG | PlanWorkgroup = 1)
    & (s != S_SYS | (qlen < QueueDepth & UseSystem = 1))
  ==>
  var msg : Msg;
  begin
    if PlanWorkgroup = 1 & s = S_WG then
      GhostAcquire(w);
    else
      if missed & MutAlwaysReuse = 0 then
        Advance();
      end;
      acq[w] := epoch;
      if s = S_SYS then
        undefine msg;
        msg.kind := K_SYSACQ;
        PushMsg(msg);
      end;
      GhostAcquire(w);
      SeenAcquireOnFill(exists m : Mshr do mshr[m].st != M_FREE end);
    end;
  end;
end;

ruleset w : Wave; s : Scope do
  rule "release"
    UseReleases = 1
    & w < ReleaseWaves
    & (s != S_WG | PlanWorkgroup = 1)
    & (s != S_SYS | UseSystem = 1)
    & (  (PlanReleaseBits = 0 & relq[w].len < RelDepth)
       | (PlanReleaseBits > 0 & grel[w].len < RelDepth))
  ==>
  var old : Phase;
  begin
    GhostRelease(w, s = S_SYS);
    if PlanWorkgroup = 1 & s = S_WG then
      GhostComplete(w);
    elsif PlanReleaseBits = 0 then
      relq[w].e[relq[w].len].sys := s = S_SYS;
      if relq[w].len = 0 then
        old := phase[w];
        FlipPhase(w);
        relq[w].e[0].st := R_DRAIN;
        relq[w].e[0].ph := old;
      else
        relq[w].e[relq[w].len].st := R_DEFER;
        SeenDeferredBehindSystem(relq[w].e[0].sys);
      end;
      relq[w].len := relq[w].len + 1;
    else
      if !plain[w].active & plain[w].deferred = 0 then
        old := phase[w];
        FlipPhase(w);
        plain[w].active := true;
        plain[w].sys := s = S_SYS;
        plain[w].st := R_DRAIN;
        plain[w].ph := old;
        plain[w].group := 1;
      else
        plain[w].deferred := plain[w].deferred + 1;
      end;
    end;
  end;
end;

-- internal operations of the L1

ruleset e : Entry do
  rule "entry timeout"
    ent[e].st = E_OPEN
  ==>
  begin
    ent[e].st := E_CLOSED;
  end;

  rule "drain"
    ent[e].st = E_CLOSED & qlen < QueueDepth & FreeTags() > 0
  ==>
  begin
    PushEntry(e);
  end;
end;

rule "sweep"
  debt > 0
==>
begin
  if lines[sweep].valid then
    if Age(lines[sweep].epoch) >= Retire then
      FreeLine(sweep);
    end;
  end;
  sweep := (sweep + 1) % LineCount;
  debt := debt - 1;
end;

ruleset w : Wave do
  rule "release drained"
    PlanReleaseBits = 0
    & relq[w].len > 0
    & relq[w].e[0].st = R_DRAIN
    & cnt[w][relq[w].e[0].ph] = 0
    & (!relq[w].e[0].sys | (qlen < QueueDepth & FreeTags() > 0))
  ==>
  var msg : Msg; t : WTag;
  begin
    if relq[w].e[0].sys then
      t := FirstFreeTag();
      undefine msg;
      msg.kind := K_SYSREL;
      msg.tag := t;
      msg.wave := w;
      PushMsg(msg);
      undefine track[t];
      track[t].busy := true;
      track[t].acked := false;
      track[t].sysrel := true;
      track[t].wave := w;
      relq[w].e[0].st := R_SENT;
    else
      if relq[w].len > 1 then
        SeenSharedFlip(relq[w].e[1].st = R_DRAIN & relq[w].e[1].ph = relq[w].e[0].ph);
      end;
      CompleteHead(w);
    end;
  end;

  -- the internal operation that flips the phase for the deferred releases
  rule "deferred release flip"
    PlanReleaseBits = 0
    & relq[w].len > 0
    & relq[w].e[0].st = R_DEFER
  ==>
  var old : Phase;
  begin
    old := phase[w];
    FlipPhase(w);
    for i : RelIdx do
      if i < relq[w].len then
        if relq[w].e[i].st = R_DEFER then
          relq[w].e[i].st := R_DRAIN;
          relq[w].e[i].ph := old;
        end;
      end;
    end;
  end;

  rule "plain release drained"
    PlanReleaseBits > 0
    & plain[w].active
    & plain[w].st = R_DRAIN
    & cnt[w][plain[w].ph] = 0
    & (!plain[w].sys | (qlen < QueueDepth & FreeTags() > 0))
  ==>
  var msg : Msg; t : WTag;
  begin
    if plain[w].sys then
      t := FirstFreeTag();
      undefine msg;
      msg.kind := K_SYSREL;
      msg.tag := t;
      msg.wave := w;
      PushMsg(msg);
      undefine track[t];
      track[t].busy := true;
      track[t].acked := false;
      track[t].sysrel := true;
      track[t].wave := w;
      plain[w].st := R_SENT;
    else
      PlainGroupDone(w);
    end;
  end;

  rule "plain deferred release flip"
    PlanReleaseBits > 0
    & !plain[w].active
    & plain[w].deferred > 0
  ==>
  var old : Phase;
  begin
    old := phase[w];
    FlipPhase(w);
    plain[w].active := true;
    plain[w].sys := false;
    plain[w].st := R_DRAIN;
    plain[w].ph := old;
    plain[w].group := plain[w].deferred;
    plain[w].deferred := 0;
  end;

  rule "plain release completion"
    PlanReleaseBits > 0 & plain[w].done > 0
  ==>
  begin
    plain[w].done := plain[w].done - 1;
    GhostComplete(w);
  end;

  rule "return load"
    retq[w].len > 0 & retq[w].e[0].ready
  ==>
  begin
    assert retq[w].e[0].bound "load returned without data";
    if w = 0 then
      assert retq[w].e[0].ok "load returned a value older than the wave may see";
    end;
    for i : RetIdx do
      if i + 1 < retq[w].len then
        retq[w].e[i] := retq[w].e[i + 1];
      end;
    end;
    retq[w].len := retq[w].len - 1;
    undefine retq[w].e[retq[w].len];
  end;
end;

-- fill at the commit point
ruleset m : Mshr do
  rule "fill"
    mshr[m].st != M_FREE & mshr[m].read
  ==>
  var l : Line;
  begin
    if mshr[m].st = M_OPEN then
      l := mshr[m].line;
      if mshr[m].epoch != epoch then
        SeenOldFillInstalls(true);
      end;
      lines[l].valid := true;
      lines[l].epoch := mshr[m].epoch;
      lines[l].data := mshr[m].data;
    end;
    for w : Wave do
      for i : RetIdx do
        if i < retq[w].len then
          if !isundefined(retq[w].e[i].mshr) then
            if retq[w].e[i].mshr = m then
              assert retq[w].e[i].bound "fill for a waiter whose read never happened";
              retq[w].e[i].ready := true;
              undefine retq[w].e[i].mshr;
            end;
          end;
        end;
      end;
    end;
    undefine mshr[m];
    mshr[m].st := M_FREE;
  end;
end;

-- acknowledgement at the L1
ruleset t : WTag do
  rule "acknowledgement"
    track[t].busy & track[t].acked
  ==>
  var w : Wave;
  begin
    if track[t].sysrel then
      w := track[t].wave;
      if PlanReleaseBits = 0 then
        assert relq[w].len > 0 & relq[w].e[0].st = R_SENT "unexpected system release acknowledgement";
        CompleteHead(w);
      else
        assert plain[w].active & plain[w].st = R_SENT "unexpected system release acknowledgement";
        PlainGroupDone(w);
      end;
    else
      for v : Wave do
        if track[t].waves[v] & UseReleases = 1 then
          assert cnt[v][track[t].ph[v]] > 0 "acknowledgement of an uncounted write";
          cnt[v][track[t].ph[v]] := cnt[v][track[t].ph[v]] - 1;
        end;
      end;
    end;
    undefine track[t];
    track[t].busy := false;
  end;
end;

-- L2: performs requests to one line in order, acknowledges after applying

function L2CanTake(i : Slot) : boolean;
begin
  if i >= qlen then return false; end;
  if L2Reorder = 0 then return i = 0; end;
  if q[i].kind = K_SYSREL | q[i].kind = K_SYSACQ then return i = 0; end;
  for j : Slot do
    if j < i then
      if q[j].kind = K_SYSREL | q[j].kind = K_SYSACQ then return false; end;
      if q[j].line = q[i].line then return false; end;
    end;
  end;
  return true;
end;

ruleset i : Slot do
  rule "L2 performs a request"
    L2CanTake(i)
  ==>
  var msg : Msg; l : Line; m : Mshr; e : Entry; done : boolean;
  begin
    msg := q[i];
    for j : Slot do
      if j >= i & j + 1 < qlen then q[j] := q[j + 1]; end;
    end;
    qlen := qlen - 1;
    undefine q[qlen];

    switch msg.kind
    case K_READ:
      m := msg.mshr;
      l := msg.line;
      assert mshr[m].st != M_FREE "read for an idle MSHR";
      assert !mshr[m].read "second read for an MSHR";
      mshr[m].read := true;
      if mshr[m].st = M_OPEN then
        assert mshr[m].line = l "read for another line";
        mshr[m].data.cur := true;
        mshr[m].data.facq := true;
        mshr[m].data.fwr := !HasUnapplied(l);
      end;
      for v : Wave do
        for k : RetIdx do
          if k < retq[v].len then
            if !isundefined(retq[v].e[k].mshr) then
              if retq[v].e[k].mshr = m & !retq[v].e[k].bound then
                retq[v].e[k].bound := true;
                if v = 0 then
                  retq[v].e[k].ok := isundefined(retq[v].e[k].need);
                  undefine retq[v].e[k].need;
                end;
              end;
            end;
          end;
        end;
      end;

    case K_WRITE, K_RED:
      e := msg.entry;
      l := msg.line;
      assert ent[e].st = E_PUSHED & ent[e].line = l "write data for an entry that was not pushed";
      assert track[msg.tag].busy & !track[msg.tag].acked "write with an idle tag";
      -- apply: copies of the write's value become current, every other copy is older
      if Live(l) then
        if isundefined(lines[l].data.pend) then
          lines[l].data.cur := false;
        elsif lines[l].data.pend = e then
          undefine lines[l].data.pend;
          lines[l].data.cur := true;
        end;
      end;
      for f : Mshr do
        if mshr[f].st = M_OPEN & mshr[f].line = l & mshr[f].read then
          mshr[f].data.cur := false;
        end;
      end;
      for v : Wave do
        for k : RetIdx do
          if k < retq[v].len then
            if !isundefined(retq[v].e[k].need) then
              if retq[v].e[k].need = e then
                undefine retq[v].e[k].need;
              end;
            end;
          end;
        end;
      end;
      if ent[e].odd then odd[l] := !odd[l]; end;
      undefine ent[e];
      ent[e].st := E_FREE;
      track[msg.tag].acked := true;

    case K_SYSREL:
      assert track[msg.tag].busy & track[msg.tag].sysrel "system release with an idle tag";
      done := false;
      for k : RelIdx do
        if !done & k < grel[msg.wave].len then
          if grel[msg.wave].sys[k] & !grel[msg.wave].acked[k] then
            grel[msg.wave].acked[k] := true;
            done := true;
          end;
        end;
      end;
      track[msg.tag].acked := true;

    case K_SYSACQ:
      -- the model's L2 is the point of coherence for the system too
    end;
  end;
end;

ruleset l : Line do
  rule "remote write"
    UseRemote = 1 & RemoteVisible(l)
  ==>
  begin
    GhostRemoteWrite(l);
  end;
end;

-- properties

invariant "epoch window: lines"
  forall l : Line do
    lines[l].valid -> Age(lines[l].epoch) <= Half
  end;

invariant "epoch window: open MSHRs"
  forall m : Mshr do
    mshr[m].st = M_OPEN -> Age(mshr[m].epoch) <= Half
  end;

invariant "epoch window: waves"
  forall w : Wave do
    Age(acq[w]) <= Half
  end;

invariant "every write applied exactly once"
  forall l : Line do
    (!exists e : Entry do ent[e].st != E_FREE & ent[e].line = l end) -> !odd[l]
  end;

invariant "at most one unpushed entry per line"
  forall e : Entry do forall f : Entry do
    (e != f & (ent[e].st = E_OPEN | ent[e].st = E_CLOSED)
            & (ent[f].st = E_OPEN | ent[f].st = E_CLOSED)) -> ent[e].line != ent[f].line
  end end;

invariant "at most one open MSHR per line"
  forall m : Mshr do forall n : Mshr do
    (m != n & mshr[m].st = M_OPEN & mshr[n].st = M_OPEN) -> mshr[m].line != mshr[n].line
  end end;

liveness "every operation completes"
  qlen = 0
  & (forall m : Mshr do mshr[m].st = M_FREE end)
  & (forall e : Entry do ent[e].st = E_FREE end)
  & (forall t : WTag do !track[t].busy end)
  & (forall w : Wave do retq[w].len = 0 & grel[w].len = 0 end);
