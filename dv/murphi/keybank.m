-- Key bank access pipeline, one rule firing per clock cycle

const
  LINES : 2;
  INITS : 2;
  CTXS : 2;
  REQS : 2;
  REQS_SECOND : 2;
  RX_DEPTH : 3;
  RSP_DEPTH : 4;
  RELEASES : 1;
  TOKENS : INITS * REQS;
  GARBAGE : TOKENS + 1;

  -- The progress check is slow, so run.sh turns it on for a smaller run.
  CHECK_PROGRESS : false;

  -- Rules under check. run.sh clears each one in turn and expects a failure.
  RULE_COUNT_IN_FLIGHT : true;
  RULE_QUIET_RELEASE : true;
  RULE_SWEEP_TURN : true;
  RULE_DROP_FOREIGN_WRITE : true;

type
  line_t : 0..LINES-1;
  init_t : 0..INITS-1;
  seq_t : 0..REQS-1;
  count_t : 0..REQS;
  ctx_t : 0..CTXS;
  owner_t : 1..CTXS;
  epoch_t : 0..RELEASES;

  -- 0 is a zero line, 1..TOKENS the line of one write, GARBAGE the power-up contents
  data_t : 0..GARBAGE;

  req_state_t : enum { IDLE, SENDING, QUEUED, ACCESSED, HALF, DONE };

  req_t : record
    st : req_state_t;
    write : boolean;
    line : line_t;
    ctx : owner_t;
    epoch : epoch_t;
    expect_data : data_t;
    expect_fault : boolean;
  end;

  initiator_t : record
    next : count_t;
    done : count_t;
    req : array [seq_t] of req_t;
  end;

  -- A flit names its request, whose header fields sit in the initiator table
  rx_entry_t : record
    init : init_t;
    seq : seq_t;
    second : boolean;
  end;

  access_t : record
    valid : boolean;
    init : init_t;
    seq : seq_t;
    write : boolean;
    fault : boolean;
  end;

  rsp_kind_t : enum { RDATA0, RDATA1, WACK };

  rsp_entry_t : record
    kind : rsp_kind_t;
    init : init_t;
    seq : seq_t;
    data : data_t;
    fault : boolean;
  end;

  sweep_t : record
    busy : boolean;
    ctx : owner_t;
    ptr : line_t;
    waited : boolean;
  end;

var
  Init : array [init_t] of initiator_t;
  Epoch : array [owner_t] of epoch_t;
  Releases : 0..RELEASES;

  Rx : array [0..RX_DEPTH-1] of rx_entry_t;
  RxCount : 0..RX_DEPTH;

  Tag : array [line_t] of ctx_t;
  Mem : array [line_t] of data_t;

  -- The macro output is defined only in the cycle after a read, so a mask
  -- stage that used it any later would stop the run on an undefined read.
  Dout : data_t;
  Access : access_t;
  Rsp : array [0..RSP_DEPTH-1] of rsp_entry_t;
  RspCount : 0..RSP_DEPTH;

  ResetBusy : boolean;
  ResetPtr : line_t;
  Sweep : sweep_t;
  TrafficWaited : boolean;

  -- line contents in bank order, as the specification states them
  SpecOwner : array [line_t] of ctx_t;
  SpecData : array [line_t] of data_t;

function Token(i : init_t; s : seq_t) : data_t;
begin
  return 1 + i * REQS + s;
end;

function TokenInit(d : data_t) : init_t;
begin
  return (d - 1) / REQS;
end;

function TokenSeq(d : data_t) : seq_t;
begin
  return (d - 1) % REQS;
end;

function Quota(i : init_t) : count_t;
begin
  return i = 0 ? REQS : REQS_SECOND;
end;

function Outstanding(c : owner_t) : boolean;
begin
  return exists i : init_t do
           exists s : seq_t do
             Init[i].req[s].st != IDLE
             & Init[i].req[s].st != DONE
             & Init[i].req[s].ctx = c
           end
         end;
end;

function OpenWrite() : boolean;
begin
  return exists i : init_t do
           exists s : seq_t do Init[i].req[s].st = SENDING end
         end;
end;

function AllDone() : boolean;
begin
  return forall i : init_t do Init[i].done = Quota(i) end;
end;

function AccessFlits() : 0..2;
begin
  if !Access.valid then
    return 0;
  end;
  return Access.write ? 1 : 2;
end;

procedure PushRsp(e : rsp_entry_t);
begin
  assert RspCount < RSP_DEPTH "response FIFO overflow in the mask stage";
  Rsp[RspCount] := e;
  RspCount := RspCount + 1;
end;

procedure PopRsp();
begin
  for k : 0..RSP_DEPTH-2 do
    if k + 1 < RspCount then
      Rsp[k] := Rsp[k + 1];
    end;
  end;
  RspCount := RspCount - 1;
  undefine Rsp[RspCount];
end;

procedure PopRx();
begin
  for k : 0..RX_DEPTH-2 do
    if k + 1 < RxCount then
      Rx[k] := Rx[k + 1];
    end;
  end;
  RxCount := RxCount - 1;
  undefine Rx[RxCount];
end;

-- A finished write keeps its owner for the check of later reads
procedure Retire(i : init_t; s : seq_t);
begin
  undefine Init[i].req[s].line;
  undefine Init[i].req[s].expect_data;
  undefine Init[i].req[s].expect_fault;
  if !Init[i].req[s].write then
    undefine Init[i].req[s].ctx;
    undefine Init[i].req[s].epoch;
  end;
end;

-- Initiator side check of one response flit
procedure Deliver(e : rsp_entry_t);
var
  i : init_t;
  s : seq_t;
begin
  i := e.init;
  s := e.seq;
  if s != Init[i].done then
    error "response out of order";
  end;

  switch Init[i].req[s].st
  case ACCESSED:
    if Init[i].req[s].write then
      if e.kind != WACK then
        error "write answered by an unexpected flit";
      end;
      if e.fault != Init[i].req[s].expect_fault then
        error "write fault differs from the tag at its access";
      end;
      Init[i].req[s].st := DONE;
      Init[i].done := Init[i].done + 1;
      Retire(i, s);
      return;
    end;
    if e.kind != RDATA0 then
      error "read answered by an unexpected flit";
    end;
    Init[i].req[s].st := HALF;
  case HALF:
    if e.kind != RDATA1 then
      error "second read data flit unexpected";
    end;
    Init[i].req[s].st := DONE;
    Init[i].done := Init[i].done + 1;
  else
    error "response to a request the bank has not accessed";
  end;

  -- read data
  if e.fault & e.data != 0 then
    error "nonzero data with fault set";
  end;
  if e.data = GARBAGE then
    error "power-up contents returned";
  end;
  if e.data != 0 then
    if Init[TokenInit(e.data)].req[TokenSeq(e.data)].ctx != Init[i].req[s].ctx
       | Init[TokenInit(e.data)].req[TokenSeq(e.data)].epoch != Init[i].req[s].epoch then
      error "line written by another owner returned";
    end;
  end;
  if e.data != Init[i].req[s].expect_data | e.fault != Init[i].req[s].expect_fault then
    error "read differs from the line at its access";
  end;
  if Init[i].req[s].st = DONE then
    Retire(i, s);
  end;
end;

procedure Reset();
begin
  for i : init_t do
    Init[i].next := 0;
    Init[i].done := 0;
    for s : seq_t do
      undefine Init[i].req[s];
      Init[i].req[s].st := IDLE;
    end;
  end;
  for c : owner_t do
    Epoch[c] := 0;
  end;
  Releases := 0;

  undefine Rx;
  RxCount := 0;

  -- tags are flops with reset, the macro contents are not
  for l : line_t do
    Tag[l] := 0;
    Mem[l] := GARBAGE;
    SpecOwner[l] := 0;
    SpecData[l] := 0;
  end;
  undefine Dout;
  undefine Access;
  Access.valid := false;
  undefine Rsp;
  RspCount := 0;

  ResetBusy := true;
  ResetPtr := 0;
  undefine Sweep;
  Sweep.busy := false;
  TrafficWaited := false;
end;

startstate "reset"
begin
  Reset();
end;

-- arrive: 0 nothing, 1 second flit of the open write, 2 first flit of a new request
ruleset arrive : 0..2; i : init_t; write : boolean; l : line_t; c : owner_t;
        pop : boolean; release : 0..CTXS do
  rule "clock"
    (arrive = 2 | (i = 0 & !write & l = 0 & c = 1))
    & (arrive != 1 | (OpenWrite() & RxCount < RX_DEPTH))
    & (arrive != 2
       | (!OpenWrite()
          & RxCount < RX_DEPTH
          & Init[i].next < Quota(i)
          & c != release
          & !(Sweep.busy & Sweep.ctx = c)))
    & (!pop | RspCount > 0)
    & (release = 0
       | (Releases < RELEASES
          & !ResetBusy
          & !Sweep.busy
          & (!RULE_QUIET_RELEASE | !Outstanding(release))))
  ==>
  var
    rsp_count_start : 0..RSP_DEPTH;
    access_flits_start : 0..2;
    head_init : init_t;
    head_seq : seq_t;
    head_line : line_t;
    head_ctx : owner_t;
    head_write : boolean;
    traffic_ready : boolean;
    sweep_wants : boolean;
    take_traffic : boolean;
    take_sweep : boolean;
    accepted : boolean;
    next_access : access_t;
    next_dout : data_t;
    e : rsp_entry_t;
    s : seq_t;
  begin
    rsp_count_start := RspCount;
    access_flits_start := AccessFlits();
    undefine next_access;
    next_access.valid := false;
    undefine next_dout;

    -- response FIFO head leaves for the network
    if pop then
      Deliver(Rsp[0]);
      PopRsp();
    end;

    -- mask stage, one cycle after the access
    if Access.valid then
      undefine e;
      e.init := Access.init;
      e.seq := Access.seq;
      e.fault := Access.fault;
      if Access.write then
        e.kind := WACK;
        PushRsp(e);
      else
        e.data := Access.fault ? 0 : Dout;
        e.kind := RDATA0;
        PushRsp(e);
        e.kind := RDATA1;
        PushRsp(e);
      end;
    end;

    -- request at the receive FIFO head
    traffic_ready := false;
    undefine head_init;
    undefine head_seq;
    undefine head_line;
    undefine head_ctx;
    undefine head_write;
    if RxCount > 0 & !ResetBusy then
      head_init := Rx[0].init;
      head_seq := Rx[0].seq;
      if Rx[0].second then
        error "second write flit without its first";
      end;
      head_line := Init[head_init].req[head_seq].line;
      head_ctx := Init[head_init].req[head_seq].ctx;
      head_write := Init[head_init].req[head_seq].write;
      if head_write then
        if RxCount >= 2 then
          if Rx[1].init != head_init | Rx[1].seq != head_seq | !Rx[1].second then
            error "write flits of two packets mixed";
          end;
          traffic_ready := RULE_COUNT_IN_FLIGHT
                           ? rsp_count_start + access_flits_start + 1 <= RSP_DEPTH
                           : rsp_count_start + 1 <= RSP_DEPTH;
        end;
      else
        traffic_ready := RULE_COUNT_IN_FLIGHT
                         ? rsp_count_start + access_flits_start + 2 <= RSP_DEPTH
                         : rsp_count_start + 2 <= RSP_DEPTH;
      end;
    end;

    -- port arbitration
    sweep_wants := Sweep.busy & Tag[Sweep.ptr] = Sweep.ctx;
    take_sweep := sweep_wants
                  & (!traffic_ready | (RULE_SWEEP_TURN & Sweep.waited));
    take_traffic := traffic_ready & !take_sweep;
    if take_sweep & traffic_ready & TrafficWaited then
      error "request refused twice in a row for the sweep";
    end;
    if sweep_wants & !take_sweep & Sweep.waited then
      error "sweep refused twice in a row";
    end;
    TrafficWaited := traffic_ready & take_sweep;

    -- access stage
    if ResetBusy then
      Mem[ResetPtr] := 0;
      if ResetPtr = LINES - 1 then
        ResetBusy := false;
        undefine ResetPtr;
      else
        ResetPtr := ResetPtr + 1;
      end;
    elsif take_traffic then
      PopRx();
      next_access.valid := true;
      next_access.init := head_init;
      next_access.seq := head_seq;
      next_access.write := head_write;
      s := head_seq;
      Init[head_init].req[s].st := ACCESSED;
      if head_write then
        PopRx();

        -- full-line write, tag checked and set in the same cycle
        accepted := !RULE_DROP_FOREIGN_WRITE | Tag[head_line] = 0 | Tag[head_line] = head_ctx;
        next_access.fault := !accepted;
        if accepted then
          Tag[head_line] := head_ctx;
          Mem[head_line] := Token(head_init, head_seq);
        end;
        Init[head_init].req[s].expect_fault :=
          !(SpecOwner[head_line] = 0 | SpecOwner[head_line] = head_ctx);
        if !Init[head_init].req[s].expect_fault then
          SpecOwner[head_line] := head_ctx;
          SpecData[head_line] := Token(head_init, head_seq);
        end;
      else
        -- read, tag compared from the flops while the macro reads
        next_access.fault := Tag[head_line] != head_ctx;
        next_dout := Mem[head_line];
        Init[head_init].req[s].expect_fault := SpecOwner[head_line] != head_ctx;
        Init[head_init].req[s].expect_data :=
          Init[head_init].req[s].expect_fault ? 0 : SpecData[head_line];
      end;
    end;

    -- release sweep, one line a cycle, skipping lines of other owners
    if Sweep.busy then
      if take_sweep then
        Tag[Sweep.ptr] := 0;
        Mem[Sweep.ptr] := 0;
        SpecOwner[Sweep.ptr] := 0;
        SpecData[Sweep.ptr] := 0;
      end;
      if sweep_wants & !take_sweep then
        Sweep.waited := true;
      elsif Sweep.ptr = LINES - 1 then
        Epoch[Sweep.ctx] := Epoch[Sweep.ctx] + 1;
        undefine Sweep;
        Sweep.busy := false;
      else
        Sweep.ptr := Sweep.ptr + 1;
        Sweep.waited := false;
      end;
    end;

    Access := next_access;
    if isundefined(next_dout) then
      undefine Dout;
    else
      Dout := next_dout;
    end;

    -- request plane delivers at most one flit a cycle
    if arrive = 1 then
      for h : init_t do
        for k : seq_t do
          if Init[h].req[k].st = SENDING then
            Rx[RxCount].init := h;
            Rx[RxCount].seq := k;
            Rx[RxCount].second := true;
            Init[h].req[k].st := QUEUED;
          end;
        end;
      end;
      RxCount := RxCount + 1;
    elsif arrive = 2 then
      s := Init[i].next;
      Init[i].next := Init[i].next + 1;
      Init[i].req[s].write := write;
      Init[i].req[s].line := l;
      Init[i].req[s].ctx := c;
      Init[i].req[s].epoch := Epoch[c];
      Init[i].req[s].st := write ? SENDING : QUEUED;
      Rx[RxCount].init := i;
      Rx[RxCount].seq := s;
      Rx[RxCount].second := false;
      RxCount := RxCount + 1;
    end;

    -- release command
    if release != 0 then
      Releases := Releases + 1;
      Sweep.busy := true;
      Sweep.ctx := release;
      Sweep.ptr := 0;
      Sweep.waited := false;
    end;
  end;
end;

-- A finished run starts again, so a state that no cycle can change is a deadlock
rule "restart"
  AllDone() & RxCount = 0 & !Access.valid & RspCount = 0 & !ResetBusy & !Sweep.busy
==>
begin
  Reset();
end;

-- Properties

liveness "every request is answered and every sweep ends"
  !CHECK_PROGRESS | (AllDone() & !ResetBusy & !Sweep.busy);

invariant "no access during the reset sweep"
  !ResetBusy | !Access.valid;

invariant "tags match the specification"
  forall l : line_t do Tag[l] = SpecOwner[l] end;

invariant "lines of a released owner are cleared by the end of its sweep"
  Sweep.busy
  | forall l : line_t do
      Tag[l] = 0
      | Epoch[Tag[l]] = 0
      | exists i : init_t do
          exists s : seq_t do
            Init[i].req[s].st != IDLE
            & Init[i].req[s].write
            & Init[i].req[s].ctx = Tag[l]
            & Init[i].req[s].epoch = Epoch[Tag[l]]
            & Mem[l] = Token(i, s)
          end
        end
    end;
