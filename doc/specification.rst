..
   ===========================================================================
   specification.rst : functional specification of Bhilai-PDC
   ===========================================================================

###############################
Bhilai-PDC functional behaviour
###############################

.. sectnum::

Design
======

Bhilai-PDC concentrates synchrophasor records from up to 512 input streams
that arrive on one 10GBASE-R port. Records arrive over a sealed
selective-repeat transport, are stored once in a shared record store and are
placed by timestamp into slots. Each slot closes twice. At the real-time
deadline the slot is sent at once, with every missing record replaced by a
flagged substitute. At the settled horizon the slot is sent again on a
reliable transport, with late and recovered records in place and the
remaining gaps interpolated. Both streams go to a primary and a backup
control center. Frames are stamped against an IEEE 1588 hardware clock (the
PHC).

The receive path runs from the MAC through the receive parser, the crypto
unit's hold buffer and the receive transport into the record store and the
aligner. The output path runs from the aligner's slot closes through the
record store's read side, the substitution datapath, the output builder and
the transmit path back to the MAC. The timer wheel raises the slot closes
from the PHC, and the control unit holds the registers.

Transport protocol
==================

The same protocol runs in both directions. A sender numbers its data packets
with a 32-bit sequence inside an epoch. A receiver accepts each sequence at
most once, acknowledges what it received and asks for what it misses. The
rules below bind both ends. The block is the receiver of the input streams
and the sender of the settled streams, and the stations and control centers
must follow the same rules.

Sequences and epochs
--------------------

Sequences and epochs compare by serial-number arithmetic on 32 bits. A is
newer than B when ``(A - B) mod 2^32`` is between 1 and 2^31 - 1. A sender may
start an epoch at any sequence and sends at most 2^31 minus the window
packets in one epoch, so that a replayed packet of the same epoch can never
compare as newer than the receiver's highest sequence. A sender that
restarts uses a newer epoch.

Receiver rules
--------------

The receiver keeps, for each stream, a synchronized bit, the sender's epoch,
the highest sequence accepted and a bitmap of the last W sequences. The
synchronized bit is cleared by reset and when the stream is enabled. Each
authentic data packet is handled by the first rule that applies. An epoch
that is neither the stream's own nor newer is older, so a packet whose
epoch is exactly 2^31 away from the stream's is rejected and counted as
stale.

.. table:: Receiver rules for data packets

   ==============================================  ==========================================
   Case                                            Action
   ==============================================  ==========================================
   Stream not synchronized                         Load epoch and highest sequence from the
                                                   packet, mark nothing missing, accept
   Newer epoch                                     Reset the window to this packet, drop
                                                   pending NAK state, accept
   Any other epoch (older)                         Reject, count as stale
   Sequence above the highest                      Shift the bitmap, accept, sequences
                                                   skipped over become missing
   Sequence within the window, bit clear           Set the bit, accept
   Sequence within the window, bit set             Reject, count as duplicate, arm the ack
   Sequence below the window                       Reject, count as too old, arm the ack
   ==============================================  ==========================================

A duplicate or too-old packet of the current epoch arms the ack-delay timer
but changes no other state. Without that, a lost ack would leave a sender
with a full send window resending a packet that the receiver keeps
rejecting, until its give-up count abandoned data that had in fact arrived.

Control packets
---------------

Acks and NAKs carry a control sequence and an epoch of their own, taken from
the sending end's control counter and the sending end's epoch. The receiver
of control packets keeps, per peer, a synchronized bit, the control epoch and
the last control sequence accepted. A peer that is not synchronized loads
both from the first authentic control packet. A control packet with a newer
epoch loads the epoch and the sequence. A control packet with an older epoch
is rejected. Within one epoch, a control sequence that is not newer than the
last one is rejected and counted as replayed. Comparing the epoch first
lets a restarted peer be heard at once, because its control sequence starts
again from 0.

The block's outgoing control sequence for a stream is kept when the stream is
disabled and enabled again, and restarts only when software writes a new
block epoch. Restarting it on enable would seal a second ack under a nonce
that was already used with the same key.

The block sends the acks and NAKs of a stream in the order of their control
sequences, with none skipped, because a station would reject a packet that
arrived after one with a higher sequence. A packet that the crypto unit
could not seal is the one exception, and leaves a gap.

Acks, NAKs and give-up
----------------------

After accepting data the receiver arms the stream's ack-delay timer if it is
idle, and on expiry sends one ack that lists the highest sequence and up to
four received ranges. When a sequence becomes missing, the stream's NAK timer
is armed for the NAK delay. On expiry a NAK that lists up to four missing
ranges is sent, and the timer is armed again with a delay that doubles up to
the configured maximum. A new gap restores the initial delay. After the
give-up count of NAKs without progress, the stream's missing sequences are
abandoned and never asked for again. Each accepted packet also arms an
arrival watchdog of one slot period plus an allowance, so it does not expire
while a stream keeps to its period. Its expiry sends a NAK with the tail
flag, which asks for everything after the highest sequence, so a lost last
packet is found at any report rate. The period is counted in whole timer
ticks, rounded up, and follows a register write after a short conversion.
The sum saturates at the longest timer delay (Receive transport, section
Timers and control requests).

Sealing rules
=============

Every packet is sealed with AES-256-GCM. The transport header is the
associated data, and the nonce is the stream, the direction, the epoch and
the sequence. No key and nonce pair may ever seal two different plaintexts,
and the rules below follow from that.

.. table:: Sealing rules

   ==========================================================  ==========================================
   Rule                                                        Reason
   ==========================================================  ==========================================
   Settled packets are stored sealed and resent byte for byte  A changed resend under the same nonce
                                                               would expose the GHASH key
   A data packet carries no field that changes on resend       Acks and NAKs travel in their own packets
   Every packet carries its sender's epoch, and a control      The block's control sequences restart
   packet names the data epoch that it acknowledges            after a reset, so its nonces need a new
                                                               epoch
   Nothing is sealed until software has written the block's    The block keeps no state across a reset
   epoch after a core reset
   The transmit side interrupts when a stream reaches 2^30     The stream would otherwise stop in the
   packets in the current epoch, so that software can write    middle of protection traffic
   a new epoch in good time
   The transmit side stops its streams and interrupts when a   A replayed packet of the same epoch
   stream reaches 2^31 minus the window, until software        would compare as newer past this count
   writes a new epoch
   The real-time and settled streams of a destination have     They share the destination's key without
   their own stream numbers                                    sharing nonces
   A key is written through a staging register and committed   A packet never sees half a key
   whole
   A packet reads its key once, at its start                   Rekeying during a packet is harmless
   ==========================================================  ==========================================

A settled packet of an old epoch that is still waiting for its ack must be
resent unchanged, with the old epoch. A new epoch therefore takes effect for
settled data only once every old-epoch entry has been acknowledged or
abandoned, and the receiving control center keeps accepting resends of the
previous epoch until then. The transmit transport chapter gives the gate
that holds new-epoch settled packets back.

Resets
======

Each domain has its own reset, and either can be asserted alone. No port
accepts a transfer while the logic behind it is in reset.

Both resets assert asynchronously. The MAC reset is released by a two-flop
synchronizer. The core reset is released by a two-flop synchronizer and then
by three release registers in series for each unit, the last placed among
that unit's logic (five such chains for the record store, whose free list
and array stages lie apart on the die), so the release crosses the die in
three cycles and every core unit leaves reset on the same edge. That is the
fifth rising edge of ``clk_core_i`` after ``rst_core_n_i`` rises, or the
sixth where the release falls close to an edge.

.. table:: Effect of a reset of one domain

   ==============  ================================================================
   Reset           Effect
   ==============  ================================================================
   MAC alone       The MAC side of both FIFOs empties. The core side drops the
                   frame in flight in either direction and counts it. The shadow
                   counter restarts and locks to the PHC again. A real-time
                   segment lost this way is counted, and a settled packet lost
                   this way is resent by the transport.
   Core alone      All transport, slot, record and key state is cleared. The MAC
                   side drops received frames and, on transmit, finishes the
                   beats it takes before it sees the reset, ends an open frame
                   with an abort beat and then holds ``tx_tvalid_o`` low. The
                   abort is counted in ``CNT_TX_ABORT`` once the core side runs
                   again. ``pready_o`` stays low. Software must write the
                   block's epoch again before anything is sent.
   ==============  ================================================================

Reset crossing
--------------

A reset reaches the other domain only through the asynchronous FIFOs of the
receive parser, the transmit path and the time unit. A reset clears its own
side of each FIFO at once. The other side learns of it from flags taken
through a two-flop synchronizer, and only the synchronizer's output is used
there. The peer-reset, full and empty flags of a side, and every register
that reads them, therefore change only on an edge of that side's own clock.

Each side sends a request and an acknowledge of the other side's request,
and each pair follows a four-phase handshake. A reset clears the side's
pointer, request and acknowledge. The acknowledge follows the other side's
request as seen through the synchronizer, one cycle later. The request
rises once the side's hold has passed since the release and the other
side's acknowledge is seen low, and it stays high until the next reset. A
side runs, and takes pushes or pops, while its own request and
acknowledge are high and it sees the other side's request and acknowledge
high. A side that does not run clears its pointer. The steps after a reset
of side A are listed below.

.. table:: Reset handshake of a FIFO

   ====  ========================================================================
   Step  Event
   ====  ========================================================================
   1     The reset clears A's pointer, request and acknowledge.
   2     Side B sees A's request low, stops, clears its pointer and drops its
         acknowledge.
   3     A leaves reset, waits for its hold, sees B's acknowledge low and
         raises its request.
   4     B sees A's request high and raises its acknowledge. B runs, since it
         sees A's acknowledge of its own request high again.
   5     A sees B's acknowledge high and runs.
   ====  ========================================================================

The hold is needed because B's synchronizer can still carry a high request
from before the reset, for example when A resets just after its request
rose. B then raises its acknowledge once more, and it drops it for good
only on the fourth edge of its own clock after the reset asserts. Without
the hold, A could take a low acknowledge from before that stale rise as the
answer to its reset. A's copy of the acknowledge resets to high, and the
request stays low until two of A's samples were taken after B's fourth
edge. The hold of a side therefore lasts at least two plus four times the
ratio of the other clock's period to its own, rounded up, in cycles of the
side's own clock from the release. The hold of each side is listed below.

.. table:: Hold of the FIFO sides

   ==========  ===============  ============  ==============
   Side        Clock            Hold cycles   Constant
   ==========  ===============  ============  ==============
   Core side   480 MHz          15            ``CdcHoldCore``
   MAC side    156.25 MHz       4             ``CdcHoldMac``
   ==========  ===============  ============  ==============

A FIFO between other clocks needs its hold set again from the same rule.
The hold counts from the release, so it covers a reset of any length. The
reset synchronizers give the shortest reset that reaches a FIFO, which is
low from the assertion to the second rising edge of its clock after the
release, at least one clock period. The FIFO needs no more than the time
its registers take to reset, and its testbench applies resets that end on
the first edge of the side's own clock after they assert.

Each pointer crosses through three flops, one more than the flags. A reset
clears a pointer and its side's request at the same instant, and a pointer
that jumps to zero changes many Gray bits at once. With the extra flop, B
sees the request low no later than the first sample that mixes old and new
pointer bits, and it ignores its copy of the pointer from then on. B uses
the copy again only in step 4, when both pointers have been zero for a
round trip of the flags, so the copy is the cleared pointer.

B sees a reset of A on the fourth edge of its own clock after the reset
asserts at the latest. Until then the read side can still pop words written
before a reset of the write side, and words that the write side pushes after
the read side's reset asserts are lost. Both sides run again at most eleven
MAC cycles after the later release, for resets of any length. The bound adds
the later side's hold, two of its edges to raise the request, four edges of
the other side to raise its acknowledge and three of the later side to see
it. The FIFO's unit testbench measures both (``make test-common``). A
Murphi model of the handshake (``make model-fifo_reset`` and ``make
model-fifo_reset_live``) runs the two clocks at any ratio and checks the
words in flight and the return of both sides after the last reset, as
described in the verification document.

Clock steps
===========

A forward step of the PHC closes every slot whose deadline it passes, in slot
order. A step that passes more slots than the slot ring holds closes the
slots that can still hold records and then continues from the current slot.
A record is accepted only if its slot is still open and less than 32 slots
above the oldest slot that has not been released, so a record can never land
in the ring entry of an older slot that has not closed yet. A backward step
only delays closes and never reopens a closed slot. The NAK, ack-delay and
retransmit timers count a free-running tick of the core clock, so a PHC step
moves only the slot deadlines.

Configuration rules
===================

Four rules tie the slot registers to each other and to the build. With P
the slot period, D the real-time deadline, H the settled horizon, F the
future window and span the ceiling of ``(H + F) / P``:

* span must be below 32, the number of ring slots.
* span must be below the window W, so that a lost sequence is still inside
  the window when its resend arrives.
* the enabled streams times ``(span + 2)`` must not exceed NUM_RECORDS, which
  leaves room for the anchors.
* H must not be below D. A settled close ahead of the real-time close of its
  slot would retag the ring position, and the real-time close would then be
  skipped with no frame sent.

The rules are checked when the aligner is enabled and at each stream enable
while it runs. A write that would break one completes with PSLVERR and
changes nothing. Slot-shaping registers can be written only while the aligner
is disabled.

Disabling a stream while traffic runs puts it into a draining state. Its new
records are dropped, and closes still release its slot entries and anchors
but emit nothing for it. It can be enabled again only once it has drained,
and an enable write before that completes with PSLVERR. Enabling a stream
clears its receive state to unsynchronized.

Storage
=======

Every RAM sits behind one of the two wrappers in ``rtl/common``. In
synthesis an array of more than 4,096 bits is built from macros of the
ASAP7 platform, and a smaller one from flops. One-port arrays use the SRAM
macros (fakeram7, one read or write port, no write mask). Arrays that need a
read and a write in the same cycle use the register-file tiles (fakeregfile,
one read and one write port, 8 Kbit for the 128 x 64 tile), and are kept to
a few dozen tiles each. The wrapper picks the tile of lowest area for each
array.

The table below lists every RAM with its macro kind and tile count at the
default sizes (``rtl/bpdc_default.f``) and at the layout sizes
(``rtl/bpdc_layout.f``). The counts come from the synthesis of the whole
top at each size on commit b3c241c (``make synth-place`` and the synthesis
of ``make pnr-gate``).

.. table:: RAMs and their macros

   ======================  ==================  ==================  =======  ======
   RAM                     Unit                Macro               Default  Layout
   ======================  ==================  ==================  =======  ======
   Record array            record store        fakeram7_2048x39        256      16
   Free list               record store        fakeregfile_128x64       32       2
   Reference counts        record store        fakeregfile_128x64        8   flops
   Key slots               crypto              fakeram7_256x256         15       3
   Hold buffer             crypto              fakeram7_256x256          4       4
   Descriptor queue        crypto              fakeregfile_32x46        10      10
   Peer queue              crypto              fakeregfile_64x64         4       4
   Stream state            receive transport   fakeregfile_128x64       32       8
   Ack request queue       receive transport   fakeregfile_128x64        1   flops
   NAK request queue       receive transport   fakeregfile_128x64        1   flops
   Timer entries           timer wheel         fakeregfile_128x64       16       1
   Bucket heads            timer wheel         fakeregfile_128x64        2       2
   Slot table entries      aligner             fakeregfile_128x64       32       4
   Presence bitmaps        aligner             fakeregfile_128x64        2   flops
   Anchors                 aligner             fakeregfile_128x64        4   flops
   Anchor copies           substitution        fakeram7_2048x39          8       2
   Host receive data       control             fakeregfile_128x64       16      16
   Host transmit data      control             fakeregfile_128x64       16      16
   Segment buffer          transmit path       fakeregfile_128x64       18      18
   Sealed buffer           transmit path       fakeregfile_128x64       18      18
   NAKs to seal            transmit path       fakeregfile_64x64         8       8
   Control at the sealer   transmit path       fakeregfile_32x46        10      10
   Sealed control packets  transmit path       fakeregfile_64x64        10      10
   Retransmit rings        transmit transport  fakeram7_256x256     2 x 64   2 x 8
   Descriptor tables       transmit transport  fakeregfile_128x64    2 x 4   flops
   Walk bases              transmit transport  fakeregfile_128x64    2 x 2   flops
   Total                                                               663     168
   ======================  ==================  ==================  =======  ======

The whole top's synthesis at the default sizes holds the macros below, of
which the eight fakeram7_2048x39 tiles of the substitution datapath
(``u_subst``) are the anchor copies.

.. table:: Macros of the top at the default sizes

   ==================  =====
   Macro               Tiles
   ==================  =====
   fakeram7_2048x39      264
   fakeram7_256x256      147
   fakeregfile_128x64    210
   fakeregfile_64x64      22
   fakeregfile_32x46      20
   Total                 663
   ==================  =====

The timer entries are the info, next and previous link RAMs of the timer
wheel (8, 4 and 4 tiles at the default). At the layout sizes the stream
state is built from fakeregfile_64x64 tiles and the anchor copies from
fakeram7_256x256 tiles. The retransmit rings hold 256-bit ring words,
so appends gather four words into one write and reads fetch ring words
ahead of the transmit path. The three transmit path queues
are those of the control packets (Transmit path, section Control packets).

The reason for each RAM's kind is given in the table below.

.. table:: Ports and kind of each RAM

   ==========================  =====  ============================================================
   RAM                         Ports  Reason
   ==========================  =====  ============================================================
   Record array                1RW    The two sides take alternate cycles on a 144-bit row, which
                                      moves one 64-bit word per cycle for each
   Anchor copies               1RW    Reads and writes take alternate cycles on a 288-bit row of
                                      four words, and a real-time job of 16 cycles needs at most
                                      four of each
   Key slots                   1RW    Read once per packet start in each direction and written by
                                      a commit in a cycle without a lookup
   Hold buffer                 1RW    Rows of four 64-bit words, so the receive side writes and
                                      the drain reads at most once in four cycles each, at one
                                      word per cycle
   Free list                   1R1W   An index can be freed and another allocated in the same
                                      cycle
   Reference counts            1R1W   A two-stage read-modify-write takes one update per cycle
   Descriptor and peer queues  1R1W   FIFOs pushed and popped in the same cycle
   Stream state                1R1W   The update pipeline reads one stream while it writes back
                                      another, one update per cycle
   Ack and NAK request queues  1R1W   FIFOs pushed and popped in the same cycle
   Timer entries and heads     1R1W   Arms, cancels and the expiry walk read and relink in the
                                      same cycle
   Slot table, presence and    1R1W   The table pipeline reads and writes back one operation per
   anchors                            cycle
   Host receive data           1R1W   The parser writes one beat per cycle and is never stalled,
                                      while software reads over APB
   Host transmit data          1R1W   Software writes over APB while a frame is read at one beat
                                      per cycle
   Segment and sealed buffers  1R1W   One half is filled at one word per cycle while the other is
                                      read at one word per cycle
   Control packet queues       1R1W   FIFOs pushed and popped in the same cycle
   Retransmit rings            1RW    256-bit ring words, so each side needs one access in four
                                      cycles at one 64-bit word per cycle
   Descriptor tables and       1R1W   Appends, acks and reads of one destination in the same
   walk bases                         cycle
   ==========================  =====  ============================================================

Units
=====

.. include:: spec/rx_parser.rst
.. include:: spec/time.rst
.. include:: spec/crypto.rst
.. include:: spec/rx_transport.rst
.. include:: spec/timer_wheel.rst
.. include:: spec/record_store.rst
.. include:: spec/aligner.rst
.. include:: spec/subst.rst
.. include:: spec/out_builder.rst
.. include:: spec/tx_transport.rst
.. include:: spec/tx_path.rst
.. include:: spec/ctrl.rst
.. include:: spec/protocol_models.rst
