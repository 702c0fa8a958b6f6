-- =============================================================================
-- bpdc_transport.m : selective-repeat transport, sender, receiver and channel
-- =============================================================================

const
  SEQ_SPACE     : 8;
  SEQ_HALF      : 4;
  WINDOW        : 2;
  PER_EPOCH     : 3;
  CTL_PER_EPOCH : 2;
  EPOCHS        : 1;
  RX_EPOCHS     : 1;
  GIVEUP        : 1;
  TABLE         : 3;
  DATA_SLOTS    : 2;
  CTL_SLOTS     : 2;
  FIRST_START   : 7;

type
  Seq        : 0..SEQ_SPACE-1;
  Epoch      : 0..EPOCHS-1;
  RxEpoch    : 0..RX_EPOCHS-1;
  Index      : 0..PER_EPOCH-1;
  Count      : 0..PER_EPOCH;
  Number     : 0..EPOCHS*PER_EPOCH-1;
  Pointer    : 0..EPOCHS*PER_EPOCH;
  CtlIndex   : 0..CTL_PER_EPOCH-1;
  CtlCount   : 0..CTL_PER_EPOCH;
  Retry      : 0..GIVEUP;
  Offset     : 1..WINDOW-1;
  DataSlot   : 1..DATA_SLOTS;
  CtlSlot    : 1..CTL_SLOTS;
  CtlOrder   : 0..RX_EPOCHS*CTL_PER_EPOCH-1;

  -- An entry is filled when allocated, and sent once it has started on
  -- the wire. Acked and abandoned entries are no longer live.
  EntryState : enum { ENTRY_FILLED, ENTRY_SENT, ENTRY_ACKED, ENTRY_ABANDONED };

  Entry : record
    state  : EntryState;
    resend : boolean;
    epoch  : Epoch;
    index  : Index;
  end;

  -- The wire sequence of a data packet is start[epoch] + index.
  DataPacket : record
    valid : boolean;
    epoch : Epoch;
    index : Index;
  end;

  CtlKind : enum { CTL_ACK, CTL_NAK };

  -- The wire control sequence is the index, which restarts with each epoch.
  CtlPacket : record
    valid     : boolean;
    kind      : CtlKind;
    epoch     : RxEpoch;
    index     : CtlIndex;
    ack_epoch : Epoch;
    high      : Seq;
    bits      : array [Offset] of boolean;
    tail      : boolean;
  end;

var
  -- ===========================================================================
  -- Channel
  -- ===========================================================================

  data_channel : array [DataSlot] of DataPacket;
  ctl_channel  : array [CtlSlot] of CtlPacket;

  -- ===========================================================================
  -- Data sender, receiver of control packets
  -- ===========================================================================

  tx_epoch      : Epoch;
  start         : array [Epoch] of Seq;
  epoch_first   : array [Epoch] of Pointer;
  tx_next       : Count;
  tx_tail       : Pointer;
  tx_drop       : Pointer;
  tx_send       : Pointer;
  tx_head       : Pointer;
  tx_tries      : Retry;
  sent_count    : array [Epoch] of Count;
  entries       : array [Number] of Entry;
  peer_synced   : boolean;
  peer_epoch    : RxEpoch;
  peer_last     : Seq;
  peer_order    : CtlOrder;

  -- ===========================================================================
  -- Data receiver, sender of control packets
  -- ===========================================================================

  rx_own_epoch   : RxEpoch;
  rx_ctl_next    : CtlCount;
  rx_synced      : boolean;
  rx_epoch       : Epoch;
  rx_high        : Seq;
  rx_high_index  : Index;
  rx_bitmap      : array [Offset] of boolean;
  rx_floor       : Seq;
  ack_armed      : boolean;
  nak_armed      : boolean;
  watchdog_armed : boolean;
  nak_count      : Retry;
  delivered      : array [Epoch] of array [Index] of boolean;
  delivered_ever : array [Epoch] of array [Index] of boolean;

-- =============================================================================
-- Serial arithmetic
-- =============================================================================

function Distance(a : Seq; b : Seq) : Seq;
begin
  return (a + SEQ_SPACE - b) % SEQ_SPACE;
end;

function Newer(a : Seq; b : Seq) : boolean;
begin
  return Distance(a, b) >= 1 & Distance(a, b) <= SEQ_HALF - 1;
end;

function WireSeq(epoch : Epoch; index : Index) : Seq;
begin
  return (start[epoch] + index) % SEQ_SPACE;
end;

-- =============================================================================
-- Channel slots, kept sorted so equal contents give one state
-- =============================================================================

function DataKey(p : DataPacket) : 0..EPOCHS*PER_EPOCH;
begin
  if !p.valid then
    return 0;
  endif;
  return 1 + p.epoch * PER_EPOCH + p.index;
end;

procedure SortData();
var swap : DataPacket;
begin
  for i : DataSlot do
    for j : DataSlot do
      if i < j & DataKey(data_channel[i]) < DataKey(data_channel[j]) then
        swap := data_channel[i];
        data_channel[i] := data_channel[j];
        data_channel[j] := swap;
      endif;
    endfor;
  endfor;
end;

function CtlKey(p : CtlPacket) : 0..4095;
var key : 0..4095;
begin
  if !p.valid then
    return 0;
  endif;
  key := (p.epoch * CTL_PER_EPOCH + p.index) * 2 + (p.kind = CTL_NAK ? 1 : 0);
  key := key * EPOCHS + p.ack_epoch;
  key := key * SEQ_SPACE + p.high;
  for o : Offset do
    key := key * 2 + (p.bits[o] ? 1 : 0);
  endfor;
  return key * 2 + (p.tail ? 1 : 0) + 1;
end;

procedure SortCtl();
var swap : CtlPacket;
begin
  for i : CtlSlot do
    for j : CtlSlot do
      if i < j & CtlKey(ctl_channel[i]) < CtlKey(ctl_channel[j]) then
        swap := ctl_channel[i];
        ctl_channel[i] := ctl_channel[j];
        ctl_channel[j] := swap;
      endif;
    endfor;
  endfor;
end;

-- A packet sent into a full channel is lost.
procedure PutData(epoch : Epoch; index : Index);
var placed : boolean;
begin
  placed := false;
  for i : DataSlot do
    if !placed & !data_channel[i].valid then
      data_channel[i].valid := true;
      data_channel[i].epoch := epoch;
      data_channel[i].index := index;
      placed := true;
    endif;
  endfor;
  SortData();
end;

procedure PutCtl(p : CtlPacket);
var placed : boolean;
begin
  placed := false;
  for i : CtlSlot do
    if !placed & !ctl_channel[i].valid then
      ctl_channel[i] := p;
      placed := true;
    endif;
  endfor;
  SortCtl();
end;

procedure ClearData(i : DataSlot);
begin
  undefine data_channel[i];
  data_channel[i].valid := false;
  SortData();
end;

procedure ClearCtl(i : CtlSlot);
begin
  undefine ctl_channel[i];
  ctl_channel[i].valid := false;
  SortCtl();
end;

-- =============================================================================
-- Sender
-- =============================================================================

-- The tail moves over entries that are no longer live. Each one leaves
-- acknowledged or abandoned.
procedure AdvanceTail();
var moving : boolean;
begin
  moving := true;
  while moving & tx_tail < tx_head do
    if entries[tx_tail].state = ENTRY_FILLED | entries[tx_tail].state = ENTRY_SENT then
      moving := false;
    else
      assert entries[tx_tail].state = ENTRY_ACKED
           | entries[tx_tail].state = ENTRY_ABANDONED
        "entry freed while still outstanding";
      undefine entries[tx_tail];
      tx_tail := tx_tail + 1;
      tx_tries := 0;
    endif;
  endwhile;
  if tx_drop < tx_tail then
    tx_drop := tx_tail;
  endif;
  if tx_send < tx_tail then
    tx_send := tx_tail;
  endif;
end;

function Live(n : Number) : boolean;
begin
  return n >= tx_tail & n < tx_head
       & (entries[n].state = ENTRY_FILLED | entries[n].state = ENTRY_SENT);
end;

function OldestSent() : Pointer;
var oldest : Pointer;
begin
  oldest := EPOCHS * PER_EPOCH;
  for n : Number do
    if oldest = EPOCHS * PER_EPOCH & Live(n) then
      if entries[n].state = ENTRY_SENT then
        oldest := n;
      endif;
    endif;
  endfor;
  return oldest;
end;

-- The epoch gate holds while an entry of an older epoch is not reclaimed.
function Gated() : boolean;
var gated : boolean;
begin
  gated := false;
  for n : Number do
    if n >= tx_tail & n < tx_head then
      if entries[n].epoch != tx_epoch then
        gated := true;
      endif;
    endif;
  endfor;
  return gated;
end;

procedure SendEntry(n : Number);
begin
  assert Live(n) "freed entry sent";
  entries[n].state  := ENTRY_SENT;
  entries[n].resend := false;
  if entries[n].index + 1 > sent_count[entries[n].epoch] then
    sent_count[entries[n].epoch] := entries[n].index + 1;
  endif;
  PutData(entries[n].epoch, entries[n].index);
end;

procedure Abandon(n : Number);
begin
  entries[n].state := ENTRY_ABANDONED;
  undefine entries[n].resend;
end;

-- A sequence maps onto the entries of its epoch from the tail to send only.
function EntryOf(epoch : Epoch; seq : Seq) : Pointer;
var found : Pointer;
begin
  found := EPOCHS * PER_EPOCH;
  for n : Number do
    if n >= tx_tail & n < tx_send then
      if entries[n].epoch = epoch & WireSeq(epoch, entries[n].index) = seq then
        found := n;
      endif;
    endif;
  endfor;
  return found;
end;

procedure AckOne(epoch : Epoch; seq : Seq);
var n : Pointer;
begin
  n := EntryOf(epoch, seq);
  if n < EPOCHS * PER_EPOCH then
    if entries[n].state = ENTRY_SENT then
      assert delivered_ever[entries[n].epoch][entries[n].index] "ack for data never delivered";
      entries[n].state := ENTRY_ACKED;
      undefine entries[n].resend;
    endif;
  endif;
end;

procedure ApplyAck(p : CtlPacket);
begin
  AckOne(p.ack_epoch, p.high);
  for o : Offset do
    if p.bits[o] then
      AckOne(p.ack_epoch, (p.high + SEQ_SPACE - o) % SEQ_SPACE);
    endif;
  endfor;
  AdvanceTail();
end;

procedure ApplyNak(p : CtlPacket);
var seq : Seq;
begin
  for n : Number do
    if Live(n) & n < tx_send then
      if entries[n].epoch = p.ack_epoch & entries[n].state = ENTRY_SENT then
        seq := WireSeq(p.ack_epoch, entries[n].index);
        if p.tail & Newer(seq, p.high) then
          entries[n].resend := true;
        endif;
        for o : Offset do
          if Distance(p.high, seq) = o & p.bits[o] then
            entries[n].resend := true;
          endif;
        endfor;
      endif;
    endif;
  endfor;
end;

-- Control acceptance compares the epoch first, then the control sequence.
function CtlAccepted(p : CtlPacket) : boolean;
begin
  if !peer_synced then
    return true;
  elsif p.epoch != peer_epoch then
    return p.epoch > peer_epoch;
  else
    return Newer(p.index, peer_last);
  endif;
end;

procedure ReceiveCtl(p : CtlPacket);
var order : CtlOrder;
begin
  if CtlAccepted(p) then
    order := p.epoch * CTL_PER_EPOCH + p.index;
    if peer_synced then
      assert order > peer_order "replayed control packet accepted";
    endif;
    peer_synced := true;
    peer_epoch  := p.epoch;
    peer_last   := p.index;
    peer_order  := order;
    assert p.ack_epoch <= tx_epoch
         & Distance(p.high, start[p.ack_epoch]) < sent_count[p.ack_epoch]
      "ack or NAK for a sequence never sent";
    if p.ack_epoch <= tx_epoch then
      if p.kind = CTL_ACK then
        ApplyAck(p);
      else
        ApplyNak(p);
      endif;
    endif;
  endif;
end;

-- =============================================================================
-- Receiver
-- =============================================================================

function Missing(o : Offset) : boolean;
var seq : Seq;
begin
  seq := (rx_high + SEQ_SPACE - o) % SEQ_SPACE;
  return !rx_bitmap[o] & Newer(seq, rx_floor);
end;

function AnyMissing() : boolean;
var found : boolean;
begin
  found := false;
  for o : Offset do
    if Missing(o) then
      found := true;
    endif;
  endfor;
  return found;
end;

procedure SendCtl(kind : CtlKind; tail : boolean);
var p : CtlPacket;
begin
  if rx_ctl_next < CTL_PER_EPOCH then
    p.valid     := true;
    p.kind      := kind;
    p.epoch     := rx_own_epoch;
    p.index     := rx_ctl_next;
    p.ack_epoch := rx_epoch;
    p.high      := rx_high;
    p.tail      := tail;
    for o : Offset do
      if kind = CTL_ACK then
        p.bits[o] := rx_bitmap[o];
      else
        p.bits[o] := Missing(o);
      endif;
    endfor;
    rx_ctl_next := rx_ctl_next + 1;
    PutCtl(p);
  endif;

  -- Once the control count is spent, no timer can send anything.
  if rx_ctl_next = CTL_PER_EPOCH then
    ack_armed      := false;
    nak_armed      := false;
    watchdog_armed := false;
    nak_count      := 0;
  endif;
end;

procedure Deliver(epoch : Epoch; index : Index);
begin
  assert !delivered[epoch][index] "sequence delivered twice";
  delivered[epoch][index] := true;
  delivered_ever[epoch][index] := true;
  ack_armed      := rx_ctl_next < CTL_PER_EPOCH;
  watchdog_armed := rx_ctl_next < CTL_PER_EPOCH;
end;

-- Load the window from one packet. Nothing at or below it is missing.
procedure LoadWindow(epoch : Epoch; index : Index);
begin
  for e : Epoch do
    if e < epoch then
      undefine delivered[e];
    endif;
  endfor;
  rx_synced     := true;
  rx_epoch      := epoch;
  rx_high       := WireSeq(epoch, index);
  rx_high_index := index;
  rx_floor      := rx_high;
  for o : Offset do
    rx_bitmap[o] := false;
  endfor;
  nak_armed := false;
  nak_count := 0;
end;

procedure ReceiveData(epoch : Epoch; index : Index);
var seq : Seq;
    ahead : Seq;
    behind : Seq;
    old_bitmap : array [Offset] of boolean;
    gap : boolean;
begin
  seq := WireSeq(epoch, index);

  -- first packet or newer epoch
  if !rx_synced | epoch > rx_epoch then
    LoadWindow(epoch, index);
    Deliver(epoch, index);
    return;
  endif;

  -- stale epoch
  if epoch < rx_epoch then
    return;
  endif;

  ahead  := Distance(seq, rx_high);
  behind := Distance(rx_high, seq);

  -- above the highest
  if Newer(seq, rx_high) then
    assert index > rx_high_index "serial compare disagrees with the sender order";
    old_bitmap := rx_bitmap;
    gap := false;
    for o : Offset do
      if o < ahead then
        rx_bitmap[o] := false;
        gap := true;
      elsif o = ahead then
        rx_bitmap[o] := true;
      else
        rx_bitmap[o] := old_bitmap[o - ahead];
      endif;
    endfor;
    rx_high       := seq;
    rx_high_index := index;
    if gap then
      nak_armed := rx_ctl_next < CTL_PER_EPOCH;
      nak_count := 0;
    endif;
    Deliver(epoch, index);
    return;
  endif;

  -- the highest itself, within the window, or below it
  if behind = 0 then
    ack_armed := rx_ctl_next < CTL_PER_EPOCH;
  elsif behind < WINDOW then
    assert index + WINDOW > rx_high_index "window position disagrees with the sender order";
    if rx_bitmap[behind] then
      ack_armed := rx_ctl_next < CTL_PER_EPOCH;
    else
      rx_bitmap[behind] := true;
      nak_count := 0;
      Deliver(epoch, index);
    endif;
  else
    ack_armed := rx_ctl_next < CTL_PER_EPOCH;
  endif;
end;

-- =============================================================================
-- Start state
-- =============================================================================

startstate "reset"
begin
  for i : DataSlot do
    undefine data_channel[i];
    data_channel[i].valid := false;
  endfor;
  for i : CtlSlot do
    undefine ctl_channel[i];
    ctl_channel[i].valid := false;
  endfor;

  tx_epoch := 0;
  undefine start;
  start[0] := FIRST_START;
  undefine epoch_first;
  epoch_first[0] := 0;
  tx_next := 0;
  tx_tail := 0;
  tx_drop := 0;
  tx_send := 0;
  tx_head := 0;
  tx_tries := 0;
  for e : Epoch do
    sent_count[e] := 0;
  endfor;
  undefine entries;
  peer_synced := false;
  undefine peer_epoch;
  undefine peer_last;
  undefine peer_order;

  rx_own_epoch := 0;
  rx_ctl_next := 0;
  rx_synced := false;
  undefine rx_epoch;
  undefine rx_high;
  undefine rx_high_index;
  undefine rx_bitmap;
  undefine rx_floor;
  ack_armed := false;
  nak_armed := false;
  watchdog_armed := false;
  nak_count := 0;
  for e : Epoch do
    for k : Index do
      delivered[e][k]      := false;
      delivered_ever[e][k] := false;
    endfor;
  endfor;
end;

-- =============================================================================
-- Sender rules
-- =============================================================================

-- The builder never waits: a segment is appended whenever the epoch has
-- data left, and the abandon rule then keeps a descriptor free.
rule "append"
  tx_next < PER_EPOCH
==>
begin
  entries[tx_head].state  := ENTRY_FILLED;
  entries[tx_head].resend := false;
  entries[tx_head].epoch  := tx_epoch;
  entries[tx_head].index  := tx_next;
  tx_next := tx_next + 1;
  tx_head := tx_head + 1;
  while tx_head - tx_drop >= TABLE do
    if Live(tx_drop) then
      Abandon(tx_drop);
    endif;
    tx_drop := tx_drop + 1;
  endwhile;
  AdvanceTail();
end;

rule "first send"
  tx_send < tx_head & tx_send - tx_tail < WINDOW
  & !(entries[tx_send].epoch = tx_epoch & Gated())
==>
begin
  if Live(tx_send) then
    SendEntry(tx_send);
  endif;
  tx_send := tx_send + 1;
end;

ruleset n : Number do
  rule "resend"
    Live(n) & entries[n].state = ENTRY_SENT & entries[n].resend
  ==>
  begin
    SendEntry(n);
  end;
endruleset;

rule "retransmit timeout"
  OldestSent() < EPOCHS * PER_EPOCH
==>
var oldest : Number;
begin
  oldest := OldestSent();
  if tx_tries < GIVEUP then
    entries[oldest].resend := true;
    tx_tries := tx_tries + 1;
  else
    Abandon(oldest);
    tx_tries := 0;
    AdvanceTail();
  endif;
end;

-- Software writes a new block epoch. Old entries stay, keep their epoch
-- and are resent unchanged. Every epoch of the block starts at the same
-- sequence, so each old sequence number is reused.
rule "sender renews its epoch"
  tx_epoch < EPOCHS - 1
==>
begin
  tx_epoch := tx_epoch + 1;
  start[tx_epoch] := FIRST_START;
  epoch_first[tx_epoch] := tx_head;
  tx_next := 0;
end;

ruleset i : CtlSlot do
  rule "sender receives a control packet"
    ctl_channel[i].valid
  ==>
  var p : CtlPacket;
  begin
    p := ctl_channel[i];
    ClearCtl(i);
    ReceiveCtl(p);
  end;
endruleset;

-- =============================================================================
-- Receiver rules
-- =============================================================================

ruleset i : DataSlot do
  rule "receiver receives a data packet"
    data_channel[i].valid
  ==>
  var epoch : Epoch;
      index : Index;
  begin
    epoch := data_channel[i].epoch;
    index := data_channel[i].index;
    ClearData(i);
    ReceiveData(epoch, index);
  end;
endruleset;

rule "ack-delay timer expires"
  ack_armed
==>
begin
  ack_armed := false;
  SendCtl(CTL_ACK, false);
end;

rule "NAK timer expires"
  nak_armed
==>
begin
  if !AnyMissing() then
    nak_armed := false;
    nak_count := 0;
  elsif nak_count < GIVEUP then
    nak_count := nak_count + 1;
    SendCtl(CTL_NAK, false);
  else
    rx_floor  := rx_high;
    nak_armed := false;
    nak_count := 0;
  endif;
end;

rule "arrival watchdog expires"
  watchdog_armed
==>
begin
  watchdog_armed := false;
  SendCtl(CTL_NAK, true);
end;

rule "receiver restarts with a new epoch"
  rx_own_epoch < RX_EPOCHS - 1
==>
begin
  rx_own_epoch := rx_own_epoch + 1;
  rx_ctl_next := 0;
  rx_synced := false;
  undefine rx_epoch;
  undefine rx_high;
  undefine rx_high_index;
  undefine rx_bitmap;
  undefine rx_floor;
  ack_armed := false;
  nak_armed := false;
  watchdog_armed := false;
  nak_count := 0;
  for e : Epoch do
    for k : Index do
      delivered[e][k] := false;
    endfor;
  endfor;
end;

-- =============================================================================
-- Channel rules
-- =============================================================================

ruleset i : DataSlot do
  rule "data packet lost"
    data_channel[i].valid
  ==>
  begin
    ClearData(i);
  end;

  rule "data packet duplicated"
    data_channel[i].valid & !data_channel[DATA_SLOTS].valid
  ==>
  begin
    PutData(data_channel[i].epoch, data_channel[i].index);
  end;
endruleset;

ruleset i : CtlSlot do
  rule "control packet lost"
    ctl_channel[i].valid
  ==>
  begin
    ClearCtl(i);
  end;

  rule "control packet duplicated"
    ctl_channel[i].valid & !ctl_channel[CTL_SLOTS].valid
  ==>
  begin
    PutCtl(ctl_channel[i]);
  end;
endruleset;

-- =============================================================================
-- End of traffic
-- =============================================================================

-- A finished run stutters here. Any other state without an enabled rule is
-- reported as a deadlock.
rule "all traffic finished"
  tx_epoch = EPOCHS - 1 & rx_own_epoch = RX_EPOCHS - 1
  & tx_next = PER_EPOCH & tx_tail = tx_head
  & !data_channel[1].valid & !ctl_channel[1].valid
  & !ack_armed & !nak_armed & !watchdog_armed
==>
begin
end;

-- =============================================================================
-- Properties
-- =============================================================================

invariant "receiver highest matches its sequence"
  rx_synced -> rx_high = WireSeq(rx_epoch, rx_high_index);

invariant "sender never runs past its window"
  tx_send <= tx_tail + WINDOW | tx_send = tx_head;

invariant "entries between tail and head are allocated"
  forall n : Number do
    (n >= tx_tail & n < tx_head) -> !isundefined(entries[n].state)
  end;

invariant "descriptor table never overfills"
  tx_head - tx_drop < TABLE;

invariant "no new-epoch entry is sent while an old one is kept"
  forall n : Number do
    (n >= tx_tail & n < tx_head & entries[n].epoch = tx_epoch
     & (entries[n].state = ENTRY_SENT | entries[n].state = ENTRY_ACKED)) -> !Gated()
  end;

invariant "sender can always act or is done"
  (tx_epoch = EPOCHS - 1 & tx_next = PER_EPOCH & tx_tail = tx_head)
  | tx_next < PER_EPOCH
  | (tx_send < tx_head & tx_send - tx_tail < WINDOW & !(entries[tx_send].epoch = tx_epoch & Gated()))
  | OldestSent() < EPOCHS * PER_EPOCH
  | tx_epoch < EPOCHS - 1;
