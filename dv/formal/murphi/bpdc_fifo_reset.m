-- =============================================================================
-- bpdc_fifo_reset.m : reset handshake of the clock-crossing FIFO
-- =============================================================================

const
  DEPTH : 2;
  PTRS  : 4;

type
  Side  : 0..1;
  Ptr   : 0..PTRS-1;
  Slot  : 0..DEPTH-1;
  Count : 0..DEPTH;
  Bit   : 0..3;
  Word  : array [Bit] of boolean;

  -- One side's registers. Bits of a word crossing to the other side:
  -- 0 up, 1 down, 2 and 3 the Gray pointer.
  SideState : record
    rst     : boolean;
    up      : boolean;
    down    : boolean;
    bin     : Ptr;
    flag_up : array [0..1] of boolean;
    flag_dn : array [0..1] of boolean;
    gray    : array [0..2] of array [0..1] of boolean;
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
  -- event, and the count carried beside the up flag through the read
  -- side's synchronizer
  epoch   : Epoch;
  epoch_b : Epoch;
  seen_ep : array [0..1] of Epoch;

  queue  : array [Slot] of Entry;
  queued : Count;
  owes   : array [Side] of boolean;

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
  w[0] := side[s].up;
  w[1] := side[s].down;
  w[2] := Gray(side[s].bin, 0);
  w[3] := Gray(side[s].bin, 1);
  return w;
end;

function Active(s : Side) : boolean;
begin
  return !side[s].rst & side[s].up & side[s].flag_up[1] & !side[s].flag_dn[1];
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
  side[s].up      := false;
  side[s].down    := true;
  side[s].bin     := 0;
  for k : 0..1 do
    side[s].flag_up[k] := false;
    side[s].flag_dn[k] := false;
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

-- =============================================================================
-- Edges and resets
-- =============================================================================

-- One edge of side s. The first flop of each synchronizer takes each bit
-- of the other side's last change either way, as chosen by pick.
ruleset s : Side; pick0 : boolean; pick1 : boolean; pick2 : boolean; pick3 : boolean;
        move : boolean do
  rule "edge"
    true
  ==>
  var p      : Side;
  var w      : Word;
  var sample : Word;
  var run    : boolean;
  var slot   : Slot;
  var seen_pre : Epoch;
  begin
    p := 1 - s;
    w := Out(p);
    for b : Bit do
      sample[b] := w[b];
    endfor;
    seen_pre := seen_ep[1];
    if s = 1 & !side[s].rst then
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
    recent[p] := false;

    run := Active(s);

    if !side[s].rst then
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
      if side[s].flag_dn[1] then
        side[s].up := true;
      endif;
      side[s].down       := !side[s].flag_up[1];
      side[s].flag_up[1] := side[s].flag_up[0];
      side[s].flag_dn[1] := side[s].flag_dn[0];
      side[s].flag_up[0] := sample[0];
      side[s].flag_dn[0] := sample[1];
      side[s].gray[2]    := side[s].gray[1];
      side[s].gray[1]    := side[s].gray[0];
      side[s].gray[0][0] := sample[2];
      side[s].gray[0][1] := sample[3];
    else
      owes[s] := false;
      if s = 1 then
        Drop(true, false);
      endif;
    endif;
  end;
endruleset;

-- A reset lasts at least one period of its side's clock, as the reset
-- synchronizer gives it, so an earlier change of the other side has settled
-- by the side's first edge after the release.
ruleset s : Side do
  rule "reset"
    !side[s].rst
  ==>
  begin
    Note(s);
    recent[1 - s] := false;
    side[s].rst := true;
    if s = 0 then
      epoch := (epoch + 1) % 4;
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

  rule "release"
    side[s].rst
  ==>
  begin
    side[s].rst := false;
  end;
endruleset;

-- =============================================================================
-- Start and invariants
-- =============================================================================

startstate
begin
  for s : Side do
    side[s].rst := true;
    ClearSide(s);
    before[s] := Out(s);
    recent[s] := false;
    owes[s]   := false;
  endfor;
  queued := 0;
  undefine queue;
  epoch := 0;
  epoch_b := 0;
  seen_ep[0] := 0;
  seen_ep[1] := 0;
end;

invariant "a side shows the other down only with its pointer cleared"
  forall s : Side do
    !side[s].down | side[s].bin = 0
  endforall;

invariant "a side in reset does not run"
  forall s : Side do
    !side[s].rst | !Active(s)
  endforall;

invariant "no more live words than the depth"
  queued <= DEPTH;
