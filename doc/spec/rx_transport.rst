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

Sequences and epochs compare by serial-number arithmetic on 32 bits. A data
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
   Older epoch                               Reject                                      CNT_RXT_STALE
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
   Accept                                             Arm TMR_ARRIVAL for ``arrival_allow``, and
                                                      TMR_ACK for ``ack_delay`` if ack_armed is
                                                      clear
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

A stream is live when it is enabled and synchronized. A sequence is NAK-able
when it is inside the window, not received and newer than nak_floor. Because
a duplicate sets only ack_armed, a resend that arrives after a lost ack
brings a fresh ack. A give-up is never followed by another NAK for the
abandoned sequences, and a later gap starts a new count.

Queued requests wait in a FIFO of 2 x NUM_STREAMS entries of stream and kind,
so it never overflows. A request is built only while ``epoch_valid`` is set,
one at a time. The build reads the stream state through the pipeline, so a
control packet always shows the newest state. The table below gives the
fields of the packet on ``ctl_pkt_o``.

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

A build on a stream that is not live, or a NAK build with nothing NAK-able
and no tail flag, clears the request and sends nothing. Each packet sent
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
          low 31 epoch bits, seq - high, high - seq, high - nak_floor,
          control sequence base, sample ``cfg_epoch_i``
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

   B = 15 + 24 × NUM_STREAMS counted cycles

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
of the expiry take 5 cycles. One pending bit per stream and kind leaves at
most 2 × NUM_STREAMS − 1 requests ahead, so the request is issued at the
latest as the 2 × NUM_STREAMS-th build from the queueing. A build is issued
at most 12 counted cycles after the previous one, or after the queueing:
stages 1 to 4, up to five cycles of range extraction (four ranges and the
end), the handshake, and the cycle of the next issue. The request's own
build reaches its handshake 10 counted cycles after its issue. The values of
B at the stream counts of the builds are listed below.

.. table:: NAK bound in counted cycles

   ===========  ===========
   NUM_STREAMS  B (cycles)
   ===========  ===========
   4            111
   16           399
   64           1,551
   512          12,303
   ===========  ===========

The bound is proved for every trace at 4 streams and a window of 8, and it
is checked as a concurrent assertion in every unit and top-level simulation
(Formal proofs, section Properties).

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
* Stage 4 pushes at most one request (stream and kind) into the request FIFO,
  and only when the pending bit of that kind was clear. A build clears the
  bit. The invariant is that a pending bit is set exactly when its request is
  in the FIFO or its build is in flight.
* The resulting properties are: every data packet gets one verdict in
  order, a sequence is accepted at most once per epoch, and no update is lost
  between two updates of one stream at any distance.
