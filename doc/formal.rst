..
   ===========================================================================
   formal.rst : formal proofs of the RTL
   ===========================================================================

Formal proofs
=============

.. sectnum::

Proof setup
-----------

The proofs run SymbiYosys on the RTL at the proof sizes: 4 streams, a
window of 8 and 16 records. Yosys reads the SystemVerilog with read_slang
and with BPDC_NO_SVA defined, so each module's own concurrent assertions
drop out. Each property is written as an immediate assertion in a formal
wrapper (``dv/formal/sby/<unit>_fv.sv``) that instantiates the unit and
constrains its inputs. The same property is written as concurrent SVA in a
bind file (``dv/formal/sby/<unit>_sva.sv``), which a simulation adds to its
file list to check it on every run. ``make formal`` runs every proof and
fails on a failed, undecided or timed-out proof.

Every proof starts with one reset in the first cycle. Every other input is
free in every cycle unless the table below limits or ties it.

.. list-table:: Assumptions of the proofs
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Assumption
   * - Receive transport
     - Stream numbers of packets, stream resets and timer expiries are below
       the stream count. On the watched stream, epochs stay within 2^30 of
       the watched epoch, and sequences of the watched epoch stay within
       2^30 of the watched sequence. This is narrower than the sender's
       limit of 2^31 minus the window per epoch, which allows distances up
       to that limit from a sequence at one end.
   * - Record store
     - Records leave the free list only against a reservation, at most one
       per two cycles. Reference count updates name held records, use deltas
       of -1, +1 and +2, keep the count within 0 to 7, and never meet the
       allocation of their own record. An update may come in every cycle,
       so the aligner's release sweep after a stop, which sends up to two
       releases per ring entry back to back, lies within these assumptions.
   * - Timer wheel
     - The global, slot and timer registers are tied to one configuration
       (L = 5,000 ns, R = 10, P = 500 ns, deadline_ns = 20, horizon_ns =
       100, align_en set from reset). The PHC fraction is zero. The PHC
       holds one value for the first 56 cycles, which covers the start
       search, and then takes any value in a window of 2^17 ns that spans
       the end of second 2^48 - 1, where the seconds carry into bit 32 and
       wrap to 0. Each cycle may therefore step it forward or backward by
       up to eight ring spans. The transport timers are idle.
   * - Transmit transport
     - Destination 0 alone is enabled, with its settled stream. Its frames
       are one word long and committed two cycles after the grant, and none
       is cancelled. The first grant of the watched epoch and sequence
       commits 64 bytes, every other commit 1 to 9,016 bytes but never 64.
       The scheduler takes only an offered class and only while no read is
       in progress. The timer configuration and the watched epoch and
       sequence are held for the trace, and the epoch register changes
       only in the cycle of its write, to any value. Control packets,
       epoch writes, timer expiries and arm grants are free in every cycle.
       The bounded proof takes a RAM read of one cycle (READ_LATENCY of 1),
       where the default build takes four, so that its depth covers whole
       sends. The two unbounded attempts take the default of four, and the
       read data of the ring is cut loose to a free value in every cycle,
       because no property reads frame words.
   * - Retransmit buffer, grant room
     - One destination's buffer alone, at 128 entries, a ring of 2,048
       ring words and the default read latency of four. A grant comes only
       while the buffer's busy output is low and never in the cycle of an
       epoch write, which is the transport's grant rule. It allocates when
       the room output is high and skips otherwise. Frame words and commits
       come only while an entry is filling, with word numbers below 1,127
       and committed lengths of 1 to 9,016 bytes, and any commit may be a
       cancel. The scheduler takes only an offered class. Control packets
       are acks or NAKs with any other field free. The send window is not
       zero, the timer registers are held, and the epoch changes only with
       its write. The ring read data is cut loose.
   * - Receive transport, NAK bound
     - Stream numbers are below the stream count, packets are data packets
       with the peer address tied to zero, and the timer wheel offers only
       receive kinds and holds an expiry on its port until it is taken. The
       timer and epoch registers are tied, with ``epoch_valid`` set and a
       give-up count of 2. Nothing limits the rates of packets, expiries,
       stream resets, arm handshakes or control handshakes, because the
       bound does not count the cycles in which they hold the NAK back.
   * - GHASH engine, lane forwarding
     - Blocks never arrive in three consecutive cycles, and two packet
       starts are at least three cycles apart. A start carries a nonzero
       block count, comes in a cycle without a block and only once the
       previous packet has taken its blocks or is flushed in that cycle.
       Block data, powers, flushes and key commit products are free. The
       crypto unit asserts the same rates on the receive and transmit feeds
       of its two engines (``a_rx_hash_run``, ``a_tx_hash_run``,
       ``a_rx_start_gap``, ``a_tx_start_gap``).
   * - Substitution, read order
     - The record reader's word order, which the unit asserts on its input
       (``a_job_last_on_end``, ``a_source_steady``): a job ends on word 15
       of a record, and only word 0 of a record may change the source.
       Every other input, the configuration included, is free in every
       cycle.
   * - Timer buckets, delivery bound
     - The timer buckets are instantiated with 2 buckets and the shortest
       tick of 16 cycles. The receive port arms its three kinds for the
       four streams and the transmit port the retransmit timer of the two
       destinations, with delays below four rounds, cancels allowed, in any
       cycle. A new timer starts only while no other runs. Both expiry
       ports take every expiry at once.

Properties
----------

The proved properties are listed below. A bounded proof holds for every
trace of the stated number of cycles from reset, and a proof by induction
holds for every trace of any length. Run times are wall-clock times of one
run on a shared machine, and each proof runs with ``make formal`` or with
its own target.

.. list-table:: Proved properties
   :header-rows: 1
   :widths: 30 12 11 9 9 9 20

   * - Property
     - Unit
     - Size
     - Depth
     - Result
     - Run time
     - Make target
   * - Each sequence is delivered at most once between resets of its stream
       (``a_once``)
     - Receive transport
     - 4 streams, window 8
     - Full (induction, depth 6)
     - Pass
     - 34 s
     - ``formal-rx_transport-prove``
   * - A sequence is never delivered once a sequence W or more above it was
       delivered in the same epoch (``a_in_window``)
     - Receive transport
     - 4 streams, window 8
     - Full (induction, depth 6)
     - Pass
     - 34 s
     - ``formal-rx_transport-prove``
   * - Every data packet gets one verdict, five cycles after its handshake,
       for its own stream (``a_verdict_per_packet``, ``a_verdict_stream``)
     - Receive transport
     - 4 streams, window 8
     - Full (induction, depth 6)
     - Pass
     - 34 s
     - ``formal-rx_transport-prove``
   * - Real-time and settled closes each leave in increasing slot time
       (``a_close_order``)
     - Timer wheel
     - 4 streams
     - 110 cycles
     - Pass
     - 83 s
     - ``formal-timer_wheel-bmc``
   * - The same, given that every answer of the slot mapper is a
       well-formed slot (``a_close_order``)
     - Timer wheel
     - 4 streams
     - Full (induction, depth 2)
     - Pass
     - 5 s
     - ``formal-timer_wheel-prove``
   * - A record leaves the free list only when no holder has it, so its
       reference count starts from its own allocation (``a_exclusive``)
     - Record store free list
     - 16 records
     - Full (induction, depth 3)
     - Pass
     - 39 s
     - ``formal-record_store-prove``
   * - A granted reservation never exceeds the records that no holder has
       and no earlier reservation claims (``a_reserve_covered``)
     - Record store free list
     - 16 records
     - Full (induction, depth 3)
     - Pass
     - 39 s
     - ``formal-record_store-prove``
   * - A retransmit entry is freed only by an ack that named its epoch and
       sequence, by the abandon rule or by a give-up
       (``a_freed_by_ack_or_abandon``)
     - Transmit transport
     - 128 entries, ring of 2,048 ring words, window 8
     - 22 cycles
     - Pass
     - 456 s
     - ``formal-tx_transport-bmc``
   * - A freed retransmit entry is never taken for the wire again
       (``a_never_sent_after_free``)
     - Transmit transport
     - 128 entries, ring of 2,048 ring words, window 8
     - 22 cycles
     - Pass
     - 456 s
     - ``formal-tx_transport-bmc``
   * - No allocation takes the slot of a resend descriptor read that is
       still in the RAM (``a_resend_read_not_reused``)
     - Transmit transport
     - 128 entries, ring of 2,048 ring words, window 8
     - 22 cycles
     - Pass
     - 456 s
     - ``formal-tx_transport-bmc``
   * - A NAK queued by a NAK or arrival expiry is handed to the transmit
       path, or its build ends without a packet, within 15 + 12 ×
       NUM_STREAMS counted cycles (63) of the expiry's first offer
       (``a_nak_bound``)
     - Receive transport
     - 4 streams, window 8
     - Full (induction, depth 4)
     - Pass
     - 16 s
     - ``formal-nak_bound-prove``
   * - A due transport timer is sent out within 9 × buckets + 8 × running
       timers cycles (26) of the start of its due tick
       (``a_delivery_bound``)
     - Timer buckets
     - 4 streams, 2 buckets, one running timer
     - 68 cycles
     - Pass
     - 237 s
     - ``formal-tmr_delivery-bmc``

   * - A block is never taken in the cycle that the previous product of
       its lane in the same packet leaves the multiplier, so the lane's
       accumulator needs no bypass (``a_no_forward``)
     - GHASH engine
     - 4-bit block count
     - Full (induction, depth 8)
     - Pass
     - 6 s
     - ``formal-ghash_forward-prove``
   * - No job ends on an anchor word whose previous word came from a record
       (``a_no_reread``)
     - Substitution
     - 4 phasors
     - Full (induction, depth 2)
     - Pass
     - 5 s
     - ``formal-subst_reread-prove``
   * - The words in flight account for every job credit taken, so at most
       five of the eight credits are out and the credit gate never closes
       (``a_job_words``, ``a_job_span``, ``a_credit_idle``)
     - Substitution
     - 4 phasors
     - Full (induction, depth 2)
     - Pass
     - 92 s
     - ``formal-subst_credit-prove``

The three receive transport properties are checked in one run, and so are
the two of the record store, the three of the transmit transport and the
three of the substitution's job credits.

The receive transport proof is a k-induction of depth 6, which covers the
unit's pipeline from the issue to the verdict, so the copies of a stream's
state in the pipeline need no invariant of their own. The invariants proved
with it are listed below.

* Once the watched sequence is delivered, the watched stream's state in the
  state RAM rejects it. The stream is synchronized, and either its epoch is
  newer than the watched epoch by less than 2^30, or it is the watched epoch
  and the watched sequence lies W or more below the highest or has its
  bitmap bit set.
* Once a sequence W or more above the watched sequence is delivered in the
  watched epoch, the state lies past the watched sequence. Its epoch is
  newer, or the watched sequence lies W or more below the highest.
* No reset of the watched stream waits in the reset queue or in a pipeline
  stage while a watched packet or a watched verdict is counted.
* An accepted verdict of the watched stream finds its packet in the state
  RAM, because the packet's own write comes one cycle before it.
* While the watched stream is synchronized, its epoch lies within 2^30 of the
  watched epoch, and in the watched epoch its highest sequence lies within
  2^30 of the watched sequence. Both follow from the assumptions on packets.
* Queued and staged stream numbers are below the stream count, the queues'
  pointers agree with their counts, each pipeline stage holds the packet of
  the wrapper's matching entry, and the state sweep after reset runs with an
  empty pipeline and no watch.

The first two and the fifth rest on the proof's limit of 2^30 on
distances. The corner-case testbench of the receive transport drives sequences more than
2^31 apart in one epoch, where serial comparison no longer orders them, so
the first two invariants are not in the bind file.

The record store proof is a k-induction of depth 3. Its invariants say that
the free list's head, tail and count agree, that the reservation count
equals the free count minus the outstanding reservations, and that the
records no holder has are exactly those on the list, popped in the last
cycle or pushed by a release in this cycle, each once. Every held record's
count in the count RAM, or in the update or allocation in flight, equals
the wrapper's model count. A record whose count reaches zero is therefore
pushed onto the free list in the next cycle, and a record is never handed
out twice, at any depth.

The NAK bound counts the cycles that the receive transport chapter names,
so the proof needs no rates from its neighbours. The wrapper follows one
NAK or arrival expiry of a watched stream, chosen by the solver, through
the take, the pipeline, the request queue and the build, and reads the
unit's own pipeline registers, request queues and state RAM to do so. Only
the NAK queue lies ahead of the watched request, because no ack is built
while a NAK waits. The induction rests on invariants proved with it: the two
request queues and the build in flight hold exactly the pending bits set in
the state RAM, every
copy of a stream's state in the pipeline agrees with the RAM on those bits,
two stages never hold one stream, and the age of the build in flight
matches the stage or the range extraction step it is in. The first of these
is also the reason neither request queue overflows. A copy of the unit
whose range extraction may take a fifth step fails the proof.

The timer delivery bound of the timer wheel chapter is 9 × 1,024 + 8 × 14
cycles at the proof size, far beyond any depth a bounded proof reaches. Its
wrapper therefore sets the bucket count of the timer buckets to 2 and lets
one timer run at a time, so the bound is 26 cycles. The clearing sweep takes
16 cycles, so a depth of 68 covers twice the bound after it. Arms, re-arms
and cancels are free in every cycle, including those that remove the entry
under the walk's cursor. The wrapper follows one timer chosen by the
solver, and only the low 6 bits of the tick are compared, which is enough
because every delay is below 8 ticks.

A watched stream, epoch and sequence are chosen by the solver and held for
the whole trace, so the receive transport's properties cover every stream
and sequence. A stream reset ends the watch, because the unit may then
accept the same packet again. A reset request can wait behind three others
for up to four cycles each, so the verdicts of packets of that stream taken
before the request or within 16 cycles after it do not count.

The transmit transport proof watches one entry, the first grant of a
watched epoch and sequence that the solver chooses. It is the only entry of
64 bytes, so a taken offer of that length is a send of it. The ports do not
say which entry an abandon or a give-up takes, so the wrapper reads the free
of the watched slot and its cause from destination 0's buffer, and checks
the ack against the control packets taken at the port. Any number of acks
and NAKs with any ranges, epoch writes and timer expiries may arrive in a
trace. The first free of the watched entry is reached at cycle 12 by the
abandon rule and by a give-up and at cycle 17 by an ack, and a resend of it
at cycle 21, because the writes of the held header words after each
commit come before the first send.

The timer wheel's slot mapper needs about 40 cycles after reset for its
derived constants. The start search and the first steps of the trackers
take about 45 cycles more, so the first close leaves near cycle 88. A depth
of 110 leaves room for a second close of each kind after PHC steps in both
directions. The mapper's products on a free PHC sample are too hard for the
solver at this depth, which is why the PHC holds still until the start
search has sampled it.

The start search finds slot index 5 of its base period, so the depth of 110
covers the closes of indices 5 and 6 of each kind with their handshakes,
the tracker's step to index 7, PHC steps in both directions in every cycle
after the start, the PHC's own wrap of the seconds and the order of the two
kinds. It does not cover the wrap of the slot index at the end of a base
period, a tracker's carry into the next second, a ring jump or any other
configuration or start value.

The close order is also proved for every depth by a k-induction of depth 2
(``formal-timer_wheel-prove``), which takes the slot mapper's answers as
given. Seconds in this paragraph and the list below are counted from
2^48 - 2, so second 2 is second 0 after the wrap. Every answer is taken to
be a well-formed slot of the configuration in second 2 or earlier. Its index is below the rate, its offset is the
index times the period, its base lies inside the second, and its slot time
is the base plus the offset. The mapper's own testbench compares every
output with an integer model, so this contract is checked in simulation
and is not proved. The invariants proved with it are listed below.

* A running tracker holds a well-formed slot in second 3 or earlier. Its
  step registers hold the next index and base, and its slot time, close
  time and PHC compare agree with its slot. A due tracker's close time
  lies in second 2 or earlier.
* A tracker holds a slot after the last slot its kind closed, or that same
  slot while it steps away from it.
* An offered close is the slot that its tracker holds, and that tracker is
  ready.
* One search runs at a time, through the back step and the mapper, and the
  tracker it restarts waits ready with no close offered. The start search
  runs only before the first close, with both trackers idle.
* A restart by a ring jump loads a slot no earlier than the tracker's next
  slot.
* The mapper's derived constants stay valid once alignment is on.

The restart rule did not hold at first. The restart search samples the PHC
two cycles after the jump flag's own sample, and a PHC step back in between
restarted the real-time tracker at slots that had closed already. The timer
wheel now keeps the tracker's next slot in that case, and
``test-timer_wheel`` checks it in simulation. A copy of the unit
without that check fails the induction.

The multiplier takes four cycles, and the engine moves to the next of its
four lanes with every block. A lane's product therefore meets the lane's
next block only when five blocks arrive in consecutive cycles, or when two
starts within three cycles bring the one-bit packet tag back to its value.
Both are outside the contract, and the proof fails on a copy of the wrapper
that drops either assumption. The engine read its accumulator through a
bypass for this case, which the proof showed to be dead, so the bypass was
removed and the property is now an assertion of the engine.

The substitution property was a cover point that no test reached. A job's
last word is word 15 of its record, and only word 0 may follow a word of
another source, so the last word of a job always has the source of the word
before it. An anchor read after a record is reached inside a job, where it
is the normal order, and the cover run shows it. The proof fails its
induction step on a copy of the wrapper without the source rule.

The substitution's job credit gate (``job_credit_q``) never acts at the
built sizes. A record's job takes a credit with its word 0 and returns it
when word 15 leaves on ``sub_o``, and its words in between sit in the
pipeline, in the output queue of 64 words, or among the words already
emitted or already sent. So at most (64 + 2 × 15) / 16 = 5 jobs hold
credits, of the 8 places of the output stage's job queue. The proof takes
two helper invariants, proved with it: the words in flight and the words in
the output queue never exceed its 64 places (``a_words_room``), and
``in_flight_q`` is at least the number of valid flags from the emit
register to the push into the output queue (``a_in_flight``). The
induction step fails at depth 2 on a copy of the wrapper without the
second helper. By reasoning, no depth would close it, because a start
state with more words in the pipeline than ``in_flight_q`` counts keeps
that difference in every step, and the count wraps when the pipeline
drains.
The concurrent form of ``a_job_words`` and ``a_job_span`` is in the unit,
and the bind file ``bpdc_subst_credit_sva.sv`` holds those of
``a_credit_idle`` and the two helpers.

Both substitution proofs run at four streams. The SECDED decoder of the
anchor copies is replaced in them by a stand-in whose outputs are free in
every cycle (``bpdc_secded_dec_free.sv``), because the proof front end
does not read the real decoder's one-hot test. Neither property depends on
a decoded value, and a property that holds with free outputs holds with
the real decoder.

Covers
------

Every proof has a cover task, which shows that the situations its
assertions look for are reachable from reset under the proof's
assumptions. A cover that is not reached fails ``make formal``, because the
proof would then be empty. The cover runs are listed below.

.. list-table:: Cover runs
   :header-rows: 1
   :widths: 40 12 48

   * - Make target
     - Run time
     - Result
   * - ``formal-rx_transport-cover``
     - 14 s
     - Pass, both covers reached at cycle 14
   * - ``formal-timer_wheel-cover``
     - 132 s
     - Pass. A second real-time close after a backward and after a forward
       PHC step is reached at cycle 101, and the same for a settled close at
       cycle 103. The run takes the slot mapper's contract as given, so the
       contract of the induction keeps these traces.
   * - ``formal-record_store-cover``
     - 4 s
     - Pass, covers reached at cycles 20 and 21
   * - ``formal-nak_bound-cover``
     - 157 s
     - Pass. A watched NAK is handed over at cycle 20, and a watched
       request is issued after two or more other builds at cycle 26
   * - ``formal-tmr_delivery-cover``
     - 81 s
     - Pass. A timer is sent out at cycle 37, and one that waited a quarter
       of the bound or more at cycle 39
   * - ``formal-ghash_forward-cover``
     - 6 s
     - Pass. A block is taken while a product leaves the multiplier, and
       so is the second of two blocks in consecutive cycles, at cycle 6
   * - ``formal-subst_reread-cover``
     - 8 s
     - Pass. A job that ends on an anchor word, and an anchor word taken
       right after a record word, at cycle 2
   * - ``formal-subst_credit-cover``
     - 18 s
     - Pass. One credit out at cycle 3 and two at cycle 19
   * - ``formal-tx_transport-cover``
     - 138 s
     - Pass. The watched entry freed by the abandon rule and by a give-up
       at cycle 12 and by an ack at cycle 17, and taken a second time at
       cycle 21
   * - ``formal-retx_room-cover``
     - 1 s
     - Pass, an allocation at cycle 2. The run is outside ``make formal``
       with its undecided proof.

A forward step counts when the PHC moves by more than one period in one
cycle. The first runs of the timer wheel proof left the configuration and
the PHC free and stopped at 64 cycles, before any close, so they checked
nothing.

The first runs of the receive transport proof failed on the wrapper, not on
the unit. A stream reset wider than the build's stream count reset a stream
that the wrapper did not clear, and a packet taken before a reset request
was counted after the reset. Both were fixed in the wrapper.

The first runs of the transmit transport proof with acks, NAKs, abandons
and epoch writes failed at cycle 12 on the unit. An ack of the current
epoch for sequence 2^32 − 1 freed the newest entry of the old epoch, which
no ack had named. The ack engine now keeps each epoch's spans on that
epoch's entries. The next run failed at cycle 17 on the wrapper, which did
not count an ack taken before the watched grant that the ack engine applied
after it.

Bind files in simulation
------------------------

The unit test targets compile each unit's bind file with its testbench, so
every run of ``test-rx_transport``, ``test-timer_wheel``,
``test-record_store`` and ``test-subst`` checks the concurrent
form of the properties. The record store's bind file also holds the
induction's invariants on the free list's span, the reservation count, the
conservation of records and the count of each update
(``a_list_span``, ``a_avail_reserved``, ``a_conserved``,
``a_count_agrees``). The receive transport's bind file also checks that an
accepted verdict follows the write of a state that holds its packet
(``a_verdict_written``). The timer wheel's bind file also checks that an
offered close is the slot its ready tracker holds and that a ready tracker
holds a slot after the last one its kind closed (``a_offered_held``,
``a_rt_ahead``, ``a_st_ahead``). The substitution's bind file holds the
job credit proof's two helpers and ``a_credit_idle``. The
transmit transport's two bind files are compiled into every top-level test
instead. The first keeps the words of every stored entry, matches each
frame read for the wire against them, and fails when every entry with
those words had its ack taken more than 128 cycles before the take (four
queued control packets and its own, at most 25 cycles each). A read that
ends in a cut beat sends nothing and is not matched. The second is
bound into each destination's retransmit buffer and holds the three proved
properties for every slot. It keeps the epoch and sequence of each slot's
entry and whether an ack taken into the buffer's queue named it, counting
the last eight acks taken before the allocation, which may still wait in
the queue. It fails
when a live entry is freed without such an ack over a sent entry, an
abandon at drop, a give-up at the tail or a cancel
(``a_freed_by_ack_or_abandon``). It also keeps the descriptor committed for
each slot, and fails when a take is not of a live entry or carries another
descriptor than the one committed for the entry in its slot
(``a_never_sent_after_free``). It follows every resend descriptor read
from its issue to its load, and fails when an allocation takes the slot of
one (``a_resend_read_not_reused``). A failed assertion fails the run.

The NAK bound's bind file is compiled into the receive transport's unit
test and every top-level test, and the timer delivery bound's bind file
into the timer wheel's unit tests and every top-level test. The NAK bound
in simulation follows every NAK request, not one watched stream, counts the
same cycles as the proof, and takes the bound of the build's stream count.
The timer delivery bound follows every running timer, takes the 1,024
buckets and 3 × NUM_STREAMS + 2 timers of the build, and does not count the
cycles in which the walk waits for room in a full expiry queue, because the
bound assumes that each expiry port takes its expiry at once. It is checked
only while the tick is at least the bound divided by the bucket count.

The NAK bound's bind file also holds the NAK bound to the wire of the
receive transport chapter, bound into the top level and so checked in every
top-level test. It follows every NAK from the take of its expiry through the
request queue, the build and the control port, then through the transmit
path's control queues to the cycle in which the scheduler starts its frame,
and adds the crossing to the MAC port as the fixed term X. It fails when a
NAK has waited longer than W with one lead window for each window of the
control hold or lead hold in its wait (receive transport chapter, section
NAK bound to the wire), at least one (``a_nak_wire_bound``), and when NAK
frames start in another order than their handshakes on the control port
(``a_nak_wire_order``). It also fails when any ack or NAK frame starts out
of the order of the handshakes (``a_ctl_wire_order``). A packet dropped at
its tag, because its key phase holds no key, leaves the checks. It does not count the cycles in which a NAK
waits in the request queue while the receive pipeline takes other work,
the cycles in which the MAC port is held (sampled on the core clock) and
those in which the MAC side is in reset. At the end of a run it prints the
number of NAKs followed and the longest wait.

The results of the targets with the bind files are given below.

.. list-table:: Unit test targets with the bind files
   :header-rows: 1
   :widths: 30 20 50

   * - Make target
     - Runs
     - Result
   * - ``test-rx_transport``
     - 13
     - 74090 passed, 0 failed
   * - ``test-timer_wheel``
     - 8
     - 3765946 passed, 0 failed
   * - ``test-record_store``
     - 4
     - 76 passed, 0 failed
   * - ``test-subst``
     - 4
     - 72 passed, 0 failed
   * - ``test-tx_transport``
     - 6, the sixth with the second bind file
     - 36426 passed, 0 failed (6 in the sixth run)

The close order in the bind file restarts while align_en is 0. When
alignment is switched on again, the trackers start at the first slot whose
real-time close time is later than the PHC, and after a change of the slot
registers that slot can lie before the last slot closed earlier. The timer
wheel testbench does this with seed 2. The proof holds align_en set, so
its property is the same.

Mutant equivalence
------------------

A surviving mutant whose change lies in a reset value or in a state that is
never reached is proved equivalent from reset. ``make mutant-equiv`` writes
the mutated copy of the row's file, renames its module with a ``_mutant``
suffix, and runs a miter of the original and the copy on the same inputs.
The miter starts with one reset, after which the reset may come again at
any time, and registers without a reset power up alike in both copies.
Every output is asserted equal, together with a state relation that makes
the proof inductive. The rows proved this way are listed below.

.. list-table:: Mutant equivalence proofs
   :header-rows: 1
   :widths: 8 42 14 12 24

   * - Row
     - State relation
     - Depth
     - Run time
     - Make target
   * - 23
     - Every register of the MAC transmit side equal, but for the frame end
       flag, which may differ only while the end beat register holds zero
     - k-induction, 2
     - 1 s
     - ``mutant-equiv-23``
   * - 31
     - Every register of the GHASH engine and its multiplier equal, but for
       the flush flag, which may differ only while no packet is open
     - k-induction, 2
     - 246 s
     - ``mutant-equiv-31``

``make mutants`` runs these proofs before the rows. The netlist of each
surviving row's mutated module can also be checked against the RTL from one
reset with ``make mutant-netlist-N`` (rows 31 and 42), outside CI. Neither
is decided there (Tools, section Mutant netlists).

Not proved
----------

The properties below are required at the proof sizes and are not yet in
``make formal``.

* The retransmit rule beyond 22 cycles, and at the default read latency of
  four. Two unbounded attempts were run at the proof size with the RAMs at
  a read latency of four, and neither decides, so the proof in ``make
  formal`` stays bounded. PDR (``formal-tx_transport-pdr``) reached frame
  12 and was stopped by the limit of 2,400 s. k-induction at depth 8
  (``formal-tx_transport-prove``) passes its base case and fails its
  induction step on ``a_freed_by_ack_or_abandon``, from a state that no
  trace from reset reaches (1,157 s). The invariants that would close it,
  over the descriptor RAMs and their read pipelines, the offer registers and
  the ack engine's queue and spans, are not written. Both attempts are
  outside ``make formal``.

  The bounded proof takes a RAM read of one cycle. Its 22 cycles cover
  reset, the first epoch write and grants, commits two cycles after each
  grant and the writes of their held header words, first sends and resends
  through the alternating descriptor port,
  three steps of the abandon walk (three cycles each), two ack packets
  through the ack engine (seven cycles or more each) and timer expiries up
  to a give-up. The watched entry is first freed at cycle 12 and resent at
  cycle 21. They do not cover a wrap of the ring, which holds at least
  seven maximum frames, so no read is cut in the proof, a full ack queue,
  which needs four packets queued
  behind a fifth, the reuse of a table slot, which needs TX_ENTRIES (128)
  allocations, or any cycle in which a descriptor or base read is in the
  RAM for more than one cycle, as it is at the default latency of four. A
  send of an old descriptor from a reused slot is checked by the sixth run
  of ``test-tx_transport`` and, in every top-level test, by
  ``a_never_sent_after_free`` of the second bind file. Reads in flight at
  the default latency are checked in the four-cycle run of
  ``test-tx_transport`` and in every top-level test by the buffer's own
  assertions that no allocation meets a resend read in flight
  (``a_resend_read_current``) and that each base the walk takes belongs to
  drop's slot (``a_base_of_drop``), and in every top-level test also by
  ``a_resend_read_not_reused`` of the bind file.
* A settled grant always finds a free descriptor and one maximum frame of
  ring room, so that no grant is skipped (``a_grant_room`` in
  ``dv/formal/sby/bpdc_retx_room_fv.sv``). The proof takes one
  destination's retransmit buffer with the transport's grant rule as its
  input contract (Proof setup). k-induction at depth 12
  (``formal-retx_room-prove``, 108 s) passes its base case and fails its
  induction step on ``a_grant_room``. In the failing state the walk is
  idle while drop stands 14 entries ahead of a stopped tail, and the ring
  tail register stands 124 ring words ahead of the ring head. By reasoning
  no run from reset reaches that state. The pointer order, which the
  wrapper proves alongside as helper assertions, does not close it. PDR
  (``formal-retx_room-pdr``) reached frame 75 undecided and was stopped at
  the 2,400 s limit of the formal targets. The invariants that
  would close the proof are not written. They must relate the base RAM's
  words from the tail to the head to the ring head and the ring tail
  register, and bound how far the ring tail register and the tail lag
  behind drop when the walk of the abandon rule ends. Because a full ring
  and an empty one give the same 11-bit difference, these relations need
  a count of ring words wider than the ring address, for example a count
  of committed words and each entry's start in that count, kept in the
  wrapper, with the base reads in flight carried alongside. The skip path
  therefore stays in the RTL, and its cover point stays unreached.
* The delivery bound of the transport timers at 1,024 buckets and 14
  timers, where it is 9,328 cycles, beyond any depth a bounded proof
  reaches, and on the reduced wheel with more than one running timer.
  Bounded runs with 2, 3 and 4 running timers (bounds of 34, 42 and 50
  cycles) stopped in the first frames in which the bound could be broken
  and did not finish within the time limit. Every simulation checks the
  bound at the build's size with the bind file.
* Close order without the slot mapper's contract beyond 110 cycles, and
  across a ring jump. The jump search reloads the trackers about 35 cycles
  after it starts, beyond the bounded proof's depth, and the induction
  takes the mapper's answer as given. Both proofs hold one slot
  configuration. Other configurations are checked only in simulation, by
  the timer wheel testbenches with the bind file.
