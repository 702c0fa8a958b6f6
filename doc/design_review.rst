..
   ===========================================================================
   design_review.rst : faults found in the plan and their coverage
   ===========================================================================

#############
Design review
#############

.. sectnum::

Findings
========

The plan was reviewed before design work by working concrete cases through
it. Each finding below gives the failing case, its severity, the fix that
the design carries and the test or run that covers it.

.. list-table:: Findings on the first review of the plan
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-1
     - high
     - After reset the stream state reads epoch 0 and sequence 0, so a sender at epoch 0x9000_0000 or sequence 0x8000_0100 is rejected forever, and one at 0x100 causes a NAK storm
     - A synchronized bit per stream and per peer, cleared by reset and enable. The first authentic packet loads epoch and sequence and marks nothing missing
     - test-rx_transport (sender first seen at and above 2^31), top-seq_wrap
   * - DR-2
     - high
     - At 50 reports/s a settled close and a real-time close fall in one cycle every slot, and the settled walk delays the real-time lead past 1 µs
     - Real-time close first on a tie, and a settled segment starts only if it ends before the next real-time deadline
     - test-timer_wheel (tie order), test-aligner (settled walk paused for a real-time close), test-out_builder (settled guard), top-close_coincide (25, 50, 100 and 200 per second)
   * - DR-3
     - high
     - The lead budget covered one destination, so the backup's lead started about 2.5 µs after the deadline
     - Leads of 4 records, both built first and sent back to back
     - top-latency, test-tx_path (lead latency)
   * - DR-4
     - high
     - A transmit descriptor table of W entries fills long before the ring, and the builder waits or overwrites a live descriptor
     - A descriptor table of TX_ENTRIES with its own send window, and abandon-oldest until a descriptor and two segments are free
     - test-tx_transport (abandon on ring space, on descriptors and with a held read), top-table_full, top-ring_full, top-dest_stops_acking
   * - DR-5
     - high
     - A stream disabled with records awaiting settlement leaks them, and on re-enable a stale present bit sends an old record
     - A draining state that releases the column, refuses enable until drained and clears the transport state on enable
     - top-stream_drain, test-aligner (draining and enable again)
   * - DR-6
     - medium
     - With the free list empty a packet is acknowledged and then dropped at the store
     - The transport reserves records before it accepts and rejects with no state change, and the record rule is checked at enable
     - test-rx_transport (store exhausted), test-record_store (reservation boundary), test-ctrl, top-slot_rules
   * - DR-7
     - medium
     - A NAK expiry and a packet with a new gap read the same stale state, and the new gap is abandoned without a NAK
     - One read-modify-write pipeline with forwarding for every update, and separate ack and NAK pending bits
     - test-rx_transport (expiry meets packet, every pipeline distance), make model
   * - DR-8
     - high
     - The four output copies at ingress line rate need twice the port, and real-time frames back up into the next slot
     - An egress budget per slot, and unsent real-time segments dropped at the next deadline
     - test-subst (late frame), test-tx_path (drop at the next deadline), top-line_rate
   * - DR-9
     - medium
     - Loss found only by the next arrival misses the horizon at low report rates
     - An arrival watchdog per stream that sends a tail NAK
     - test-rx_transport (arrival expiries after the directed cases and in the random traffic, each tail NAK checked against the model, and model case P3), top-nak_resend, top-watchdog_loss
   * - DR-10
     - medium
     - With W = 16 at 240/s a lost sequence leaves the window before its resend arrives
     - span below W, refused at the register write
     - test-ctrl (span against WINDOW at the boundary), top-slot_rules, top-window_horizon
   * - DR-11
     - medium
     - After 2^31 + 2 packets a replay of the first one compares as newer
     - At most 2^31 minus W packets per epoch, with a stop and an interrupt
     - test-tx_transport (warning at 2^30, stop at 2^31 - W)
   * - DR-12
     - medium
     - A double-bit error found at the settled read leaves nothing to send, and the anchor may already point at the poisoned record
     - Every job carries its substitute's source, the poisoned record is replaced within the job, and anchors move only on a clean read
     - test-record_store (double-bit error, anchor and later end read in the same job), test-subst, top-ecc_poison
   * - DR-13
     - low
     - A destination's two streams share a key and would reuse nonces with one stream number
     - Each has its own stream number
     - test-tx_transport (stream number per kind), top-align_hold
   * - DR-14
     - low
     - A slot entry of a 14-bit index and three flags does not fit 16 bits
     - About 17 bits, with presence in a bitmap
     - test-aligner (every job built from the slot entries checked against the model, at 1,024 records), topend-streams512-bringup (16,384 records, every stream enabled)
   * - DR-17
     - high
     - A newer epoch or an enable clears a stream's pending NAK bit while its number is still queued. The stream queues again, the queue holds two entries of one stream and overflows, or a push is dropped with its bit left set, and the stream is never NAKed again
     - A pending bit is cleared only by the build that takes its entry, one queue per kind, and a stale request is judged on the state its build reads
     - test-rx_transport (case pending kept, assertions a_nak_req_once and a_nak_req_count), formal-rx_transport-prove, formal-nak_bound-prove, model-rxt_pipe
   * - DR-19
     - medium
     - Control packets and segments share one sealer, and one control packet is staged at a time, so 512 NAKs leave one per data frame
     - Control packets wait in queues of their own, in the order handed over, and are sealed ahead of the next data packet, so they leave back to back at each frame boundary
     - test-tx_path (acks and NAKs sealed in the order handed over, control frames back to back after a maximum frame and between data packets at the sealer), top-recovery, top-nak_order, top-ctl_seq_order
   * - DR-20
     - medium
     - The NAK bound stopped at the control port and left out the transmit path, the PTP and host share and the lead window
     - The bound runs to the first beat at the MAC port and counts a maximum frame, a busy sealer, a lead window, the shares and a request due on every stream
     - Assertion a_nak_wire_bound in every top-level RTL run, top-nak_resend, top-recovery, top-nak_order

Second review
=============

A second reading of the plan found the cases below. Each was turned into a
test or a rule of the specification.

.. list-table:: Findings on the second review of the plan
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - SR-1
     - high
     - After a forward PHC step of one second at 240/s the close backlog lasts 8 ms, and a timely record lands in the ring entry of an older slot that has not closed, which is then sent as measured
     - Each ring position keeps the number of the slot it holds. A record is accepted only if its slot is open and less than 32 above the oldest unreleased slot, and a long step closes the ring and jumps
     - test-aligner (forward step of 100 slots), test-timer_wheel (step of 500 slots), top-phc_step
   * - SR-2
     - high
     - Enabling a stream again restarted its outgoing control sequence, so an ack reused a nonce under the same key
     - The outgoing control sequence is kept across disable and enable, and restarts only with a new block epoch
     - test-rx_transport (streams 0 to 3 reset at the start of the random traffic after control packets of the current block epoch, each later control sequence checked against the model), assertion a_ctl_seq_monotonic
   * - SR-3
     - medium
     - The control replay check ignored the epoch, so after a restart every ack and NAK was rejected until the old count was passed
     - Control epoch kept beside the control sequence, a newer epoch loads the sequence
     - test-tx_transport (control replay with epochs), make model
   * - SR-4
     - medium
     - Renewing the epoch at the packet limit stopped protection traffic, and a buffered settled packet of the old epoch was rejected as stale
     - An early interrupt at 2^30 packets. Old epoch settled entries are resent unchanged and the new epoch waits for them
     - test-tx_transport (warning at 2^30, epoch renewal), top-epoch_renewal
   * - SR-5
     - high
     - A core reset cut a transmit frame without TLAST, so the next frame joined it
     - The MAC side finishes the presented beat and ends an open frame with an abort beat
     - test-tx_path (core reset in mid-frame), top-reset_core
   * - SR-6
     - medium
     - Duplicates were not acknowledged, so one lost ack stalled a sender until give-up
     - A duplicate or too-old packet of the current epoch arms the ack timer
     - test-rx_transport (duplicate after a lost ack)

Later work
==========

The sealing, the settled stream and the substitution methods changed the
architecture, and were reviewed the same way while they were built. The
cases below were found by working them through the design or by the
tests, and each is fixed in the design or listed in the known issues.

.. list-table:: Findings on the sealing, settled stream and substitution
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - LR-1
     - high
     - A sealed packet cut by the next start of packet left its counter block and GHASH result queued, so every later sealed packet was checked against the wrong tag
     - The cutting start of packet releases the cut packet's tag entries and unused keystream
     - test-crypto (sealed packet cut at every length)
   * - LR-2
     - high
     - Destination packets were sealed with key slot 512 + d at every stream count, out of range below 512 streams
     - Key slot NUM_STREAMS + d
     - top-sealed, top-latency (16 streams)
   * - LR-3
     - medium
     - Two-word sealed packets cut back to back at one word per cycle could put 19 packets with tag entries into the 36-cycle delay, over the 16-entry queues
     - A packet cut in the cycle after its second word is not opened
     - test-crypto (40 sealed packets cut after two words, then after three, each starting in the cycle after the one before, and a run that mixes cuts after two, three and four words with whole packets of the reference cipher)
   * - LR-4
     - medium
     - A transmit packet whose plaintext is shorter than its header length hung the sealing service
     - The length block flushes the GHASH engine, and the length is asserted
     - Assertion a_length_matches in test-crypto, test-gcm and every top-level RTL run. No test gives a plaintext shorter than its header length, because the assertion would fail it, so the flush after a short plaintext is not exercised (listed in the known issues)
   * - LR-5
     - medium
     - A key commit could starve while both directions used the shared pipeline on every cycle
     - A commit goes before the direction that does not own the cycle
     - top-gcm_rate_rekey, test-gcm (commits under traffic)
   * - LR-6
     - high
     - The time from a real-time close to its leads depended on which records were missing
     - One fixed-latency pipeline per job kind, which present records pass too
     - test-subst (latency of every kind), top-subst_latency
   * - LR-7
     - medium
     - Real-time words could overtake or collide with settled words in the shared rotation CORDIC
     - A real-time job waits until the last settled word has left the rotation
     - test-subst (settled then real-time, random backpressure)
   * - LR-8
     - medium
     - The vectoring angle of a small anchor kept few bits and spoiled interpolation toward a large one
     - The parts are normalized before vectoring
     - test-subst, test-subst-accuracy (small and one-LSB phasors)
   * - LR-9
     - high
     - A resend read of the oldest entry held its descriptor, so 144 settled copies were skipped when the table filled
     - Descriptors are freed past a frame being read while its ring words stay held
     - test-tx_transport (abandon with a held read), top-table_full
   * - LR-10
     - high
     - A skipped settled sequence shifted every later ack onto the wrong entry
     - A skipped sequence takes an entry of its own that is never live (RR-20)
     - test-tx_transport (acks after skipped sequences, acks around a held resend). Neither case makes a skip, and the coverage run reaches no skipped grant (c_skip in dv/cover_unreached.txt)
   * - LR-11
     - high
     - A real-time walk running past the next deadline left non-lead copies waiting for a wire guard that could not pass while the close waited for the builder
     - Non-lead real-time copies are dropped while a deadline is due
     - test-tx_path (deadline due), top-phc_step
   * - LR-12
     - high
     - An entry freed after it was queued for resend was sent
     - The offer is checked against the entry's flags in the cycle it is taken
     - test-tx_transport (freed after queued), formal-tx_transport-bmc, assertions a_never_sent_after_free and a_never_sent_after_ack in every top-level RTL run
   * - LR-13
     - medium
     - An ack or NAK of a long span could back up into the receive path
     - A queue of four, one 64-entry group per cycle and at most 32 cycles per packet, overflow counted
     - test-tx_transport (random spans)
   * - LR-14
     - high
     - A settled guard of 4,800 ns at a slot period below it held settled segments forever
     - The guard is the smaller of 4,800 ns and half the period, the pause the smaller of 5,600 ns and three quarters of it
     - test-aligner (240 per second), test-out_builder (guard at a short period)
   * - LR-15
     - high
     - After a PHC step the piled-up closes waited for a slack that could not rise, and the output path stopped
     - The guard lifts at zero slack, and the pause is waived while a settled close waits for the walk in hand
     - top-phc_step
   * - LR-16
     - high
     - A real-time frame between two segments of a settled frame overwrote the builder's state of the settled frame
     - Records left and segment index kept per kind
     - test-out_builder (settled frame passed by a real-time frame)
   * - LR-17
     - medium
     - A draining stream's anchor could be released while a job of the other close kind still named it
     - The release waits until no job of the other kind is out
     - top-stream_drain_settled (the timing of an outstanding job is not forced, listed in the known issues)
   * - LR-18
     - high
     - At 512 streams the first close after ALIGN_EN waited for the record store's reset sweep and its leads left 2,051 and 2,291 cycles after the deadline
     - The store takes jobs during its reset sweep
     - topend-streams512-latency
   * - LR-19
     - high
     - A settled copy that the crypto unit could not seal (no key in its phase) would have been committed to the ring
     - The frame writer's commit is cancelled for such a copy, so it is never stored or sent
     - top-settled_no_key, top-gcm_tx_no_key
   * - LR-20
     - medium
     - The APB read path missed 480 MHz by 79 ps after placement
     - Reads take one wait state from a registered address
     - synth-place-unit-ctrl, test-ctrl and test-top (one wait state checked on every read)
   * - LR-21
     - medium
     - With the read wait state an HRX_DATA read could return a word without advancing when a frame committed between setup and access
     - The word follows what the setup cycle saw
     - test-ctrl (host receive race at every offset)
   * - LR-22
     - low
     - A PHC set could not load the fraction
     - PHC_FRAC is staged and loaded with seconds and nanoseconds
     - top-phc_frac, test-time
   * - LR-23
     - low
     - A frame starting in the first MAC cycle after a MAC reset was dropped without a count
     - It counts on CNT_RX_RESET_DROP, and frames lost whole in the FIFO to a MAC reset are specified as uncounted
     - top-reset_mac, test-rx_parser
   * - LR-24
     - high
     - A core reset cut a transmit frame while the MAC held the presented beat, and the MAC took that beat only after the FIFO's reset flag had cleared. The frame stayed open with no abort beat and was aborted and counted only at the next start of frame (found under Verilator with two core resets 4 and 8 cycles apart)
     - The MAC side keeps the cut until it loads the abort beat, counts an abort when the MAC takes its beat, and an assertion at the port checks that a cut frame ends with one abort beat
     - test-tx_path (two and three core resets 1 to 40 cycles apart, MAC resets, overlapping resets, from a random register state in both simulators), vl-cover_tx_host_share, top-cover_tx_host_share, top-reset_spacing, test-reset-spacing (every spacing from 1 to 40 cycles, outside CI)
   * - LR-25
     - medium
     - The UDP checksum of a settled frame covers the ciphertext and tag and is known only after the last word, when the ring word that holds it would already be written, and the one-port ring macro has no write mask to patch it
     - The first two ring words of each settled frame stay in a register until the commit and are written then, and the entry is offered only after that write
     - test-tx_transport (every length modulo 32 bytes, checksum in the held header words checked against the bytes read), top-settled_frames
   * - LR-26
     - high
     - A 9,014-byte resend read at wire pace takes about 3,471 cycles while an append comes every 1,240 or so. With the ring at its reserve and the tail held by the read, the third append would wait or overwrite words still to be read
     - A read holds no ring words. An append into words the read has still to fetch cuts it with one cut beat, counted in CNT_TT_READ_CUT, and a started frame ends with an abort beat at the MAC port
     - test-tx_transport (resend held at the reserve, read held at the tail, abandon with a fetch in flight), test-tx_path (settled read cut by the transport), top-held_resends
   * - LR-27
     - low
     - A fair arbiter on the ring's one port that gives the cycle after a full gather register to a read loses an append word
     - A full gather register always wins the port, and the reads have a prefetch buffer of four ring words
     - test-tx_transport (appends over a ring lap, fetches held back by a full gather register, no missing word inside a frame)
   * - LR-28
     - high
     - Either reset cleared the live flags of both sides of a clock-crossing FIFO at once, so the peer-reset, full and empty flags of the other side changed between that side's clock edges. A reset asserting in the setup time of the other side's edge could leave some of its registers seeing the reset and some not, so a transmit frame could close without its abort beat or a FIFO word be half taken
     - A reset acts at once only on its own side, and the other side learns of it through a four-phase request and acknowledge in each direction. After its reset a side holds its request low for four edges of the other clock plus two of its own, and raises it only on a low acknowledge, so an acknowledge left from before the reset is never taken as the answer. The pointers cross one flop behind the flags. The core side answers an abort report only while the FIFO shows the MAC side running, since the MAC side now withdraws a report a few cycles after a core reset
     - test-common (resets at offsets across the other clock's cycle, in both orders, from one own edge up, under traffic, with a synchronizer model that resolves setup-window samples at random, from a random register state, and resets just after a side's request rose), test-tx_path, top-reset_core, top-reset_mac, model-fifo_reset and model-fifo_reset_live (the handshake at any clock ratio with setup-window samples resolved either way)
   * - LR-29
     - high
     - An enable while both slot mappers derived after a slot-register write started the aligner a cycle after the timer wheel, because only the aligner took the slot registers through an input register. With a real-time deadline in that cycle, the wheel's first real-time close named a slot that the aligner's ring did not hold, and the aligner skipped it, so no frame was sent for that slot
     - The timer wheel takes the slot registers through the same input register, so both mappers are ready in the same cycle and both units start from the PHC of that cycle
     - test-aligner (enable while the mappers derive with a real-time deadline in the cycle after the start sample, first slot walked with a job for every enabled stream), test-timer_wheel
   * - LR-30
     - medium
     - The slot registers accepted a settled horizon below the real-time deadline. The settled close of each slot then came ahead of its real-time close and retagged the ring position, so every real-time close was skipped and no real-time frame was sent, with no error reported
     - The span check of the ALIGN_EN write refuses a horizon below the deadline with PSLVERR, and an assertion holds the rule while the aligner is enabled. The aligner still handles the setting if it is given one
     - test-ctrl (horizon at, one below and one above the deadline, at the largest deadline, with a span rule broken as well, and a refused write that changes no CTRL bit), top-slot_rules (one below refused, at the deadline accepted), top-model

Release review
==============

The release was read again against the requirements, and its full-size
timing, layout, proofs and coverage were run. The cases below were found
there, each fixed in the design or listed in the known issues.

.. list-table:: Findings on the release
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RR-1
     - high
     - A settled resend offer that changed to a longer entry in the first cycle a start was allowed was started on the verdict of the previous entry and ran about 2.4 µs past the deadline
     - The verdict is used only while the offered length equals the one it was made for
     - test-tx_path (settled offer changed in the first free cycle)
   * - RR-2
     - medium
     - Every host and PTP frame was guarded as 9,018 bytes, so a 60-byte PTP frame waited up to about 7.4 µs before each real-time deadline, and a longer host frame was guarded too short
     - The guard takes each queued frame's own length, at least 60 bytes, carried on every beat of the host queue, once the head has shown it for three cycles
     - test-tx_path (short, long and back-to-back frames), top-wire_guard_short, top-host_tx, top-ptp_time
   * - RR-3
     - high
     - The resend offer register kept the descriptor of a freed entry, so once its slot was reused and marked, a take sent the old entry's ring words with its length
     - A held resend descriptor is dropped when its slot is allocated again, and no allocation meets a resend read in flight; assertions on every take and every allocation
     - test-tx_transport (resend offer of a reused slot, and the buffer alone), bind files in every top-level RTL run
   * - RR-4
     - high
     - An ack of the current epoch for a sequence never sent (such as 2^32 - 1) freed the newest old-epoch entry
     - Ack and NAK spans are clipped to their own epoch's entries at the epoch boundary
     - test-tx_transport (buffer alone), formal-tx_transport-bmc (a_freed_by_ack_or_abandon)
   * - RR-5
     - medium
     - The old-epoch flag came true again whenever the tail ran a multiple of the table size past the epoch boundary, so current-epoch acks could be taken as old-epoch ones
     - The flag is set at the epoch write and cleared when the tail reaches the boundary
     - top-table_full
   * - RR-6
     - high
     - The core reset was released from its synchronizer through one buffer tree to every flop and missed recovery by up to 278 ps at the top, so units could leave reset a cycle apart
     - One release register per unit behind the synchronizer, all released on the same edge
     - synth-place (recovery met), top-reset_core, top-reset_mac, top-reset_core_settled
   * - RR-7
     - high
     - The retransmit rings were read and written at a latency of one, and the write enable path to their 512 tiles per destination missed by 838 ps
     - Read latency four for the rings and descriptor tables, with the RAMs' resets connected (they were open, which left input-stage enables unknown at latencies above one)
     - synth-place-unit-tx_transport, test-tx_transport (latency-four run)
   * - RR-8
     - medium
     - The ack engine formed its 32-bit offsets as single carry chains, the send window reached the offers through logic, and a key commit loaded the 256-bit key from the address decode, each missing 480 MHz
     - Offsets in 16-bit halves over two cycles, a registered window limit, and the staged key sent during the commit pulse
     - synth-place-unit-tx_transport, synth-place, test-tx_transport, test-ctrl, top-gcm_rekey_tx
   * - RR-9
     - medium
     - The 512-stream outage test fed the model every first send of a slot at the cycle it was queued, although the port takes 193.6 ns per packet, and read the last settled frame before it had left the port
     - The testbench puts each station packet on the wire in its own turn and waits for the frame's wire time; the ring sizing rule is stated in the specification
     - top-outage_512
   * - RR-10
     - medium
     - The resend order with entries marked on both sides of the tail in one cycle was not checked
     - Directed case
     - test-tx_transport (resend order)
   * - RR-11
     - medium
     - No bound on a NAK could be stated without rates, because control builds have the lowest issue priority
     - The bound is stated in counted cycles, 15 + 12 × NUM_STREAMS, and each request taken ahead adds at most four
     - formal-nak_bound-prove, bind file in test-rx_transport and every top-level RTL run
   * - RR-12
     - low
     - The transport timer delivery bound was derived, not proved, and its derivation left out a bucket walk restarted by an arm
     - Proved on a reduced wheel with free arms, checked at full size by an assertion in every top-level RTL run
     - formal-tmr_delivery-bmc, bind file in test-timer_wheel and every top-level RTL run
   * - RR-13
     - medium
     - The reference model predicted settled substitutes twice, so the two predictions could disagree unseen
     - One path through the float64 substitution model with the specification's tolerance
     - every settled and substitution top-level test, top-model
   * - RR-14
     - medium
     - The 512-stream parameter end enabled 16 streams, so frames of 512 records were never checked
     - bringup, latency and both reset tests over every stream, slot_map over every stream in the long set
     - topend-streams512-bringup, topend-streams512-latency, topend-streams512-reset_core, topend-streams512-reset_mac, topend-streams512-slot_map_all
   * - RR-15
     - medium
     - Line coverage read 56.9 % because the CORDIC stage's arctangent function, evaluated only at elaboration, gave 1,248 unreachable points over 48 parameter copies, and cover points were not gated
     - Coverage off around the function with its reason; cover points gated with a list of reasons for the unreached
     - make coverage
   * - RR-16
     - low
     - The pipelined multiplier existed twice, and three files were past the split size
     - One parameterized multiplier in the common library and the files split by stage
     - test-mul_pipe, test-aligner, test-subst, test-subst-accuracy
   * - RR-17
     - high
     - Three units fail routing beside the register-file macros (transmit path, control unit, aligner), and the transmit transport and crypto unit were not laid out
     - The register-file tiles are placed in one ring at the core edge with their pins facing the core, an 8 um channel cut from the rows at every pin edge and no M5 track across a pin. Every unit now routes with no violation. The transmit path (hold at its input ports) and the transmit transport (setup from its input ports) still fail timing alone and are listed in the known issues
     - make pnr-unit-aligner, pnr-unit-tx_path, pnr-unit-ctrl, pnr-unit-crypto, pnr-unit-tx_transport
   * - RR-18
     - medium
     - The synthesized top at the layout size, run from X with traffic, drives tx_tvalid_o unknown after about 19,900 cycles
     - The unknown started in the checksum region masks of the first frame, decoded from header bytes that the unreset header register had not captured yet. Every value of those bytes gives the same masks, but the cell models cannot see that. The receive parser's header register is now reset
     - make pnr-gate (bringup, reset_core, reset_mac and settled_frames from X)
   * - RR-19
     - low
     - The scheduler recorded a settled offer's length while the offer was idle, so on its first valid cycle the age counter compared against a descriptor that may never have been written (unknown in a run from X)
     - The length is taken only while the offer is valid, with assertions that the length and age are known
     - test-tx_path, top-settled_frames, top-x-settled_frames (a run of settled_frames from X in make test)
   * - RR-20
     - high
     - With the epoch offset moved back at each skip, an ack mapped sequences granted before the last skip onto other entries, so acked entries were resent and entries the ack did not name could be freed
     - A skipped sequence takes the next entry, never live and holding no ring words, and the abandon rule runs after it, so the offset stays fixed for the epoch
     - test-tx_transport (acks around a held resend), top-cover_tx_ring. Neither makes a skip, and the coverage run reaches no skipped grant (c_skip in dv/cover_unreached.txt)
   * - RR-21
     - high
     - A segment that the builder was building at a deadline reached the path after the next close was taken and was sent, while the earlier segments of its frame had been dropped
     - The segment buffer drops a later segment of a real-time frame whose lead came before the last deadline
     - test-tx_path (late segment), top-cover_tx_stalled_deadline
   * - RR-22
     - low
     - The close handshake assertion fired when alignment stopped with a close waiting, though the wheel withdraws it by rule
     - The assertion holds the close only while the wheel stays enabled
     - test-timer_wheel (alignment stopped while a close waits), top-cover_tx_rt_overrun
   * - RR-23
     - medium
     - A unit laid out alone had its port delays taken from an ideal clock edge while its registers sat behind its own clock tree, so the transmit path missed hold from its input ports at both corners
     - In the layout, the ports of a unit alone are timed against virtual clocks whose source latency follows the unit's own clock arrival from clock tree synthesis on. Synthesis, the placement check and the top keep the ports on the real clocks
     - make pnr-unit-tx_path and the other eleven units of make pnr

Review of the restart, storage and control-queue changes
========================================================

The changes to restart, storage and the control queues were reviewed by
working cases through the plan in the same way. The finding on restart is
given below. DR-17, DR-19 and DR-20 of this review are in the first table,
and DR-16, DR-18 and DR-21 are listed under later work as LR-26, LR-25 and
LR-27.

.. list-table:: Findings on the restart change
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - DR-15
     - high
     - A release sweep run at the enable costs up to 15,360 count updates (about 32 µs), while a record accepted just before the enable reaches the aligner about 93 cycles later. If its ring position is not yet swept, the old present bit makes it a duplicate and the old record goes out with code none
     - The sweep runs when ALIGN_EN is cleared, one ring entry per cycle, and keeps the anchors. STATUS.ALIGN_SWEEP shows it, and an enable while it is set completes with PSLVERR, so the first lap after a restart finds an empty ring
     - test-aligner (stop with records in every ring position, every count back to its anchors' holds, first lap placed), test-ctrl (enable refused during the sweep and at its last cycle), top-align_restart, top-stale_close, top-align_sweep

Defects of the release
======================

The cases below were found in the release by driving its ports with legal
input (RD-1 to RD-8), by a review of the mended specification by a reviewer
who had only the requirements and the specification (RD-9 to RD-13), and by
a top-level test after the mends (RD-14).

.. list-table:: Defects of the release and findings on their mends
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - RD-1
     - high
     - The arrival watchdog was armed for ARRIVAL_ALLOW alone, so a station that kept to a 10 µs period drew a tail NAK 64 ticks after every packet, and every live stream did at the reset values
     - The control unit converts the slot period into ticks, rounded up, and the receive transport arms the watchdog for that period plus ARRIVAL_ALLOW, saturated at the timer's longest delay
     - test-rx_transport, test-ctrl (conversions and their latency), top-watchdog_period, top-watchdog_period_reset
   * - RD-2
     - high
     - Where the close's seconds carried into bit 32 the real-time slack read zero for about 7 µs, the second segment of a real-time frame was dropped to both destinations, and the close order assertions fired
     - Slack, close order, the ring jump search and the aligner's horizon test take seconds modulo 2^48, with serial compares over two stages
     - test-timer_wheel (crossings of 2^32 and 2^48 seconds), test-aligner, formal-timer_wheel-prove and -bmc (PHC window across the wrap), top-sec_wrap, top-sec_wrap_low
   * - RD-3
     - medium
     - One to four poisoned lead records each cost an anchor read of about 20 cycles, and the backup's lead reached 510 to 512 cycles
     - A poisoned real-time record is replaced from the substitution unit's copy of its stream's anchor, with no read of the anchor (MD-1)
     - test-subst, test-record_store, top-lead_poison
   * - RD-4
     - high
     - At an MTU of 9,072 bytes or more the builder and the aligner cut segments of more than 69 records, which overran the segment buffer and the ring's largest frame
     - Both take at most 69 records a segment at any MTU
     - test-out_builder (MTUs 9,071 to 16,383), top-segment_cap, top-segment_cap_16000
   * - RD-5
     - high
     - A NAK was sealed ahead of an ack built before it, so its station took the later ack for a replay and dropped it
     - One control queue, sealed in the order the receive transport hands packets over, which is control sequence order. The NAK bound to the wire keeps its value
     - test-tx_path (acks then NAKs in hand-over order), top-ctl_seq_order, top-ctl_seq_order_min, a_ctl_wire_order in every top-level run, formal-nak_bound-prove
   * - RD-6
     - high
     - At 85 % egress load the settled walk issued a whole frame of jobs, a settled segment was held by the builder's guard until the deadline, and the real-time lead followed about 1,000 cycles late
     - Settled segments are issued only while the slack covers the sealing bound of every settled segment owed (MD-2), and the builder never holds one
     - test-aligner, test-out_builder, top-lead_egress_load
   * - RD-7
     - high
     - A sealed packet of an epoch exactly 2^31 from the stream's was judged against the current window and accepted
     - The epoch compare takes all 32 bits, and an epoch that is neither the stream's nor newer is stale
     - test-rx_transport (epochs 2^31 and 2^31 - 1 away), top-epoch_half
   * - RD-8
     - medium
     - The layout of a unit alone timed no reset recovery or removal, and no path between the two clocks had a delay bound
     - Each unit's reset port takes minimum and maximum delays on its own clock, the array exception starts at that port, and every crossing path is bounded by one destination period (a Gray pointer by one core period)
     - make pnr (recovery, removal and crossing reports of every unit at WC and BC)
   * - RD-9
     - high
     - A settled segment of 69 interpolated records issued 5.6 µs before a deadline was built in time, but its second destination's copy was sealed after the deadline, so the leads started about 860 and 1,100 cycles after it. With measured records the sealer fell behind the builder across segments by a whole copy each
     - The sealing bound counts the build or first copy, then the second copy, of every settled segment owed (MD-2)
     - test-aligner (transmit path model), top-lead_settled_copies
   * - RD-10
     - high
     - An MTU write between a settled walk's first job and the builder's first word made the builder cut the frame at another size than the aligner, so a real-time lead reached an open settled segment and the output hung
     - The aligner takes the MTU at the settled close and sends each settled segment's size to the builder with its first job, and the builder's cut uses it
     - test-out_builder (MTU write after a segment's size), top-mtu_mid_walk
   * - RD-11
     - low
     - The lead cache was tagged by position, so when a stream enabled below the lead moved the lead streams one position down, their poisoned lead records found no anchor at their new positions and read it. The backup's lead left at 491 to 493 cycles with three such records
     - Every stream's real-time anchor has its copy whatever its lead position (MD-1)
     - top-lead_shift, test-subst (streams joining the lead)
   * - RD-12
     - low
     - After a PHC forward step of 31 slots at a 1 ms period, a due real-time close waits in the timer wheel behind a settled close that the aligner takes only when the walk in hand ends, so the lead is hundreds of µs late
     - Settled closes wait in a queue in the aligner (MD-2), so a due real-time close is taken at once unless its ring position still serves a pending settled close
     - top-lead_queue_step, test-aligner
   * - RD-13
     - low
     - No rule of the receive transport chapter cleared tail_pend, so read literally every later NAK of a stream would carry the tail flag
     - The chapter states that a NAK build clears nak_pend and tail_pend, as the design does
     - test-rx_transport, top-watchdog_period (one tail NAK only)
   * - RD-14
     - medium
     - With real-time slots shorter than the port can carry, the slack reached zero and rose again without a deadline pulse, and the builder sent later segments of a frame whose middle segments the transmit path had dropped
     - A slack of zero cuts the real-time frame in the builder as a deadline pulse does
     - test-out_builder (slack of zero inside a frame), top-cover_tx_rt_overrun

Defects of the mends
====================

The cases below were found in the mended release by driving its ports with
legal input (MD-1 to MD-3), and by two reviews of the specification of the
fixes by reviewers who had only the requirements and the specification (AC
rows for the anchor copies, SQ rows for the settled close queue).

.. list-table:: Defects of the mends and findings on their fixes
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - MD-1
     - high
     - With the four lowest streams disabled 2 µs before a real-time close, the next four streams led with one, two or four poisoned records, whose anchors no lead entry held, and the backup's lead reached 491 to 521 cycles
     - The substitution unit keeps a copy of every stream's real-time anchor, written from every clean real-time read and read for every real-time job with a present record and an anchor, so a poisoned real-time record never reads its anchor from the record store
     - test-subst, test-record_store, top-lead_join_poison, top-lead_join_poison_ip6, top-lead_poison_outside, top-lead_poison_takeover, top-lead_poison_back_to_back, a_copy_tag and a_copy_job_ends in every run
   * - MD-2
     - high
     - With the primary alone at MTU 240 and 18 stations, each one-record settled segment waited for the path to empty, the settled frames fell behind their closes, a settled close waiting at the timer wheel held the real-time close behind it, and the leads grew to 611 cycles (2,569 with 20 stations, where a real-time frame was cut)
     - Settled closes wait in a queue of 32 in the aligner. Settled segments follow each other through the output path while the slack covers the sealing bound of every settled segment owed, the transmit path reports each one sealed, and control headers are held off the sealer in the last 3,500 ns before a deadline while segments are owed
     - test-aligner, test-tx_path, test-out_builder, top-lead_load_one_dest, top-lead_load_long, top-lead_load_one_dest_20, top-lead_load_two_dest, top-lead_load_mtu576, top-lead_load_jumbo, a_settled_before_lead in every run
   * - MD-3
     - medium
     - The placed top missed 480 MHz by 87.85 ps on the lead cache of the substitution unit, and by 43.35, 23.52 and 1.33 ps in the time unit, the timer wheel and the receive transport
     - Carry-select halves in the time unit's snapshot and seconds adders, the receive transport's stage 2 distances and the timer wheel's slack, 8-bit digits in the timer wheel's slot map, a registered back step offset, and the anchor copies in place of the lead cache
     - make synth-place, synth-place-unit-time, synth-place-unit-timer_wheel, synth-place-unit-rx_transport
   * - AC-1
     - high
     - With streams 0 to 59 disabled 2 µs before a close while 60 to 63 led, the real-time walk visited the 60 draining streams first, and the backup's lead reached 528 to 636 cycles until they had drained
     - The walk issues every job first and visits the draining streams after its last job, so they cost the lead no cycle
     - test-aligner (first job 38 cycles after the close with streams draining ahead of and between the enabled ones), top-lead_drain_ahead, top-lead_drain_ahead_ip6, top-lead_drain_between, top-lead_drain_between_ip6
   * - AC-2
     - low
     - A single-bit error in a copy was corrected without a count, and an uncorrectable one showed only as a no-data code
     - A copy that a job uses counts its corrected words on CNT_SB_CORRECTED and its uncorrectable words on CNT_SB_POISON with IRQ_POISON. ECC_INJECT does not reach the copies
     - test-subst (copy errors counted only when used)
   * - AC-3
     - low
     - The storage section's macro counts mixed whole-top and unit synthesis without saying so
     - Each count names the run it comes from
     - make synth-place, make pnr
   * - AC-4
     - low
     - The lead table gave no IP version, and the IPv6 primary, whose lead copy is two beats longer, was not measured with poisoned records
     - Each row names its destinations, and the IPv6 primary is measured
     - top-lead_join_poison_ip6
   * - AC-5
     - low
     - The row order of copy writes and reads, the phase of the copy RAM, the jobs that read a copy and the end of such a job were not stated
     - The substitution chapter states them, and an assertion checks that a job using a copy ends at its record
     - test-subst, a_copy_job_ends in every run
   * - SQ-1
     - high
     - After a forward step with one settled close queued, a real-time close of the same ring position overtook the queued settled close, released its records and lost its settled frame without a count
     - A real-time walk waits while its ring position still serves any pending settled close, in hand or queued. Records of a position reused while its settled close lags more than 32P - H - F are counted on CNT_AL_FUTURE or CNT_AL_PAST
     - top-lead_queue_step, top-settled_lag_reuse, test-aligner
   * - SQ-2
     - high
     - With the queue full after a forward step of about 100 slots, the next settled close waited at the wheel with the real-time closes behind it, the slack read zero and every walk paused for good
     - The settled walk does not heed the slack while more than one settled close is queued behind it, at every period
     - top-lead_queue_step
   * - SQ-3
     - high
     - A second epoch write or an ack freeing 512 entries kept settled grants back for up to about 6,100 or 512 cycles while the abandon rule or the tail ran, past the 13 cycles of the sealing bound
     - Grants run beside the abandon walk and the tail run and are given by the 13th cycle after the destination's previous commit
     - test-tx_transport (grants beside a forced walk and beside a tail run), a_grant_wait in every run
   * - SQ-4
     - high
     - The bound charged two copies to one destination, and with 20 stations at MTU 240 the settled trail grew by about 0.1 frame a period
     - The bound counts the copies of the destinations that take the segment. The trail stays bounded up to 18 stations and grows at 20, whose frames with an ack for every packet need more than the port carries (aligner chapter, section Settled progress)
     - top-lead_load_one_dest, top-lead_load_one_dest_20_long (fails, listed)
   * - SQ-5
     - medium
     - The NAK bound to the wire did not count the control hold, and the hold stayed set while the slack read zero
     - The lead window L of the NAK bound counts the hold (6,175 cycles), and the hold ends when the slack reads zero
     - formal-nak_bound-prove, the bound's assertion in every top-level run
   * - SQ-6
     - medium
     - The sealing bound holds only for periods of at least 4/3 of one segment's bound, which MTU writes and short periods could break
     - Each settled close's segment size is capped so that one segment's bound fits 3/4 of the period (25 records at 10 µs, 69 from 21,456 ns), and below 3,908 ns no lead bound is promised
     - test-aligner (caps of 2 and 69 records), top-lead_settled_copies, top-mtu_mid_walk
   * - SQ-7
     - medium
     - CTRL written 0 with settled closes queued left a settled segment unsealed for good, so ALIGN_SWEEP stayed set and ALIGN_EN could not be set again
     - While tx_en is 0, segments of both kinds are dropped and counted and still reported sealed. The interface gives the sweep time with closes queued
     - top-align_stop_queued, test-tx_path (tx_en cleared)
   * - SQ-8
     - low
     - The control header's cost differed between chapters, a lead table row could not occur under the bound, the assertion of the bound had no exemption for the walks that may ignore the slack, and the holder table lacked a release
     - One figure (10 sealer cycles a header), the row names the rule that issues its segments, the assertion skips deadlines while a segment issued without the bound is owed, and the table lists the release
     - top-settled_lag_reuse, a_settled_before_lead in every run

Placement spread
================

The placement check of the whole top missed 480 MHz on an end whose RTL had
not changed, and each mend of the worst end moved the miss to the next.
The rows below give the causes found in the placed top's reports and their
fixes. Every fix but PS-7 keeps the value of every register in every
cycle, which ``make lockstep`` checks at the top's ports against the RTL
before the fixes. PS-7 releases every unit two cycles later after the reset
pin, and the lockstep run holds the reference's release registers to the
top's, so the units of both are still compared cycle for cycle.

.. list-table:: Causes of the placement spread and their fixes
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Finding
     - Fix
     - Test or run
   * - PS-1
     - high
     - Synthesis sized each path to its own estimate of the layout, so long carry chains ended within a few ps of the clock by the estimate, and the placed top lost 100 to 330 ps on ends whose RTL had not changed
     - Synthesis alone reads a setup margin of 300 ps on the core clock. Placement and sign-off time the stated clocks
     - make synth-place at synthesis seeds 0, 1 and 2
   * - PS-2
     - high
     - Carry-propagate adds of 32 bits in the multipliers and in the slot map, close tracker, back step, divider steps and checksum totals were built as ripple chains of full adders, 60 to 65 ps a bit (the step multiplier missed by 79.71 ps)
     - Every multiplier add stage in carry-select parts of 8 bits and every digit product at most 8 by 8 bits. Carry-select halves or thirds in the slot map, close tracker, back step, control divider and span sums. The control checksum adds the 20 low bits of its parts
     - test-mul_pipe, test-aligner, test-timer_wheel, test-ctrl, test-tx_path, make synth-place
   * - PS-3
     - high
     - Registers that copy another unit's register (the aligner's PHC and slot configuration) load the same value in every cycle, and synthesis merged them into their source, so subtracts and digit products started across the die
     - The copies carry the keep attribute, as the release registers do
     - make synth-place (the copies are in the netlist)
   * - PS-4
     - medium
     - Late picks and FIFO reads ahead of adds: the anchor copy queue choosing the operands of the angle subtract, the sealed buffer choosing the checksum of the framer's base, and flop FIFO read muxes into the interpolation, the output builder and the aligner
     - Every candidate is added or subtracted and the result picked after. FIFOs whose readers need a flop hold their head in a register (HEAD_Q of bpdc_fifo_sync)
     - test-subst, test-subst-accuracy, test-tx_path, test-out_builder, test-aligner, test-common
   * - PS-5
     - medium
     - One register fed loads spread over the die: the walk's job count from the walk masks, the aligner's presence flag, the control unit's read address
     - The job count is taken from the registered job mask, the presence flag and the read address are held in kept copies for each group of loads
     - test-aligner, test-ctrl, make synth-place
   * - PS-6
     - medium
     - The record store's one release register reached its free list, its control and its array stages across the die through up to 50 repair buffers (recovery +287.78, +33.69, +65.01 and -66.27 ps in four placements)
     - The record store takes five release chains of the top: its control, the free list's sweep, pointers and counts, and the array's group stages, all released on the same edge
     - test-record_store, top-reset_core, top-recovery, a_free_released and a_array_released in every run, make synth-place
   * - PS-7
     - medium
     - The core reset synchronizer sits near the reset pin at one edge of the die, and its path to the release registers of the units on the far side missed recovery by 161.61 ps, and by 231.30 ps with two registers in series
     - Each unit's release passes three registers in series behind the synchronizer, so it crosses the die in three cycles. Every unit still leaves reset on the same edge, the fifth rising edge after the pin rises (or the sixth). The default placement of the final RTL still misses by 2.76 ps on this path (Known issues of the README)
     - top-reset_core, top-reset_spacing, test-reset-spacing, make synth-place at seeds 0, 1 and 2, make lockstep

Model counterexamples
=====================

Each rule of the transport that the Murphi models check was also removed
from a copy of a model, and each removal gave a counterexample. The design
keeps every rule, and each counterexample is a directed test.

.. list-table:: Counterexamples of the protocol models
   :header-rows: 1
   :widths: 6 8 30 30 26

   * - Id
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - M1
     - high
     - Loading the window on the first packet by marking the NAK floor as received lets an ack free a packet that was delayed, not received
     - The load marks only the packet itself, and sequences below it are neither missing nor received
     - test-rx_transport (model case M1), make model
   * - M2
     - high
     - Giving up a gap by setting its bitmap bits lets the next ack free a lost packet at the sender
     - Give-up raises the NAK floor and leaves the bitmap as it is
     - test-rx_transport (model case M2), make model
   * - M3
     - medium
     - Comparing the control sequence before the control epoch accepts an old-epoch ack after a restart
     - The control epoch is compared first
     - test-tx_transport (model case M3), make model
   * - M4
     - medium
     - More than half the sequence space per epoch lets a stale NAK read as newer than the newest sequence
     - At most 2^31 minus the window packets per epoch
     - test-rx_transport (model case M4), test-tx_transport (limit stop), make model
   * - M5
     - high
     - With acks applied to any epoch, an ack of the old epoch frees the new epoch's entry with the same sequence
     - Acks and NAKs act only on entries of the data epoch they name
     - test-tx_transport (model case M5), top-ack_epoch, make model
   * - P1
     - high
     - Without the forwarding register an update issued four cycles after another of the same stream reads the RAM in the cycle of its write and loses it
     - The write of stage 4 is forwarded to the read of a later update
     - test-rx_transport (model case P1, every pipeline distance), make model
   * - P2
     - high
     - A hazard check on stages 1 and 2 only lets a NAK expiry three cycles after a packet read the state from before it
     - An update waits while its stream is in stages 1 to 3
     - test-rx_transport (model case P2), make model
   * - P3
     - medium
     - A watchdog expiry on a stream whose NAK is already queued is sent without the tail flag
     - The tail pending bit is set even when a NAK is already pending
     - test-rx_transport (model case P3), make model

Runs outside CI
===============

Every test and run named in the tables above exists as a make target, a
top-level test or a case of a unit testbench. Most run in ``make test``,
``make formal`` or ``make coverage``. The rows below are covered in part by
runs that CI does not make.

.. table:: Rows covered by runs outside CI

   ==================================================  ==========================================
   Run                                                 Rows
   ==================================================  ==========================================
   ``make model`` (``model-rxt_pipe``,                 DR-7, DR-17, SR-3, LR-28, M1 to M5, P1 to
   ``model-fifo_reset``, ``model-fifo_reset_live``     P3
   and the transport models)
   ``test-reset-spacing``                              LR-24
   ``test-top-long`` (``top-outage_512``,              RR-9, RR-14
   ``topend-streams512-slot_map_all``)
   ``synth-place``, ``synth-place-unit-ctrl``,         LR-20, RR-6, RR-7, RR-8, MD-3, PS-1 to
   ``synth-place-unit-tx_transport`` and the other     PS-7
   units
   ``pnr-unit-NAME``                                   RR-17, RR-23, RD-8, AC-3
   ``pnr-gate``                                        RR-18
   ``lockstep``                                        PS-1 to PS-7
   ==================================================  ==========================================
