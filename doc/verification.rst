..
   ===========================================================================
   verification.rst : top-level testbench and test plan
   ===========================================================================

#######################
Bhilai-PDC verification
#######################

.. sectnum::

Testbench
=========

The top-level testbench ``bpdc_tb`` drives every port of ``bpdc_top`` with
tasks and is directed by a Python process. The Python side holds the network
peers and the one transaction-level reference model of the block. A DPI-C
bridge starts it as a child process and exchanges one line per message with
it, so the peers react to the block's acks, NAKs and frames in simulated
time. The same testbench runs in the simulator for the tests and under
Verilator for line, branch and cover point coverage.

The parts of the environment are listed below.

.. table:: Parts of the top-level environment

   ==============================  ===================================================
   File                            Contents
   ==============================  ===================================================
   dv/tb/bpdc_tb.sv                Clocks, resets, APB master, MAC receive and transmit
                                   models, port checks, monitors, director loop
   dv/tb/bpdc_bridge.c             Child process, line protocol, egress capture file
   dv/model/bpdc_model.py          Formats, sealing, slot arithmetic, reference model
   dv/model/bpdc_peer.py           Bridge client, stations, lossy channel, control
                                   centers, capture decode
   dv/model/bpdc_subst_model.py    Float64 model of extrapolation and interpolation
   dv/tests/bpdc_tests.py          Top-level tests and the bench they share, and the
                                   dispatcher that also finds the tests of every
                                   ``bpdc_tests_*.py`` beside it
   dv/tests/bpdc_tests_gcm.py      Top-level tests of sealing and rekeying
   dv/tests/bpdc_tests_subst.py    Substitution tests
   dv/tests/bpdc_tests_*.py        The other top-level tests by topic: settled
                                   stream, line rate, transmit and receive
                                   corners, slot closes, resets, NAK order,
                                   restart, held resends and time
   dv/model/bpdc_settled.py        Settled stream sender rules and peers
   dv/tests/bpdc_subst_cases.py    Generator of the substitution accuracy cases
   dv/tests/bpdc_selftest.py       Checks of the model's formats and arithmetic
   dv/tests/cases/                 Slot mapping vectors, record time offsets,
                                   substitution jobs and the cipher unit cases
   dv/tests/gen_gcm_cases.py       Generator of the cipher unit cases
   dv/unit/crypto/bpdc_gcm_tb.sv   Cipher unit testbench, with its make include
                                   ``gcm.mk``
   dv/tb/top.mk                    Test targets in the simulator
   dv/tb/verilator.mk              Coverage build and runs
   ==============================  ===================================================

Clocks and resets
-----------------

The core clock runs at 480 MHz (periods of 2,083 ps, as alternating halves
of 1,042 and 1,041 ps) and the MAC clock at 156.25 MHz. Each starts at a
phase taken from the seed, so the two are unrelated. Both resets are held
for 16 core cycles at time zero. A reset of the core domain, the MAC domain
or both can be asserted at any time for a chosen number of core cycles. It
runs beside the director loop, so an APB access can wait through the reset,
and a receive frame queued during a MAC reset starts in the first MAC cycle
after it.

The DUT starts from a random state. In the simulator every register of
``bpdc_top`` starts at a random two-state value taken from the seed. Under
Verilator the coverage runs start every variable at zero
(``+verilator+rand+reset+0``).

The testbench gives the top a power-on reset. The two reset synchronizers
(``u_rst_sync_core`` and ``u_rst_sync_mac``) and the 48 release registers
of the units (``u_rst_hop``, ``u_rst_mid`` and ``u_rst_stage`` of each
``g_rst_unit``)
are forced high at time zero and
released at 1 ps, when both reset pins fall. Every asynchronous reset net of
the top therefore falls at 1 ps and clears its loads before the first clock
edge, as the reset level would hold them in silicon. Without the force, a
flop of the reset tree that started at 0 gave its loads no falling edge, and
an assertion read their start values at the first clock edge. The count of
release registers is written into the testbench, which stops at time zero
when the top's count differs.
The gate-level runs leave the force out, because the netlist names its flops
differently and starts from X. The top-level Verilator build is made without
``--x-initial-edge``, which ran every clocked assertion at time 0, before
the resets fell.

``make test-top-rand`` runs bringup, reset_core, reset_mac, settled_frames,
latency and host_tx at each seed of ``TOP_RAND_SEEDS`` (1 to 6) from a
random start state, in the simulator (``toprand-seedN-NAME``) and under
Verilator with ``+verilator+rand+reset+2`` (``vlrand-seedN-NAME``), outside
CI. All 72 runs pass (commit c79c6f4). Before the power-on reset, the 6
simulator runs at seed 5 and all 36 Verilator runs failed on such an
assertion.
``make test-top-x`` runs bringup, reset_core and settled_frames in four states from X with
no random start, so an assertion that reads a flop left unknown by reset
fires.

Port models
-----------

The models attached to the ports are described below.

.. table:: Port models

   ===============  ===========================================================
   Model            Behaviour
   ===============  ===========================================================
   APB master       Setup and access phases on the core clock, ``pstrb_i`` of
                    ``4'b1111`` unless a test gives other strobes. The access
                    phase lasts until ``pready_o`` is high, so wait states of
                    any length are taken. Returns the read data, PSLVERR and
                    the completing cycle. An access outside reset must take
                    exactly one wait state, except a CTRL write, which can
                    run the span check for longer. An access that waits
                    more than 4,096 cycles fails the test.
   MAC receive      Frames in lane order at one beat per MAC cycle, never
                    faster than 10 Gb/s. Each frame occupies its length plus
                    24 bytes (FCS, preamble and 12 bytes of idle) on the wire,
                    so queued frames arrive at exactly the line rate with the
                    minimum gap. A chosen gap in beats can replace this.
                    ``rx_tuser_i`` can be set on the last beat. A MAC reset
                    cuts the frame in progress. The core cycle of the MAC
                    edge that takes each frame's last beat is reported.
   MAC transmit     ``tx_tready_i`` always high, high with a chosen
                    percentage, or low for a chosen number of MAC cycles.
                    Each frame is captured with the core cycle of its first
                    accepted beat.
   Port checks      ``tx_tvalid_o`` known outside MAC reset, no X on kept
                    bytes, no beat withdrawn or changed while stalled, no APB
                    transfer completed during core reset, no X read data.
   Monitors         Every change of ``irq_o`` and every rising edge of
                    ``pps_o`` are reported with their cycle.
   Watchdog         The test fails at ``+max_cycles`` core cycles (20,000,000
                    unless given).
   ===============  ===========================================================

Bridge protocol
---------------

Python directs the test and the testbench executes. Each message is one line
of words separated by spaces. Addresses and data are hexadecimal, every other
number is decimal. The messages from Python are given below.

.. table:: Messages from the Python side

   ==================================  ============================================
   Message                             Action of the testbench
   ==================================  ============================================
   ``WAIT n``                          Run n core cycles, then answer ``NOW``
   ``RX hex [err [gap]]``              Queue a receive frame. err sets
                                       ``rx_tuser_i`` on its last beat, gap gives
                                       the idle beats after it
   ``APBW addr data [strb]``           APB write, answered by ``APBW``
   ``APBR addr``                       APB read, answered by ``APBR``
   ``RESET core|mac|both cycles``      Assert the reset for that many core cycles
   ``RESET which cycles beat``         The same once an open transmit frame has
                                       beat beats taken, answered by ``NOW``
                                       with the cycle after which it starts
   ``TREADY always|random P|stall N``  Ready always, P percent of MAC cycles, or
                                       low for N MAC cycles and then as before
   ``TREADY stall N beat``             The stall once an open transmit frame has
                                       beat beats taken, answered by ``NOW``
   ``DONE pass|fail text``             Print text as the final line and end
   ==================================  ============================================

The messages to Python are given below. ``TX``, ``IRQ``, ``PPS`` and
``RXEND`` can arrive at any time, and the Python side reads them on a thread
of their own so that the testbench never blocks on a full pipe.

.. table:: Messages to the Python side

   ==================================  ============================================
   Message                             Meaning
   ==================================  ============================================
   ``NOW cycle``                       Answer to ``WAIT``
   ``TX cycle hex abort last shown``   Transmit frame, core cycles of its first
                                       and last beats, abort set by
                                       ``tx_tuser_o``, and the cycle in which
                                       the last beat was first presented
   ``APBR addr data err cycle``        Read result and the completing cycle
   ``APBW addr err cycle``             Write result and the completing cycle
   ``IRQ level cycle``                 ``irq_o`` changed
   ``PPS cycle``                       ``pps_o`` rose
   ``RXEND cycle cut``                 A queued receive frame left the MAC model,
                                       in queue order. cycle is the core cycle of
                                       the edge that took its last beat, and cut
                                       is 1 if a MAC reset cut it
   ==================================  ============================================

The bridge also writes every frame that is not aborted into a pcap file with
nanosecond stamps of simulated time.

Reference model
===============

The model follows the block through the same register writes and input
packets, and through every slot close that the PHC passes. It predicts the
receive verdict of each packet, the placement of each record, each real-time
frame with its segments, sequence numbers and records, the PSLVERR of each
write and the counters. It is written from the specification and reads
nothing from the RTL.

The model covers the parts listed below.

.. table:: Coverage of the model

   ======================  ====================================================
   Part                    Rules modelled
   ======================  ====================================================
   Receive checks          Direction, count and length, key slot, clear-text
                           mode, key phase, and the tag, opened by the
                           cryptography package
   Control packets         Replay rule of the transmit transport per
                           destination
   Receive transport       Synchronized bit, epochs, serial-number window,
                           duplicates, too-old packets, disabled streams,
                           record reservation
   Slot mapping            Base periods, rounding half-way to the later slot,
                           period with a rounded-up fraction, off-nominal flag
   Aligner                 Future, past and ring limits, duplicates, late
                           records, close order with the real-time close first
                           on a tie, draining, release of every slot entry at
                           a stop and an enable refused while the test sees
                           the release sweep in STATUS
   Control timers          Due cycles of each stream's acks and NAKs from the
                           cycles of its accepted packets, by the arming rules
                           of the receive transport, within one tick
   Substitution            Measured, held, extrapolated and no-data records
                           with their words, in the real-time stream.
                           Interpolated and extrapolated records in the
                           settled stream. Poison and corrected errors from
                           ECC_INJECT
   Output builder          Segment size from the MTU with the IPv6 header, lead
                           size, segment headers, copies per destination
   Transmit                Destination stream numbers, sequences restarting at
                           each epoch write, sealing with the key of the
                           destination's phase, copies with no key dropped and
                           counted, IPv4 and IPv6 headers, checksums
   Registers               Slot rules, shaping writes while aligned, stream
                           enable rules, key staging and commits, key phases of
                           destinations and streams, read-only and unmapped
                           addresses
   ======================  ====================================================

The model also holds the PHC as seen from the testbench. Every test sets the
PHC 20 µs before a second and takes the rising edge of ``pps_o`` as the
exact cycle of the next second. Deadlines, ingress stamps and egress stamps
are then predicted in core cycles. The tests set the PHC to second 0 unless
the environment variable ``BPDC_PHC_SEC`` gives another, and ptp_time covers
the seconds of a real PTP time.

Where the specification leaves a choice, the model takes the reading that a
user of the block would expect and marks it in the source as a model reading.
The readings are listed below.

.. table:: Readings of the specification in the model

   ==============================  ==================================================
   Question                        Reading
   ==============================  ==================================================
   Rate field of the segment       Reports per second, as the block interface states
   header
   Direction field of the nonce    The 16-bit field holds 1 for the block's packets
   Anchors when ALIGN_EN falls     Kept, since only the events of the holder table
                                   release them
   Slot entries when ALIGN_EN      Released, as the sweep at the stop releases
   falls                           them before an enable is taken
   Sequence of a copy with no key  Taken and skipped, so tests of that case compare
                                   sequences only for increase
   ==============================  ==================================================

Peers
-----

Sealed operation is the normal mode of the tests. At bring-up the bench
stages a key for every enabled stream and for each destination, commits it
in phase 0 and polls KEY_STATUS until BUSY is clear, and CTRL.CLEAR stays 0.
Keys are drawn from the seed. Only the tests of clear-text mode
(``clear_refused`` and ``sealed``) set CTRL.CLEAR.

A station seals its records with its own epoch and sequence in the key phase
it is given, keeps every packet it sent, and answers each NAK at once by
resending the sequences it lists, and with the tail flag every sequence
after ack high. A channel between the stations and the port can drop,
duplicate and reorder packets with seeded probabilities. Resends go straight
to the port. Every intact packet that reaches the port, resends included, is
also handed to the model with the cycle in which the port takes its last
beat, and the model takes it at the PHC of that cycle, after every close due
by then. A packet cut by a MAC reset, or still on the wire when the model is
reset, is not taken. A control center collects the block's packets addressed
to it and sends sealed acks and NAKs of its own. Every packet the block
sends is opened by its peer with the key of the phase its header names, and
a tag that does not check fails the test. Each peer keeps the keys its
phases held before, so a packet sealed before a rekey still opens.

The bench advances simulated time in steps that end at each slot close the
model predicts. The tests keep a margin of at least 1 µs between a packet's
last beat, or a register write, and a close, except the deadline tests. These
put a packet or a write inside the window of section Records at a close of
the specification's aligner chapter, or of section Events at a slot close of
the block interface. There the model holds its closes until the block's
counters or frames show the side that the block took, and takes the event on
that side. Outside the window the model takes the side that the rule gives,
and a block that took the other fails the test.

Comparison
----------

Egress frames are compared as tshark decodes them from the capture file
(``-T fields`` with the UDP payload and the checksum status), never from the
bytes the testbench saw. Each payload is opened with the key that the model
predicts for it. The transport header, segment header and records are
parsed from the opened payload in Python and compared field by field with
the model's prediction. Register readbacks and counters are compared with the
model's values through APB.

Test plan
=========

Each top-level test is one simulation with one seed. The tests below form
the default set of ``make test-top``. The status gives the last result
against the RTL. Section Results gives the measured figures and the reason
of each failure.

.. table:: Top-level tests

   ====================  =======================  ==============================================  ==========
   Feature               Test                     Checked                                         Status
   ====================  =======================  ==============================================  ==========
   Model arithmetic      model                    Header, record and segment layouts, sealing     passes
                                                  helpers, slot vectors, receive rules,
                                                  substitution arithmetic and settled codes
   Registers             bringup                  Build and reset values, PSLVERR cases, span,    passes
                                                  PHC set and snapshot, W1C bits, readbacks
   Alignment, hold-last  align_hold               Eight slots, 16 streams, missing records held   passes
                                                  or no data, every record and counter
   Ingress framing       ingress_ip               IPv4, IPv6 and VLAN-tagged stations             passes
   Checksums             checksums                Bad IPv4 header and UDP checksums dropped and   passes
                                                  counted
   MAC errors            mac_errors               ``rx_tuser_i`` frames dropped and counted       passes
   Clear-text mode       clear_refused            Clear packets refused while the mode is off,    passes
                                                  then accepted, and the block's packets clear
   Clear-text mode       sealed                   Sealed and clear packets side by side in        passes
                                                  clear-text mode, no key in the phase named
                                                  (CNT_CR_NO_KEY), a key the block does not hold
                                                  (CNT_CR_AUTH_FAIL), a commit to a slot past
                                                  the last refused
   Recovery              nak_resend               NAK for a lost packet, its ranges and flags,    passes
                                                  resend in time for the deadline, ack
   Lossy channel         lossy                    8 % loss, 5 % duplicates, reordering, resends   passes
                                                  on NAK, every record of eight slots
   Host receive          host_rx                  Host and PTP frames, contents, class, ingress   passes
                                                  stamps within -10 to +23 ns, interrupt
   Host transmit         host_tx                  Host frames on the wire, egress stamps within   passes
                                                  12 ns, sequence ID and message type
   Slot mapping          slot_map                 10, 25, 50, 60, 120 and 240 per 1 ms base,      passes
                                                  off-nominal offsets, base period ends
   Late records          late_past                Late, past-horizon and future records           passes
   Duplicates            duplicates               Transport and aligner duplicates                passes
   Draining              stream_drain             Disable in traffic, early enable refused,       passes
                                                  enable after drain with a new epoch
   Slot rules            slot_rules               Span 32, span at W, record rule, period 0,      passes
                                                  horizon one below and at the deadline,
                                                  shaping writes while aligned
   Destinations          dest_ip6                 IPv6 and IPv4 destinations, swapped in traffic  passes
   Backpressure          backpressure             Random ready and a 300-cycle stall              passes
   Core reset            reset_core               Reset in traffic with a read set up during it   passes
                                                  and one set up in the first cycle after, a
                                                  frame during a reset dropped and counted,
                                                  abort beat and its counter, bring-up after
   MAC reset             reset_mac                Reset in traffic, frame in the first cycle      passes
                                                  after it dropped, later frames received
   PHC steps             phc_step                 Forward by 5 slots and back by 2, slots once    passes
                                                  and in order
   Sequence wrap         seq_wrap                 Wrap through 0 with reordering                  passes
   Epoch change          epoch_change             Newer epoch mid-window, older epoch stale       passes
   Replay                replay                   Replay inside and below the window              passes
   Latency               latency                  Deadline to each lead at the port, both         passes
                                                  destinations, acks and a host frame waiting
   Wire guard            wire_guard_short         PTP and host frames of 60 to 1,500 bytes        passes
                                                  queued 100 ns before their wire bound leave
                                                  ahead of the deadline and clear the wire
                                                  before the lead, those queued 20 ns after it
                                                  wait for both leads, leads within the limit

   PTP time              ptp_time                 Alignment and PHC snapshot at 1,767,225,600 s   passes
                                                  and past 2^32 s
   Aligner restart       align_restart            ALIGN_EN cleared while records wait for their   passes
                                                  settled close and set again, three rounds:
                                                  held records released, anchors kept for the
                                                  first substitutes, no record leaked
   PHC set               phc_frac                 Seconds, nanoseconds and fraction loaded        passes
                                                  together, a fraction carrying into the
                                                  nanoseconds, a second boundary in the first
                                                  cycles
   PHC adjustment        phc_adjust               Increment changes and atomic steps against the  passes
                                                  model's PHC, refused commands, the step flag
   PPS output            pps_out                  pps_o rises in the cycle in which the PHC       passes
                                                  reaches each second, also after an increment
                                                  change and a step in that second
   PPS capture           pps_capture              pps_i captures the PHC at its rising edge       passes
                                                  before and after a step and an increment
                                                  change in the same second, IRQ_PPS
   Egress stamps         egress_fifo              PTP event stamps fill the 16-entry FIFO in      passes
                                                  order, later stamps dropped, stamps through a
                                                  step and an increment change, a pop of an
                                                  empty FIFO changes nothing
   Tampering             gcm_tamper               Header, ciphertext and tag each tampered, a     passes
                                                  phase with no key and a slot never written:
                                                  each dropped and counted, then the same
                                                  sequence intact is accepted
   Sealed replay         gcm_replay               An authentic packet replayed inside and below   passes
                                                  the window opens and is rejected
   Control replay        gcm_replay_nak           An authentic NAK replayed is rejected by the    passes
                                                  control replay rule and counted, nothing is
                                                  resent, a NAK with a bad tag changes nothing
   Receive rekeying      gcm_rekey_rx             Idle phase committed for every stream while     passes
                                                  the current phase flows, stations switch in
                                                  two halves, no record lost
   Transmit rekeying     gcm_rekey_tx             Idle phase committed while segments and acks    passes
                                                  are sealed, then DEST_CTRL.KEY_PHASE and
                                                  STREAM_CTRL.TX_PHASE switched, three times
   Core reset            gcm_reset_packet         Core reset at a seeded point inside a sealed    passes
                                                  packet, bring-up, good packets after
   Transmit without key  gcm_tx_no_key            Backup switched to a phase never written: its   passes
                                                  copies not sent and counted, primary intact,
                                                  backup resumes once keyed
   Key commit            gcm_key_busy             BUSY after a commit, a second commit while      passes
                                                  BUSY refused and changing nothing
   Large packets         gcm_large                Sealed packets of 20 and 69 records carrying    passes
                                                  20 slots each, duplicates dropped
   Jumbo segments        gcm_jumbo                128 streams at a 9,000-byte MTU, sealed         passes
                                                  segments of 69 records to both destinations,
                                                  lead latency
   Commits at line rate  gcm_rate_rekey           512 streams at 10 Gb/s while 64 idle phases     passes
                                                  are committed, then those stations switch
   Acks without key      gcm_ack_no_key           A station's TX_PHASE with no key: its acks not  passes
                                                  sent and counted, then resumed once keyed
   Key phase registers   gcm_phase_regs           KEY_PHASE and TX_PHASE readback per             passes
                                                  destination and stream, on a disabled stream,
                                                  and kept by a refused enable
   Cut sealed packet     gcm_cut_mac              MAC reset at a seeded point inside a sealed     passes
                                                  packet, the same sequence intact afterwards
   Records at a close    deadline_short           24 one-record packets whose last beat steps     passes
                                                  across the real-time deadline and 24 across
                                                  the settled horizon, to 40 cycles past each
                                                  window, both frames against the model, a
                                                  record measured in the real-time frame
                                                  exactly when not marked late in the settled
                                                  one, each stream once per frame, every lead
                                                  within 480 cycles, counters
   Writes at a close     deadline_variants_short  Stream disable, destination disable, key        passes
                                                  phase of the backup and a backward PHC step,
                                                  each at three offsets from 40 cycles before
                                                  its window to 40 cycles after it, frames
                                                  against the model, one lead per slot, every
                                                  lead within 480 cycles
   ====================  =======================  ==============================================  ==========

The settled stream tests below are in ``dv/tests/bpdc_tests_settled.py``.
They use the sender rules and the control-center peer of
``dv/model/bpdc_settled.py`` and seal every packet. The expected settled
frames come from the reference model, whose substitutes are those of the
float64 substitution model, so phasors of interpolated and extrapolated
records are compared within 2,048 LSB (an interpolated phasor at a wrap tie
by its magnitude alone) and every other field exactly. The
status is the result of the default set on this release.

.. table:: Settled stream tests

   ====================  ========================================================  ===============
   Test                  Checked                                                   Status
   ====================  ========================================================  ===============
   settled_frames        Settled frames of eight slots with missing and late       passes
                         records, acks freeing every entry, no resend, packet
                         counters
   recovery              Recovery figure over at least 200 lost records at 32      passes (243
                         streams, 160 slots and on until 215 first sends are lost  of 243)
                         (``recovery_long``: 1,550 slots and on until 2,000 lost
                         records are counted, ``make test-recovery``, outside CI)
   outage_512            512 streams after a 50-slot outage at the default ring    passes
                         and table sizes, all measured again once the resend
                         storm has drained, no abandon and no skip (long set)
   ecc_poison            Double-bit error in a late record, flagged substitute,    passes
                         CNT_RS_POISON, IRQ_POISON, stream drains afterwards
   nak_replay            NAK resends once, its replay is rejected and counted      passes
   lost_acks             Half the acks lost, resends by timeout, every entry       passes
                         acknowledged in the end, no abandon
   dest_stops_acking     Backup silent at MTU 1500, abandon count of the model,    passes
                         primary and both leads unaffected
   ring_full             The same at MTU 9000, bounded by the ring                 passes
   table_full            The same at MTU 240, bounded by the descriptor table      passes
   abandon_giveup        Silent center, each entry sent 1 + GIVEUP times, oldest   passes
                         first, CNT_TT_GIVEUP
   epoch_renewal         Old-epoch packet unacknowledged across an epoch write     passes
   ack_epoch             Counterexample M5: an old-epoch ack does not free the     passes
                         new epoch's entry of the same sequence
   reset_core_settled    Core reset in settled traffic, read in the first cycle    passes
                         after it, new epoch afterwards
   reset_mac_settled     MAC reset in settled traffic, cut frames resent           passes
   close_coincide        Lead latency at 25, 50, 100 and 200 per second with both  passes
                         closes together (2 ms base)
   watchdog_loss         Loss at 10 per second found by the arrival watchdog       passes
                         alone
   window_horizon        Window 16 against the horizon at 240 per second (2 ms     passes
                         base)
   settled_no_key        Backup's key phase without a key for two settled          passes
                         closes: copies not sent, their sequences skipped,
                         CNT_CR_TX_NO_KEY, the center's NAKs of the gap up to
                         its give-up resend nothing, later frames unaffected
   stream_drain_settled  Stream disabled just after a real-time and a settled      passes
                         close that both name its anchor, with a record still
                         waiting for its settled close: nothing emitted after,
                         enable refused until drained, then an older epoch
                         accepted and no data until its first record
   ====================  ========================================================  ===============

Every top-level test also checks the transmit transport's retransmit
properties, which are bound into the testbench: no frame read for the wire
matches only entries acknowledged long before (``a_never_sent_after_ack``),
and in each retransmit buffer, no live entry is freed without a naming ack,
an abandon, a give-up or a cancel (``a_freed_by_ack_or_abandon``), and no
take carries a descriptor other than the one committed for its entry
(``a_never_sent_after_free``). The bounded proofs of the last two are
listed in Formal proofs, section Properties.

The target allows one flagged record in 200 lost ones, so the CI run of
``recovery`` measures at least 200. About 100 lost records would fail the
99.5 % check on a single late recovery, which the target allows. The run
takes 32 streams for 160 slots, in which about 4 % of first sends are lost,
and it goes on for up to 160 more slots until 215 first sends are lost.
The margin covers records lost before their stream's first packet and those
of slots that close too late to be compared, which are not counted. A run
that counts fewer than 200 fails. ``make top-recovery`` takes about 100 s.

The settled figures below were measured with sealed packets on the RTL of
this release (commit b3c241c) at seed 1.

.. table:: Settled stream figures

   ==============================================  ==============================  ======================
   Figure                                          Result                          Make target
   ==============================================  ==============================  ======================
   Lost records unflagged in the settled stream    2,087 of 2,090 (99.86 %), the   ``test-recovery``
   (2 % loss and bursts of eight both ways, round  other 3 interpolated
   trip a quarter of the horizon)
   Lead latency with both closes together at 25,   227 to 230 (primary), 466 to    ``top-close_coincide``
   50, 100 and 200 per second, core cycles         469 (backup)
   Lead latency with the backup not acking, core   227 to 229 and 467 to 468       ``top-dest_stops_acking``
   cycles, MTU 1500
   Lead latency with both streams at MTU 240 and   178 to 181 (primary), 271 to    ``top-lead_egress_load``
   85 % of the port in use, core cycles            273 (backup)
   ==============================================  ==============================  ======================

The tests below are also in the default set, and ``slot_map_full`` runs
only with ``make test-top-long``.

.. table:: Longer tests

   ===============  ===========================================================  ==========
   Test             Checked                                                      Status
   ===============  ===========================================================  ==========
   line_rate        Sealed one-record packets back to back at 10 Gb/s over       passes
                    every stream with 64 sealed control packets, only the
                    primary's real-time stream enabled, no FIFO or hold buffer
                    drop
   slot_map_full    slot_map with eight slots at each rate                       passes
   ===============  ===========================================================  ==========

The sustained line-rate tests below are in ``dv/tests/bpdc_tests_rate.py``
and run at the default build sizes (512 streams, a 512 KiB ring and 1,024
descriptors), because a settled frame of 512 records does not fit the 64 KiB
ring of the other tests. In each slot of 200 µs (10 per second of a 2 ms
base) every stream sends one sealed one-record packet, and the 512 packets
arrive back to back at 10 Gb/s in 99.1 µs. The primary's real-time and
settled streams are enabled. The real-time deadline falls 50 µs and the
settled horizon 20 µs into a later slot's burst, so both closes and their
sealing share the AES pipeline and the record store with the ingress. Each
copy of a record takes about 113 ns of port time, so the two copies fill
about 116 µs of every slot and the acks to the stations about 47 µs more.
Four copies and the acks would need about 278 µs, more than the slot, and the
specification then drops the real-time copies that have not started at the
next deadline, so the backup stays disabled. The arrival watchdog's
allowance spans two periods, on top of the period itself, and the
retransmit timeout three periods, so that neither end resends a packet
that is only waiting at the port.

.. table:: Line-rate tests

   ==================  ========================================================  ==========
   Test                Checked                                                   Status
   ==================  ========================================================  ==========
   line_rate_settled   Two slots of bursts: every real-time and settled frame    passes
                       against the model, the sender rules with no resend,
                       no receive, hold buffer, record store, real-time,
                       abandon, skip or ack drop, receive, transport and
                       transmit counters, DEST_TX_COUNT, ``tx_tready_i`` high
                       throughout
   line_rate_long      The same over ten slots (``make test-line-rate-long``,    passes
                       outside CI)
   ==================  ========================================================  ==========

The transmit-side tests below are in ``dv/tests/bpdc_tests_cover_tx.py`` and
in the default set. They hold ``tx_tready_i`` low for chosen stretches
(``TREADY stall``) so that buffers of the transmit side fill, and they check
each outcome against the specification as well as reaching the cover points
that the other tests leave unreached. Real-time copies that may be dropped
are compared with ``compare_with_drops``: every copy on the wire must equal
the model's, the copies of a slot on the wire must be a prefix of its
sealing order, and the missing copies must lie between CNT_OB_RT_DROP and
twice that count, because the path counts each dropped copy and the builder
each discarded segment, which misses a copy at both destinations.

.. table:: Transmit-side tests

   ===================  ========================================================  ===============
   Test                 Checked                                                   Status
   ===================  ========================================================  ===============
   cover_tx_table       Backup center silent at MTU 240, so the descriptor        passes
                        table bounds its entries, retransmit timeout of 6 µs,
                        3 µs stalls around twelve settled closes: both
                        real-time streams and the primary's settled stream
                        against the model, resends identical to the first send,
                        then eight back-to-back acks of the backup's ranges
                        reaching the port as a close is sealed, none dropped,
                        nothing sent after its ack, counters
   cover_tx_ring        The same at MTU 600 with only the settled streams on,     passes
                        so ring room bounds the backup's entries, and four
                        110 µs stalls that hold the read of a resend of the
                        backup's oldest entry while five settled closes append:
                        no grant skipped, an abort beat only for a read cut
                        and counted in CNT_TT_READ_CUT (no read is cut in
                        this run), and
                        no entry sent after an ack that names it
   cover_tx_both_rings  Both destinations' settled streams at MTU 600 with 2 µs   passes
                        stalls while the settled frames are sealed, then NAKs
                        of both centers' three newest sequences, once in a
                        stall and once behind a close's real-time copies:
                        every frame against the model, each NAKed entry sent
                        again unchanged, no abandon, skip or give-up
   cover_tx_host_share  A host frame queued in a 4 µs stall while acks to the     passes
                        stations wait leaves within 16 frames and unchanged,
                        then 14 pairs of core resets 2 to 120 cycles apart,
                        the first cutting an open host frame that a MAC
                        ready in 10 % of its cycles holds: one abort beat
                        each, and CNT_TX_ABORT as the model's report rule
                        gives it from the cycle the abort beat showed
   cover_tx_rt_overrun  210 to 240 per second of a 1 ms base at MTUs of one,      passes
                        two and three records, twelve settings of three slots
                        each, so the real-time copies of a slot need more port
                        time than the 4.17 to 4.76 µs period: copies on the
                        wire exact and a prefix of the sealing order, drops
                        counted, IRQ_RT_DROP set. Leads are counted but not
                        required, because the specification bounds the lead
                        only for periods of 9,600 ns and more
   cover_tx_stalled\_   The MAC stalls from 100 ns after each of eight            passes
   deadline             deadlines until 300 to 1,000 ns before the next, so the
                        primary's lead is held in its push while the other
                        copies wait, and the next copy is sealed as the next
                        deadline falls: copies on the wire exact and a prefix
                        of the sealing order, drops counted
   ===================  ========================================================  ===============

The substitution tests below are also in the default set. Their phasors
are compared within 2,048 LSB of the float64 model, and every other field
exactly. Each prints the worst phasor error it saw.

.. table:: Substitution tests

   =====================  ======================================================  ==========
   Test                   Checked                                                 Status
   =====================  ======================================================  ==========
   subst_extrap           Missing records extrapolated over one to four slots at  passes
                          frequency deviations up to the 32-bit ends, a stream
                          with no anchor, every record and the CNT_SB counters
   subst_extrap_long_gap  Streams missing one to ten 100 µs slots at 10 per       passes
                          second, more than a turn of rotation
   subst_hold_toggle      HOLD_MODE set and cleared between slots, each slot's    passes
                          substitutes held or extrapolated by the bit at its
                          deadline
   subst_poison           Records poisoned through ECC_INJECT: the first record   passes
                          of a stream gives no data, a poisoned record is
                          extrapolated from the older anchor and never becomes
                          the anchor, a one-bit error is corrected, counters and
                          the poison interrupt
   subst_latency          Lead latency of both destinations with every lead       passes
                          record extrapolated, limit 480 core cycles
   subst_settled_interp   Settled frames over gaps of one to nine slots at a      passes
                          200 µs horizon: interpolated up to eight, extrapolated
                          past the gap limit, a late record with the late bit,
                          a poisoned later end
   =====================  ======================================================  ==========

The tests below are also in the default set, in
``dv/tests/bpdc_tests_cover_rx.py``. Each drives a corner of the receive
side, the record store or the output path that the tests above leave out,
and checks the frames and counters against the reference model.
``records_full`` runs at 128 streams and 1,024 records, the sizes at which
the store can be filled within the configuration rules.

.. table:: Receive-side corner tests

   ==================  ======================================================  ==========
   Test                Checked                                                 Status
   ==================  ======================================================  ==========
   rx_udp_zero         Zero UDP checksum field over IPv4 and IPv4 with VLAN    passes
                       accepted, over IPv6 and IPv6 with VLAN dropped and
                       counted on CNT_RX_UDP_CSUM
   rx_trailer          0 to 15 bytes of padding behind the UDP datagram in     passes
                       each of the four header forms, every record placed
   rx_mac_cut          MAC resets of 1 to 3 cycles inside long host frames:    passes
                       no cut frame in the host queue, the next frame whole,
                       transport traffic afterwards
   host_rx_full        33 host frames fill the 32 descriptors, eleven of       passes
                       1,500 bytes overrun the 16 KiB data RAM, each excess
                       frame counted on CNT_RX_HOST_DROP, every kept frame
                       read back intact, a frame after each drain queued
   sealed_short_runs   Sealed packets cut short of their length after 2 to 9   passes
                       blocks and whole packets of every stream, back to back
                       with no idle beat, cuts counted as bad frames
   rt_far_deadline     Real-time deadline of 7.5 periods, missing records      passes
   stale_close         First real-time close after a restart on a ring         passes
                       position that held records before the stop
   close_backlog       One stream: PHC step of four periods just after a       passes
                       record is placed, then one of 32 periods, each
                       tracker restarting at the slot of the timer wheel
                       chapter, slots closed once and in order
   subst_reread        One stream whose settled job reads a record just        passes
                       before the next real-time job reads it as the anchor,
                       once with the output path stalled over both
   late_frame          Output path stalled over a deadline at a 500-byte MTU:  passes
                       the frame is cut at the next deadline, the segments
                       sent are the first of the frame, CNT_OB_RT_DROP and
                       IRQ_RT_DROP
   records_full        Every record of the store held, one packet rejected     passes
                       with no state change and counted on
                       CNT_RXT_NO_RECORDS, the same packet accepted after the
                       next settled close
   ==================  ======================================================  ==========

The latency test prints the range of the lead latency of each destination,
and the line-rate test prints the outputs that it enabled.

The tests below are in the default set and check rules of resets, control
packet order, the aligner restart and held resends at the ports. They are in
``dv/tests/bpdc_tests_resets.py``, ``bpdc_tests_naks.py``,
``bpdc_tests_restart.py`` and ``bpdc_tests_resend.py``. A test that fails
on the RTL of this release is listed in ``dv/known_issues.txt`` with its
reason.

.. table:: Port rule tests

   ===================  ========================================================  ===============
   Test                 Checked                                                   Status
   ===================  ========================================================  ===============
   reset_spacing        Trains of two and of three core resets of 3, 12 or 40     passes
                        cycles, 1, 4, 8, 13, 40 and 50 cycles apart, started
                        at a chosen beat of an open host, PTP, real-time or
                        settled frame, with ready always high, random, or held
                        low from the first reset: every frame whole or ended by
                        one abort beat within 200 cycles of the last reset or
                        stall, no frame started during the resets, a probe
                        frame alone and whole after the block is configured
                        again, and CNT_TX_ABORT read then against the report
                        rule
   reset_held_last      Two core resets of 3, 12 or 40 cycles, 2 cycles apart,    passes
                        while the MAC holds the last beat of a PTP frame that
                        was presented before them: the frame ends whole after
                        the resets with no abort beat, and CNT_TX_ABORT reads 0
   nak_order            NAK timers of 12 streams, then the arrival watchdogs of   passes
                        12 streams, expire from 1.5 µs before to 6 µs after a
                        real-time deadline that meets a settled close: every NAK
                        due reaches the wire within the bound below after its
                        expiry, no ack whose timer expired after a NAK was due
                        leaves ahead of it, no data frame but a lead starts
                        between the NAK's sealing and its departure, resent
                        records in the settled stream as the model predicts
   ctl_seq_order        Six rounds of three 10 µs slots at MTU 9,000, ack and     passes
                        NAK delays of 20 ticks: each of 16 stations sends a
                        packet, loses the next, sends the first again and, 0
                        to 420 cycles later, the one after the lost one, so an
                        ack and a NAK of every stream fall due together across
                        a deadline that meets a settled close. The acks and
                        NAKs to each station carry the block epoch and control
                        sequences 0, 1, 2 and on in departure order, no station
                        rejects one as replayed or stale, and the frames are as
                        the model predicts
   ctl_seq_order_min    ctl_seq_order at the sizes of the minimum build           passes
   align_sweep          Three rounds: records of one lap in 29 of the 32 ring     passes
                        positions of 16 streams, aligner stopped, an enable 30
                        to 40 cycles later refused with PSLVERR and nothing
                        changed while STATUS.ALIGN_SWEEP shows the sweep, a new
                        slot shape, an enable after the sweep, and the records
                        of the whole first lap sent at once: every record
                        placed, the first slots measured, counters as the model
   held_resends         The backup's settled stream only at MTU 9000, its center  passes
                        not acking and losing a quarter of its frames, three
                        320 µs MAC stalls from beat 100 of a resend while 16
                        closes append: every frame whole or ended by one abort
                        beat, every resend equal to its first send, a cut entry
                        never sent again, CNT_TT_READ_CUT above zero and at
                        least the cut frames seen, no grant skipped
   ===================  ========================================================  ===============

At seed 1 on the shared machine ``reset_spacing``, ``nak_order``,
``align_sweep`` and ``held_resends`` took 39 s, 20 s, 17 s and 43 s in the
simulator, and ``vl-reset_spacing`` took 120 s under Verilator on an earlier
RTL. ``reset_held_last`` took 4 s. On the RTL of this release all 24 NAKs
of ``nak_order`` reached the wire, the longest 639 core cycles after its
expiry (``make top-nak_order``). ``ctl_seq_order`` and ``ctl_seq_order_min`` each
sent 113 NAKs over six rounds, and no ack or NAK left behind one of its
stream with a higher control sequence. The worst NAK reached the wire 915
cycles after its expiry (``make top-ctl_seq_order
top-ctl_seq_order_min``).

The bound used by ``nak_order`` is the worst case of a NAK's wait in that
test, in which no frame is longer than the largest segment. It adds the
counted bound of the receive transport (15 + 12 × NUM_STREAMS cycles), one
frame of the largest segment on the wire, a segment being sealed with its
tag, the wire guard and both leads of a deadline (a control frame, 480
cycles and two lead segments), a PTP and a host frame of the largest
segment on their share, an ack sealed earlier and a NAK due on every stream,
and 100 cycles for the clock crossing. That gives 5,098 core cycles at 16
streams and MTU 1500. The test also allows 48 cycles for sealing each
control packet ahead of the one it follows, because the specification
gives no figure for it.

The report rule of the abort count decides the value read after a reset
train. The model gives it for a reset and the one after it
(``tx_abort_counts``). The report is taken no earlier than 17 core cycles
after the reset ends (the reset synchronizer and the core side's hold) or 4
cycles before the abort beat shows at the port, whichever is later. It is
taken no later than 46 cycles after the reset ends, or 12 cycles after the
abort beat shows if that is later. The 46 cycles add the request flop, four
MAC cycles for the MAC side's synchronizer and acknowledge, three core cycles
for the core side's synchronizer and 12 cycles for the report itself to the
17. A later reset that starts after this window finds the report taken and
clears the count, so the count must read 0. One that starts before the
window withdraws the report, which is made again after it, so the count must
read 1. Inside the window either value is allowed, and 2 cycles are allowed
for the reset edges as the tests know them. In a train of three resets the
rule is applied to each reset and the one after it.

``reset_spacing``, ``reset_held_last`` and ``top-cover_tx_host_share``
check the count with this rule. The trains of ``reset_spacing`` require 1
up to a spacing of 15 cycles and allow either value from there to 40 cycles,
unless a stall delays the abort beat. At 50 cycles all eight trains of
``top-reset_spacing`` require 0, and all read 0 (``make
top-reset_spacing``, commit 7e7d46c). Every check of
``top-cover_tx_host_share`` passed at seeds 1 to 20 in the simulator
(``TOP_SEED``). The runs at seeds 5, 10, 11, 13, 14, 17, 18 and 20 still
fail, on the start-state assertions given in the known issues.

A frame open at the first reset of a train may also end whole after the
resets. Its last beat must then have been presented before the MAC side saw
the reset, on the fourth MAC edge after the reset asserts at the latest.
``reset_spacing`` allows this when the last beat showed no later than 14
core cycles after the first reset asserted (one cycle for each edge as the
test knows it). ``reset_held_last`` makes it happen. The MAC stalls for 40
MAC cycles once six beats of a 60-byte PTP frame are taken, and two core
resets of 3, 12 or 40 cycles, 2 cycles apart, start at once. In each of the
three trains the last beat showed 5 cycles after the first reset asserted,
and the frame ended whole after the resets with no abort beat and a count
of 0 (``make top-reset_held_last``, commit 1baf278).

``make test-reset-spacing`` runs the same trains at every spacing from 1 to
40 cycles, each with resets of 3, 12 and 40 cycles, in the simulator and
under Verilator, outside CI. All 960 trains passed in the simulator in 370 s
at seed 1 (``make top-reset_spacing_full``, commit d63b884). One PTP frame
in them ended whole after three resets of 3 cycles, its last beat shown 8
cycles after the first reset asserted. Before the rule above and the
allowance for a held last beat, the same run (commit 77b41f8) failed 35
trains, every one with a count of 1 at spacings of 30 to 32 cycles, where
the earlier rule required 0 because it left out the hold of 15 core cycles
in the FIFO's reset handshake, and it failed that PTP train as a frame left
open. Under Verilator all 960 trains passed in 2,153 s (``make
vl-reset_spacing_full``, commit 640491b), one PTP frame among them ending
whole after two resets of 12 cycles with its last beat shown 5 cycles after
the first reset asserted. On an earlier commit of the same RTL, with the
earlier rule and check, the Verilator run had failed 33 trains of the count
and that PTP train.

Limit and load tests
--------------------

The tests below are in the default set, in ``dv/tests/bpdc_tests_limits.py``,
``dv/tests/bpdc_tests_lead.py``, ``dv/tests/bpdc_tests_load.py`` and
``dv/tests/bpdc_tests_queue.py``. They hold register values and times at the
edges of the rules of the block interface, and every frame is compared with
the model.

.. table:: Limit and load tests

   ============================  ========================================================  ==========
   Test                          Checked                                                   Status
   ============================  ========================================================  ==========
   watchdog_period               One sealed stream, TICK_DIV 48, a 10 µs period,           passes
                                 ARRIVAL_ALLOW 64 ticks, alignment off, eight packets
                                 one period apart: no tail NAK while they keep to the
                                 period, exactly one 164 ticks (within 2 ticks) after
                                 the last, naming the stream, its epoch and its last
                                 sequence
   watchdog_period_reset         The same at the reset TICK_DIV and ARRIVAL_ALLOW with a   passes
                                 100 µs period: one tail NAK 5,100 ticks after the last
                                 packet
   sec_wrap                      PHC set 60 µs before the end of second 0xEC93_FFFF_FFFF,  passes
                                 five streams, 10 µs slots, real-time frames of two
                                 segments, 14 slots across the crossing: every
                                 real-time and settled frame as the model predicts,
                                 CNT_OB_RT_DROP 0
   sec_wrap_low                  The same across the end of second 0x0000_FFFF_FFFF        passes
   segment_cap                   MTU 9,216 with 100 of 128 streams, the primary's          passes
                                 real-time and settled streams, two slots: no data
                                 packet over 69 records, frames as the model predicts
   segment_cap_16000             The same at MTU 16,000                                    passes
   epoch_half                    A sealed packet of the stream's epoch plus 2^31 and       passes
                                 1,000 sequences ahead: CNT_RXT_STALE up by one, no
                                 accept and no ack for it, the station's next packet
                                 accepted in order
   lead_poison                   Six streams, 10 µs slots, both destinations, none to      passes
                                 four lead records poisoned through ECC_INJECT MODE 2
                                 in each of ten slots: both leads within 480 cycles,
                                 substitutes, codes and counters as the model predicts
   lead_shift                    Streams 1 to 4 in the lead, then stream 0 enabled so      passes
                                 they move one position down, three and then four lead
                                 records poisoned in the next three closes, every
                                 anchor with a one-bit error: both leads within 480
                                 cycles, substitutes, codes and counters (corrected
                                 words included) as the model predicts. Stream 0
                                 disabled, stream 4 back in the lead with its record
                                 poisoned
   lead_egress_load              Ten stations at MTU 240, both streams to both centers,    passes
                                 egress about 85 % of the port: both leads within 480
                                 cycles in every slot, every real-time and settled
                                 frame as the model predicts, DEST_TX_COUNT read after
                                 the closes stop
   lead_join_poison              Sixteen streams, 10 µs slots, both centers with           passes
                                 real-time and settled streams. In three rounds the four
                                 lowest streams are disabled 2 µs before a real-time
                                 close while one, two and then four of the next four
                                 send records poisoned through ECC_INJECT MODE 2, so
                                 those records lead the close from anchors read outside
                                 the lead: both leads within 480 cycles in every slot,
                                 real-time and settled frames and counters as the model
                                 predicts
   lead_join_poison_ip6          The same with an IPv6 primary and an IPv4 backup          passes
   lead_poison_outside           Stream 15, and then streams 12 to 15, moved out of the    passes
                                 lead by streams enabled below them and back in by their
                                 disable, once with clean and once with poisoned records
                                 on the return, every anchor with a one-bit error: both
                                 leads within 480 cycles and at most 3 cycles after the
                                 same close with clean records, every record and counter
                                 (corrected words included) as the model predicts
   lead_poison_takeover          A stream enabled below the lead while the three lowest    passes
                                 lead streams are disabled, so that it takes the lead
                                 cache entry of the highest lead stream, which leads at
                                 position 1, once with clean records and once with that
                                 stream's record poisoned: the same checks
   lead_poison_back_to_back      One stream, a forward PHC step that makes the real-time   passes
                                 closes of two slots due at once, the record of the
                                 second clean and then poisoned: both leads within 480
                                 cycles of the step, the poisoned close at most 3 cycles
                                 after the clean one, corrected words as the model
                                 predicts
   lead_load_one_dest            The primary alone with both its streams at MTU 240        passes
                                 (one record a segment), 10 µs slots of a 200 µs base,
                                 deadline 23 µs, horizon 47 µs, LEAD_RECORDS 4, 18
                                 stations each sending one sealed record a slot 1 to
                                 2.5 µs into it for 12 slots, no loss, ``tx_tready_i``
                                 always high: every lead within 480 cycles, no
                                 real-time copy dropped or cut, every frame and counter
                                 as the model predicts, and each settled frame on the
                                 wire before the settled close of the next slot plus
                                 one period
   lead_load_long                The same over 24 slots                                    passes
   lead_load_one_dest_20         The same with 20 stations                                 passes
   lead_load_one_dest_20_long    The same over 40 slots: the largest settled trail (from   fails
                                 the settled close to the last beat of the frame) of the
                                 last ten slots at most one period above that of the
                                 first ten. The trail grows from 1.24 to 2.53 periods
   lead_load_two_dest            The same with both destinations and 11 stations           passes
   lead_load_mtu576              The same at MTU 576 (three records a segment) with 24     passes
                                 stations
   lead_load_jumbo               The same at MTU 9,000 with 113 stations, so settled       passes
                                 segments of 69 and 44 records, in 40 µs slots of a
                                 1 ms base, deadline and horizon scaled with the
                                 period
   lead_drain_ahead              64 of 128 streams at MTU 1,500 and LEAD_RECORDS 4,        passes
                                 both centers with real-time and settled streams, 40 µs
                                 slots of a 1 ms base (deadline 100 µs, horizon 188
                                 µs), one sealed record a station 1 to 2 µs into each
                                 slot. After three slots streams 0 to 59 are disabled
                                 from 2 µs before a real-time close, so the next five
                                 real-time walks visit 60 draining streams before the
                                 four lead streams: every lead within 480 cycles, no
                                 real-time copy dropped, every frame and counter as the
                                 model predicts, and DRAINED of every disabled stream
                                 as the model gives it, read twice a slot until two
                                 slots after all have drained
   lead_drain_ahead_ip6          The same with an IPv6 primary and an IPv4 backup          passes
   lead_drain_between            The same with 40 streams and the even ones disabled,      passes
                                 so draining streams come before and between the lead
                                 streams 1, 3, 5 and 7
   lead_drain_between_ip6        The same with an IPv6 primary and an IPv4 backup          passes
   lead_queue_step               Four stations, both centers with both streams at MTU      passes
                                 240, 10 µs slots, the settled close 1.5 µs before a
                                 deadline. A forward PHC step of about 100 periods
                                 while a settled walk is in hand, and one of about 94
                                 periods while a second settled close waits behind it:
                                 both kinds close again, every settled frame reaches
                                 both centers within 20 periods, frames and counters
                                 as the model predicts, real-time copies missing only
                                 where counted, and both leads within 480 cycles
                                 outside the steps and their backlog
   settled_lag_reuse             Six stations, both centers, deadline 5 µs, horizon        passes
                                 305 µs and future window 4 µs (1.1 periods to ring
                                 reuse), ``tx_tready_i`` low for five periods from
                                 just before a settled close, each record sent only
                                 once the settled frame of the slot 32 below has left:
                                 every settled frame whole at both centers, so no
                                 real-time close passes a queued settled close of its
                                 ring position, frames, counters and leads as above.
                                 The lead bound assertion of the transmit path fires at
                                 the deadlines inside the stall
   align_stop_queued             Six stations in the slots of lead_queue_step, the MAC     passes
                                 stalled for three periods so that three settled
                                 closes wait behind a walk, then ALIGN_EN cleared alone
                                 and, in a second round, with TX_EN. ALIGN_SWEEP set and
                                 clear within 36 µs, or 636 µs with TX_EN cleared, and
                                 ALIGN_EN accepted again. With TX_EN kept the frame of
                                 every settled close taken before the stop is received.
                                 With CTRL written 0 the settled copies on the wire are
                                 a prefix of their sealing order and each missing copy
                                 counts once in CNT_OB_RT_DROP. Frames, counters and
                                 leads as above
   settled_cap_10us              The primary alone at MTU 9,000 with 30 stations in the    passes
                                 slots of lead_load_one_dest: real-time segments of up
                                 to 69 records, settled segments of 25 and 5 records by
                                 the cap of the 10 µs period, every lead within 480
                                 cycles, no copy dropped, every frame and counter as
                                 the model predicts
   ============================  ========================================================  ==========

Neither the requirements nor the specification bound the time from a settled
close to its frame on the wire. The ``lead_load`` tests therefore take their
own limit, the settled close of the next slot plus one period, for the last
beat of each traffic slot's settled frame. They stop the aligner only once
the settled walks are less than a period behind the closes, because a close
still waiting at the stop would never be taken, and they check the leads of
every slot closed until then. Each prints every lead, the time from each
settled close to its frame's last beat, and the egress from the fourth
real-time close of the run to the twelfth, counted with FCS, preamble and
gap. The load tests run at 128 streams, also in the coverage build.
``lead_load_one_dest_20_long`` takes its own limit for the growth of that
time over 40 slots, for the same reason.

The tests of the settled close queue check the leads of every slot whose
deadline lies outside a disturbed window. The window runs from the first
step until a period after the last settled frame of the backlog has left
in ``lead_queue_step``, from a period before the stall until a period after
every settled frame is back within a period of its close in
``settled_lag_reuse``, and from the stall until the enable in
``align_stop_queued``. Inside a window a real-time close can wait for the
settled walk on its own ring position, and its copies can be dropped at the
next deadline, so every copy on the wire is compared with the model and the
missing ones with CNT_OB_RT_DROP. Settled copies dropped while TX_EN is
clear are counted in CNT_OB_RT_DROP as well, so ``align_stop_queued``
subtracts them, one count each, before it holds the counter against the
missing real-time copies. ``lead_queue_step`` applies the tracker
restart of the timer wheel chapter to the model. When the closes have not
been walked 20 periods after a step, it stops the aligner, compares only the
closes taken up to the step and leaves the counters out, and its target
ends any run at 2,000,000 cycles. With TX_EN kept, ``align_stop_queued``
takes the 36 µs of the release sweep itself from the CTRL write, which
includes the walks of the closes still queued. This is its own limit, well
below the 3.5 ms that the register interface allows at 512 streams. With
TX_EN cleared it takes the 0.6 ms that the register interface gives for the
queued closes plus the 36 µs of the sweep.

Unit testbenches
----------------

The unit targets below are part of ``make test``. Each runs its unit's
testbenches in the simulator at the sizes and seeds of its ``unit.mk``
and writes the totals of its runs to its log. Every unit testbench of
``dv/unit`` is listed.

.. table:: Unit testbenches

   =====================  ================================  ====================================================
   Target                 Testbenches                       Runs
   =====================  ================================  ====================================================
   test-common            bpdc_fifo_async_tb                FIFOs and SECDED code at fixed seeds and from a
                          bpdc_fifo_sync_tb                 random register state, RAM wrappers at read
                          bpdc_secded_tb                    latencies 2 to 4, FIFO resets at offsets across
                          bpdc_ram_tb                       the other clock with a synchronizer model, and
                                                            resets just after a side's request rose
   test-mul_pipe          bpdc_mul_pipe_tb                  The aligner's and the substitution's shapes, an
                                                            odd digit width and another stage count
   test-rx_parser         bpdc_rx_parser_tb                 Two seeds, a random register state and a MAC
                                                            clock of 2,090 ps
   test-time              bpdc_time_tb                      Two seeds and a random register state
   test-crypto            bpdc_crypto_tb                    Two seeds, 512 streams and a random register
                                                            state
   test-gcm               bpdc_gcm_tb                       Cipher cases at two seeds and from a random
                                                            register state, commits of every slot under
                                                            line-rate traffic
   test-rx_transport      bpdc_rx_transport_tb              Every window end and 512 streams, the corner
                          bpdc_rx_transport_probe_tb        cases and the model counterexamples at both
                          bpdc_rx_transport_model_tb        ends of the stream count and the window, each
                                                            also from a random register state
   test-timer_wheel       bpdc_timer_wheel_tb               Two seeds, random states of the wheel and the
                          bpdc_tmr_buckets_tb               close tracker, the buckets up to 512 streams
   test-record_store      bpdc_record_store_tb              1,024, 16 and 16,384 records and a random
                                                            register state
   test-aligner           bpdc_slot_map_tb                  The slot mapper at three seeds, the aligner at
                          bpdc_aligner_tb                   4, 16, 64 and 512 streams, at 240 and 10
                                                            reports per second and with settled segments of
                                                            three records, each against the settled bound,
                                                            and random states of the aligner and its slot
                                                            table
   test-subst             bpdc_subst_tb                     Two seeds, the second with the anchor copies of
                                                            512 streams, random states of the substitution
                                                            unit and the output builder
   test-subst-accuracy    bpdc_subst_accuracy_tb            Section Substitution accuracy
   test-out_builder       bpdc_out_builder_tb               A fixed seed and a random register state
   test-tx_transport      bpdc_tx_transport_tb              A fixed seed, a random state at window 128,
                          bpdc_tx_retx_tb                   window 8, read latencies 2 and 4, and one
                                                            retransmit buffer alone at read latencies 1
                                                            and 2
   test-tx_path           bpdc_tx_path_tb                   A fixed seed and a random state, then reset
                          bpdc_tx_abort_tb                  sweeps against the MAC side behind the top's
                                                            reset synchronizers (section Transmit abort
                                                            testbench)
   test-ctrl              bpdc_ctrl_tb                      The largest, proof, smallest-window and a
                                                            middle size, random states at two sizes
   =====================  ================================  ====================================================

Substitution accuracy
---------------------

The substitution datapath is also checked alone against the float64 model
by ``dv/unit/subst/bpdc_subst_accuracy_tb.sv``. The script
``dv/tests/bpdc_subst_cases.py`` writes each case as the words that the
record store delivers for one job, with its job fields and poison flags,
and the 16 output words the model expects. Before writing, it checks the
model against the formulas evaluated directly in radians. The committed
cases (``dv/tests/cases/subst_accuracy.txt``, and
``subst_accuracy_p4.txt`` for NUM_PHASORS = 4) hold the edges below and 400
random jobs, real-time and settled in turn, one in ten in hold mode.

.. table:: Edges of the accuracy cases

   ========================  ==================================================
   Edge                      Cases
   ========================  ==================================================
   Magnitude                 Full scale on both parts, zero, 1 LSB, 2^12 beside
                             2^30
   Angle                     At and across +pi and -pi, axes, interpolation
                             residuals exactly at and 2^-22 to 2^-17 turn from
                             half a turn
   Frequency                 Zero, negative, both 32-bit ends, ends of opposite
                             sign
   Anchor age and span       0, ten slots at 10 per second, 2^30 - 1, 2^30,
                             negative, across a second and across the 32-bit
                             seconds wrap
   Gap                       One and eight missing slots, every position of
                             eight, gap fields outside their range
   Sources                   Each source poisoned, no anchor, NEXT after NONE,
                             records read after a clean record, a later end
                             with fewer phasors
   ========================  ==================================================

A real-time job with a present record and an anchor takes its anchor from
the unit's copy of it. Before such a job the testbench writes the case's
anchor words, or its record's when the case reads no anchor, into the copy
RAM with their SECDED code and the anchor's index as the tag, with two
inverted bits in one word when the case's anchor is poisoned. It drops the
anchor's words from the job when the record is poisoned, as the record store
does.

The testbench drives rd_i with gaps and changes the backpressure on sub_o
and anc_o every 1,024 cycles. Hold mode is changed after each job's first
word. Every output word is checked: substituted phasors within 2,048 LSB,
and at an interpolation wrap tie (within 2^-20 turn of half a turn, ends off
the axes) only their magnitude, every other word exactly. Completions and
the four CNT_SB pulses are checked too. In the first 1,024 cycles, which run
at full rate, every real-time word must be taken in its cycle. One run
resets the unit in the middle of a job.

.. table:: Accuracy targets

   ============================  ==============================================
   Target                        Runs
   ============================  ==============================================
   ``test-subst-accuracy``       Committed cases at seeds 1 and 5 (the second
                                 with a reset in job 300) and at NUM_PHASORS = 4
   ``test-subst-accuracy-long``  20,000 fresh random jobs, outside CI
   ``subst-accuracy-cases``      Regenerates the committed cases
   ============================  ==============================================

Cipher unit testbench
---------------------

``bpdc_gcm_tb`` drives the ports of ``bpdc_crypto`` from cases that
``dv/tests/gen_gcm_cases.py`` writes with the cryptography package and a
fixed seed into ``dv/tests/cases/gcm_unit.txt``. The cases are committed,
and ``make gcm-cases`` writes them again. They run at 16 streams with both
destinations enabled, in eight groups, the last two with no idle cycle on
any input and every ready high. Each group first commits its keys,
waiting on ``key_busy_o`` before each commit, and then drives the three
streams of work below at once, while up to three further commits go to key
phases that no packet of the group uses.

.. table:: Cipher unit cases

   ==============  ==============================================================
   Stream          Contents
   ==============  ==============================================================
   Receive         Data packets of 1 to 69 records and acks and NAKs, back to back
                   with random keys, phases, nonces and ranges. About half are
                   good. The rest have a tampered header, ciphertext or tag, a
                   phase with no key, a bad length, version or direction, a
                   clear packet, or a frame with its good bit clear. Some carry
                   idle cycles inside. The verdict accepts about 85 % of the
                   data packets.
   Seal            Data packets of 1 to 64 blocks to a station's slot and
                   segments of 1 to 69 records to a destination, some clear and
                   some with no key in their phase, with idle cycles on input
                   and random ready on output
   Control tags    Ack and NAK headers to the stations, some clear and some with
                   no key
   ==============  ==============================================================

Each committed packet is checked for its header and sender, each accepted
packet for every plaintext word with its word index and stream, each sealed
packet for every word and its fail mark, and each control header for its
tag. At the end of a group the counters CNT_CR_DATA, CNT_CR_CONTROL,
CNT_CR_CLEAR_REFUSED, CNT_CR_AUTH_FAIL, CNT_CR_NO_KEY, CNT_CR_BAD_FRAME and
CNT_CR_TX_NO_KEY must equal the generator's totals, and CNT_CR_HOLD_FULL
must be 0. ``make test-gcm`` runs the cases with two seeds and once from a
random register state.

A second case file, ``dv/tests/cases/gcm_rekey.txt``, is written by the
same generator with ``--rekey`` and run once more by ``make test-gcm``. It
commits phase 0 of all 18 slots, then phase 1 of every slot and then phase
0 of every slot again, one commit per step in a random slot order. Each
commit starts up to 15 cycles into its step, beside four receive packets
(one-record data packets and acks or NAKs), four one-block data packets to
seal and three control tags, all sealed and driven with no idle cycle and
every ready high. A step's packets use neither the phase that its own
commit writes nor the phase of the next step's commit, so each outcome is
known in advance, and the first packet of each direction uses the phase
that the step before wrote. A packet that read a slot before its write had
finished, or a lookup that lost its read to the write, fails its tag or its
sealed words.

The crypto unit testbench commits a packet's own slot and phase during
long sealed packets and during lookups every other cycle from two-word
cuts (``case_commit_in_traffic`` in ``make test-crypto``). Each long packet
must commit with the key it read, and the next one with the key that the
last commit restored.

Multiplier unit testbench
-------------------------

``bpdc_mul_pipe_tb`` feeds ``bpdc_mul_pipe`` one pair of operands in every
cycle and compares each product, exactly ADD_STAGES + 2 cycles later, with
the simulator's own multiply of the operands, the first one extended by its
sign when SIGNED_A is set. A product that arrives a cycle early or late
therefore fails as well. Each run starts with the 36 pairs of six edge
values per operand, among them zero, one, all ones, the top bit alone and
half-width runs of ones, and goes on with 20,000 random pairs. ``make
test-mul_pipe`` runs the shapes below, which cover those of the aligner and
the substitution datapath.

.. table:: Multiplier runs

   ======================  ========  ==========  ============
   Operands (a x b)        Signed a  Digit bits  Add stages
   ======================  ========  ==========  ============
   32 x 32                 yes       8           2
   37 x 30                 yes       8           3
   48 x 32                 yes       8           3
   32 x 9                  no        16          2
   64 x 32                 no        16          3
   8 x 30                  no        16          2
   48 x 32                 no        16          3 (at most
                                                 27 bits each)
   20 x 12                 yes       5           1
   ======================  ========  ==========  ============

Transmit abort testbench
------------------------

``bpdc_tx_abort_tb`` drives host frames through ``bpdc_tx_path`` behind the
reset synchronizers and release register of the top, with a MAC clock of
random phase and a MAC that takes beats always, at random (10 % or 50 %), or
never from the first reset to a random point after the last. Each case opens
a 600-byte frame at the port and then applies one of the reset patterns
below, with lengths drawn from 1 to 40 cycles. Every frame on the port must
be a whole host frame or a prefix of one closed by a well-formed abort beat,
and after each case the next frame must pass whole.

.. table:: Transmit abort cases

   ===========================  =========================================================
   Case                         Checks
   ===========================  =========================================================
   One core reset               One abort beat, counted once after the reset
   Two and three core resets,   One abort beat. At most one count after the last reset
   1 to 40 cycles apart         and at least one in all, and exactly one when the resets
                                are at most 8 cycles apart
   MAC reset alone, 1 to 20     No valid in the reset, no abort beat and no count
   MAC cycles
   Core and MAC resets, the     No valid in the MAC reset, at most one abort beat and one
   MAC reset 40 core cycles     report, and neither when the MAC reset comes first
   before to 40 after
   ===========================  =========================================================

``make test-tx_path`` runs the testbench once in the simulator from seed 1,
twice through the cases from a random register state of the unit and the
reset synchronizers (seed 2), and four times under Verilator with
``--x-initial unique`` and ``+verilator+rand+reset+2`` (seed 3).

Clock-crossing FIFO testbench
-----------------------------

``bpdc_fifo_async_tb`` runs two FIFOs at once, one written at 480 MHz and
read at 156.25 MHz and one the other way round, with random pushes and pops
gated by the flags. A scoreboard holds every word taken. A read reset ends
the words at once. A write reset ends them only once the read side shows the
reset flag, and a word taken after a read reset ends once the write side
shows it. Each pop must be the oldest live word, whole, so a lost, repeated,
stale or mixed word fails. Besides the words, the testbench checks the flag
rules below on every edge.

.. table:: Flag rules of the FIFO testbench

   ===========================================  ==================================
   Rule                                         Checked
   ===========================================  ==================================
   A side's flags change only on its own clock  Every change of full, empty and
   edge or when its own reset asserts           the peer-reset flags
   A side in reset shows the peer in reset and  Every edge in reset
   takes nothing
   Every peer reset is shown by the fourth own  Every edge, every reset
   edge after it asserts, however short
   The peer reset is shown while it lasts       Every edge from the fourth on
   Both sides run again after the later         Every reset: eleven MAC cycles
   release
   ===========================================  ==================================

The testbench has four modes. The default mode resets each side alone 40
times in traffic and then drains 20,000 words per direction. With
``+reset_sequences`` it runs eight fixed sequences of both resets three
times. With ``+reset_phases`` it runs 600 rounds per FIFO, each asserting
one reset or both in either order. Each reset is aimed at an offset from an
edge of the other side's clock, from 400 ps before the next edge to 900 ps
after one or at random, so that many land in the setup window. Resets last
from the first edge of the side's own clock up to 30 edges, and the second
reset follows the first by 1 ps to 16 ns. Fast and slow edges fall on even
and odd picoseconds, so a reset never meets an edge of its own clock.
With ``+reset_restarts`` it runs 400 rounds per FIFO. A round resets one
side and waits for its request to rise, or it resets the other side. It
then lets up to three edges of the other clock pass and resets the side
2 ps to 100 ps before the next edge of the other clock. The other side can
then still carry the side's request from before that reset and raise its
acknowledge once more.

Because a simulation has no setup window, the runs of the phase mode named
meta replace ``bpdc_sync`` with a testbench model of it
(``dv/unit/common/meta/bpdc_sync.sv``). A bit whose input changed less than
120 ps before an edge enters its first flop as the old or the new value at
random, and each bit of a pointer resolves on its own. Three faults were
planted in copies of the FIFO's earlier handshake, which used up and down
flags, and run in the phase mode with the model from seeds 6 and 7, and
each failed. With the pointers crossing through two flops instead of three,
stale words were popped. With the write side coming up without waiting for
the read side's down flag, short read resets were missed and words were
lost and repeated. With the read side running without the down flag in its
run condition, words were lost and repeated. The FIFO of the release before
that failed the first flag rule. A copy of the four-phase handshake without
the hold, with its hold assertions loosened to match, passed the phase mode
with the model at a depth of 8 from seeds 6 and 7. The restart mode reaches
the sequence that needs the hold. On the 480 MHz side the acknowledge is
seen low, then high again and then low during the hold, in 41 to 61 holds
per run in the three restart runs of ``test-common`` and in
``vlunit-common``. Copies of the FIFO with the hold of the write side or of
the read side removed (mutants 49 and 50) fail it, with words popped that
were not live or out of order, and they pass the other runs of
``test-common``. On the 156.25 MHz side the first sample after a reset
comes after the other side's fourth edge, so the repeated acknowledge is
never seen there. A copy without the hold of that side alone failed the
restart mode with the model at a depth of 8 from 4 of the seeds 1 to 30
(4, 10, 22 and 30), with a word popped that was not live. It passed the
restart mode from seed 11 with ``bpdc_sync`` and the phase mode from seeds
1 to 10. The run from seed 4 is in ``test-common`` because of that
failure. In it, the read side starts after its own reset and the write
side runs ahead of it and pushes two words. The write side is then reset
34 ps before a read edge, the read side comes up on that edge with flags
taken before the reset, and it pops the first of the two words before it
sees the reset. The runs from seeds 10, 22 and 30 show the same order of
resets and run flags before their failures. The specification allows such
pops until the read side sees the reset, but the scoreboard ends the words
of a write reset at the first read edge on which the read side does not
run. The failures therefore come from a rule of the testbench that is
stricter than the specification, and they do not show that the
156.25 MHz side needs its hold. Whether the FIFO with its hold can reach
the same sequence was not established.

The restart mode also reports the hold margin of each side, the smallest
time from the other side's last acknowledge fall to the sample that the
end of the hold acts on. The FIFO's two cover points of a hold that ends on
a high acknowledge need a margin below zero. The margin was at least
9,909 ps on the 480 MHz side and 12,867 ps on the 156.25 MHz side, in the
three restart runs of ``test-common`` and in ``vlunit-common``, so neither
point is reached.

The handshake is also checked by a Murphi model (``dv/formal/murphi/
bpdc_fifo_reset.m``). It holds the requests, acknowledges, synchronizers
and pointers of both sides at a depth of 2, runs the two clocks at any
ratio and lets the first flop of each synchronizer take either value of a
bit that changed at the other side's last edge or reset. A reference of the
words in flight follows the same rules as the testbench's scoreboard, with
each word tagged by the count of write resets before it, and the model also
checks that neither side runs before the other has seen its reset. It runs
twice, as listed below.

.. table:: Runs of the FIFO reset model

   ===========================  ==========================================  ========
   Target                       Checks                                      States
   ===========================  ==========================================  ========
   ``model-fifo_reset``         Words and run order, with traffic and       217,527
                                resets at any time
   ``model-fifo_reset_live``    Without traffic, both sides can run again   28,816
                                from every state once resets stop
   ===========================  ==========================================  ========

Both runs pass, in under a minute each. The model leaves out the
following. The hold counter is replaced by its timing assumption, four edges
of the other side after the reset and then two of the side's own. A reset
is a pulse between two edges of its own side. A third write reset waits
while a word from before the first is still due to the read side, since the
count of write resets is kept modulo 4. The return after the last reset is
shown to be reachable, not forced, because the model has no fairness
between the clocks. Run with a hold of three edges of the other side, or
with one own edge instead of two, the model fails (a push over a live word
and a pop of no word). With the copy of the acknowledge reset low instead of
high, it still passes, so the hold alone covers a stale acknowledge and the
reset value is a second guard.

``make test-common`` runs the default mode from seeds 1 and 7 and from a
random register state of the FIFO (seed 3), the sequence mode at a depth of
8 from seeds 1 and 2 and from a random state (seed 4), and the phase mode
from a random state of the FIFO and its synchronizers with the real
synchronizer (depth 8, seed 5) and with the model (depth 8, seed 6, and
depth 16, seed 8).

Results
=======

The figures below were measured by the default set and the long set, in
the simulator unless the table names Verilator, with the build of section
Running. The tests ``line_rate`` and ``gcm_rate_rekey`` run with 512
streams and 16,384 records, and ``gcm_jumbo`` with 128 streams. The lead
latencies were measured by ``make top-latency-seeds`` with sealing on, and
the stamp errors by ``make top-host_rx`` and ``make top-host_tx``. The run
times were measured before sealing was built and were not measured again.
Section Coverage gives the coverage figures.

.. table:: Measured figures

   ==============================================  ===============================
   Figure                                          Result
   ==============================================  ===============================
   Lead latency, primary (IPv4, 4 records,         226 to 229 core cycles
   sealed, seeds 1 to 5)
   Lead latency, backup (IPv4, 4 records,          466 to 468 core cycles
   sealed, seeds 1 to 5)
   Ingress stamp minus PHC at the first beat       1.0 to 5.9 ns
   Egress stamp minus PHC at the first beat        -7.7 to -7.0 ns
   Sealed receive at 10 Gb/s, 512 streams          1,024 one-record packets and 64
                                                   control packets, none dropped
   64 key commits under line-rate sealed traffic   5,380 core cycles, none dropped
   Lead latency with a 9,000-byte MTU, 128         227 to 228 (primary) and 466 to
   streams (``gcm_jumbo``)                         468 (backup) core cycles
   Default set, six jobs in parallel               65 s, 198 s of processor time
   ==============================================  ===============================

The substitution figures below name the target that measured them.

.. table:: Substitution figures

   ==============================================  ===================  ===========================
   Figure                                          Result               Target
   ==============================================  ===================  ===========================
   Worst substituted phasor error, interpolated    563 LSB (limit       ``test-subst-accuracy``
                                                   2,048)
   Worst substituted phasor error, extrapolated    500 LSB              ``test-subst-accuracy``
   Worst phasor error over 20,100 jobs,            596 LSB and 341 LSB  ``test-subst-accuracy-long``
   interpolated and extrapolated
   Worst phasor error in the real-time stream      243 LSB              ``top-subst_extrap``
   Worst phasor error over gaps of up to ten       285 LSB              ``top-subst_extrap_long_gap``
   slots
   Lead latency with every lead record             227 to 229 and 467   ``top-subst_latency``
   extrapolated, primary and backup (sealed)       to 468 core cycles
   Lead latency with none to four lead records     226 to 228 and 466   ``top-lead_poison``
   poisoned, primary and backup (sealed)           to 468 core cycles
   The same with the lead streams moved one        226 to 228 and 466   ``top-lead_shift``
   position down by a stream enabled below them    to 468 core cycles
   ==============================================  ===================  ===========================

At seed 1 the default set passes except the tests listed in
``dv/known_issues.txt``. The core reset test
checks the abort counter after three core resets in a row, and it passes
because the abort is reported after the last of them. The order of the
resets makes the check sensitive to their spacing.

Running
=======

The targets below are included from the top-level Makefile. Each test writes
its log and capture under ``$(BUILD)/top`` and ends with the line
``N passed, M failed``.

.. table:: Make targets

   =======================  ======================================================
   Target                   Action
   =======================  ======================================================
   ``test-top``             Model checks and every test of the default set, seed 1
   ``test-top-long``        The long tests
   ``top-NAME``             One test
   ``test-deadline``        ``deadline_sweep`` (300 packets across each close),
                            ``deadline_ahead`` (100 packets with two records
                            ahead of the probe's) and ``deadline_variants`` (40
                            offsets of each write), with the offsets at which
                            each side was seen
   ``test-top-rand``        Six tests from a random start state at the seeds of
                            ``TOP_RAND_SEEDS`` (1 to 6), in the simulator and
                            under Verilator
   ``top-latency-seeds``    The latency test over the seeds of
                            ``TOP_LATENCY_SEEDS`` (1 to 5), with the range of
                            each destination over all of them
   ``test-gcm``             The cipher unit testbench on its cases
   ``gcm-cases``            Write the cipher unit cases again
   ``coverage-top``         The default set under Verilator with line, branch
                            and user coverage and ``--assert``, then the merged
                            totals and annotation (section Coverage)
   ``coverage-units``       The unit testbenches of ``UNIT_COV_TBS`` under
                            Verilator with line and user coverage
   ``coverage``             ``coverage-top`` and ``coverage-units``, then the
                            check of the targets
   ``vl-NAME``              One test under Verilator
   ``test-reset-spacing``   ``reset_spacing_full``, the core reset trains at every
                            spacing from 1 to 40 cycles and three reset lengths,
                            in the simulator and under Verilator
   ``vlunit-UNIT``          One unit testbench under Verilator
   =======================  ======================================================

``deadline_key_phase_primary`` (outside CI) writes the primary's KEY_PHASE
at offsets from -160 to +280 cycles around a deadline, with the settled
stream off because the settled peers hold one key. The specification gives
no window for it, so the test only reports where the side changed and
checks every frame against the side the block took.

The deadline tests take the environment variables below. In the measuring
mode every event goes to the side that the block took, so the sweep maps
where the side changes, and the windows are not checked.

.. table:: Environment of the deadline tests

   ==============================  ================================================
   Variable                        Effect
   ==============================  ================================================
   BPDC_DEADLINE_POINTS            Packets across each close in ``deadline_sweep``
                                   (300), and three times the packets of
                                   ``deadline_ahead``
   BPDC_DEADLINE_VARIANT_POINTS    Offsets of each write in ``deadline_variants``
                                   and ``deadline_key_phase_primary`` (40)
   BPDC_DEADLINE_MEASURE           1 for the measuring mode
   BPDC_DEADLINE_RANGES            Offsets swept in the measuring mode, as
                                   name:first:last separated by commas
   ==============================  ================================================

The build is the one below unless ``TOP_PARAMS`` is given.

.. table:: Parameters of the top-level build

   ===========  ======
   Parameter    Value
   ===========  ======
   NUM_STREAMS  16
   WINDOW       64
   NUM_RECORDS  1,024
   NUM_PHASORS  12
   RETX_BYTES   65,536
   TX_ENTRIES   128
   ===========  ======

The slot period is scaled through a base length of 1 ms, so 50 reports per
second gives a 20 µs slot. The tests use a 10 µs real-time deadline, a 40 µs
settled horizon and a 10 µs future window unless they say otherwise.

Parameter ends
--------------

``make test-top-ends`` runs bringup, reset_core, reset_mac, seq_wrap,
epoch_change and replay at each end of the four parameter ranges, and
slot_map and latency as well at 512 streams. At 512 streams the tests
bringup, latency, reset_core and reset_mac enable every stream, and the
model checks the record of every stream in every frame. Their slots last
400 µs of a 20 ms base (50 per base, a 120 µs deadline and a 160 µs horizon),
because one slot must carry a record of every stream into the port and two
real-time frames of 512 records out of it. slot_map over every stream runs
in ``make test-top-long`` as ``topend-streams512-slot_map_all``. It keeps the
six rates over a 20 ms base, steps the PHC to just before each base period,
lets a share of the streams send in each slot so that their records take at
most half a period on the port, and sets the stations' acks and arrival
watchdogs out of reach. The other tests of the ends enable 16 streams.

The run times below were measured with two simulations at a time on the
shared machine, seed 1.

.. table:: Tests over every stream at 512 streams

   =====================================  ==========  ===========  ========  ===============
   Target                                 Checks      Run time     16        Set
                                                                   streams
   =====================================  ==========  ===========  ========  ===============
   ``topend-streams512-bringup``          6,785       18 s         \-        test-top-ends
   ``topend-streams512-latency``          133,780     72 s         17 s      test-top-ends
   ``topend-streams512-reset_core``       82,709      52 s         21 s      test-top-ends
   ``topend-streams512-reset_mac``        94,029      42 s         17 s      test-top-ends
   ``topend-streams512-slot_map_all``     268,905     339 s        80 s      test-top-long
   =====================================  ==========  ===========  ========  ===============

The four tests of the ends set add about 110 s of processor time. The
longest of them (72 s) is shorter than slot_map at 512 streams with 16
streams enabled (80 s), so on eight cores the set should take well under a
minute longer. bringup enabled 508 streams before, and its earlier time was
not measured apart.

Lockstep against a reference commit
-----------------------------------

The lockstep run checks that a change to the RTL keeps the behaviour at the
ports of the top exactly as it was. The top-level testbench drives the top of
the working tree as usual, and the top of a reference commit is elaborated
beside it in the same simulation and driven by the same inputs. The checker
``bpdc_lockstep`` (``dv/lockstep/bpdc_lockstep.sv``) is bound into
``bpdc_top``, so the hierarchical names that the testbench forces and reads
and the assertions that it binds into the top still reach the top of the
working tree. The checker holds the reference top and compares the signals
below on the rising and the falling edge of their clock.

.. table:: Signals compared in the lockstep run

   ===============================================  ==========  ================================
   Signal                                           Clock       Note
   ===============================================  ==========  ================================
   tx_tvalid_o, tx_tdata_o, tx_tkeep_o,             clk_mac_i   Every bit, also without
   tx_tlast_o, tx_tuser_o                                       tx_tvalid_o
   prdata_o, pready_o, pslverr_o, irq_o, pps_o      clk_core_i  Every bit, also outside an
                                                                access
   rst_unit_n (release registers of the top)        clk_core_i  The testbench reads its width
   ===============================================  ==========  ================================

Two values are equal only when they agree in every bit, with X and Z
compared as values, so a bit that is unknown in one top and known in the
other is a mismatch. The first mismatch is reported as an error with the
signal, the time, the edge and both values, and it ends the test as a
failure. At the end of each run the checker prints the count of checks and
mismatches (``lockstep: N checks against REF ...``).

The reference copy is made by ``dv/lockstep/lockstep_ref.py``. It exports
``rtl/`` at the commit given by ``REF`` with ``git archive`` into
``$(BUILD)/lockstep/ref-REF`` and prefixes with ``ref_`` every module,
package, interface and program of the copy, every macro that the copy
defines (include guards among them) and every file that it includes, and
rewrites the imports, macro uses and include lines to match. Macros given
on the command line, such as ``BPDC_NO_SVA``, keep their names and act on
both tops. The file list of the copy is taken from ``rtl/bpdc_src.f`` of the
commit and written last, as ``ref.f``. The copy is made once for each
``REF`` as written and shared by every case of a run, so a branch name given
as ``REF`` that has since moved needs its folder removed. Both tops take the sizes of the top-level test that runs, and the
reference must have the port list and parameters of the top.
The reference is the last laid-out RTL (commit 69da0d7) unless ``REF`` is
given. The assertions that the testbench binds by module name apply to the
top of the working tree alone. The checker turns off the reference's own
assertions at time zero, because a reference older than the fix of an
internal assertion would otherwise fail runs whose ports agree.

Both tops start from X, not from the random state of the other top-level
runs, because the simulator draws the random start of each instance apart
and the data registers without a reset would differ at the ports while
their valid signals are low. Until the first edge of its clock, each reset
synchronizer of the reference follows the register of the same name in the
top, which the testbench forces high until the pins fall. Each unit release
register of the reference (``g_rst_unit[*].u_rst_stage``) follows the top's
register of the same index for the whole run, so both tops' units leave
every reset on the same edge even where the reset distribution differs (a
register more on the way to each unit). A reference whose top lacks these
registers fails at elaboration. Where the two tops have different counts of
release registers (a unit's reset split over several), the registers that
both hold are compared, and the counts are printed at time zero.

Each case runs through the rule of its own top-level test, with that test's
sizes and plusargs, and passes only if the test passes its own checks and
the log holds a lockstep count with no mismatch. The lockstep run is not
part of ``.ci/run``. The targets and variables are listed below.

.. table:: Lockstep targets and variables

   ========================  ======================================================
   Target or variable        Meaning
   ========================  ======================================================
   ``lockstep``              Every case of ``LOCKSTEP_TESTS``, then the summary in
                             ``results/lockstep.log``
   ``lockstep-NAME``         One top-level test in lockstep, its log in
                             ``lockstep/run-REF/top-NAME.log``
   ``lockstep-ref``          The prefixed copy of the reference RTL
   ``lockstep-check``        sealed with ``tx_tvalid_o`` of the reference delayed
                             by one MAC cycle (``+lockstep_plant=PORT``), which
                             passes only when the run stops on that port
   ``REF``                   Commit of the reference (69da0d7)
   ``LOCKSTEP_TESTS``        bringup, sealed, settled_frames, lead_join_poison,
                             lead_load_one_dest, settled_lag_reuse,
                             align_stop_queued, recovery, slot_map, reset_core,
                             reset_mac, close_coincide and line_rate
   ``LOCKSTEP_EXTRA``        Plusargs added to every case
   ========================  ======================================================

The results below were measured with ``make -j3 lockstep`` at seed 1 on the
RTL of commit b3c241c, with every timing mend of this release, against
``REF=69da0d7``, the RTL before them. The reference's release registers
follow the top's, whose units leave reset two cycles later after the
pins than the reference's own would. Every test passed its own checks with
no lockstep mismatch.

.. table:: Lockstep run of b3c241c against 69da0d7

   ======================  ============  ================
   Test                    Test checks   Lockstep checks
   ======================  ============  ================
   ``bringup``             289           176,207
   ``sealed``              2,804         726,367
   ``settled_frames``      14,518        2,564,741
   ``lead_join_poison``    11,937        1,832,274
   ``lead_load_one_dest``  23,622        1,972,372
   ``settled_lag_reuse``   38,250        4,740,366
   ``align_stop_queued``   26,736        3,711,591
   ``recovery``            359,990       24,750,425
   ``slot_map``            12,693        44,361,550
   ``reset_core``          3,070         1,283,133
   ``reset_mac``           3,425         872,691
   ``close_coincide``      40,355        18,965,850
   ``line_rate``           32,419        3,648,189
   ======================  ============  ================

``make lockstep-check`` stops the sealed test at the first rise of
``tx_tvalid_o``, on the falling MAC edge after it (core cycle 14,670), with
the top at 1 and the delayed reference at 0.

Coverage
========

Coverage is measured by Verilator on the default set. The top-level
testbench is built with ``--coverage-line --coverage-user`` and ``--assert``,
which gives line, branch and user (cover property) points. Toggle and
expression points are not measured. Three builds are made. The first has the
parameters of the top-level build and runs every test of the default set
except ``window_horizon``, which runs in a second build at WINDOW 16, and
``records_full``, which runs in a third at 128 streams. Each test writes a
point file of its own, and ``coverage-top`` merges them into ``merged.dat``
and writes the totals and the annotated sources.

The unit testbenches named in ``UNIT_COV_TBS`` (``dv/tb/verilator.mk``) are
built and run under Verilator as well, each once with its default parameters
and seed 1 (``coverage-units``). Their cover points count towards the cover
point check, so a point is reached when a top-level test or a listed unit
testbench reaches it. Their line and branch points are not merged, and the
line and branch figures below are those of the top-level tests alone. The
transmit transport, timer wheel, receive parser, transmit abort, crypto and
aligner unit testbenches are on the list. A unit joins it when its ``unit.mk`` names
its sources and top in ``UNIT_COV_SRCS_<unit>`` and ``UNIT_COV_TOP_<unit>``,
and the plusargs of its run in ``UNIT_COV_ARGS_<unit>`` (the crypto
testbench reads its cipher case file from ``+cases``).

Verilator keeps one copy of a module for every set of parameters with which
it is instanced, and counts the points of each copy. A line of the CORDIC
stage therefore counts 48 times in the first build, once for each of the 24
rotation and 24 vectoring stages. The copies are named in the order in which
Verilator meets their parameter sets, so some copies of the WINDOW 16 and
128-stream builds have names of their own and count as further points in
the merge.

``make coverage`` passes when every test of the run and every unit run
passes, line and branch coverage of the top-level tests each reach 90 % of
their points, and every cover point is reached
or listed with its reason in ``dv/cover_unreached.txt``. A cover point is one
``BPDC_COVER`` property of a module, named MODULE.LABEL (for example
``bpdc_fifo_sync.c_full``), and it is reached when any instance of the
module reaches it. A listed point that is reached, or that names no cover
property of the RTL, fails the check, so the list is kept current.

Exclusions
----------

The regions below are marked off for Verilator's coverage with
``verilator coverage_off``, each with its reason beside it in the source.

.. table:: Coverage exclusions

   ============================  ================  ==================================================
   Module                        Region            Reason
   ============================  ================  ==================================================
   ``bpdc_aes_sbox``             S-box table       Each of its 256 entries in every instance of the
                                                   AES pipeline would be a point of its own, and the
                                                   build took over an hour to compile. The table is
                                                   checked against the cryptography package by
                                                   ``test-gcm`` and by every sealed top-level test.
   ``bpdc_subst_cordic_stage``   Arctangent table  A function that is evaluated only during
                                                   elaboration, for the stage's constant angle step.
                                                   Its lines never run in simulation.
   ``bpdc_subst_cordic_stage``   Mode select       VECTOR is a parameter, so one arm of the select
                                                   is constant in every stage.
   ``bpdc_tb``                   Whole module      Not part of the RTL.
   ============================  ================  ==================================================

Figures
-------

The figures below were measured by ``make coverage`` within ``.ci/run`` on
a clean clone of commit 8f70b39, over the tests of the default set, the
merged points of the three builds and the point files of the seven unit
testbenches on the list.

.. table:: Coverage figures

   ==================================  ==============================  ======
   Points                              Reached                         Target
   ==================================  ==============================  ======
   Line                                92.3 % (3,150 of 3,412)         90 %
   Branch                              95.4 % (5,202 of 5,450)         90 %
   User, one per module copy           67.5 % (164 of 243)             none
   Cover points, by module and label   122 of 126, the other 4 listed  all
   ==================================  ==============================  ======

In that run the top-level runs passed 2,033,011 checks and the unit runs
1,437,716. The 128-stream build adds module copies whose points are partly
reached, so line coverage is lower than that of the two other builds alone.

In that ``.ci/run``, which took 44 minutes on 8 cores shared with the long
runs, coverage ran on
four of them from the start, beside the other checks.
