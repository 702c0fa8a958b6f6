-- =============================================================================
-- bpdc_fifo_reset.m : reset handshake of the clock-crossing FIFO
-- =============================================================================

const
  DEPTH : 2;
  PTRS  : 4;
  HOLD  : 4;

  -- 0: safety with traffic and resets at any time. 1: no traffic, and once
  -- resets stop both sides must be able to run again.
  LIVE  : 0;

type
  Side  : 0..1;
  Ptr   : 0..PTRS-1;
  Slot  : 0..DEPTH-1;
  Count : 0..DEPTH;
  Bit   : 0..3;
  Word  : array [Bit] of boolean;

  -- One side's registers. Bits of a word crossing to the other side:
  -- 0 request, 1 acknowledge, 2 and 3 the Gray pointer.
  SideState : record
    req      : boolean;
    ack      : boolean;
    bin      : Ptr;
    peer_req : array [0..1] of boolean;
    peer_ack : array [0..1] of boolean;
    gray     : array [0..2] of array [0..1] of boolean;
  end;

  -- Write resets are counted modulo 4
  Epoch : 0..3;

  -- A word taken by the write side and not yet popped or ended by a reset.
  -- gone marks a word taken before a write reset, which ends once the read
  -- side has seen the write side after that reset. cleared marks a word
  -- whose write side has since cleared its pointer, which a pop may pass
  -- and a push may overwrite.
  Entry : record
    epoch   : Epoch;
    slot    : Slot;
    gone    : boolean;
    cleared : boolean;
  end;

var
  -- ===========================================================================
  -- Design
  -- ===========================================================================

  side : array [Side] of SideState;

  -- Each side's outgoing word just before its last edge or reset, and
  -- whether that event came after the other side's last edge. A bit that
  -- changed in it may be sampled old or new by the other side's first flop.
  before : array [Side] of Word;
  recent : array [Side] of boolean;

  -- ===========================================================================
  -- Reference
  -- ===========================================================================

  -- The write side's reset count, its value before the write side's last
  -- event, and the count carried beside the request through the read
  -- side's synchronizer
  epoch   : Epoch;
  epoch_b : Epoch;
  seen_ep : array [0..1] of Epoch;

  queue  : array [Slot] of Entry;
  queued : Count;
  owes   : array [Side] of boolean;

  -- Edges of the other side since a side's reset, and the side's own edges
  -- since that count reached HOLD. The request stays low until both are
  -- full. This stands for the hold counter, which is sized from the ratio
  -- of the two clocks.
  peer_edges : array [Side] of 0..HOLD;
  own_edges  : array [Side] of 0..2;

  -- Set once, after which no side resets
  quiet : boolean;

-- =============================================================================
-- Design rules
-- =============================================================================

function Gray(p : Ptr; b : 0..1) : boolean;
begin
  if b = 1 then
    return p >= 2;
  else
    return (p = 1) | (p = 2);
  endif;
end;

function FromGray(g0 : boolean; g1 : boolean) : Ptr;
begin
  if g1 then
    if g0 then return 2; else return 3; endif;
  else
    if g0 then return 1; else return 0; endif;
  endif;
end;

function Out(s : Side) : Word;
var w : Word;
begin
  w[0] := side[s].req;
  w[1] := side[s].ack;
  w[2] := Gray(side[s].bin, 0);
  w[3] := Gray(side[s].bin, 1);
  return w;
end;

function Active(s : Side) : boolean;
begin
  return side[s].req & side[s].ack &
         side[s].peer_req[1] & side[s].peer_ack[1];
end;

function PeerBin(s : Side) : Ptr;
begin
  return FromGray(side[s].gray[2][0], side[s].gray[2][1]);
end;

function Full() : boolean;
begin
  return Active(0) & (side[0].bin + PTRS - PeerBin(0)) % PTRS = DEPTH;
end;

function Empty() : boolean;
begin
  return !Active(1) | side[1].bin = PeerBin(1);
end;

-- A side's old word matters only while the other side may still sample it
procedure Forget(s : Side);
begin
  recent[s] := false;
  for b : Bit do
    before[s][b] := false;
  endfor;
  if s = 0 then
    epoch_b := epoch;
  endif;
end;

procedure Note(s : Side);
begin
  before[s] := Out(s);
  recent[s] := true;
  if s = 0 then
    epoch_b := epoch;
  endif;
end;

procedure ClearSide(s : Side);
begin
  side[s].req := false;
  side[s].ack := false;
  side[s].bin := 0;
  for k : 0..1 do
    side[s].peer_req[k] := false;
    side[s].peer_ack[k] := true;
  endfor;
  for k : 0..2 do
    for b : 0..1 do
      side[s].gray[k][b] := false;
    endfor;
  endfor;
end;

-- =============================================================================
-- Reference rules
-- =============================================================================

procedure Drop(gone : boolean; every : boolean);
var kept : array [Slot] of Entry;
var n : Count;
begin
  n := 0;
  for i : Slot do
    if i < queued then
      if !every & queue[i].gone != gone then
        kept[n] := queue[i];
        n := n + 1;
      endif;
    endif;
  endfor;
  for i : Slot do
    if i < n then
      queue[i] := kept[i];
    else
      undefine queue[i];
    endif;
  endfor;
  queued := n;
end;

procedure Pop();
begin
  for i : Slot do
    if i + 1 < queued then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  queued := queued - 1;
  undefine queue[queued];
end;

function Newer(a : Epoch; b : Epoch) : boolean;
begin
  return (a + 4 - b) % 4 >= 1 & (a + 4 - b) % 4 <= 2;
end;

-- The read side has seen the write side after the reset that ended the
-- words of an older epoch
procedure DropSeen(seen : Epoch);
var kept : array [Slot] of Entry;
var n : Count;
begin
  n := 0;
  for i : Slot do
    if i < queued then
      if !(queue[i].gone & Newer(seen, queue[i].epoch)) then
        kept[n] := queue[i];
        n := n + 1;
      endif;
    endif;
  endfor;
  for i : Slot do
    if i < n then
      queue[i] := kept[i];
    else
      undefine queue[i];
    endif;
  endfor;
  queued := n;
end;

-- A push ends a word that a write-side clear left in its slot
procedure Overwrite(slot : Slot);
var kept : array [Slot] of Entry;
var n : Count;
begin
  n := 0;
  for i : Slot do
    if i < queued then
      if queue[i].slot != slot then
        kept[n] := queue[i];
        n := n + 1;
      endif;
    endif;
  endfor;
  for i : Slot do
    if i < n then
      queue[i] := kept[i];
    else
      undefine queue[i];
    endif;
  endfor;
  queued := n;
end;

-- A pop takes the oldest word in its slot. Words ahead of it may be passed
-- only if a write-side clear ended them.
procedure TakeAt(slot : Slot);
var found : boolean;
begin
  found := false;
  for i : Slot do
    if i < queued & !found then
      if queue[i].slot = slot then
        found := true;
      else
        assert queue[i].cleared "a pop passes a live word";
      endif;
    endif;
  endfor;
  assert found "a pop takes no word";
  while queue[0].slot != slot do
    Pop();
  endwhile;
  Pop();
end;

-- The reset count modulo 4 orders a word's epoch only within two write
-- resets. A third write reset waits until the read side has seen the first.
function EpochRoom() : boolean;
begin
  for i : Slot do
    if i < queued then
      if queue[i].gone & (epoch + 4 - queue[i].epoch) % 4 >= 2 then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- =============================================================================
-- Edges and resets
-- =============================================================================

-- One edge of side s. The first flop of each synchronizer takes each bit
-- of the other side's last change either way, as chosen by pick.
ruleset s : Side; pick0 : boolean; pick1 : boolean; pick2 : boolean; pick3 : boolean;
        move : boolean do
  rule "edge"
    LIVE = 0 | !move
  ==>
  var p        : Side;
  var w        : Word;
  var sample   : Word;
  var run      : boolean;
  var slot     : Slot;
  var seen_pre : Epoch;
  var held     : boolean;
  begin
    p := 1 - s;
    w := Out(p);
    for b : Bit do
      sample[b] := w[b];
    endfor;
    seen_pre := seen_ep[1];
    if s = 1 then
      seen_ep[1] := seen_ep[0];
      if recent[p] & pick0 then
        seen_ep[0] := epoch_b;
      else
        seen_ep[0] := epoch;
      endif;
    endif;
    if recent[p] then
      if pick0 then sample[0] := before[p][0]; endif;
      if pick1 then sample[1] := before[p][1]; endif;
      if pick2 then sample[2] := before[p][2]; endif;
      if pick3 then sample[3] := before[p][3]; endif;
    endif;
    Forget(p);

    run  := Active(s);
    held := own_edges[s] = 2;
    if own_edges[s] < 2 & peer_edges[s] = HOLD then
      own_edges[s] := own_edges[s] + 1;
    endif;
    if peer_edges[p] < HOLD then
      peer_edges[p] := peer_edges[p] + 1;
    endif;

    -- Reference: a write edge that does not run clears the pointer, which
    -- marks the words taken since the last write reset. The words of a
    -- write reset end once the read side sees the write side after it.
    if !run then
      owes[s] := false;
      if s = 0 then
        for i : Slot do
          if i < queued & !queue[i].gone then
            queue[i].cleared := true;
          endif;
        endfor;
      endif;
    endif;
    if s = 1 then
      DropSeen(seen_pre);
    endif;

    -- The other side runs only after this side saw its reset
    if run then
      assert !owes[p] "a side runs before the other side saw its reset";
    endif;

    -- Transfers
    if run & move then
      slot := side[s].bin % DEPTH;
      if s = 0 & !Full() then
        for i : Slot do
          if i < queued then
            assert queue[i].slot != slot | queue[i].cleared "a push overwrites a live word";
          endif;
        endfor;
        Overwrite(slot);
        queue[queued].slot    := slot;
        queue[queued].epoch   := epoch;
        queue[queued].gone    := false;
        queued := queued + 1;
        queue[queued - 1].cleared := false;
      elsif s = 1 & !Empty() then
        TakeAt(slot);
      endif;
    endif;

    Note(s);

    -- Registers
    if !run then
      side[s].bin := 0;
    elsif move & ((s = 0 & !Full()) | (s = 1 & !Empty())) then
      side[s].bin := (side[s].bin + 1) % PTRS;
    endif;
    if !side[s].peer_ack[1] & held then
      side[s].req := true;
    endif;
    side[s].ack         := side[s].peer_req[1];
    side[s].peer_req[1] := side[s].peer_req[0];
    side[s].peer_ack[1] := side[s].peer_ack[0];
    side[s].peer_req[0] := sample[0];
    side[s].peer_ack[0] := sample[1];
    side[s].gray[2]    := side[s].gray[1];
    side[s].gray[1]    := side[s].gray[0];
    side[s].gray[0][0] := sample[2];
    side[s].gray[0][1] := sample[3];
  end;
endruleset;

-- A reset is a pulse between two edges of its own side. Its registers hold
-- their reset values while it lasts, so an edge in reset changes nothing,
-- and the other side's edges in it are the same as edges after the release.
-- A reset lasts at least one period of its side's clock, as the reset
-- synchronizer gives it, so an earlier change of the other side has settled
-- by the side's first edge after the release.
ruleset s : Side do
  rule "reset"
    !quiet & (s = 1 | EpochRoom())
  ==>
  begin
    peer_edges[s] := 0;
    own_edges[s]  := 0;
    Note(s);
    Forget(1 - s);
    if s = 0 then
      -- Only differences of epochs matter, so the count stays at 0 and
      -- every older epoch steps back by one
      epoch_b := (epoch_b + 3) % 4;
      seen_ep[0] := (seen_ep[0] + 3) % 4;
      seen_ep[1] := (seen_ep[1] + 3) % 4;
      for i : Slot do
        if i < queued then
          queue[i].epoch := (queue[i].epoch + 3) % 4;
        endif;
      endfor;
    else
      seen_ep[0] := epoch;
      seen_ep[1] := epoch;
    endif;
    ClearSide(s);
    owes[1 - s] := true;
    if s = 1 then
      Drop(false, true);
    else
      for i : Slot do
        if i < queued then
          queue[i].gone := true;
        endif;
      endfor;
    endif;
  end;
endruleset;

-- =============================================================================
-- Start and invariants
-- =============================================================================

rule "quiet"
  LIVE = 1 & !quiet
==>
begin
  quiet := true;
end;

startstate
begin
  quiet := false;
  for s : Side do
    ClearSide(s);
    before[s] := Out(s);
    recent[s] := false;
    owes[s]   := false;
    peer_edges[s] := 0;
    own_edges[s]  := 0;
  endfor;
  queued := 0;
  undefine queue;
  epoch := 0;
  epoch_b := 0;
  seen_ep[0] := 0;
  seen_ep[1] := 0;
end;

invariant "a side drops its request or acknowledge only with its pointer cleared"
  forall s : Side do
    (side[s].req & side[s].ack) | side[s].bin = 0
  endforall;

invariant "no more live words than the depth"
  queued <= DEPTH;

liveness "both sides run again after the last reset"
  LIVE = 0 | (quiet & Active(0) & Active(1));
