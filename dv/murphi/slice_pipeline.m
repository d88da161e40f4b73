-- Slice pipeline model

const
  Tokens: 2;
  Bytes: 1;
  TargetsMax: 1;
  ParkMax: 2;
  InQDepth: 1;
  RspQDepth: 1;
  HoldBudget: 5;

  -- Requests the port accepts in one run, to keep the state space small
  PortBudget: 4;

  -- Slice 0 is a remote persistent requester and beats this slice (slice 1)
  Remote: 0;
  Local: 1;

  -- The fill bypass is skipped when the line has a write-combining entry.
  -- The make target also runs this model with false and expects a stale read.
  BypassChecksWcb: true;

type
  Count: 0..Tokens;
  Byte: 0..Bytes-1;
  Value: 0..1;
  -- Expected byte value of a load; 2 means lost by a read error
  Expect: 0..2;
  SliceId: 0..1;

  ReqKind: enum { LOAD, STORE_CHIPLET, STORE_DEVICE };
  Source: enum { SRC_NONE, SRC_RSP, SRC_HOLD, SRC_PFWD, SRC_SNOOP, SRC_DRAIN,
                 SRC_XBAR };
  MshrState: enum { M_IDLE, M_ACTIVE, M_HOLD };
  Need: enum { NEED_READ, NEED_WRITE };
  HoldPhase: enum { H_TARGETS, H_PARKED, H_DRAIN };
  SnoopKind: enum { GETS, GETX };

  Request: record
    kind: ReqKind;
    byte: Byte;
    value: Value;
    expect: array[Byte] of Expect;
    reissue: boolean;
  end;

  TokMsg: record
    count: Count;
    owner: boolean;
    hasData: boolean;
    data: array[Byte] of Value;
    failed: boolean;
  end;

  Stage: record
    valid: boolean;
    stage: 1..3;
    src: Source;
    req: Request;
    fromPark: boolean;
    rsp: TokMsg;
    snoop: SnoopKind;
    persistSeen: boolean;
  end;

  Output: record
    valid: boolean;
    hasData: boolean;
    data: array[Byte] of Value;
    merge: boolean;
    failed: boolean;
    expect: array[Byte] of Expect;
  end;

var
  -- Tag and data of the line
  tok: Count;
  own: boolean;
  dirty: boolean;
  dval: boolean;
  data: array[Byte] of Value;

  -- Write-combining entry
  wcbValid: boolean;
  wcbMask: array[Byte] of boolean;
  wcbData: array[Byte] of Value;
  wcbDevice: boolean;
  wcbFull: boolean;
  releaseWait: boolean;

  -- MSHR with its targets and hold state
  mshr: MshrState;
  need: Need;
  persist: boolean;
  ntargets: 0..TargetsMax;
  targets: array[0..TargetsMax-1] of Request;
  holdPhase: HoldPhase;
  holdPasses: 0..HoldBudget;

  -- Park list (its head is the replay queue) and input queue
  nparked: 0..ParkMax;
  parked: array[0..ParkMax-1] of Request;
  ninq: 0..InQDepth;
  inq: array[0..InQDepth-1] of Request;

  -- Ring queues into the pipeline
  nrsp: 0..RspQDepth;
  rspq: array[0..RspQDepth-1] of TokMsg;
  snoopValid: boolean;
  snoopKind: SnoopKind;

  -- Persistent table
  pv: array[SliceId] of boolean;
  remoteMarked: boolean;

  -- Pipeline registers P1 to P3 and P4
  pipe: Stage;
  out: Output;
  portBusy: boolean;

  -- Rest of the system

-- Events other than persistent messages are taken only while P1 to P3 are
-- empty, because the pipeline sees them at P0 and nowhere else.
  restTok: Count;
  restOwn: boolean;
  restData: array[Byte] of Value;

  -- Port order reference
  expect: array[Byte] of Value;
  requestsLeft: 0..PortBudget;

-- Helpers

function Winner(): 0..2;
begin
  if pv[Remote] then
    return Remote;
  elsif pv[Local] then
    return Local;
  end;
  return 2;
end;

function Satisfied(): boolean;
begin
  if need = NEED_WRITE | persist then
    return tok = Tokens & dval;
  end;
  return tok >= 1 & dval;
end;

-- Requests for the line that may still park
function MayPark(): 0..ParkMax+InQDepth+1;
var
  n: 0..ParkMax+InQDepth+1;
begin
  n := nparked + ninq;
  if pipe.valid then
    if pipe.src = SRC_XBAR & !pipe.fromPark then
      n := n + 1;
    end;
  end;
  return n;
end;

function StoresUnacked(): boolean;
begin
  if wcbDevice then
    return true;
  end;
  for k := 0 to InQDepth - 1 do
    if k < ninq then
      if inq[k].kind != LOAD then
        return true;
      end;
    end;
  end;
  for k := 0 to ParkMax - 1 do
    if k < nparked then
      if parked[k].kind != LOAD then
        return true;
      end;
    end;
  end;
  if pipe.valid then
    if pipe.src = SRC_XBAR then
      if pipe.req.kind != LOAD then
        return true;
      end;
    end;
  end;
  return false;
end;

function StoreQueued(b: Byte): boolean;
begin
  for k := 0 to InQDepth - 1 do
    if k < ninq then
      if inq[k].kind != LOAD then
        if inq[k].byte = b then
          return true;
        end;
      end;
    end;
  end;
  for k := 0 to ParkMax - 1 do
    if k < nparked then
      if parked[k].kind != LOAD then
        if parked[k].byte = b then
          return true;
        end;
      end;
    end;
  end;
  return false;
end;

procedure ClearLine();
begin
  tok := 0;
  own := false;
  dirty := false;
  dval := false;
  undefine data;
end;

procedure SendToRest(count: Count; owner: boolean);
begin
  if restTok + count > Tokens then
    error "token count above T in the rest of the system";
  end;
  restTok := restTok + count;
  if owner then
    if restOwn then
      error "second owner token";
    end;
    restOwn := true;
    restData := data;
  end;
end;

procedure CheckLoad(hasData: boolean; d: array[Byte] of Value;
                    e: array[Byte] of Expect);
begin
  assert hasData "load answered without data";
  for b: Byte do
    if e[b] != 2 then
      assert d[b] = e[b] "load returns a value other than the last store before it at the port";
    end;
  end;
end;

-- Answer a load through P4, merging the buffered bytes
procedure AnswerLoad(r: Request);
begin
  assert tok >= 1 & dval "load answered without a token or data";
  out.valid := true;
  out.hasData := true;
  out.data := data;
  out.merge := true;
  out.failed := false;
  out.expect := r.expect;
end;

procedure RemoveTarget();
begin
  for k := 0 to TargetsMax - 1 do
    if k + 1 < ntargets then
      targets[k] := targets[k+1];
    else
      undefine targets[k];
    end;
  end;
  ntargets := ntargets - 1;
end;

procedure RemoveParkedHead();
begin
  for k := 0 to ParkMax - 1 do
    if k + 1 < nparked then
      parked[k] := parked[k+1];
    else
      undefine parked[k];
    end;
  end;
  nparked := nparked - 1;
end;

procedure Park(r: Request);
begin
  assert nparked < ParkMax "park list overflow";
  parked[nparked] := r;
  nparked := nparked + 1;
end;

procedure RetireMshr();
begin
  mshr := M_IDLE;
  persist := false;
  undefine need;
  undefine holdPhase;
  undefine holdPasses;
  -- Reissue the oldest parked request straight as a persistent request
  if nparked > 0 then
    parked[0].reissue := true;
  end;
end;

procedure AllocMshr(n: Need; reissue: boolean);
begin
  mshr := M_ACTIVE;
  need := n;
  persist := false;
  if reissue & !remoteMarked then
    persist := true;
    pv[Local] := true;
  end;
end;

procedure Deactivate();
begin
  pv[Local] := false;
  remoteMarked := pv[Remote];
  persist := false;
end;

procedure EndHold();
begin
  if persist then
    Deactivate();
  end;
  if ntargets = 0 then
    RetireMshr();
  else
    mshr := M_ACTIVE;
    undefine holdPhase;
    undefine holdPasses;
  end;
end;

procedure Drain();
begin
  assert tok = Tokens & own "drain without every token";
  for b: Byte do
    if wcbMask[b] then
      data[b] := wcbData[b];
    end;
  end;
  dirty := true;
  wcbValid := false;
  undefine wcbMask;
  undefine wcbData;
  wcbDevice := false;
  releaseWait := false;
end;

-- Merge a store, or park it. Returns false when it parks.
function StorePass(r: Request; fromPark: boolean): boolean;
begin
  if (nparked > 0 & !fromPark)
     | (mshr != M_IDLE & ntargets > 0)
     | (!wcbValid & wcbFull) then
    if mshr = M_ACTIVE & need = NEED_READ then
      need := NEED_WRITE;
    end;
    return false;
  end;
  if !wcbValid then
    wcbValid := true;
    for b: Byte do
      wcbMask[b] := false;
      wcbData[b] := 0;
    end;
    wcbDevice := false;
  end;
  wcbMask[r.byte] := true;
  wcbData[r.byte] := r.value;
  if r.kind = STORE_DEVICE then
    wcbDevice := true;
  end;
  if mshr = M_IDLE & tok < Tokens then
    AllocMshr(NEED_WRITE, r.reissue);
  elsif mshr = M_ACTIVE then
    need := NEED_WRITE;
  end;
  return true;
end;

-- Serve a load, join the MSHR, miss, or park. Returns false when it parks.
function LoadPass(r: Request; fromPark: boolean): boolean;
begin
  if nparked > 0 & !fromPark then
    return false;
  end;
  if mshr != M_IDLE then
    if ntargets < TargetsMax then
      targets[ntargets] := r;
      targets[ntargets].reissue := false;
      ntargets := ntargets + 1;
      return true;
    end;
    return false;
  end;
  if tok >= 1 & dval then
    AnswerLoad(r);
    return true;
  end;
  AllocMshr(NEED_READ, r.reissue);
  targets[0] := r;
  targets[0].reissue := false;
  ntargets := 1;
  return true;
end;

-- Value of a byte where the owner token is
function Committed(b: Byte): Value;
begin
  if own then
    return data[b];
  elsif restOwn then
    return restData[b];
  end;
  for k := 0 to RspQDepth - 1 do
    if k < nrsp then
      if rspq[k].owner then
        return rspq[k].data[b];
      end;
    end;
  end;
  error "owner token not found";
end;

-- Memory read error for the line
procedure ReadError();
begin
  -- Drop the buffered stores and error their waiters
  if wcbValid then
    for b: Byte do
      if wcbMask[b] then
        if !StoreQueued(b) then
          expect[b] := Committed(b);
        end;
        for k := 0 to InQDepth - 1 do
          if k < ninq then
            inq[k].expect[b] := 2;
          end;
        end;
        for k := 0 to ParkMax - 1 do
          if k < nparked then
            parked[k].expect[b] := 2;
          end;
        end;
      end;
    end;
    wcbValid := false;
    undefine wcbMask;
    undefine wcbData;
    wcbDevice := false;
    releaseWait := false;
  end;
  undefine targets;
  ntargets := 0;
  if persist then
    Deactivate();
  end;
  RetireMshr();
end;

startstate "memory holds every token"
begin
  undefine data;
  ClearLine();
  wcbValid := false;
  undefine wcbMask;
  undefine wcbData;
  wcbDevice := false;
  wcbFull := false;
  releaseWait := false;
  mshr := M_IDLE;
  persist := false;
  undefine need;
  ntargets := 0;
  undefine targets;
  undefine holdPhase;
  undefine holdPasses;
  nparked := 0;
  undefine parked;
  ninq := 0;
  undefine inq;
  nrsp := 0;
  undefine rspq;
  snoopValid := false;
  undefine snoopKind;
  for s: SliceId do
    pv[s] := false;
  end;
  remoteMarked := false;
  undefine pipe;
  pipe.valid := false;
  undefine out;
  out.valid := false;
  portBusy := false;
  restTok := Tokens;
  restOwn := true;
  for b: Byte do
    restData[b] := 0;
    expect[b] := 0;
  end;
  requestsLeft := PortBudget;
end;

-- Port

ruleset k: ReqKind do
  ruleset b: Byte do
    rule "port accepts a request"
      !pipe.valid & requestsLeft > 0 & ninq < InQDepth
      & MayPark() < ParkMax
      & (k != LOAD | b = 0)
    ==>
    var
      r: Request;
    begin
      requestsLeft := requestsLeft - 1;
      r.kind := k;
      r.reissue := false;
      if k = LOAD then
        undefine r.byte;
        undefine r.value;
        for c: Byte do
          r.expect[c] := expect[c];
        end;
      else
        r.byte := b;
        r.value := 1 - expect[b];
        expect[b] := r.value;
        undefine r.expect;
      end;
      inq[ninq] := r;
      ninq := ninq + 1;
    end;
  end;
end;

rule "device release arrives"
  !pipe.valid & !releaseWait & !StoresUnacked() & wcbValid
==>
begin
  releaseWait := true;
end;

rule "port backpressure changes"
  !pipe.valid
==>
begin
  portBusy := !portBusy;
end;

rule "other lines fill the write-combining buffer"
  !pipe.valid
==>
begin
  wcbFull := !wcbFull;
end;

-- Rest of the system

ruleset all: boolean do
  ruleset withData: boolean do
    rule "rest sends tokens"
      !pipe.valid & restTok > 0 & nrsp < RspQDepth & Winner() != Remote
      & (all | restTok >= 2)
      & (all -> !withData)
      & (withData -> restOwn)
    ==>
    var
      m: TokMsg;
    begin
      undefine m;
      m.failed := false;
      if all then
        m.count := restTok;
        m.owner := restOwn;
        m.hasData := restOwn;
        if restOwn then
          m.data := restData;
        end;
        restTok := 0;
        restOwn := false;
        undefine restData;
      else
        m.count := 1;
        m.owner := false;
        m.hasData := withData;
        if withData then
          m.data := restData;
        end;
        restTok := restTok - 1;
      end;
      rspq[nrsp] := m;
      nrsp := nrsp + 1;
    end;
  end;
end;

rule "memory read error reaches the MSHR"
  !pipe.valid & mshr = M_ACTIVE & nrsp < RspQDepth
==>
var
  m: TokMsg;
begin
  undefine m;
  m.count := 0;
  m.owner := false;
  m.hasData := false;
  m.failed := true;
  rspq[nrsp] := m;
  nrsp := nrsp + 1;
end;

ruleset k: SnoopKind do
  rule "remote transient request"
    !pipe.valid & !snoopValid
  ==>
  begin
    snoopValid := true;
    snoopKind := k;
  end;
end;

rule "remote persistent activation"
  !pv[Remote]
==>
begin
  pv[Remote] := true;
end;

rule "remote persistent completes"
  !pipe.valid & pv[Remote] & restTok = Tokens
==>
begin
  pv[Remote] := false;
  remoteMarked := false;
end;

rule "MSHR escalates after its retries"
  !pipe.valid & mshr = M_ACTIVE & !persist & !remoteMarked
==>
begin
  persist := true;
  pv[Local] := true;
end;

-- Pipeline clock

function Eligible(s: Source): boolean;
begin
  switch s
  case SRC_NONE:
    return pipe.valid | out.valid;
  case SRC_RSP:
    return nrsp > 0;
  case SRC_HOLD:
    if mshr = M_ACTIVE then
      return Satisfied() & Winner() != Remote;
    end;
    return mshr = M_HOLD;
  case SRC_PFWD:
    return tok > 0 & mshr != M_HOLD & Winner() = Remote;
  case SRC_SNOOP:
    return snoopValid;
  case SRC_DRAIN:
    return wcbValid & mshr = M_IDLE;
  case SRC_XBAR:
    if portBusy then
      return false;
    end;
    if nparked > 0 then
      if mshr = M_IDLE | parked[0].reissue then
        return true;
      end;
    end;
    return ninq > 0;
  end;
  return false;
end;

-- Decide at P2 and write tags and buffers at P3
procedure Perform(var p: Stage);
var
  m: TokMsg;
  r: Request;
  done: boolean;
begin
  switch p.src
  case SRC_RSP:
    m := p.rsp;
    if m.failed then
      if mshr = M_ACTIVE then
        ReadError();
      end;
    else
      if tok + m.count > Tokens then
        error "token count above T";
      end;
      if m.owner & own then
        error "second owner token";
      end;
      tok := tok + m.count;
      if m.owner then
        own := true;
        dirty := false;
      end;
      if m.hasData then
        dval := true;
        data := m.data;
      end;
      if mshr = M_ACTIVE then
        if Satisfied() then
          mshr := M_HOLD;
          holdPhase := H_TARGETS;
          holdPasses := 0;
          -- Fill bypass for the first target
          if m.hasData & ntargets > 0 & need = NEED_READ
             & (!BypassChecksWcb | !wcbValid) then
            out.valid := true;
            out.hasData := true;
            out.data := m.data;
            out.merge := false;
            out.failed := false;
            out.expect := targets[0].expect;
            RemoveTarget();
          end;
        end;
      end;
    end;

  case SRC_HOLD:
    -- A satisfied MSHR that still has targets after its hold starts another
    if mshr = M_ACTIVE then
      if Satisfied() & Winner() != Remote then
        mshr := M_HOLD;
        holdPhase := H_TARGETS;
        holdPasses := 0;
      end;
    end;
    if mshr = M_HOLD then
      holdPasses := holdPasses + 1;
      done := false;
      if holdPhase = H_TARGETS then
        if ntargets > 0 & !portBusy then
          AnswerLoad(targets[0]);
          RemoveTarget();
        else
          holdPhase := H_PARKED;
        end;
      elsif holdPhase = H_PARKED then
        if nparked > 0 & ntargets = 0 & !portBusy then
          r := parked[0];
          if r.kind = LOAD then
            AnswerLoad(r);
            RemoveParkedHead();
          elsif !wcbValid & wcbFull then
            holdPhase := H_DRAIN;
          else
            if !wcbValid then
              wcbValid := true;
              for b: Byte do
                wcbMask[b] := false;
                wcbData[b] := 0;
              end;
              wcbDevice := false;
            end;
            wcbMask[r.byte] := true;
            wcbData[r.byte] := r.value;
            if r.kind = STORE_DEVICE then
              wcbDevice := true;
            end;
            RemoveParkedHead();
          end;
        else
          holdPhase := H_DRAIN;
        end;
      else
        if wcbValid & tok = Tokens then
          Drain();
        end;
        done := true;
      end;
      if done | holdPasses = HoldBudget then
        EndHold();
      end;
    end;

  case SRC_PFWD:
    if tok > 0 & mshr != M_HOLD & Winner() = Remote then
      SendToRest(tok, own);
      ClearLine();
    end;

  case SRC_SNOOP:
    if mshr = M_IDLE & !p.persistSeen & tok > 0 then
      if p.snoop = GETX | (own & dirty & tok = Tokens) then
        SendToRest(tok, own);
        ClearLine();
      elsif own & tok >= 2 then
        SendToRest(1, false);
        tok := tok - 1;
      elsif own then
        SendToRest(1, true);
        ClearLine();
      end;
    end;

  case SRC_DRAIN:
    if wcbValid & mshr = M_IDLE then
      if tok = Tokens then
        Drain();
      else
        AllocMshr(NEED_WRITE, false);
      end;
    end;

  case SRC_XBAR:
    r := p.req;
    if r.kind = LOAD then
      done := LoadPass(r, p.fromPark);
    else
      done := StorePass(r, p.fromPark);
    end;
    if p.fromPark then
      if done then
        RemoveParkedHead();
      end;
    elsif !done then
      Park(r);
    end;
  end;
end;

ruleset s: Source do
  rule "clock"
    Eligible(s) & (s = SRC_NONE | !pipe.valid)
  ==>
  var
    p: Stage;
  begin
    -- P4 answers the port
    if out.valid then
      if out.merge & wcbValid then
        for b: Byte do
          if wcbMask[b] then
            out.data[b] := wcbData[b];
          end;
        end;
      end;
      CheckLoad(out.hasData, out.data, out.expect);
      undefine out;
      out.valid := false;
    end;

    -- P1 to P3
    if pipe.valid then
      if pipe.stage = 2 then
        p := pipe;
        Perform(p);
      end;
      if pipe.stage = 3 then
        undefine pipe;
        pipe.valid := false;
      else
        pipe.stage := pipe.stage + 1;
      end;
    end;

    -- P0 picks a source
    if s != SRC_NONE then
      undefine p;
      p.valid := true;
      p.stage := 1;
      p.src := s;
      p.fromPark := false;
      p.persistSeen := Winner() = Remote;
      switch s
      case SRC_RSP:
        p.rsp := rspq[0];
        for k := 0 to RspQDepth - 1 do
          if k + 1 < nrsp then
            rspq[k] := rspq[k+1];
          else
            undefine rspq[k];
          end;
        end;
        nrsp := nrsp - 1;
      case SRC_SNOOP:
        p.snoop := snoopKind;
        snoopValid := false;
        undefine snoopKind;
      case SRC_XBAR:
        if nparked > 0 & (mshr = M_IDLE | parked[0].reissue) then
          p.req := parked[0];
          p.fromPark := true;
        else
          p.req := inq[0];
          for k := 0 to InQDepth - 1 do
            if k + 1 < ninq then
              inq[k] := inq[k+1];
            else
              undefine inq[k];
            end;
          end;
          ninq := ninq - 1;
        end;
      end;
      pipe := p;
    end;
  end;
end;

-- Properties

function InFlight(): 0..Tokens*2;
var
  n: 0..Tokens*2;
begin
  n := 0;
  for k := 0 to RspQDepth - 1 do
    if k < nrsp then
      n := n + rspq[k].count;
    end;
  end;
  if pipe.valid then
    if pipe.src = SRC_RSP & pipe.stage < 3 then
      n := n + pipe.rsp.count;
    end;
  end;
  return n;
end;

invariant "tokens are conserved"
  tok + restTok + InFlight() = Tokens;

invariant "a line with no tokens holds no data"
  tok = 0 -> (!dval & !own);

invariant "the owner holds valid data"
  own -> dval;

invariant "targets exist only with an MSHR"
  mshr = M_IDLE -> ntargets = 0;

-- Liveness, checked on a smaller run

liveness "the slice goes idle"
  mshr = M_IDLE & nparked = 0 & ninq = 0 & !releaseWait & !pipe.valid;

liveness "the persistent request completes"
  !pv[Local];

liveness "the remote persistent request completes"
  !pv[Remote];
