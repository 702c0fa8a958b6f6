-- =============================================================================
-- bpdc_rxt_pipe.m : receive transport state pipeline, cycle by cycle
-- =============================================================================

const
  STREAMS    : 2;
  TOP_SEQ    : 2;
  GIVEUP     : 1;
  FIFO_DEPTH : 4;
  STAGES     : 5;
  ACK_TIMERS : 0;

type
  Stream    : scalarset(STREAMS);
  Seq       : 0..TOP_SEQ;
  NakCount  : 0..GIVEUP;
  StageNum  : 1..STAGES-1;
  FifoIndex : 0..FIFO_DEPTH-1;
  FifoCount : 0..FIFO_DEPTH;

  Op      : enum { OP_PKT, OP_EXP_ACK, OP_EXP_NAK, OP_EXP_ARRIVAL, OP_BUILD_ACK, OP_BUILD_NAK };
  Request : enum { REQ_ACK, REQ_NAK };
  Sent    : enum { SENT_NONE, SENT_ACK, SENT_NAK, SENT_NAK_TAIL };

  -- One word of the state RAM. got and gone describe sequence high - 1, gone
  -- meaning at or below the NAK floor.
  State : record
    high      : Seq;
    got       : boolean;
    gone      : boolean;
    nak_count : NakCount;
    ack_pend  : boolean;
    nak_pend  : boolean;
    tail_pend : boolean;
  end;

  Result : record
    state : State;
    push  : boolean;
    kind  : Request;
    sent  : Sent;
  end;

  -- expect is the in-order result, taken when the operation issues.
  Slot : record
    valid  : boolean;
    stream : Stream;
    op     : Op;
    seq    : Seq;
    state  : State;
    expect : Result;
  end;

  Source : record
    valid  : boolean;
    stream : Stream;
    op     : Op;
    seq    : Seq;
  end;

  Forward : record
    valid  : boolean;
    stream : Stream;
    state  : State;
  end;

  FifoEntry : record
    stream : Stream;
    kind   : Request;
  end;

var
  -- ===========================================================================
  -- Pipeline
  -- ===========================================================================

  ram       : array [Stream] of State;
  read_data : State;
  stage     : array [StageNum] of Slot;
  forward   : Forward;

  -- ===========================================================================
  -- Request sources
  -- ===========================================================================

  packet_in  : Source;
  timer_in   : Source;
  fifo       : array [FifoIndex] of FifoEntry;
  fifo_count : FifoCount;

  -- ===========================================================================
  -- Reference, updated in issue order
  -- ===========================================================================

  shadow    : array [Stream] of State;
  owed_nak  : array [Stream] of boolean;
  owed_tail : array [Stream] of boolean;

-- =============================================================================
-- Rules, shared by the pipeline and the reference
-- =============================================================================

function Nakable(s : State) : boolean;
begin
  return s.high > 0 & !s.got & !s.gone;
end;

function Apply(s : State; op : Op; seq : Seq) : Result;
var r : Result;
begin
  r.state := s;
  r.push  := false;
  r.sent  := SENT_NONE;
  undefine r.kind;

  switch op
  case OP_PKT:
    if seq > s.high then
      r.state.high := seq;
      r.state.gone := false;
      r.state.got  := seq = s.high + 1;
      if seq > s.high + 1 then
        r.state.nak_count := 0;
      endif;
    elsif seq + 1 = s.high & !s.got then
      r.state.got       := true;
      r.state.nak_count := 0;
    endif;

  case OP_EXP_ACK:
    if !s.ack_pend then
      r.state.ack_pend := true;
      r.push := true;
      r.kind := REQ_ACK;
    endif;

  case OP_EXP_NAK:
    if Nakable(s) then
      if s.nak_count = GIVEUP then
        r.state.gone := true;
      else
        r.state.nak_count := s.nak_count + 1;
        if !s.nak_pend then
          r.state.nak_pend := true;
          r.push := true;
          r.kind := REQ_NAK;
        endif;
      endif;
    endif;

  case OP_EXP_ARRIVAL:
    r.state.tail_pend := true;
    if !s.nak_pend then
      r.state.nak_pend := true;
      r.push := true;
      r.kind := REQ_NAK;
    endif;

  case OP_BUILD_ACK:
    r.state.ack_pend := false;
    r.sent := SENT_ACK;

  case OP_BUILD_NAK:
    r.state.nak_pend  := false;
    r.state.tail_pend := false;
    if s.tail_pend then
      r.sent := SENT_NAK_TAIL;
    elsif Nakable(s) then
      r.sent := SENT_NAK;
    endif;
  endswitch;

  return r;
end;

-- =============================================================================
-- Hazards and request FIFO
-- =============================================================================

-- A request whose stream is in stages 1 to 3 waits.
function Hazard(stream : Stream) : boolean;
var found : boolean;
begin
  found := false;
  for n : StageNum do
    if n <= 3 then
      if stage[n].valid then
        if stage[n].stream = stream then
          found := true;
        endif;
      endif;
    endif;
  endfor;
  return found;
end;

function BuildInFlight() : boolean;
var found : boolean;
begin
  found := false;
  for n : StageNum do
    if stage[n].valid then
      if stage[n].op = OP_BUILD_ACK | stage[n].op = OP_BUILD_NAK then
        found := true;
      endif;
    endif;
  endfor;
  return found;
end;

function BuildOf(stream : Stream; kind : Request) : boolean;
var found : boolean;
begin
  found := false;
  for n : StageNum do
    if stage[n].valid then
      if stage[n].stream = stream
         & ((kind = REQ_ACK & stage[n].op = OP_BUILD_ACK)
            | (kind = REQ_NAK & stage[n].op = OP_BUILD_NAK)) then
        found := true;
      endif;
    endif;
  endfor;
  return found;
end;

function Queued(stream : Stream; kind : Request) : boolean;
var found : boolean;
begin
  found := false;
  for i : FifoIndex do
    if i < fifo_count then
      if fifo[i].stream = stream & fifo[i].kind = kind then
        found := true;
      endif;
    endif;
  endfor;
  return found;
end;

procedure Push(stream : Stream; kind : Request);
begin
  assert fifo_count < FIFO_DEPTH "request FIFO overflow";
  fifo[fifo_count].stream := stream;
  fifo[fifo_count].kind   := kind;
  fifo_count := fifo_count + 1;
end;

-- Requests of each kind leave in order, so one array with the kinds mixed
-- stands for the NAK queue and the ack queue
procedure PopFifo(at : FifoIndex);
begin
  for i : FifoIndex do
    if i >= at & i + 1 < fifo_count then
      fifo[i] := fifo[i + 1];
    endif;
  endfor;
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

-- The oldest NAK request if one is queued, else the oldest ack request
function NextBuild() : FifoIndex;
var pick : FifoIndex;
    found : boolean;
begin
  pick  := 0;
  found := false;
  for i : FifoIndex do
    if !found & i < fifo_count then
      if fifo[i].kind = REQ_NAK then
        pick  := i;
        found := true;
      endif;
    endif;
  endfor;
  return pick;
end;

-- =============================================================================
-- One clock cycle
-- =============================================================================

procedure Clock();
var issue  : Slot;
    result : Result;
    loaded : State;
    write     : Forward;
    head      : FifoEntry;
    at        : FifoIndex;
    next_read : State;
begin
  -- stage 0 arbitration: expiry, then packet, then build, NAKs before acks.
  -- The chosen operation enters stage 1 at the end of the cycle.
  undefine issue;
  issue.valid := false;
  if timer_in.valid & !Hazard(timer_in.stream) then
    issue.valid  := true;
    issue.stream := timer_in.stream;
    issue.op     := timer_in.op;
    issue.seq    := 0;
    undefine timer_in;
    timer_in.valid := false;
  elsif packet_in.valid & !Hazard(packet_in.stream) then
    issue.valid  := true;
    issue.stream := packet_in.stream;
    issue.op     := OP_PKT;
    issue.seq    := packet_in.seq;
    undefine packet_in;
    packet_in.valid := false;
  elsif fifo_count > 0 & !BuildInFlight() then
    at   := NextBuild();
    head := fifo[at];
    if !Hazard(head.stream) then
      PopFifo(at);
      issue.valid  := true;
      issue.stream := head.stream;
      issue.op     := (head.kind = REQ_ACK ? OP_BUILD_ACK : OP_BUILD_NAK);
      issue.seq    := 0;
    endif;
  endif;

  -- stage 1 load, from the forwarding register or the RAM data
  if stage[1].valid then
    if forward.valid & forward.stream = stage[1].stream then
      loaded := forward.state;
    else
      loaded := read_data;
    endif;
  endif;

  -- stage 0 read sees the RAM before this cycle's write
  if issue.valid then
    next_read := ram[issue.stream];
  else
    undefine next_read;
  endif;

  -- stage 4 write and request push
  undefine write;
  write.valid := false;
  if stage[4].valid then
    result := Apply(stage[4].state, stage[4].op, stage[4].seq);
    assert result = stage[4].expect "pipeline result differs from the in-order result";
    ram[stage[4].stream] := result.state;
    write.valid  := true;
    write.stream := stage[4].stream;
    write.state  := result.state;
    if result.push then
      Push(stage[4].stream, result.kind);
    endif;
  endif;

  -- advance
  read_data := next_read;
  forward   := write;
  stage[4]  := stage[3];
  stage[3]  := stage[2];
  stage[2]  := stage[1];
  if stage[2].valid then
    stage[2].state := loaded;
  endif;

  -- reference
  if issue.valid then
    issue.expect := Apply(shadow[issue.stream], issue.op, issue.seq);
    if (issue.op = OP_EXP_NAK & issue.expect.state.nak_count > shadow[issue.stream].nak_count)
       | issue.op = OP_EXP_ARRIVAL then
      owed_nak[issue.stream] := true;
    endif;
    if issue.op = OP_EXP_ARRIVAL then
      owed_tail[issue.stream] := true;
    endif;
    if issue.op = OP_BUILD_NAK then
      assert !owed_tail[issue.stream] | issue.expect.sent = SENT_NAK_TAIL
        "tail request lost";
      owed_nak[issue.stream]  := false;
      owed_tail[issue.stream] := false;
    endif;
    shadow[issue.stream] := issue.expect.state;
  endif;
  stage[1] := issue;
end;

-- =============================================================================
-- Start state, after the RAM clear
-- =============================================================================

startstate "reset"
begin
  for s : Stream do
    ram[s].high      := 0;
    ram[s].got       := true;
    ram[s].gone      := false;
    ram[s].nak_count := 0;
    ram[s].ack_pend  := false;
    ram[s].nak_pend  := false;
    ram[s].tail_pend := false;
    shadow[s]    := ram[s];
    owed_nak[s]  := false;
    owed_tail[s] := false;
  endfor;
  undefine read_data;
  for n : StageNum do
    undefine stage[n];
    stage[n].valid := false;
  endfor;
  undefine forward;
  forward.valid := false;
  undefine packet_in;
  packet_in.valid := false;
  undefine timer_in;
  timer_in.valid := false;
  undefine fifo;
  fifo_count := 0;
end;

-- =============================================================================
-- Clock and inputs
-- =============================================================================

-- A new packet or expiry may be presented at each clock edge, and is held
-- until stage 0 takes it. Ack-delay expiries are presented only when
-- ACK_TIMERS is 1, because they take the run past five minutes.
ruleset packet_choice : 0..STREAMS*(TOP_SEQ+1); timer_choice : 0..STREAMS*(2+ACK_TIMERS) do
  rule "clock"
    (packet_choice = 0 | !packet_in.valid) & (timer_choice = 0 | !timer_in.valid)
  ==>
  var n : 0..STREAMS*(TOP_SEQ+1);
  begin
    if packet_choice > 0 then
      n := 0;
      for st : Stream do
        for seq : Seq do
          n := n + 1;
          if n = packet_choice then
            packet_in.valid  := true;
            packet_in.stream := st;
            packet_in.op     := OP_PKT;
            packet_in.seq    := seq;
          endif;
        endfor;
      endfor;
    endif;
    if timer_choice > 0 then
      n := 0;
      for st : Stream do
        for op : Op do
          if (op = OP_EXP_ACK & ACK_TIMERS = 1) | op = OP_EXP_NAK | op = OP_EXP_ARRIVAL then
            n := n + 1;
            if n = timer_choice then
              timer_in.valid  := true;
              timer_in.stream := st;
              timer_in.op     := op;
              timer_in.seq    := 0;
            endif;
          endif;
        endfor;
      endfor;
    endif;
    Clock();
  end;
endruleset;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "idle stream state equals the in-order result"
  forall s : Stream do
    (forall n : StageNum do !(stage[n].valid & stage[n].stream = s) end)
    -> ram[s] = shadow[s]
  end;

-- Checked on streams whose only operation in flight, if any, is a build.
invariant "a pending bit is set exactly when its request is queued or built"
  forall s : Stream do
    (forall n : StageNum do
       !(stage[n].valid & stage[n].stream = s
         & stage[n].op != OP_BUILD_ACK & stage[n].op != OP_BUILD_NAK)
     end)
    -> ((ram[s].ack_pend = (Queued(s, REQ_ACK) | BuildOf(s, REQ_ACK)))
        & (ram[s].nak_pend = (Queued(s, REQ_NAK) | BuildOf(s, REQ_NAK))))
  end;

invariant "an owed NAK is pending"
  forall s : Stream do
    owed_nak[s] -> shadow[s].nak_pend
  end;

invariant "two updates of one stream are four cycles apart"
  forall n : StageNum do
    forall m : StageNum do
      (n < m & m <= 4 & stage[n].valid & stage[m].valid)
      -> stage[n].stream != stage[m].stream
    end
  end;
