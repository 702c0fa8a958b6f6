..
   ===========================================================================
   rx_transport.rst : receive transport unit
   ===========================================================================

Receive transport
-----------------

The receive transport (``bpdc_rx_transport``) keeps the window, epoch and
acknowledgement state of every input stream in one state RAM of NUM_STREAMS
entries. Every update of a stream's state passes through one
read-modify-write pipeline: data packets from the crypto unit, ack, NAK and
arrival-watchdog expiries from the timer wheel, builds of ack and NAK
packets, and stream resets. Each data packet gets exactly one verdict, and
verdicts leave in the order the packets arrived.

Stream state
~~~~~~~~~~~~

Each entry of the state RAM holds the fields below. The bitmap is stored at
WINDOW bits. After a core reset the unit clears every entry, one per cycle,
and accepts no request until it has finished (NUM_STREAMS cycles).

.. table:: Stream state

   ===========  ======  =======================================================
   Field        Bits    Meaning
   ===========  ======  =======================================================
   sync         1       The stream is synchronized to its sender
   epoch        32      Sender's epoch
   high         32      Highest sequence accepted
   bitmap       W       Bit i set when sequence ``high - i`` was received
   nak_floor    32      Sequences at or below this one are never NAKed
   nak_count    8       NAKs sent since the last progress
   nak_wait     24      Delay of the last NAK timer arm
   ack_armed    1       The ack-delay timer is running
   nak_armed    1       The NAK timer is running
   ack_pend     1       An ack is queued for this stream
   nak_pend     1       A NAK is queued for this stream
   tail_pend    1       The queued NAK carries the tail flag
   ctl_valid    1       The control sequence below belongs to ``ctl_epoch``
   ctl_epoch    32      Block epoch of the last control packet
   ctl_seq      32      Next outgoing control sequence
   peer         193     Address of the last accepted packet's sender
   ===========  ======  =======================================================

Receive rules
~~~~~~~~~~~~~

Sequences and epochs compare by serial-number arithmetic on 32 bits. An
epoch that is neither the stream's own nor newer is older, and this includes
an epoch exactly 2^31 away, which serial arithmetic leaves unordered. A data
packet is handled by the first rule of the table below that applies. Only an
accepting rule changes state, apart from the ack timer noted below.

.. table:: Receive rules for a data packet

   ========================================  ==========================================  ==================
   Case                                      Action                                      Counter
   ========================================  ==========================================  ==================
   Stream not enabled (``stream_en_i``)      Reject, no state change                     CNT_RXT_DISABLED
   Stream not synchronized                   Set sync, load epoch and high from the      CNT_RXT_ACCEPT
                                             packet, bitmap holds only this sequence,
                                             nak_floor is this sequence, accept
   Newer epoch                               As for an unsynchronized stream, and clear  CNT_RXT_ACCEPT
                                             nak_count and tail_pend
   Any other epoch (older)                   Reject                                      CNT_RXT_STALE
   Sequence newer than high                  Shift the bitmap by the distance, set bit   CNT_RXT_ACCEPT
                                             0, accept
   Within the window, bit clear              Set the bit, clear nak_count, accept        CNT_RXT_ACCEPT
   Within the window, bit set                Reject                                      CNT_RXT_DUPLICATE
   Below the window                          Reject                                      CNT_RXT_TOO_OLD
   ========================================  ==========================================  ==================

A sequence ``s`` is within the window when ``high - s`` is less than W. The
synchronized bit is cleared by reset and by ``stream_reset_valid_i``, which
the control unit raises when a stream is enabled. The enable wins over a
packet that meets it: a packet is not issued while a stream reset is pending
or arriving, and the enable bit is the one seen in the packet's issue cycle,
so a packet taken before the enable is rejected as disabled and one taken
after it meets a cleared stream. A reset arms no timer and never waits for
room in the timer-arm queue. Enable pulses during the clearing sweep after a
core reset are not queued, because the sweep clears every stream. A stream first seen at any
epoch and sequence, including values at or above 2^31, is loaded as it is.
Sequences below the first one seen are not marked missing, because the NAK
floor starts at the first sequence. If one of them arrives later inside the
window it is accepted once.

Every accepting rule first asks the record store for ``count`` records
(``resv_valid_o``, ``resv_count_o``). If ``resv_ok_i`` is low in that cycle
the packet is rejected with no state change and CNT_RXT_NO_RECORDS is counted
instead of CNT_RXT_ACCEPT, so the packet is neither acknowledged nor lost. A
reservation is never asked for a packet that a rule rejects.
The request is asked in stage 4 and answered in the same cycle.
``resv_valid_o`` is driven by a register of its own, loaded at the end of
stage 3, and ``resv_count_o`` by the stage 4 copy of the header, so the
record store's compare and the grant in stage 4 share the cycle. The
constraints split that cycle between the two units (Synthesis and timing,
section Constraints).

Timers and control requests
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit arms timers on the timer wheel (``tmr_arm_o``, id equal to the
stream) and keeps at most one queued request of each kind per stream. The
events below arm timers or queue requests.

.. table:: Timer arms and requests

   =================================================  ===========================================
   Event                                              Effect
   =================================================  ===========================================
   Accept                                             Arm TMR_ARRIVAL for one slot period plus
                                                      ``arrival_allow`` (below), and TMR_ACK
                                                      for ``ack_delay`` if ack_armed is clear
   Duplicate or too old in the current epoch          Arm TMR_ACK if ack_armed is clear
   Accept with a distance above 1 (a new gap)         Set nak_wait to ``nak_delay``, clear
                                                      nak_count, arm TMR_NAK for ``nak_delay`` if
                                                      nak_armed is clear
   TMR_ACK expiry on a live stream                    Clear ack_armed, queue an ack
   TMR_NAK expiry, live, a NAK-able sequence missing  If nak_count has reached ``giveup``, set
                                                      nak_floor to high (give-up). Otherwise
                                                      queue a NAK, add one to nak_count and arm
                                                      TMR_NAK for twice nak_wait, at most
                                                      ``nak_backoff_max``
   TMR_NAK expiry otherwise                           Clear nak_armed only
   TMR_ARRIVAL expiry on a live stream                Set tail_pend, queue a NAK
   =================================================  ===========================================

The arrival delay is the slot period in ticks (``slot_ticks_i``) plus
``arrival_allow``, added in a register and saturated at 2^24 - 1 ticks, the
longest delay of the timer wheel. The control unit computes the slot period
in ticks from SLOT_PERIOD, SLOT_FRAC and TICK_DIV as

   slot_ticks = ceil(P × 12 / (25 × T)), saturated at 2^24 - 1

where P is SLOT_PERIOD, plus 1 when SLOT_FRAC is not 0, and T is TICK_DIV
but at least 16, as the timer wheel counts it. The factor 12/25 is the
number of 480 MHz core cycles per ns. A write to SLOT_PERIOD, SLOT_FRAC or
TICK_DIV changes the arrival delay of the packets that reach stage 3 from
the 39th cycle after the write completes. Until then they are armed with
the delay of the previous values, and a write in the meantime restarts the
count. At the reset values the slot period is 20,000 ticks of 1 µs, and
the arrival delay 25,000 ticks. The largest slot period, 100 ms at 10
reports per second, is 3,000,000 ticks at the shortest tick of 16 cycles,
so the sum saturates only when ``arrival_allow`` exceeds 13,777,215 at that
tick.

A stream is live when it is enabled and synchronized. A sequence is NAK-able
when it is inside the window, not received and newer than nak_floor. Because
a duplicate sets only ack_armed, a resend that arrives after a lost ack
brings a fresh ack. A give-up is never followed by another NAK for the
abandoned sequences, and a later gap starts a new count.

Requests wait as stream numbers in two queues of NUM_STREAMS entries, one
for NAKs and one for acks. A request is queued only when the stream's
pending bit of that kind (nak_pend or ack_pend) is clear, and the bit is set
with it. The bit is cleared only by the build that takes the request from
its queue. A newer epoch, a stream reset and a give-up leave both bits as
they are, so a stream is never queued twice in one kind and neither queue
can overflow. A request is built only while ``epoch_valid`` is set, one at a
time, and every waiting NAK is built before any ack. The choice follows the
NAK queue's count, so an ack is not built in the cycle after a NAK was
queued. The build reads the stream state through the pipeline, so a control
packet always shows the newest state, and a request that has gone stale
since it was queued (a newer epoch, a stream enabled again) is judged on
that state. The table below gives the fields of the packet on
``ctl_pkt_o``.

.. table:: Ack and NAK packet fields

   ===============  ==============================================================
   Field            Value
   ===============  ==============================================================
   type             ACK or NAK
   stream           The stream
   flags            dir_out 1, clear 1, tail from tail_pend (NAK only), key phase 0
   count            Number of ranges, 0 to 4
   length           0
   epoch            ``cfg_epoch_i.epoch``
   sequence         ctl_seq, or 0 when ctl_epoch differs from the block epoch
   ack epoch        Sender's epoch
   ack high         high
   ranges           Received runs (ack) or NAK-able missing runs (NAK), nearest to
                    high first, unused ranges zero
   peer             The learned peer address
   ===============  ==============================================================

A NAK build clears nak_pend and tail_pend, whether it sends a NAK or not.
A build on a stream that is not live, or a NAK build with nothing NAK-able
and no tail flag, clears the request and sends nothing. A NAK queued before
a newer epoch therefore sends only the gaps of the new epoch, if any, and
one queued before a stream reset sends nothing unless the stream has been
synchronized again. Each packet sent
advances ctl_seq by one. ctl_seq survives stream disable and enable and
restarts from 0 only when the block epoch changes.

Pipeline
~~~~~~~~

The pipeline has five stages, given below. Every operation takes one cycle
in each stage.

.. table:: Pipeline stages

   =====  =================================================================
   Stage  Work
   =====  =================================================================
   0      Choose one request, read the state RAM
   1      State from the RAM, or from the write of the previous cycle if it
          was to the same stream, sample ``stream_en_i``
   2      Serial distances: sign of the epoch difference and equality of the
          epochs, seq - high, high - seq, high - nak_floor, control
          sequence base, sample ``cfg_epoch_i``
   3      Epoch order from that sign and equality, apply the rules, compute
          the next state and shifted bitmap
   4      Reservation, state write, verdict, counters, timer arms, request
          push, load of the packet builder
   =====  =================================================================

Stage 0 picks a stream reset first, then a timer expiry, then a data packet,
then a control build. A request whose stream is in stage 1, 2 or 3 waits and
a request of another source may go first. Two updates of one stream are
therefore at least four cycles apart. An update in stage 1 takes the state
written by stage 4 in the previous cycle when the streams match, and the RAM
holds every older write, so each update sees all earlier ones. A request
waits at most three cycles for an update of its own stream. The verdict of a
data packet appears five cycles after its handshake on ``rxd_ready_o``.

Timer arms leave through three queues of 16 (one per kind). A request is
issued only while every arm queue has room for the arms of every operation in
flight, so a timer wheel that stops taking arms stalls the pipeline rather
than losing an arm.

NAK bound
~~~~~~~~~

A NAK becomes due when a TMR_NAK or TMR_ARRIVAL expiry of a stream is first
offered on ``tmr_exp_valid_i``. When stage 4 of that expiry queues a NAK
request, the request is finished within

   B = 15 + 12 × NUM_STREAMS counted cycles

of that first offer. The request is finished in the cycle of the handshake
of its NAK on ``ctl_valid_o`` and ``ctl_ready_i``, or in stage 4 of its
build when the build sends nothing (the stream is no longer live, or no
sequence is left to NAK). An expiry that finds a NAK of its stream already
queued queues nothing, and the queued NAK, which was due earlier, serves
both.

Every cycle counts except the three kinds below, in which the request waits
for other work or for a neighbour.

* A cycle in which the expiry is offered and not taken.
* A cycle in which the request is queued, no build is in flight and no
  build is issued.
* A cycle in which ``ctl_valid_o`` is high and ``ctl_ready_i`` is low.

An expiry or a queued build waits in the first two kinds only while the
pipeline issues a stream reset, an expiry or a data packet first, while the
stream it needs is in stages 1 to 3, while an arm queue has no room for the
arms in flight, or during the clearing sweep after reset. Each stream reset,
expiry and data packet issued in that time therefore adds at most four
cycles to the wait (its issue and three cycles of its stream in stages 1 to
3), and each cycle in which the timer wheel or the transmit path holds back
adds one.

The counted figure follows from the pipeline. The take and stages 1 to 4
of the expiry take 5 cycles. One pending bit per stream leaves at most
NUM_STREAMS − 1 NAKs ahead in the NAK queue, and no ack is built while a NAK
waits, so the request is issued at the latest as the NUM_STREAMS-th build
from the queueing. A build is issued
at most 12 counted cycles after the previous one, or after the queueing:
stages 1 to 4, up to five cycles of range extraction (four ranges and the
end), the handshake, and the cycle of the next issue. The request's own
build reaches its handshake 10 counted cycles after its issue. The values of
B at the stream counts of the builds are listed below.

.. table:: NAK bound in counted cycles

   ===========  ===========
   NUM_STREAMS  B (cycles)
   ===========  ===========
   4            63
   16           207
   64           783
   512          6,159
   ===========  ===========

The bound is proved for every trace at 4 streams and a window of 8, and it
is checked as a concurrent assertion in every unit and top-level simulation
(Formal proofs, section Properties).

NAK bound to the wire
~~~~~~~~~~~~~~~~~~~~~

The bound W below runs from the take of a NAK or arrival expiry that queues
a NAK to the first beat of that NAK's frame at the MAC transmit port. It
holds for the worst case that the transmit path allows: a NAK or ack due on
every stream, a maximum frame on the wire when the NAK becomes due, the
sealer busy with a data packet, a lead-segment window, and PTP and host
frames waiting with their share of the wire. The MAC is assumed to take
beats at the line rate. As for B, cycles in which the receive pipeline takes
other work ahead of a queued NAK (the first two kinds above) do not count,
and neither do cycles in which the MAC holds its port or its side of the
path is in reset.

   W = F + H + L + K × C + S × F + X core cycles

The terms are given in the table below, in core cycles at 480 MHz with
1.25 bytes per ns on the wire. Wire lengths include 24 bytes of FCS,
preamble and gap.

.. table:: Terms of the NAK bound to the wire

   ====  =========================================================  ================
   Term  Meaning                                                    Value
   ====  =========================================================  ================
   F     A maximum frame, a host frame of 16,383 bytes              6,301
   H     The sealer busy with a data packet of 1,127 words, and     1,242
         the longest tag latency that the transmit path covers
         (112 cycles)
   L     Lead window: the control hold and the lead hold (2,704     6,175
         cycles, see below) and the last lead copy (9,038 bytes)
   C     An IPv6 control frame of 134 bytes                         51.5
   K     Control frames up to and with the NAK: NUM_STREAMS − 1     NUM_STREAMS + 65
         NAKs queued ahead, one build in flight, up to 64 acks
         and NAKs that the transmit path's control queues hold
         when the NAK is queued and that leave before it, and the
         NAK itself
   S     Share frames among them: 2 + 2 × ⌊(K − 1) / 14⌋, because   see below
         a PTP and a host frame may each start after 15 other
         frames, and both may be due at once
   X     The crossing to the MAC port: 17 words ahead in the FIFO   65
         and its output register, and the synchronizer
   ====  =========================================================  ================

Apart from the frame counted in F, which may also start while the sealer
is busy, a NAK never waits for a data frame. Control frames have priority
over every data frame, and the control queues refill faster than the wire
drains them (Transmit path, section Control packets).

The lead window of a real-time deadline starts where the transmit path may
stop taking control headers into the sealer. The aligner raises its control
hold while settled segments are owed and the slack, which it reads two
cycles late, is above zero and below 3,500 ns (aligner chapter, section Lead
bound). The slack is the close time minus the PHC of three cycles earlier,
so the first held cycle comes five cycles after the PHC passes 3,500 ns
before the close time. For a PHC that advances at least 2.0821 ns a cycle
(the nominal 2.0833 ns less 590 ppm) that is at most 1,676 cycles before the
close cycle. The deadline pulse comes three cycles after the close cycle and
sets the lead hold from the next cycle for at most 1,024 cycles, up to 1,027
cycles after the close cycle. Control headers are therefore kept out of the
sealer for at most 2,704 cycles, 1,680 (3,500 ns at 480 MHz) and the lead
hold's 1,024. The wire guard of a control frame (334 bytes) closes inside
that time. The first header sealed after the lead hold can wait behind one
data packet, as in H, and is sealed long before the last lead copy, which L
counts whole, has left the wire.

Each further window inside the wait adds one L. A window opens where the
slack falls below 3,500 ns, or at the deadline pulse when a forward step of
the PHC has passed over that range. A backward step of the PHC that lifts
the slack above 3,500 ns and lets it fall again opens another window. The bound assumes that
each real-time close is offered three cycles after its close cycle. While a
real-time close waits at the timer wheel behind a settled close (aligner
chapter, section Real-time and settled closes together), the slack reads
zero and the wire guard lets no control frame start.

The values at the stream counts of the builds are listed below. The share
term dominates, so the second column gives W for share frames of 1,518
bytes for comparison.

.. table:: NAK bound to the wire

   ===========  =====  ==  ======================  ======================
   NUM_STREAMS  K      S   W (cycles, µs)          W with 1,518-byte
                                                   shares (cycles, µs)
   ===========  =====  ==  ======================  ======================
   4            69     10  80,344 (167.4)          23,264 (48.5)
   16           81     12  93,563 (194.9)          25,067 (52.2)
   64           129    20  146,441 (305.1)         32,281 (67.3)
   512          577    84  572,758 (1,193.2)       93,286 (194.3)
   ===========  =====  ==  ======================  ======================

W is checked as a concurrent assertion in every top-level simulation, up to
the start of the NAK's frame at the scheduler, which puts its first word
into the MAC FIFO in the same cycle, with X added (Formal proofs, section
Bind files in simulation). It is not proved. The longest waits seen were 865
counted cycles over 113 NAKs in ``top-ctl_seq_order`` and
``top-ctl_seq_order_min``, 752 over 733 NAKs in ``top-recovery`` and 58 over
122 NAKs in ``top-line_rate_settled``.

Counters
~~~~~~~~

The unit raises one pulse per data packet on one of CNT_RXT_ACCEPT,
CNT_RXT_STALE, CNT_RXT_DUPLICATE, CNT_RXT_TOO_OLD, CNT_RXT_NO_RECORDS and
CNT_RXT_DISABLED, one cycle after stage 4. The unit takes no control
packets, so it never pulses CNT_RXT_CTL_REPLAY. Replayed control packets of
the control centers count on CNT_TT_CTL_REPLAY in the transmit transport.

Cycle model of the pipeline
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cycle model of the pipeline needs the facts below, and no other stall or
bypass exists.

* Requests: stream reset (a four-entry FIFO, no ready), timer expiry, data
  packet and control build, chosen in that order among those whose stream is
  not in stages 1 to 3. A build also needs no other build in flight and
  ``epoch_valid`` set.
* Stage 0 reads the RAM. A write in the same cycle is not seen by that read.
* Stage 1 takes the whole state from the single forwarding register when its
  stream matches the stream written in the previous cycle, else the RAM
  data.
* Stages 2 and 3 compute only, and stage 4 writes the whole state. Rejected
  packets write nothing, except that a duplicate or too-old packet sets
  ack_armed.
* Stage 4 pushes at most one request into the queue of its kind, and only
  when the pending bit of that kind was clear. A build clears the bit. The
  invariant is that a pending bit is set exactly when its request is in its
  queue or its build is in flight.
* A build takes the NAK queue while its count is not zero, else the ack
  queue.
* The resulting properties are: every data packet gets one verdict in
  order, a sequence is accepted at most once per epoch, and no update is lost
  between two updates of one stream at any distance.
