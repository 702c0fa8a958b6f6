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
the design carries and the test or run that covers it. A covering entry of
"not built yet" means the part of the design that the case exercises does
not exist in this release, and the rule is in the specification.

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
     - test-timer_wheel (tie order), test-subst (settled build guard); the settled walk is not built yet
   * - DR-3
     - high
     - The lead budget covered one destination, so the backup's lead started about 2.5 µs after the deadline
     - Leads of 4 records, both built first and sent back to back
     - top-latency, test-tx_path (lead latency)
   * - DR-4
     - high
     - A transmit descriptor table of W entries fills long before the ring, and the builder waits or overwrites a live descriptor
     - A descriptor table of TX_ENTRIES with its own send window, and abandon-oldest until a descriptor and two segments are free
     - not built yet (retransmit buffer)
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
     - test-rx_transport (watchdog tail NAK), top-nak_resend
   * - DR-10
     - medium
     - With W = 16 at 240/s a lost sequence leaves the window before its resend arrives
     - span below W, refused at the register       t write
     - est-ctrl (span against WINDOW at the boundary), top-slot_rules
   * - DR-11
     - medium
     - After 2^31 + 2 packets a replay of the first one compares as newer
     - At most 2^31 minus W packets per epoch, with a stop and an interrupt
     - test-tx_transport (warning at 2^30, stop at 2^31 - W)
   * - DR-12
     - medium
     - A double-bit error found at the settled read leaves nothing to send, and the anchor may already point at the poisoned record
     - Every job carries its substitute's source, the poisoned record is replaced within the job, and anchors move only on a clean read
     - test-record_store (double-bit error, anchor read in the same job), test-subst
   * - DR-13
     - low
     - A destination's two streams share a key and would reuse nonces with one stream number
     - Each has its own stream number
     - test-tx_transport (stream number per kind), top-align_hold
   * - DR-14
     - low
     - A slot entry of a 14-bit index and three flags does not fit 16 bits
     - About 17 bits, with presence in a bitmap
     - test-aligner (slot entries)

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
     - test-rx_transport (stream reset keeps the control sequence), assertion on the control sequence
   * - SR-3
     - medium
     - The control replay check ignored the epoch, so after a restart every ack and NAK was rejected until the old count was passed
     - Control epoch kept beside the control sequence, a newer epoch loads the sequence
     - test-tx_transport (control replay with epochs), make model
   * - SR-4
     - medium
     - Renewing the epoch at the packet limit stopped protection traffic, and a buffered settled packet of the old epoch was rejected as stale
     - An early interrupt at 2^30 packets. Old epoch settled entries are resent unchanged and the new epoch waits for them
     - test-tx_transport (warning at 2^30); the settled rule is not built yet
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
