..
   ===========================================================================
   protocol_models.rst : Murphi models of the transport
   ===========================================================================

Protocol models
---------------

The ordering and replay rules of the transport are model-checked with Murphi
(rumur) in two models under ``dv/formal/murphi/``. The messages model
(``bpdc_transport.m``) holds one data stream between a sender and a receiver
over a lossy, reordering and duplicating channel, with the control packets
that flow back. The pipeline model (``bpdc_rxt_pipe.m``) holds the receive
transport's read-modify-write pipeline cycle by cycle for two streams. Both
use the rules of the transport protocol and of the receive transport chapter
unchanged, at the smallest sizes at which requests collide. ``make model``
runs them outside CI. A run fails on any error and when it takes more than
five minutes.

Messages model
~~~~~~~~~~~~~~

The sender follows the transmit transport's sender rules. Its entries are
numbered in allocation order across epochs, each with its epoch, its state
(filled, sent, acknowledged, abandoned) and its resend flag, and the tail,
drop, send and head pointers of the retransmit buffer. A segment is appended
at any time while the epoch has data left, and the abandon rule then
abandons the entry at drop until fewer than TABLE entries lie between drop
and head. A first send is made from send while it is less than the window
above the tail and the epoch gate is open. A NAK marks sent entries for
resend. A retransmit timeout marks the oldest live sent entry for resend
until the timer's try count reaches the give-up count, and then abandons
it. The tail moves over entries that are no longer live and restarts the
try count. The sender may renew its epoch at any time. Old entries keep
their epoch and are resent unchanged, acks and NAKs of either epoch act on
their own entries from tail to send, and no entry of the new epoch is sent
while an old one is still in the buffer. The control receiver keeps its
state across a renewal.

The receiver keeps the synchronized bit, the epoch, the highest sequence,
the bitmap and the NAK floor, and applies the receive rules in table order.
Its ack-delay timer, NAK timer and arrival watchdog expire at any time while
armed. A duplicate or too-old packet of the current epoch arms the ack. The
ack lists the highest sequence and the received bitmap, a NAK lists the
NAK-able missing sequences, and a watchdog NAK carries the tail flag. Each
control packet carries the receiver's control epoch and control sequence,
which restarts from 0 in a new control epoch. The sender accepts a control
packet by the rule for control packets (epoch first, then sequence).

The channel holds up to two packets in each direction and may lose,
duplicate and reorder them. A packet sent into a full channel is lost. A
packet may stay in the channel for any time, so every old packet can be
replayed.

The constants of the three runs are given below. ``make model`` makes the
second and third runs from the same file.

.. table:: Messages model sizes

   ====================================  =============  ===================  =====================
   Constant                              ``transport``  ``transport_renew``  ``transport_restart``
   ====================================  =============  ===================  =====================
   Sequence space                        3 bits         3 bits               3 bits
   Receive window and send window        2              2                    2
   Data packets per epoch                3              2                    2
   Sender epochs                         1              2                    1
   Receiver (control) epochs             1              1                    2
   Control packets per control epoch     2              2                    2
   Give-up count, sender and receiver    1              1                    1
   Descriptor table (TABLE)              3              3                    3
   Channel slots per direction           2              2                    2
   ====================================  =============  ===================  =====================

Epoch 0 starts at sequence 7, so the window wraps inside every run. A
renewed epoch starts at 7 again, as the block starts every epoch at the
same sequence, so every old sequence number is reused and only the ack
epoch tells old entries from new ones. With three descriptors, the abandon
rule fires whenever the sender appends past two entries that are still in
the buffer.

The model checks the properties below.

.. list-table:: Messages model properties
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Check
   * - Each (epoch, sequence) is delivered at most once
     - Assertion at delivery, per receiver epoch
   * - Delivery only inside the window
     - Assertions that the serial compare and the window agree with the sender's order
   * - A descriptor is freed only when acknowledged or abandoned, and is never sent after that
     - Assertion when the tail passes an entry and at every send
   * - The descriptor table never overfills
     - Invariant on head and drop after every append
   * - No entry of a new epoch is sent while an old-epoch entry is in the buffer
     - Invariant on every sent or acknowledged entry of the current epoch
   * - An ack never names data that was not delivered
     - Assertion at the sender
   * - An ack or NAK never names a sequence not yet sent
     - Assertion at the sender (an unexpected message is an error)
   * - A replayed or reordered control packet is never accepted
     - Accepted control packets strictly increase in (epoch, sequence)
   * - No deadlock
     - No state without an enabled rule except the end of traffic, and the sender can always send, resend, give up or restart

Pipeline model
~~~~~~~~~~~~~~

The pipeline model has the five stages of the receive transport. Stage 0
chooses one request, an expiry before a data packet before a control build,
among those whose stream is not in stages 1 to 3, and reads the state RAM.
A write in the same cycle is not seen by that read. Stage 1 takes the state
from the forwarding register when its stream matches the stream written in
the previous cycle, and from the RAM data otherwise. Stages 2 and 3 carry
the state, and stage 4 applies the rules, writes the whole state and pushes
at most one request (stream and kind) into the request FIFO when the
pending bit of that kind was clear. A build pops the FIFO, needs no other
build in flight and clears its pending bit. No other stall or bypass is
modelled. The model applies the rules in stage 4 rather than stage 3, which
changes nothing because no path reads stages 2 and 3. A data packet and a
timer expiry may be presented at every clock edge and are held until stage
0 takes them.

The stream state is reduced to what the rules of the pipeline touch. It
holds the highest sequence (0 to 2, starting at 0), whether sequence
high - 1 was received, whether it lies at or below the NAK floor, the NAK
count (give-up count 1) and the ack, NAK and tail pending bits. A reference
copy of every stream is updated in issue order.

The model checks the properties below.

.. list-table:: Pipeline model properties
   :header-rows: 1
   :widths: 45 55

   * - Property
     - Check
   * - No lost update
     - Every stage 4 result (state, push, packet built) equals the in-order result, and an idle stream's RAM word equals its reference
   * - A pending bit is set exactly when its request is queued or its build is in flight
     - Invariant on streams with no update in flight other than a build
   * - A NAK request is never lost by merging
     - A requested NAK keeps the NAK pending bit set until a NAK build issues, and a watchdog request makes that build carry the tail flag
   * - Two updates of one stream are four cycles apart
     - Invariant on stages 1 to 4
   * - The request FIFO never overflows
     - Assertion at each push

Results
~~~~~~~

The runs below were made with ``make model`` on a shared machine that was
running simulations at the same time, so the times are only a guide. Every
run ended with no error.

.. table:: Model runs

   ======================  ============  ============  ========
   Run                     States        Rules fired   Time
   ======================  ============  ============  ========
   transport               93,564        767,622       7 s
   transport_renew         408,811       3,326,870     38 s
   transport_restart       201,532       1,703,317     15 s
   rxt_pipe                2,255,994     13,923,866    83 s
   ======================  ============  ============  ========

Left out
~~~~~~~~

The limits below keep each run under five minutes. The ack-delay expiry is
left out of the pipeline run (ACK_TIMERS is 0), which leaves the ack pending
bit, its FIFO entries and its builds unexercised. With ACK_TIMERS set to 1
the model was run once outside ``make model`` and found no error in
62,923,242 states and 427,060,938 rules fired, in 1,780 s.

* Time is not modelled. Timers expire at any time while armed, so the NAK
  backoff, the retransmit timeout value and the watchdog period are absent.
* Records, reservations and a failed reservation are absent. A failed
  reservation is a reject with no state change, which the channel's loss
  already covers.
* The messages model holds one stream, an ack as a bitmap rather than four
  ranges, and at most two epochs on each side. Epoch numbers do not wrap.
* Receiver restarts, epoch renewals and three packets per epoch are run
  separately, because any two of them together took a run past five
  minutes on a loaded machine (the renewal with three packets per epoch
  reached 16,686,978 states in 282 s once, and did not finish in 300 s
  another time). The renewal is therefore checked with two packets per
  epoch and a receiver that keeps its control epoch.
* The ring is not modelled. The abandon rule acts on the descriptor count
  alone, so abandons for ring space, the skip of a grant for lack of room
  and the pinning of an entry being read are absent. The ack engine applies
  a control packet in one step.
* The pipeline model leaves out stream resets, stream enables, epochs, the
  reservation and the timer arm queues. Its sequences do not wrap.

Decisions
~~~~~~~~~

Writing the models needed the decisions below. Each is now a rule of the
transport protocol or of the receive transport.

* Loading the window marks nothing missing by setting the NAK floor to the
  packet's sequence, not by setting bits in the bitmap. A set bit is
  reported as received in the next ack.
* A give-up moves the NAK floor to the highest sequence and leaves the
  bitmap alone, for the same reason. A resend of an abandoned sequence that
  is still inside the window is accepted once.
* A control packet is compared by epoch first and by control sequence only
  within one epoch.
* The sender maps every sequence that an ack or NAK lists through the range
  from its oldest outstanding descriptor to its next sequence. A stale
  control packet then never touches a freed or reused descriptor. An ack or
  NAK whose highest sequence is newer than the sender's newest is an error
  in the model, and it never occurs while the limit below holds.
* The limit on packets per epoch also protects the highest sequence carried
  in acks and NAKs. At three bits the scaled limit (half the space minus the
  window) leaves no room for a gap, so the runs use at most three packets
  per epoch, which keeps every sequence of an epoch within half the space.
* An ack or NAK acts only on the entries of the data epoch that it names.
  Because every epoch of the block starts at the same sequence, a renewed
  epoch reuses each old sequence number, and the epoch is the only thing
  that tells the entries apart.
* Only a packet arms the watchdog, so a watchdog NAK is sent at most once
  per accepted packet.

Counterexamples
~~~~~~~~~~~~~~~

Each rule above was checked by running the model without it. The table below
gives what the model found in each case.

.. table:: Counterexamples

   ====  =============================================  ===========================================
   No.   Rule removed                                   Trace found
   ====  =============================================  ===========================================
   M1    Window load by the NAK floor                   Sender sends 7 and 0, 7 is delayed, the
                                                        receiver loads at 0 and marks 7, its ack
                                                        lists 7, the sender frees 7 as
                                                        acknowledged
   M2    Give-up by the NAK floor                       A gap is NAKed once, given up by setting
                                                        its bit, and the next ack frees the lost
                                                        packet at the sender as acknowledged
   M3    Epoch first for control packets                The receiver restarts, its control
                                                        sequence starts from 0 again, and an ack
                                                        of the old control epoch with a higher
                                                        sequence is accepted after a newer one
   M4    Packets per epoch within half the space        At six packets per epoch, a duplicated
                                                        stale NAK naming the first sequence is
                                                        read as newer than the sender's newest
   M5    Acks mapped by their own data epoch            Two old-epoch entries, a renewal, the
                                                        abandon rule drops both old entries, new
                                                        sequences 7 and 0 are sent, and a late ack
                                                        of the old epoch naming 0 frees the new
                                                        entry 0, which was never delivered
   P1    Forwarding register                            An update issued four cycles after one of
                                                        the same stream reads the RAM in the cycle
                                                        of that write and loses it
   P2    Hazard on stage 3                              A NAK expiry issued three cycles after a
                                                        packet of its stream reads the state from
                                                        before the packet (the failure of the
                                                        design review)
   P3    Tail pending bit set with a NAK pending        A watchdog expiry on a stream whose NAK is
                                                        already queued is built without the tail
                                                        flag
   ====  =============================================  ===========================================

Directed tests
~~~~~~~~~~~~~~

Each counterexample is a directed test case of a unit testbench. The cases
are described below, each with the testbench and case that run it.

* M1, load marks nothing received. Send sequences S and S+1 of a new epoch,
  drop S, deliver S+1 first, and let the ack-delay timer expire. The ack
  must name S+1 with no received range below it, and a later S inside the
  window must be accepted once. It runs as ``case_m1_load_marks_nothing`` in
  ``bpdc_rx_transport_model_tb``.
* M2, give-up keeps the bitmap. Open a gap of one sequence, let the NAK timer
  expire past the give-up count, then expire the ack timer. The ack must not
  list the abandoned sequence, no further NAK may name it, and a late resend
  of it must be accepted once. It runs as ``case_m2_giveup_keeps_bitmap`` in
  ``bpdc_rx_transport_model_tb``.
* M3, control epoch first. This case belongs to the transmit transport,
  which receives control packets. Accept acks at control sequences 5 and 6
  of one epoch, then one at sequence 0 of a newer epoch, then replay the ack
  at sequence 6 of the old epoch and the ack at sequence 0 of the new one.
  Both replays must be rejected, the second counted as replayed control, and
  neither may free a descriptor. It runs as ``case_replay`` (the part named
  "M3 control epoch first") in ``bpdc_tx_transport_tb``. The descriptor
  check is not made there, because a control packet frees no descriptor
  itself.
* M4, per-epoch limit. Accept sequences 0 and 2^31 - W of one epoch, then
  replay sequence 0 and an ack or NAK whose ack high is 0. Both must be
  rejected (too old at the receiver, ignored at the sender). It runs as
  ``case_m4_epoch_limit`` in ``bpdc_rx_transport_model_tb`` for the
  receiver, and as ``case_model_counterexamples`` in ``bpdc_tx_transport_tb``
  for the sender, where an ack or NAK 2^31 away from the entries frees and
  marks nothing.
* M5, acks by data epoch. After an epoch renewal, hold back the control
  center's ack of the new epoch's sequence 0, then send an ack of the old
  epoch naming sequence 0. The new entry 0 must still be resent by the
  retransmit timeout. It runs as the top-level test ``ack_epoch``, and at
  the unit as ``case_model_counterexamples`` in ``bpdc_tx_transport_tb``.
* P1, forwarding at distance four. Drive a packet and then a NAK expiry of
  the same stream so that the expiry issues exactly four cycles after the
  packet, with no other traffic. The expiry must see the packet's gap. It
  runs as ``case_p1_forward_distance_four`` in
  ``bpdc_rx_transport_model_tb``.
* P2, adjacent packet and expiry. Present a packet that opens a gap and, one
  cycle later, a NAK expiry of the same stream whose NAK count has reached
  the give-up count. The gap must be NAKed and not abandoned. It runs as
  ``case_p2_adjacent_packet_expiry`` in ``bpdc_rx_transport_model_tb``.
* P3, tail after a queued NAK. Hold the control build off with
  ``cfg_epoch_i.epoch_valid`` low, raise a NAK expiry and then an arrival
  expiry on one stream, and release the build. Exactly one NAK must leave,
  and it must carry the tail flag. It runs as
  ``case_p3_tail_after_queued_nak`` in ``bpdc_rx_transport_model_tb``.
