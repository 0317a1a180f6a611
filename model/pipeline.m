const
  WaveCount : 2;
  LineCount : 1;                     -- every line maps to the only set, which has one way
  MshrCount : 2;
  EntryCount : 2;                    -- write-combining and combining entries in one pool
  QueueDepth : 3;
  WriteTagCount : 2;
  MaxInFlight : 3;                   -- operations in T to W at once

  -- operation mix; wave 1 issues every kind (0), loads and stores (1) or stores (2)
  OtherWaveOps : 2;
  UseLoads : 1;
  UseStores : 1;
  UseReductions : 1;
  UseAcquires : 0;
  UseReleases : 1;
  UseRemote : 0;

  -- epochs: range R = 2^EpochW, half range H, retire threshold T = H/2
  EpochW : 2;
  EpochRange : 1 << EpochW;
  Half : EpochRange / 2;
  Retire : Half / 2;
  -- the sweeper owes one pass of the only set per H - T advances, rounded up to whole visits
  SetCount : 1;
  SweepGrow : (SetCount + Half - Retire - 1) / (Half - Retire);
  SweepUrgent : 0;
  MaxDebt : 4;
  MaxCount : 7;

  -- 1 selects the plan as first written: an entry whose data is pending is not pushed
  PlanNoPendingPush : 0;
  -- 1 selects the plan as first written: the tag RAM read at A misses a write in the same cycle
  PlanTagReadFirst : 0;

  -- faults that the checker must find
  MutNoRecord : 0;
  MutNoLineHold : 0;
  MutLinkIgnoresPending : 0;
  MutNoVictimCheck : 0;
  MutNoAcquireForward : 0;

  -- old rows are kept for the stale views only
  Snapshots : PlanTagReadFirst + MutNoRecord;

type
  Wave : 0..WaveCount-1;
  Line : 0..LineCount-1;
  Mshr : 0..MshrCount-1;
  MshrOpt : 0..MshrCount;
  Entry : 0..EntryCount-1;
  EntryOpt : 0..EntryCount;
  Slot : 0..QueueDepth-1;
  WTag : 0..WriteTagCount-1;
  Epoch : 0..EpochRange-1;
  Phase : 0..1;
  Count : 0..MaxCount;

  -- ghost view of one copy of line data, as seen by the observed wave (wave 0)
  DataTag : record
    line : Line;                     -- the line whose data it is
    cur : boolean;                   -- not older than what L2 holds now
    facq : boolean;                  -- not older than L2 at the observed wave's last acquire
    fwr : boolean;                   -- not older than the last write the L1 accepted to the line
    pend : Entry;                    -- value of a write that L2 has not applied yet
  end;

  WayRec : record
    valid : boolean;
    tag : Line;
    epoch : Epoch;
  end;

  MshrState : enum { M_FREE, M_OPEN, M_CLOSED };
  MshrRec : record
    st : MshrState;
    line : Line;
    epoch : Epoch;
    read : boolean;                  -- L2 has read the line, the fill waits in the response buffer
    data : DataTag;
  end;
  MshrRow : record
    st : MshrState;
    line : Line;
    epoch : Epoch;
  end;

  Waiter : record
    full : boolean;
    mshr : Mshr;
    ready : boolean;
    bound : boolean;
    ok : boolean;
    need : Entry;                    -- accepted write that L2 must apply before the read
  end;

  EntState : enum { E_FREE, E_OPEN, E_CLOSED, E_PUSHED };
  EntRec : record
    st : EntState;
    line : Line;
    red : boolean;
    waves : array[Wave] of boolean;
    ph : array[Wave] of Phase;
    pending : 0..2;                  -- merges between C and E
    dodd : boolean;                  -- ghost: parity of the writes whose data has arrived
    blk : 0..1;                      -- ghost: first release of the observed wave it must precede
  end;
  EntRow : record
    st : EntState;
    line : Line;
    red : boolean;
  end;

  MsgKind : enum { K_READ, K_WRITE };
  Msg : record
    kind : MsgKind;
    line : Line;
    mshr : Mshr;
    entry : Entry;
    tag : WTag;
  end;

  Track : record
    busy : boolean;
    acked : boolean;
    waves : array[Wave] of boolean;
    ph : array[Wave] of Phase;
  end;

  OpKind : enum { O_LOAD, O_STORE, O_RED, O_ACQ, O_REL, O_FILL, O_DRAIN, O_SWEEP };
  Op : record
    kind : OpKind;
    wave : Wave;
    line : Line;
    mshr : Mshr;
    entry : Entry;
    hit : boolean;                   -- load hit, store read-modify-write, fill install
    dat : DataTag;                   -- fill data until D, store data until W
    wacq : Epoch;                    -- a load's acquire epoch, read at T and carried to C
  end;

var
  -- epoch manager
  epoch : Epoch;
  missed : boolean;
  debt : 0..MaxDebt;
  acq : array[Wave] of Epoch;
  phase : array[Wave] of Phase;
  cnt : array[Wave] of array[Phase] of Count;
  relActive : boolean;               -- release of wave 0 waiting for its old phase
  relPh : Phase;

  -- tables
  way : WayRec;
  bank : DataTag;
  mshr : array[Mshr] of MshrRec;
  ent : array[Entry] of EntRec;
  q : array[Slot] of Msg;
  qlen : 0..QueueDepth;
  track : array[WTag] of Track;
  retq : array[Wave] of Waiter;

  -- pipeline registers
  pT : Op;
  pC : Op;
  pD : Op;
  pE : Op;
  pW : Op;

  -- commit record of the previous cycle as old rows, and the way two cycles back
  recWay : boolean;
  recWayOld : WayRec;
  recWay2 : boolean;
  recWayOld2 : WayRec;
  recMshr : array[Mshr] of boolean;
  recMshrOld : array[Mshr] of MshrRow;
  recEnt : array[Entry] of boolean;
  recEntOld : array[Entry] of EntRow;
  preWay : WayRec;                   -- rows before this cycle's commit, empty between cycles
  preMshr : array[Mshr] of MshrRow;
  preEnt : array[Entry] of EntRow;

  -- ghost
  lodd : array[Line] of boolean;
  grel : 0..1;                       -- releases of wave 0 accepted and not completed

-- corner cases that the run must reach
procedure SeenPendingReduction(b : boolean);
begin cover "load to a line with a pending combined reduction" b; end;
procedure SeenStoreOnFill(b : boolean);
begin cover "store to a line whose fill is in flight" b; end;
procedure SeenAcquireOnFill(b : boolean);
begin cover "acquire while a fill is in flight" b; end;
procedure SeenBackToBack(b : boolean);
begin cover "operation right behind a commit to its line" b; end;
procedure SeenPendingPush(b : boolean);
begin cover "entry pushed while its data is pending" b; end;
procedure SeenMerge(b : boolean);
begin cover "write merged into an entry with data pending" b; end;
procedure SeenVictimHeld(b : boolean);
begin cover "fill not installed because of a read-modify-write in flight" b; end;
procedure SeenEviction(b : boolean);
begin cover "fill evicts the other line" b; end;
procedure SeenSweepBehind(b : boolean);
begin cover "advance while a sweep is still owed" b; end;
procedure SeenAcquireForward(b : boolean);
begin cover "acquire at C of the wave of a load at T" b; end;
procedure SeenClampForward(b : boolean);
begin cover "clamp at C of the acquire epoch of a load at T" b; end;

function Age(e : Epoch) : Epoch;
begin
  return (epoch + EpochRange - e) % EpochRange;
end;

function Busy(p : Op) : boolean;
begin
  return !isundefined(p.kind);
end;

function InFlight() : 0..5;
var n : 0..5;
begin
  n := 0;
  if Busy(pT) then n := n + 1; end;
  if Busy(pC) then n := n + 1; end;
  if Busy(pD) then n := n + 1; end;
  if Busy(pE) then n := n + 1; end;
  if Busy(pW) then n := n + 1; end;
  return n;
end;

-- views of the tables at C

-- the way as the operation at C sees it: its lookup plus the commit record
function VWay() : WayRec;
var v : WayRec;
begin
  v := way;
  if MutNoRecord = 1 then
    if recWay then v := recWayOld; end;
  elsif PlanTagReadFirst = 1 then
    -- tag and epoch were read at A before the commit two ahead wrote them
    if !recWay & recWay2 then
      if isundefined(recWayOld2.tag) then undefine v.tag; else v.tag := recWayOld2.tag; end;
      if isundefined(recWayOld2.epoch) then undefine v.epoch; else v.epoch := recWayOld2.epoch; end;
    end;
  end;
  return v;
end;

function VMshr(m : Mshr) : MshrRow;
var r : MshrRow;
begin
  if MutNoRecord = 1 then
    if recMshr[m] then return recMshrOld[m]; end;
  end;
  undefine r;
  r.st := mshr[m].st;
  if mshr[m].st != M_FREE then
    if !isundefined(mshr[m].line) then r.line := mshr[m].line; end;
    if !isundefined(mshr[m].epoch) then r.epoch := mshr[m].epoch; end;
  end;
  return r;
end;

function VEnt(e : Entry) : EntRow;
var r : EntRow;
begin
  if MutNoRecord = 1 then
    if recEnt[e] then return recEntOld[e]; end;
  end;
  undefine r;
  r.st := ent[e].st;
  if ent[e].st != E_FREE then
    r.line := ent[e].line;
    r.red := ent[e].red;
  end;
  return r;
end;

function VUnpushed(l : Line) : EntryOpt;
var r : EntRow;
begin
  for e : Entry do
    r := VEnt(e);
    if r.st = E_OPEN | r.st = E_CLOSED then
      if r.line = l then return e; end;
    end;
  end;
  return EntryCount;
end;

function VOpenMshr(l : Line) : MshrOpt;
var r : MshrRow;
begin
  for m : Mshr do
    r := VMshr(m);
    if r.st = M_OPEN then
      if r.line = l then return m; end;
    end;
  end;
  return MshrCount;
end;

function VResident(l : Line) : boolean;
var v : WayRec;
begin
  v := VWay();
  if !v.valid then return false; end;
  if isundefined(v.tag) then return false; end;
  return v.tag = l;
end;

-- current tables

function Unpushed(l : Line) : EntryOpt;
begin
  for e : Entry do
    if (ent[e].st = E_OPEN | ent[e].st = E_CLOSED) & ent[e].line = l then
      return e;
    end;
  end;
  return EntryCount;
end;

function FreeEntry() : EntryOpt;
begin
  for e : Entry do
    if ent[e].st = E_FREE then return e; end;
  end;
  return EntryCount;
end;

function FreeMshr() : MshrOpt;
begin
  for m : Mshr do
    if mshr[m].st = M_FREE then return m; end;
  end;
  return MshrCount;
end;

function FreeTag() : 0..WriteTagCount;
begin
  for t : WTag do
    if !track[t].busy then return t; end;
  end;
  return WriteTagCount;
end;

function HasUnapplied(l : Line) : boolean;
begin
  return exists e : Entry do ent[e].st != E_FREE & ent[e].line = l end;
end;

function LastUnapplied(l : Line) : EntryOpt;
var e : EntryOpt;
begin
  e := Unpushed(l);
  if e != EntryCount then return e; end;
  for i := QueueDepth - 1 to 0 by -1 do
    if i < qlen then
      if q[i].kind = K_WRITE & q[i].line = l then return q[i].entry; end;
    end;
  end;
  return EntryCount;
end;

-- ghost data

procedure GhostWrite(l : Line);
begin
  if !isundefined(bank.line) then
    if bank.line = l then bank.fwr := false; end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read then
      mshr[m].data.fwr := false;
    end;
  end;
  if Busy(pT) then
    if pT.kind = O_FILL & !isundefined(pT.dat.line) then
      if pT.line = l then pT.dat.fwr := false; end;
    end;
  end;
  if Busy(pD) then
    if pD.kind = O_FILL & pD.hit & pD.line = l then pD.dat.fwr := false; end;
  end;
  if Busy(pE) then
    if pE.kind = O_STORE & pE.hit & pE.line = l then pE.dat.fwr := false; end;
  end;
  if Busy(pW) then
    if pW.kind = O_STORE & pW.hit & pW.line = l then pW.dat.fwr := false; end;
  end;
end;

procedure TagRemote(var d : DataTag);
begin
  if isundefined(d.pend) then d.cur := false; end;
end;

procedure TagAcquire(var d : DataTag);
begin
  d.facq := d.cur | !isundefined(d.pend);
end;

procedure TagApply(var d : DataTag; e : Entry);
begin
  if isundefined(d.pend) then
    d.cur := false;
  elsif d.pend = e then
    undefine d.pend;
    d.cur := true;
  end;
end;

-- every copy of line data: the way, the response buffer, the fill and store data in the pipe
procedure GhostRemote(l : Line);
begin
  if !isundefined(bank.line) then
    if bank.line = l then TagRemote(bank); end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read then TagRemote(mshr[m].data); end;
  end;
  if Busy(pT) then
    if pT.kind = O_FILL & !isundefined(pT.dat.line) then
      if pT.line = l then TagRemote(pT.dat); end;
    end;
  end;
  if Busy(pC) then
    if pC.kind = O_FILL & !isundefined(pC.dat.line) then
      if pC.line = l then TagRemote(pC.dat); end;
    end;
  end;
  if Busy(pD) then
    if pD.kind = O_FILL & pD.hit & pD.line = l then TagRemote(pD.dat); end;
  end;
  if Busy(pE) then
    if pE.kind = O_STORE & pE.hit & pE.line = l then TagRemote(pE.dat); end;
  end;
  if Busy(pW) then
    if pW.kind = O_STORE & pW.hit & pW.line = l then TagRemote(pW.dat); end;
  end;
end;

procedure GhostApply(l : Line; e : Entry);
begin
  if !isundefined(bank.line) then
    if bank.line = l then TagApply(bank, e); end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].line = l & mshr[m].read then TagApply(mshr[m].data, e); end;
  end;
  if Busy(pT) then
    if pT.kind = O_FILL & !isundefined(pT.dat.line) then
      if pT.line = l then TagApply(pT.dat, e); end;
    end;
  end;
  if Busy(pC) then
    if pC.kind = O_FILL & !isundefined(pC.dat.line) then
      if pC.line = l then TagApply(pC.dat, e); end;
    end;
  end;
  if Busy(pD) then
    if pD.kind = O_FILL & pD.hit & pD.line = l then TagApply(pD.dat, e); end;
  end;
  if Busy(pE) then
    if pE.kind = O_STORE & pE.hit & pE.line = l then TagApply(pE.dat, e); end;
  end;
  if Busy(pW) then
    if pW.kind = O_STORE & pW.hit & pW.line = l then TagApply(pW.dat, e); end;
  end;
  for w : Wave do
    if retq[w].full then
      if !isundefined(retq[w].need) then
        if retq[w].need = e then undefine retq[w].need; end;
      end;
    end;
  end;
end;

procedure GhostAcquire();
begin
  if !isundefined(bank.line) then TagAcquire(bank); end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].read then TagAcquire(mshr[m].data); end;
  end;
  if Busy(pT) then
    if pT.kind = O_FILL & !isundefined(pT.dat.line) then TagAcquire(pT.dat); end;
  end;
  if Busy(pD) then
    if pD.kind = O_FILL & pD.hit then TagAcquire(pD.dat); end;
  end;
  if Busy(pE) then
    if pE.kind = O_STORE & pE.hit then TagAcquire(pE.dat); end;
  end;
  if Busy(pW) then
    if pW.kind = O_STORE & pW.hit then TagAcquire(pW.dat); end;
  end;
end;

-- commit-stage actions on the current tables

procedure PushMsg(m : Msg);
begin
  assert qlen < QueueDepth "outbound queue overflow after admission";
  q[qlen] := m;
  qlen := qlen + 1;
end;

procedure PushEntry(e : Entry);
var m : Msg; t : 0..WriteTagCount;
begin
  assert ent[e].st = E_OPEN | ent[e].st = E_CLOSED "push of an entry that is not waiting";
  t := FreeTag();
  assert t != WriteTagCount "no write tag after admission";
  if ent[e].pending > 0 then SeenPendingPush(true); end;
  undefine m;
  m.kind := K_WRITE;
  m.line := ent[e].line;
  m.entry := e;
  m.tag := t;
  PushMsg(m);
  ent[e].st := E_PUSHED;
  undefine track[t];
  track[t].busy := true;
  track[t].acked := false;
  track[t].waves := ent[e].waves;
  track[t].ph := ent[e].ph;
end;

-- the line's entry leaves ahead of the operation's own message
procedure FlushLine(e : EntryOpt);
begin
  if e != EntryCount then
    if ent[e].st = E_OPEN | ent[e].st = E_CLOSED then
      if PlanNoPendingPush = 1 & ent[e].pending > 0 then
        ent[e].st := E_CLOSED;
      else
        PushEntry(e);
      end;
    end;
  end;
end;

procedure CloseMshr(m : Mshr);
begin
  mshr[m].st := M_CLOSED;
  undefine mshr[m].line;
  undefine mshr[m].epoch;
  undefine mshr[m].data;
end;

procedure Invalidate();
begin
  way.valid := false;
  if Snapshots = 0 then
    undefine way.tag;
    undefine way.epoch;
  end;
end;

-- a write of wave w joins entry e at C
procedure JoinEntry(w : Wave; e : Entry; l : Line);
begin
  -- only wave 0 releases, so only its writes are counted
  if !ent[e].waves[w] then
    ent[e].waves[w] := true;
    if w = 0 then
      ent[e].ph[w] := phase[w];
      cnt[w][phase[w]] := cnt[w][phase[w]] + 1;
      ent[e].blk := grel;
    end;
  end;
  if ent[e].pending > 0 then SeenMerge(true); end;
  ent[e].pending := ent[e].pending + 1;
  lodd[l] := !lodd[l];
end;

procedure OpenEntry(e : Entry; l : Line; red : boolean);
begin
  assert ent[e].st = E_FREE "entry opened twice";
  undefine ent[e];
  ent[e].st := E_OPEN;
  ent[e].line := l;
  ent[e].red := red;
  for v : Wave do ent[e].waves[v] := false; end;
  ent[e].pending := 0;
  ent[e].dodd := false;
end;

-- the entry a write uses: merge into a compatible open one or open a new one
function WriteEntry(l : Line; red : boolean) : Entry;
var e : EntryOpt; r : EntRow;
begin
  e := VUnpushed(l);
  if e != EntryCount then
    r := VEnt(e);
    if r.st = E_OPEN & r.red = red then
      return e;
    end;
    FlushLine(e);
  end;
  e := FreeEntry();
  assert e != EntryCount "no free entry after admission";
  OpenEntry(e, l, red);
  return e;
end;

procedure Advance();
begin
  epoch := (epoch + 1) % EpochRange;
  missed := false;
  for v : Wave do
    if acq[v] = (epoch + EpochRange - Retire) % EpochRange then
      acq[v] := (epoch + EpochRange - (Retire - 1)) % EpochRange;
    end;
  end;
  -- forward of the clamp to the epoch that a load at T has read
  if Busy(pT) then
    if pT.kind = O_LOAD then
      if pT.wacq = (epoch + EpochRange - Retire) % EpochRange then
        pT.wacq := (epoch + EpochRange - (Retire - 1)) % EpochRange;
        SeenClampForward(pT.wave != pC.wave);
      end;
    end;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN & mshr[m].epoch = (epoch + EpochRange - Retire) % EpochRange then
      CloseMshr(m);
    end;
  end;
  SeenSweepBehind(debt > 0);
  debt := debt + SweepGrow;

  -- keep the current epoch at zero; every compare is relative to it
  for v : Wave do
    acq[v] := (acq[v] + EpochRange - 1) % EpochRange;
  end;
  if Busy(pT) then
    if pT.kind = O_LOAD then
      pT.wacq := (pT.wacq + EpochRange - 1) % EpochRange;
    end;
  end;
  if !isundefined(way.epoch) then
    way.epoch := (way.epoch + EpochRange - 1) % EpochRange;
  end;
  for m : Mshr do
    if mshr[m].st = M_OPEN then
      mshr[m].epoch := (mshr[m].epoch + EpochRange - 1) % EpochRange;
    end;
  end;
  if Snapshots > 0 then
    if !isundefined(preWay.epoch) then
      preWay.epoch := (preWay.epoch + EpochRange - 1) % EpochRange;
    end;
    for m : Mshr do
      if !isundefined(preMshr[m].epoch) then
        preMshr[m].epoch := (preMshr[m].epoch + EpochRange - 1) % EpochRange;
      end;
    end;
    if !isundefined(recWayOld.epoch) then
      recWayOld.epoch := (recWayOld.epoch + EpochRange - 1) % EpochRange;
    end;
    if !isundefined(recWayOld2.epoch) then
      recWayOld2.epoch := (recWayOld2.epoch + EpochRange - 1) % EpochRange;
    end;
    for m : Mshr do
      if !isundefined(recMshrOld[m].epoch) then
        recMshrOld[m].epoch := (recMshrOld[m].epoch + EpochRange - 1) % EpochRange;
      end;
    end;
  end;
  epoch := 0;
end;

-- is a read-modify-write of the way between C and W
function RmwInFlight() : boolean;
begin
  if Busy(pD) then if pD.kind = O_STORE & pD.hit then return true; end; end;
  if Busy(pE) then if pE.kind = O_STORE & pE.hit then return true; end; end;
  if Busy(pW) then if pW.kind = O_STORE & pW.hit then return true; end; end;
  return false;
end;

procedure CommitLoad(var p : Op);
var w : Wave; l : Line; e : EntryOpt; m : MshrOpt; v : WayRec; wt : Waiter; msg : Msg;
    r : EntRow; mr : MshrRow;
begin
  w := p.wave;
  l := p.line;
  if MutNoAcquireForward = 0 then
    assert p.wacq = acq[w] "carried acquire epoch differs from the wave's";
  end;
  e := VUnpushed(l);
  if e != EntryCount then
    r := VEnt(e);
    if r.red then SeenPendingReduction(true); end;
  end;
  FlushLine(e);

  undefine wt;
  wt.full := true;
  p.hit := false;
  if VResident(l) then
    v := VWay();
    if Age(v.epoch) >= Retire then
      Invalidate();
    elsif Age(v.epoch) <= Age(p.wacq) then
      p.hit := true;
      wt.ready := false;
      wt.bound := false;
    end;
  end;

  if !p.hit then
    m := VOpenMshr(l);
    if m != MshrCount then
      mr := VMshr(m);
      if Age(mr.epoch) > Age(p.wacq) then
        CloseMshr(m);
        m := MshrCount;
      end;
    end;
    if m != MshrCount then
      assert mshr[m].st = M_OPEN "merge into an MSHR that is not open";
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
      m := FreeMshr();
      assert m != MshrCount "no free MSHR after admission";
      undefine mshr[m];
      mshr[m].st := M_OPEN;
      mshr[m].line := l;
      mshr[m].epoch := epoch;
      mshr[m].read := false;
      missed := true;
      assert Unpushed(l) = EntryCount "read overtakes an earlier write to its line";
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

  assert !retq[w].full "return queue overflow after admission";
  retq[w] := wt;
  undefine p.wacq;
end;

procedure CommitWrite(var p : Op; red : boolean);
var l : Line; e : Entry; m : MshrOpt; v : WayRec;
begin
  l := p.line;
  e := WriteEntry(l, red);
  JoinEntry(p.wave, e, l);
  p.entry := e;
  GhostWrite(l);

  p.hit := false;
  if VResident(l) then
    v := VWay();
    if red | Age(v.epoch) >= Retire then
      Invalidate();
    else
      p.hit := true;
      undefine p.dat;
      p.dat.line := l;
      p.dat.cur := true;
      p.dat.facq := true;
      p.dat.fwr := true;
      p.dat.pend := e;
    end;
  end;

  -- the open MSHR's read was sent before this write
  m := VOpenMshr(l);
  if m != MshrCount then
    if !red then SeenStoreOnFill(true); end;
    CloseMshr(m);
  end;
end;

procedure Commit(var p : Op);
var m : Mshr; v : WayRec; r : EntRow;
begin
  switch p.kind
  case O_LOAD:
    CommitLoad(p);
  case O_STORE:
    CommitWrite(p, false);
  case O_RED:
    CommitWrite(p, true);
  case O_ACQ:
    if missed then Advance(); end;
    acq[p.wave] := epoch;
    if Busy(pT) then
      if pT.kind = O_LOAD & pT.wave = p.wave & MutNoAcquireForward = 0 then
        SeenAcquireForward(true);
        pT.wacq := epoch;
      end;
    end;
    if p.wave = 0 then GhostAcquire(); end;
    SeenAcquireOnFill(exists n : Mshr do mshr[n].st != M_FREE end);
  case O_REL:
    assert !relActive "second release of wave 0 after admission";
    for e : Entry do
      if (ent[e].st = E_OPEN) & ent[e].waves[p.wave] then ent[e].st := E_CLOSED; end;
    end;
    relPh := phase[p.wave];
    phase[p.wave] := 1 - phase[p.wave];
    relActive := true;
    grel := grel + 1;
  case O_FILL:
    m := p.mshr;
    p.hit := false;
    if mshr[m].st = M_OPEN then
      if RmwInFlight() & MutNoVictimCheck = 0 then
        SeenVictimHeld(true);
      else
        v := VWay();
        if v.valid then
          if v.tag != p.line then SeenEviction(true); end;
        end;
        p.hit := true;
        way.valid := true;
        way.tag := p.line;
        way.epoch := mshr[m].epoch;
      end;
    end;
    if !p.hit then undefine p.dat; end;
    for w : Wave do
      if retq[w].full then
        if !isundefined(retq[w].mshr) then
          if retq[w].mshr = m then
            assert retq[w].bound "fill for a waiter whose read never happened";
            retq[w].ready := true;
            undefine retq[w].mshr;
          end;
        end;
      end;
    end;
    undefine mshr[m];
    mshr[m].st := M_FREE;
  case O_DRAIN:
    r := VEnt(p.entry);
    if r.st = E_CLOSED then
      if !(PlanNoPendingPush = 1 & ent[p.entry].pending > 0) then
        PushEntry(p.entry);
      end;
    end;
  case O_SWEEP:
    v := VWay();
    if v.valid then
      if Age(v.epoch) >= Retire then Invalidate(); end;
    end;
  end;
end;

-- one clock cycle; a is the operation that A admits, t an entry whose timeout expires

procedure Cycle(admit : Op; t : EntryOpt);
var usesBank : boolean; w : Wave; a : Op;
begin
  a := admit;

  -- W: read-modify-write result into the data bank
  if Busy(pW) then
    if pW.kind = O_STORE & pW.hit then
      if Busy(pD) then
        usesBank := (pD.kind = O_LOAD | pD.kind = O_STORE | pD.kind = O_FILL) & pD.hit;
        assert !usesBank "data bank written at W and accessed at D in one cycle";
      end;
      if way.valid then
        assert way.tag = pW.line "read-modify-write into a way that holds another line";
      end;
      bank := pW.dat;
    end;
  end;

  -- E: store bytes and combining results reach the entry
  if Busy(pE) then
    if pE.kind = O_STORE | pE.kind = O_RED then
      assert ent[pE.entry].st != E_FREE & ent[pE.entry].line = pE.line
        "write data for an entry that was already sent";
      ent[pE.entry].pending := ent[pE.entry].pending - 1;
      ent[pE.entry].dodd := !ent[pE.entry].dodd;
    end;
  end;

  -- D: data bank access
  if Busy(pD) then
    if pD.kind = O_LOAD & pD.hit then
      w := pD.wave;
      assert !isundefined(bank.line) "load hit on a way that holds no data";
      assert bank.line = pD.line "load hit returns another line's data";
      retq[w].bound := true;
      retq[w].ready := true;
      if w = 0 then retq[w].ok := bank.facq & bank.fwr; end;
    elsif pD.kind = O_FILL & pD.hit then
      bank := pD.dat;
    end;
  end;

  -- C: commit, with the previous cycle's commit record
  if Snapshots > 0 then
    preWay := way;
    for m : Mshr do
      undefine preMshr[m];
      preMshr[m].st := mshr[m].st;
      if mshr[m].st != M_FREE then
        if !isundefined(mshr[m].line) then preMshr[m].line := mshr[m].line; end;
        if !isundefined(mshr[m].epoch) then preMshr[m].epoch := mshr[m].epoch; end;
      end;
    end;
    for e : Entry do
      undefine preEnt[e];
      preEnt[e].st := ent[e].st;
      if ent[e].st != E_FREE then
        preEnt[e].line := ent[e].line;
        preEnt[e].red := ent[e].red;
      end;
    end;
  end;

  -- T: a load reads its wave's acquire epoch, and C forwards what it writes there
  if Busy(pT) then
    if pT.kind = O_LOAD then pT.wacq := acq[pT.wave]; end;
  end;

  if Busy(pC) then
    if Busy(pD) then
      if !isundefined(pD.line) & !isundefined(pC.line)
         & pD.kind != O_ACQ & pC.kind != O_ACQ & pC.kind != O_REL & pC.kind != O_SWEEP then
        SeenBackToBack(pD.line = pC.line);
      end;
    end;
    Commit(pC);
  end;
  if t != EntryCount then
    if ent[t].st = E_OPEN then ent[t].st := E_CLOSED; end;
  end;

  if Snapshots > 0 then
    recWay2 := recWay;
    recWayOld2 := recWayOld;
    recWay := !(way.valid = preWay.valid
                & isundefined(way.tag) = isundefined(preWay.tag)
                & isundefined(way.epoch) = isundefined(preWay.epoch)
                & (isundefined(way.tag) | way.tag = preWay.tag)
                & (isundefined(way.epoch) | way.epoch = preWay.epoch));
    recWayOld := preWay;
    for m : Mshr do
      recMshr[m] := !(mshr[m].st = preMshr[m].st
                      & (mshr[m].st = M_FREE | isundefined(mshr[m].line) = isundefined(preMshr[m].line))
                      & (mshr[m].st = M_FREE | isundefined(mshr[m].line) | mshr[m].line = preMshr[m].line));
      recMshrOld[m] := preMshr[m];
    end;
    for e : Entry do
      recEnt[e] := !(ent[e].st = preEnt[e].st
                     & (ent[e].st = E_FREE | (ent[e].line = preEnt[e].line & ent[e].red = preEnt[e].red)));
      recEntOld[e] := preEnt[e];
    end;
    undefine preWay;
    undefine preMshr;
    undefine preEnt;
  end;

  -- A: admission
  if Busy(a) then
    switch a.kind
    case O_FILL:
      if mshr[a.mshr].st = M_OPEN then
        a.line := mshr[a.mshr].line;
        a.dat := mshr[a.mshr].data;
      end;
    case O_SWEEP:
      debt := debt - 1;
    else
    end;
  end;

  -- advance the pipe; an operation leaves once it has no work in the stages behind
  pW := pE;
  if Busy(pW) then
    if !(pW.kind = O_STORE & pW.hit) then undefine pW; end;
  end;
  pE := pD;
  if Busy(pE) then
    if !(pE.kind = O_STORE | pE.kind = O_RED) then undefine pE; end;
  end;
  pD := pC;
  if Busy(pD) then
    if !((pD.kind = O_LOAD & pD.hit) | (pD.kind = O_FILL & pD.hit)
         | pD.kind = O_STORE | pD.kind = O_RED) then
      undefine pD;
    end;
  end;
  pC := pT;
  pT := a;
end;

-- admission at A

function InPipe(k : OpKind) : 0..5;
var n : 0..5;
begin
  n := 0;
  if Busy(pT) then if pT.kind = k then n := n + 1; end; end;
  if Busy(pC) then if pC.kind = k then n := n + 1; end; end;
  return n;
end;

-- operations at T and C that may still push onto the queue, take a tag or open an entry
function QueueNeed() : 0..6;
var n : 0..6;
begin
  n := 0;
  if Busy(pT) then
    if pT.kind = O_LOAD then n := n + 2;
    elsif pT.kind = O_STORE | pT.kind = O_RED | pT.kind = O_DRAIN then n := n + 1; end;
  end;
  if Busy(pC) then
    if pC.kind = O_LOAD then n := n + 2;
    elsif pC.kind = O_STORE | pC.kind = O_RED | pC.kind = O_DRAIN then n := n + 1; end;
  end;
  return n;
end;

function TagNeed() : 0..2;
var n : 0..2;
begin
  n := 0;
  if Busy(pT) then
    if pT.kind = O_LOAD | pT.kind = O_STORE | pT.kind = O_RED | pT.kind = O_DRAIN then n := n + 1; end;
  end;
  if Busy(pC) then
    if pC.kind = O_LOAD | pC.kind = O_STORE | pC.kind = O_RED | pC.kind = O_DRAIN then n := n + 1; end;
  end;
  return n;
end;

function FreeTags() : 0..WriteTagCount;
var n : 0..WriteTagCount;
begin
  n := 0;
  for t : WTag do if !track[t].busy then n := n + 1; end; end;
  return n;
end;

function FreeEntries() : 0..EntryCount;
var n : 0..EntryCount;
begin
  n := 0;
  for e : Entry do if ent[e].st = E_FREE then n := n + 1; end; end;
  return n;
end;

function FreeMshrs() : 0..MshrCount;
var n : 0..MshrCount;
begin
  n := 0;
  for m : Mshr do if mshr[m].st = M_FREE then n := n + 1; end; end;
  return n;
end;

-- the operation may push qn messages and take tn tags
function Fits(qn : 0..2; tn : 0..1) : boolean;
begin
  return qlen + QueueNeed() + qn <= QueueDepth & TagNeed() + tn <= FreeTags();
end;

-- a store between T and W may be a read-modify-write of the line
function LineHeld(l : Line) : boolean;
begin
  if MutNoLineHold = 1 then return false; end;
  if Busy(pT) then if pT.kind = O_STORE & pT.line = l then return true; end; end;
  if Busy(pC) then if pC.kind = O_STORE & pC.line = l then return true; end; end;
  if Busy(pD) then if pD.kind = O_STORE & pD.hit & pD.line = l then return true; end; end;
  if Busy(pE) then if pE.kind = O_STORE & pE.hit & pE.line = l then return true; end; end;
  if Busy(pW) then if pW.kind = O_STORE & pW.hit & pW.line = l then return true; end; end;
  return false;
end;

-- the bank slot at D three cycles on belongs to a store now at C
function BankSlotTaken() : boolean;
begin
  if Busy(pC) then return pC.kind = O_STORE; end;
  return false;
end;

function Room() : boolean;
begin
  return InFlight() < MaxInFlight;
end;

function WriteFits() : boolean;
begin
  return Fits(1, 1) & FreeEntries() > InPipe(O_STORE) + InPipe(O_RED);
end;

function MakeOp(k : OpKind; w : Wave; l : Line) : Op;
var p : Op;
begin
  undefine p;
  p.kind := k;
  p.wave := w;
  p.line := l;
  return p;
end;

function LoadInPipe(w : Wave) : boolean;
begin
  if Busy(pT) then if pT.kind = O_LOAD & pT.wave = w then return true; end; end;
  if Busy(pC) then if pC.kind = O_LOAD & pC.wave = w then return true; end; end;
  return false;
end;

function FillInPipe(m : Mshr) : boolean;
begin
  if Busy(pT) then if pT.kind = O_FILL & pT.mshr = m then return true; end; end;
  if Busy(pC) then if pC.kind = O_FILL & pC.mshr = m then return true; end; end;
  return false;
end;

function DrainInPipe(e : Entry) : boolean;
begin
  if Busy(pT) then if pT.kind = O_DRAIN & pT.entry = e then return true; end; end;
  if Busy(pC) then if pC.kind = O_DRAIN & pC.entry = e then return true; end; end;
  return false;
end;

function TimeoutOk(t : EntryOpt) : boolean;
begin
  if t = EntryCount then return true; end;
  return ent[t].st = E_OPEN;
end;

startstate "reset"
begin
  SeenPendingReduction(UseReductions = 0 | UseLoads = 0);
  SeenStoreOnFill(UseStores = 0 | UseLoads = 0);
  SeenAcquireOnFill(UseAcquires = 0);
  SeenPendingPush(UseStores + UseReductions = 0 | WriteTagCount < 2);
  SeenMerge(UseStores + UseReductions = 0 | WriteTagCount < 2);
  SeenVictimHeld(LineCount < 2 | UseStores = 0);
  SeenEviction(LineCount < 2);
  SeenSweepBehind(UseAcquires = 0);
  SeenAcquireForward(UseAcquires = 0 | UseLoads = 0);
  SeenClampForward(UseAcquires = 0 | UseLoads = 0 | OtherWaveOps > 1);
  epoch := 0;
  missed := false;
  debt := 0;
  for w : Wave do
    acq[w] := 0;
    phase[w] := 0;
    cnt[w][0] := 0;
    cnt[w][1] := 0;
    undefine retq[w];
    retq[w].full := false;
  end;
  relActive := false;
  undefine relPh;
  undefine way;
  way.valid := false;
  if Snapshots > 0 then
    -- the RAM keeps whatever it holds; a stale read can return it
    way.tag := 0;
    way.epoch := 0;
  end;
  undefine bank;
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
  undefine pT;
  undefine pC;
  undefine pD;
  undefine pE;
  undefine pW;
  undefine recWay;
  undefine recWayOld;
  undefine recWay2;
  undefine recWayOld2;
  undefine recMshr;
  undefine recMshrOld;
  undefine recEnt;
  undefine recEntOld;
  undefine preWay;
  undefine preMshr;
  undefine preEnt;
  if Snapshots > 0 then
    recWay := false;
    recWay2 := false;
    for m : Mshr do recMshr[m] := false; end;
    for e : Entry do recEnt[e] := false; end;
  end;
  for l : Line do lodd[l] := false; end;
  grel := 0;
end;

-- clock cycles, one per admitted source

ruleset t : EntryOpt do
  rule "cycle: idle"
    TimeoutOk(t) & (InFlight() > 0 | t != EntryCount)
  ==>
  var b : Op;
  begin
    undefine b;
    Cycle(b, t);
  end;

  rule "cycle: sweep"
    TimeoutOk(t) & Room() & debt > 0
  ==>
  begin
    Cycle(MakeOp(O_SWEEP, 0, 0), t);
  end;
end;

ruleset w : Wave; l : Line; t : EntryOpt do
  rule "cycle: load"
    UseLoads = 1 & (w = 0 | OtherWaveOps <= 1)
    & TimeoutOk(t) & Room()
    & debt <= SweepUrgent
    & !LineHeld(l) & !BankSlotTaken()
    & !retq[w].full & !LoadInPipe(w)
    & FreeMshrs() > InPipe(O_LOAD)
    & Fits(2, 1)
  ==>
  begin
    Cycle(MakeOp(O_LOAD, w, l), t);
  end;

  rule "cycle: store"
    UseStores = 1
    & TimeoutOk(t) & Room()
    & debt <= SweepUrgent
    & !LineHeld(l) & !BankSlotTaken()
    & WriteFits()
  ==>
  begin
    Cycle(MakeOp(O_STORE, w, l), t);
  end;

  rule "cycle: reduction"
    UseReductions = 1 & (w = 0 | OtherWaveOps = 0)
    & TimeoutOk(t) & Room()
    & !LineHeld(l)
    & WriteFits()
  ==>
  begin
    Cycle(MakeOp(O_RED, w, l), t);
  end;
end;

ruleset w : Wave; t : EntryOpt do
  rule "cycle: acquire"
    UseAcquires = 1 & (w = 0 | OtherWaveOps = 0)
    & TimeoutOk(t) & Room()
  ==>
  begin
    Cycle(MakeOp(O_ACQ, w, 0), t);
  end;
end;

ruleset t : EntryOpt do
  rule "cycle: release"
    UseReleases = 1
    & TimeoutOk(t) & Room()
    & !relActive & InPipe(O_REL) = 0
  ==>
  begin
    Cycle(MakeOp(O_REL, 0, 0), t);
  end;
end;

ruleset m : Mshr; t : EntryOpt do
  rule "cycle: fill"
    TimeoutOk(t) & Room()
    & mshr[m].st != M_FREE & mshr[m].read & !FillInPipe(m)
    & !BankSlotTaken()
    & (mshr[m].st != M_OPEN | !LineHeld(mshr[m].line))
  ==>
  var p : Op;
  begin
    undefine p;
    p.kind := O_FILL;
    p.mshr := m;
    Cycle(p, t);
  end;
end;

ruleset e : Entry; t : EntryOpt do
  rule "cycle: drain"
    TimeoutOk(t) & Room()
    & ent[e].st = E_CLOSED & !DrainInPipe(e)
    & Fits(1, 1)
  ==>
  var p : Op;
  begin
    undefine p;
    p.kind := O_DRAIN;
    p.entry := e;
    Cycle(p, t);
  end;
end;

-- between cycles: response port, release drain, acknowledgements, L2, remote writer

ruleset w : Wave do
  rule "return load"
    retq[w].full & retq[w].ready
  ==>
  begin
    assert retq[w].bound "load returned without data";
    if w = 0 then
      assert retq[w].ok "load returned a value older than the wave may see";
    end;
    undefine retq[w];
    retq[w].full := false;
  end;
end;

rule "release drained"
  relActive & cnt[0][relPh] = 0
==>
begin
  for e : Entry do
    if ent[e].st != E_FREE then
      if ent[e].waves[0] then
        assert ent[e].blk > 0 "release completed before an earlier write was applied";
        ent[e].blk := ent[e].blk - 1;
      end;
    end;
  end;
  relActive := false;
  undefine relPh;
  grel := grel - 1;
end;

ruleset t : WTag do
  rule "acknowledgement"
    track[t].busy & track[t].acked
  ==>
  begin
    for v : Wave do
      if track[t].waves[v] & v = 0 then
        assert cnt[v][track[t].ph[v]] > 0 "acknowledgement of an uncounted write";
        cnt[v][track[t].ph[v]] := cnt[v][track[t].ph[v]] - 1;
      end;
    end;
    undefine track[t];
    track[t].busy := false;
  end;
end;

rule "L2 performs a request"
  qlen > 0
  & (q[0].kind = K_READ | ent[q[0].entry].pending = 0 | MutLinkIgnoresPending = 1)
==>
var msg : Msg; m : Mshr; e : Entry; l : Line;
begin
  msg := q[0];
  for j : Slot do
    if j + 1 < qlen then q[j] := q[j + 1]; end;
  end;
  qlen := qlen - 1;
  undefine q[qlen];

  l := msg.line;
  if msg.kind = K_READ then
    m := msg.mshr;
    assert mshr[m].st != M_FREE & !mshr[m].read "read for an idle MSHR";
    mshr[m].read := true;
    if mshr[m].st = M_OPEN then
      undefine mshr[m].data;
      mshr[m].data.line := l;
      mshr[m].data.cur := true;
      mshr[m].data.facq := true;
      mshr[m].data.fwr := !HasUnapplied(l);
    end;
    for w : Wave do
      if retq[w].full then
        if !isundefined(retq[w].mshr) then
          if retq[w].mshr = m & !retq[w].bound then
            retq[w].bound := true;
            if w = 0 then
              retq[w].ok := isundefined(retq[w].need);
              undefine retq[w].need;
            end;
          end;
        end;
      end;
    end;
  else
    e := msg.entry;
    assert ent[e].st = E_PUSHED & ent[e].line = l "write data for an entry that was not pushed";
    GhostApply(l, e);
    if ent[e].dodd then lodd[l] := !lodd[l]; end;
    undefine ent[e];
    ent[e].st := E_FREE;
    track[msg.tag].acked := true;
  end;
end;

ruleset l : Line do
  rule "remote write"
    UseRemote = 1
  ==>
  begin
    GhostRemote(l);
  end;
end;

-- properties

invariant "epoch window: the way"
  way.valid -> Age(way.epoch) <= Half;

invariant "epoch window: open MSHRs"
  forall m : Mshr do
    mshr[m].st = M_OPEN -> Age(mshr[m].epoch) <= Half
  end;

invariant "epoch window: waves"
  forall w : Wave do Age(acq[w]) <= Half end;

invariant "every write applied exactly once"
  forall l : Line do
    (!exists e : Entry do ent[e].st != E_FREE & ent[e].line = l end) -> !lodd[l]
  end;

invariant "at most one unpushed entry per line"
  forall e : Entry do forall f : Entry do
    (e != f & (ent[e].st = E_OPEN | ent[e].st = E_CLOSED)
            & (ent[f].st = E_OPEN | ent[f].st = E_CLOSED)) -> ent[e].line != ent[f].line
  end end;

liveness "every operation completes"
  qlen = 0
  & !Busy(pT) & !Busy(pC) & !Busy(pD) & !Busy(pE) & !Busy(pW)
  & (forall m : Mshr do mshr[m].st = M_FREE end)
  & (forall e : Entry do ent[e].st = E_FREE end)
  & (forall t : WTag do !track[t].busy end)
  & (forall w : Wave do !retq[w].full end)
  & grel = 0;
