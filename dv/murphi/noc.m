-- Network message model: two initiators, two targets, request and response planes

const
  INITS : 2;
  TGTS : 2;
  REQS : 2;
  IN_DEPTH : 2;
  TGT_RX_DEPTH : 2;
  INIT_RX_DEPTH : 3;
  MAX_DEPTH : 3;

  -- Rules under check. run.sh clears each one in turn and expects a failure.
  RULE_OUTPUT_LOCK : true;
  RULE_BOTH_FLITS_QUEUED : true;
  RULE_RESPONSE_ROOM : true;
  RULE_RESERVE_ROOM : true;

type
  init_t : 0..INITS-1;
  tgt_t : 0..TGTS-1;
  seq_t : 0..REQS-1;
  count_t : 0..REQS;
  kind_t : enum { READ, WRITE, RDATA, WACK };

  -- init and tgt name the pair on both planes
  flit_t : record
    kind : kind_t;
    init : init_t;
    tgt : tgt_t;
    seq : seq_t;
    ord : seq_t;
    last : boolean;
  end;

  fifo_t : record
    n : 0..MAX_DEPTH;
    e : array [0..MAX_DEPTH-1] of flit_t;
  end;

  req_state_t : enum { IDLE, OPEN, WAIT, HALF, DONE };

  req_t : record
    st : req_state_t;
    kind : kind_t;
    tgt : tgt_t;
    ord : seq_t;
  end;

  initiator_t : record
    next : count_t;
    req : array [seq_t] of req_t;
    cr : 0..IN_DEPTH;
    room : 0..INIT_RX_DEPTH;
    sent : array [tgt_t] of count_t;
    got : array [tgt_t] of count_t;
    rx : fifo_t;
  end;

  response_t : record
    valid : boolean;
    kind : kind_t;
    init : init_t;
    seq : seq_t;
    ord : seq_t;
    left : 0..2;
  end;

  target_t : record
    rx : fifo_t;
    cr : 0..IN_DEPTH;
    rsp : response_t;
    recv : array [init_t] of count_t;
  end;

  req_out_t : record
    locked : boolean;
    owner : init_t;
    rr : init_t;
    cr : 0..TGT_RX_DEPTH;
  end;

  rsp_out_t : record
    locked : boolean;
    owner : tgt_t;
    rr : tgt_t;
    cr : 0..INIT_RX_DEPTH;
  end;

var
  Init : array [init_t] of initiator_t;
  Tgt : array [tgt_t] of target_t;
  ReqIn : array [init_t] of fifo_t;
  ReqOut : array [tgt_t] of req_out_t;
  RspIn : array [tgt_t] of fifo_t;
  RspOut : array [init_t] of rsp_out_t;

-- FIFO helpers

procedure Push(var q : fifo_t; f : flit_t; depth : 0..MAX_DEPTH);
begin
  assert q.n < depth "FIFO overflow";
  q.e[q.n] := f;
  q.n := q.n + 1;
end;

procedure Pop(var q : fifo_t);
begin
  for k : 0..MAX_DEPTH-2 do
    if k + 1 < q.n then
      q.e[k] := q.e[k + 1];
    end;
  end;
  q.n := q.n - 1;
  undefine q.e[q.n];
end;

procedure ClearFifo(var q : fifo_t);
begin
  q.n := 0;
  undefine q.e;
end;

function ReqFlits(write : boolean) : 1..2;
begin
  return write ? 2 : 1;
end;

function RspFlits(write : boolean) : 1..2;
begin
  return write ? 1 : 2;
end;

function Sending(i : init_t) : boolean;
begin
  return exists s : seq_t do Init[i].req[s].st = OPEN end;
end;

function Pending(t : tgt_t) : 0..2;
begin
  return Tgt[t].rsp.valid ? Tgt[t].rsp.left : 0;
end;

-- Response flits owed to initiator i and not yet taken by it
function OwedTo(i : init_t) : 0..2 * REQS;
var
  n : 0..2 * REQS;
begin
  n := 0;
  for s : seq_t do
    switch Init[i].req[s].st
    case OPEN, WAIT:
      n := n + RspFlits(Init[i].req[s].kind = WRITE);
    case HALF:
      n := n + 1;
    else
    end;
  end;
  return n;
end;

-- Flits for initiator i queued at the response plane or still in a target
function QueuedFor(i : init_t) : 0..2 * REQS;
var
  n : 0..2 * REQS;
begin
  n := 0;
  for t : tgt_t do
    for k : 0..MAX_DEPTH-1 do
      if k < RspIn[t].n then
        if RspIn[t].e[k].init = i then
          n := n + 1;
        end;
      end;
    end;
    if Tgt[t].rsp.valid then
      if Tgt[t].rsp.init = i then
        n := n + Tgt[t].rsp.left;
      end;
    end;
  end;
  return n;
end;

-- Arbitration

function ReqEligible(t : tgt_t; i : init_t) : boolean;
begin
  if ReqIn[i].n = 0 then
    return false;
  end;
  if ReqIn[i].e[0].tgt != t then
    return false;
  end;
  if RULE_OUTPUT_LOCK & ReqOut[t].locked then
    return ReqOut[t].owner = i;
  end;
  if RULE_BOTH_FLITS_QUEUED & !ReqIn[i].e[0].last & ReqIn[i].n < 2 then
    return false;
  end;
  return true;
end;

function RspEligible(i : init_t; t : tgt_t) : boolean;
begin
  if RspIn[t].n = 0 then
    return false;
  end;
  if RspIn[t].e[0].init != i then
    return false;
  end;
  if RULE_OUTPUT_LOCK & RspOut[i].locked then
    return RspOut[i].owner = t;
  end;
  if RULE_BOTH_FLITS_QUEUED & !RspIn[t].e[0].last & RspIn[t].n < 2 then
    return false;
  end;
  return true;
end;

function ReqPick(t : tgt_t) : init_t;
var
  i : init_t;
begin
  for k : 0..INITS-1 do
    i := (ReqOut[t].rr + k) % INITS;
    if ReqEligible(t, i) then
      return i;
    end;
  end;
  error "request output granted with no eligible input";
end;

function RspPick(i : init_t) : tgt_t;
var
  t : tgt_t;
begin
  for k : 0..TGTS-1 do
    t := (RspOut[i].rr + k) % TGTS;
    if RspEligible(i, t) then
      return t;
    end;
  end;
  error "response output granted with no eligible input";
end;

function AllDone() : boolean;
begin
  return forall i : init_t do
           forall s : seq_t do Init[i].req[s].st = DONE end
         end;
end;

startstate "reset"
begin
  for i : init_t do
    Init[i].next := 0;
    for s : seq_t do
      Init[i].req[s].st := IDLE;
      undefine Init[i].req[s].kind;
      undefine Init[i].req[s].tgt;
      undefine Init[i].req[s].ord;
    end;
    Init[i].cr := IN_DEPTH;
    Init[i].room := INIT_RX_DEPTH;
    for t : tgt_t do
      Init[i].sent[t] := 0;
      Init[i].got[t] := 0;
    end;
    ClearFifo(Init[i].rx);
    ClearFifo(ReqIn[i]);
    RspOut[i].locked := false;
    undefine RspOut[i].owner;
    RspOut[i].rr := 0;
    RspOut[i].cr := INIT_RX_DEPTH;
  end;
  for t : tgt_t do
    ClearFifo(Tgt[t].rx);
    Tgt[t].cr := IN_DEPTH;
    undefine Tgt[t].rsp;
    Tgt[t].rsp.valid := false;
    for i : init_t do
      Tgt[t].recv[i] := 0;
    end;
    ClearFifo(RspIn[t]);
    ReqOut[t].locked := false;
    undefine ReqOut[t].owner;
    ReqOut[t].rr := 0;
    ReqOut[t].cr := TGT_RX_DEPTH;
  end;
end;

-- Initiators

ruleset i : init_t; t : tgt_t; write : boolean do
  rule "initiator sends a request"
    Init[i].next < REQS
    & !Sending(i)
    & Init[i].cr >= ReqFlits(write)
    & (!RULE_RESERVE_ROOM | Init[i].room >= RspFlits(write))
  ==>
  var
    s : seq_t;
    f : flit_t;
  begin
    s := Init[i].next;
    Init[i].next := Init[i].next + 1;
    Init[i].req[s].kind := write ? WRITE : READ;
    Init[i].req[s].tgt := t;
    Init[i].req[s].ord := Init[i].sent[t];
    Init[i].sent[t] := Init[i].sent[t] + 1;
    if RULE_RESERVE_ROOM then
      Init[i].room := Init[i].room - RspFlits(write);
    end;

    -- both credits of a write are taken up front so its flits go back to back
    Init[i].cr := Init[i].cr - ReqFlits(write);
    f.kind := Init[i].req[s].kind;
    f.init := i;
    f.tgt := t;
    f.seq := s;
    f.ord := Init[i].req[s].ord;
    f.last := !write;
    Push(ReqIn[i], f, IN_DEPTH);
    Init[i].req[s].st := write ? OPEN : WAIT;
  end;
end;

ruleset i : init_t; s : seq_t do
  rule "initiator sends the second write flit"
    Init[i].req[s].st = OPEN
  ==>
  var
    f : flit_t;
  begin
    f.kind := WRITE;
    f.init := i;
    f.tgt := Init[i].req[s].tgt;
    f.seq := s;
    f.ord := Init[i].req[s].ord;
    f.last := true;
    Push(ReqIn[i], f, IN_DEPTH);
    Init[i].req[s].st := WAIT;
  end;
end;

ruleset i : init_t do
  rule "initiator takes a response flit"
    Init[i].rx.n > 0
  ==>
  var
    f : flit_t;
    s : seq_t;
  begin
    f := Init[i].rx.e[0];
    Pop(Init[i].rx);
    RspOut[i].cr := RspOut[i].cr + 1;
    if RULE_RESERVE_ROOM then
      Init[i].room := Init[i].room + 1;
    end;

    -- the second flit of read data must follow the first
    for h : seq_t do
      if Init[i].req[h].st = HALF & h != f.seq then
        error "read data interleaved at the initiator";
      end;
    end;

    s := f.seq;
    switch Init[i].req[s].st
    case WAIT:
      if f.tgt != Init[i].req[s].tgt then
        error "response from the wrong target";
      end;
      if f.ord != Init[i].req[s].ord | f.ord != Init[i].got[f.tgt] then
        error "response out of order";
      end;
      if Init[i].req[s].kind = READ then
        if f.kind != RDATA | f.last then
          error "read answered by an unexpected flit";
        end;
        Init[i].req[s].st := HALF;
      else
        if f.kind != WACK | !f.last then
          error "write answered by an unexpected flit";
        end;
        Init[i].req[s].st := DONE;
        Init[i].got[f.tgt] := Init[i].got[f.tgt] + 1;
      end;
    case HALF:
      if f.kind != RDATA | !f.last | f.tgt != Init[i].req[s].tgt then
        error "second read data flit unexpected";
      end;
      Init[i].req[s].st := DONE;
      Init[i].got[f.tgt] := Init[i].got[f.tgt] + 1;
    else
      error "response to a request that is not outstanding";
    end;
  end;
end;

-- Request plane

ruleset t : tgt_t do
  rule "request output forwards a flit"
    ReqOut[t].cr > 0
    & exists i : init_t do ReqEligible(t, i) end
  ==>
  var
    i : init_t;
    f : flit_t;
  begin
    i := ReqPick(t);
    f := ReqIn[i].e[0];
    Pop(ReqIn[i]);
    Init[i].cr := Init[i].cr + 1;
    ReqOut[t].cr := ReqOut[t].cr - 1;
    Push(Tgt[t].rx, f, TGT_RX_DEPTH);
    if f.last then
      ReqOut[t].locked := false;
      undefine ReqOut[t].owner;
    else
      ReqOut[t].locked := true;
      ReqOut[t].owner := i;
    end;
    ReqOut[t].rr := (i + 1) % INITS;
  end;
end;

-- Targets

ruleset t : tgt_t do
  rule "target takes a read"
    Tgt[t].rx.n > 0
    & Tgt[t].rx.e[0].kind = READ
    & Tgt[t].rx.e[0].last
    & !Tgt[t].rsp.valid
    & (!RULE_RESPONSE_ROOM | Tgt[t].cr >= 2)
  ==>
  var
    f : flit_t;
  begin
    f := Tgt[t].rx.e[0];
    Pop(Tgt[t].rx);
    ReqOut[t].cr := ReqOut[t].cr + 1;
    if f.ord != Tgt[t].recv[f.init] then
      error "request out of order at the target";
    end;
    Tgt[t].recv[f.init] := Tgt[t].recv[f.init] + 1;
    Tgt[t].rsp.valid := true;
    Tgt[t].rsp.kind := RDATA;
    Tgt[t].rsp.init := f.init;
    Tgt[t].rsp.seq := f.seq;
    Tgt[t].rsp.ord := f.ord;
    Tgt[t].rsp.left := 2;
  end;

  rule "target takes a write"
    Tgt[t].rx.n >= 2
    & Tgt[t].rx.e[0].kind = WRITE
    & !Tgt[t].rx.e[0].last
    & !Tgt[t].rsp.valid
    & (!RULE_RESPONSE_ROOM | Tgt[t].cr >= 1)
  ==>
  var
    f : flit_t;
    g : flit_t;
  begin
    f := Tgt[t].rx.e[0];
    g := Tgt[t].rx.e[1];
    if g.kind != WRITE | !g.last | g.init != f.init | g.seq != f.seq then
      error "write flits interleaved at the target";
    end;
    Pop(Tgt[t].rx);
    Pop(Tgt[t].rx);
    ReqOut[t].cr := ReqOut[t].cr + 2;
    if f.ord != Tgt[t].recv[f.init] then
      error "request out of order at the target";
    end;
    Tgt[t].recv[f.init] := Tgt[t].recv[f.init] + 1;
    Tgt[t].rsp.valid := true;
    Tgt[t].rsp.kind := WACK;
    Tgt[t].rsp.init := f.init;
    Tgt[t].rsp.seq := f.seq;
    Tgt[t].rsp.ord := f.ord;
    Tgt[t].rsp.left := 1;
  end;

  rule "target meets an unexpected flit"
    Tgt[t].rx.n > 0
    & (Tgt[t].rx.e[0].kind = RDATA
       | Tgt[t].rx.e[0].kind = WACK
       | (Tgt[t].rx.e[0].kind = READ & !Tgt[t].rx.e[0].last)
       | (Tgt[t].rx.e[0].kind = WRITE & Tgt[t].rx.e[0].last))
  ==>
  begin
    error "unexpected flit at the target";
  end;

  rule "target sends a response flit"
    Tgt[t].rsp.valid
    & Tgt[t].cr > 0
  ==>
  var
    f : flit_t;
  begin
    f.kind := Tgt[t].rsp.kind;
    f.init := Tgt[t].rsp.init;
    f.tgt := t;
    f.seq := Tgt[t].rsp.seq;
    f.ord := Tgt[t].rsp.ord;
    f.last := Tgt[t].rsp.left = 1;
    Tgt[t].cr := Tgt[t].cr - 1;
    Push(RspIn[t], f, IN_DEPTH);
    if Tgt[t].rsp.left = 1 then
      undefine Tgt[t].rsp;
      Tgt[t].rsp.valid := false;
    else
      Tgt[t].rsp.left := Tgt[t].rsp.left - 1;
    end;
  end;
end;

-- Response plane

ruleset i : init_t do
  rule "response output forwards a flit"
    RspOut[i].cr > 0
    & exists t : tgt_t do RspEligible(i, t) end
  ==>
  var
    t : tgt_t;
    f : flit_t;
  begin
    t := RspPick(i);
    f := RspIn[t].e[0];
    Pop(RspIn[t]);
    Tgt[t].cr := Tgt[t].cr + 1;
    RspOut[i].cr := RspOut[i].cr - 1;
    Push(Init[i].rx, f, INIT_RX_DEPTH);
    if f.last then
      RspOut[i].locked := false;
      undefine RspOut[i].owner;
    else
      RspOut[i].locked := true;
      RspOut[i].owner := t;
    end;
    RspOut[i].rr := (t + 1) % TGTS;
  end;
end;

-- Finished runs stay put, so only a stuck run with work left is a deadlock
rule "all requests answered"
  AllDone()
==>
begin
end;

-- Properties

liveness "every request is eventually answered"
  AllDone();

invariant "initiator credits balance"
  forall i : init_t do
    Init[i].cr + ReqIn[i].n + (Sending(i) ? 1 : 0) = IN_DEPTH
  end;

invariant "request output credits balance"
  forall t : tgt_t do ReqOut[t].cr + Tgt[t].rx.n = TGT_RX_DEPTH end;

invariant "target credits balance"
  forall t : tgt_t do
    Tgt[t].cr + RspIn[t].n = IN_DEPTH
  end;

invariant "response output credits balance"
  forall i : init_t do RspOut[i].cr + Init[i].rx.n = INIT_RX_DEPTH end;

invariant "reserved room matches the responses owed"
  forall i : init_t do
    !RULE_RESERVE_ROOM | Init[i].room + OwedTo(i) = INIT_RX_DEPTH
  end;

-- Responses already on their way to an initiator never wait for its credit
invariant "response plane never blocked by an initiator"
  forall i : init_t do RspOut[i].cr >= QueuedFor(i) end;

invariant "request output locked only to a waiting second flit"
  forall t : tgt_t do
    !ReqOut[t].locked
    | (ReqIn[ReqOut[t].owner].n > 0
       & ReqIn[ReqOut[t].owner].e[0].tgt = t
       & ReqIn[ReqOut[t].owner].e[0].last)
  end;

invariant "response output locked only to a waiting second flit"
  forall i : init_t do
    !RspOut[i].locked
    | (RspIn[RspOut[i].owner].n > 0
       & RspIn[RspOut[i].owner].e[0].init = i
       & RspIn[RspOut[i].owner].e[0].last)
  end;

-- An accepted request never waits for room for its answer
invariant "target response holds its credits"
  forall t : tgt_t do Tgt[t].cr >= Pending(t) end;
