..
   ===========================================================================
   tx_transport.rst : transmit transport unit
   ===========================================================================

Transmit transport
------------------

The transmit transport (``bpdc_tx_transport``) owns the sequence numbers of
the block's output streams, the retransmit buffer of each destination's
settled stream and the replay state of the acks and NAKs that the control
centers send back. Each destination has a real-time and a settled stream,
each with its own stream number and sequence counter. The real-time stream is
sent once. The settled stream is sent under the sender rules below, from a
buffer that holds every settled packet exactly as it was first framed.

Each destination has its own buffer (``bpdc_tx_retx``): a ring of RETX_BYTES
in one-port SRAM macros and a descriptor table of TX_ENTRIES entries, with their own
pointers, timer and ack engine. Nothing is shared between the two buffers
except the read port towards the transmit path, which serves one frame at a
time, so a destination that stops acknowledging never holds the other back.

The ring and the descriptor table answer a read READ_LATENCY cycles after it
is issued (1 to 4, and 4 in the default build). At the default size a ring
spans 64 SRAM macros, so a latency of 4 registers the port and each stage of
the read mux near the macros.

Sequence allocation
~~~~~~~~~~~~~~~~~~~

A request names a destination and a stream kind. It is granted in the cycle
it is presented, and the response below is valid in that cycle.

.. table:: Sequence response

   ==========  =================================================================
   Field       Value
   ==========  =================================================================
   stream      ``rt_stream`` or ``settled_stream`` of the destination, by kind
   epoch       ``cfg_epoch.epoch``
   seq         Next sequence of that stream, which then increments by one
   ==========  =================================================================

No request is granted while any of the following holds:

* the epoch has not been written since reset (``epoch_valid`` is 0),
* ``cfg_glb.tx_en`` is 0,
* the transmit side is stopped by the packet limit,
* ``epoch_wr_i`` is asserted in that cycle,
* the unit is in reset or in the first cycle after it,
* the request is settled and its destination's buffer is filling an entry
  or writing the held header words of its last commit, has no free
  descriptor, or has less than one maximum frame of ring free while the
  room wait lasts (see Settled grant wait).

A request that is not granted may be held, and it is granted in the first
cycle in which none of these holds. All four sequence counters restart at 0
when software writes the epoch. The refusal in the cycle of the write keeps a
packet from pairing the new epoch with a sequence of the old one.

A settled grant also allocates the next descriptor of that destination's
table for the packet (the entry is filling). If the ring still has less
than one maximum frame (282 ring words) free when the room wait ends, the
grant carries ``seq_skip_o``: the sequence is used up, the transmit path
discards that copy, and CNT_TT_BUF_FULL counts it. The skipped sequence
still takes the next entry, which holds no ring words and is never live, so
every sequence of an epoch has an entry of its own. For the same reason a
grant is never given without a free descriptor. The abandon rule below
keeps the room of the next grant free, and a read holds no ring words (see
Cut reads), so a skip is not expected in operation. This rests on
reasoning, because the proof that every settled grant finds room is not
decided (Formal proofs, section Not proved).

Settled grant wait
~~~~~~~~~~~~~~~~~~

The abandon rule and the tail run beside the grants. A settled request
waits for the commit of its destination's previous entry (its writer
finishes about 35 cycles after the last tag word) and the writes of the
held header words, and it is granted, or skipped, at most 13 cycles after
that commit, whatever the abandon rule and the tail are doing. The same
bound holds after a cancel or a skip. The steps are listed below in
cycles after the commit.

.. table:: Settled grant after a commit

   ======================================  ================================
   Step                                    Cycles after the commit
   ======================================  ================================
   Last write of the held header words     4, or 3 without a partly filled
                                           gather register
   Earliest grant, behind the registered   6, or 5
   busy flag
   Latest grant or skip, after the room    13, or 12
   wait of 7 cycles
   ======================================  ================================

The room wait counts the cycles after the writes in which less than one
maximum frame of ring is free, and the grant that follows its seventh such
cycle is skipped. Room is normally there when the writes end. The abandon
rule keeps two maximum frames free beyond the newest committed entry, so
one stays free after the next commit, and the walk makes up the second one
while the next frame is written. It frees at least two ring words (one
60-byte frame) every READ_LATENCY + 2 cycles, unless it passes skipped or
cancelled entries, which hold none, and the transmit path writes at most one
ring word every four cycles. The room wait covers the tail and its read of
the first ring word of its entry, which follow an abandon by up to
READ_LATENCY + 4 cycles.

A request also waits while no descriptor is free, without a limit, because
a skip takes an entry too. The abandon rule runs at every allocation and
frees the next descriptor while the entry fills, and a grant finds it free
from the (2 × READ_LATENCY + 5)th cycle after the allocation, the 13th at
the default latency. A frame has at least 8 words, so this is before its
commit and held-word writes are done, and after a cancel or a skip the wait
ends within the bound above.

A forced walk after a second epoch write covers up to TX_ENTRIES entries
(TX_ENTRIES × (READ_LATENCY + 2) cycles, 6,144 at the default size), and
an ack that frees many entries sends the tail past them at one entry a
cycle. Both only add room, and both go on beside the grants of both
destinations. An assertion in every simulation checks that the buffer's
busy flag is low by the 13th cycle after each commit, cancel or skip, and
the unit testbench measures every settled grant against the bound.

The real-time and settled stream numbers of a destination must differ,
because both streams are sealed with the destination's key. An assertion
checks this at every grant.

Retransmit buffer
~~~~~~~~~~~~~~~~~

The transmit path writes each settled packet into the ring as a complete
Ethernet frame without FCS, in big-endian 64-bit words starting at word 0 of
the entry, and then commits it with its length in bytes. First sends and
resends read the same stored words. The ring is organized in ring words of
256 bits, four frame words each, and every frame starts on a ring word. The
ring and the descriptors are sized as follows.

.. table:: Retransmit buffer sizing

   ================  ===========================  ============================
   Item              Default build                Rule
   ================  ===========================  ============================
   Ring              16,384 ring words of 256     RETX_BYTES / 32 ring words, a
                     bits                         power of two from 2,048 to
                                                  16,384
   Descriptor table  1,024 entries                TX_ENTRIES, a power of two
                                                  from 128 to 1,024
   Maximum frame     1,127 words (9,014 bytes),   14 + MTU of 9,000, rounded up
                     282 ring words               to a whole word and a whole
                                                  ring word
   ================  ===========================  ============================

Each descriptor holds the entry's first ring word and its length in bytes.
The first ring word is written into one RAM of TX_ENTRIES words at the
allocation, and both fields into a second one at the commit. Descriptors are
never written again while their entry lives, so no read-modify-write
pipeline exists on them. Three flags of every entry are kept in flops, so
every update of them takes effect in one cycle and no update reads stale
flags.

.. table:: Entry flags

   =======  ===================================================================
   Flag     Set when
   =======  ===================================================================
   live     The entry holds a frame and is neither acknowledged nor abandoned
   sent     The entry has started on the wire at least once
   resend   A resend of the entry is waiting
   =======  ===================================================================

Entries are numbered in allocation order with 32-bit counters, and entry
*n* lives in table slot *n* mod TX_ENTRIES and in the ring behind the
previous entry. Four pointers describe a destination's buffer.

.. table:: Buffer pointers

   =======  ===================================================================
   Pointer  Meaning
   =======  ===================================================================
   tail     Oldest entry whose descriptor is not yet free
   drop     Next entry that the abandon rule looks at, never behind tail
   send     Next entry for its first send
   head     Next entry to allocate
   =======  ===================================================================

The tail moves over an entry that is no longer live at one entry per cycle,
which frees its descriptor and its ring words. A read keeps its frame's
first ring word and length from the take on, so the descriptor of an entry
being read may be reused. Its ring words are free once the tail has passed
the entry, and an append that reaches words the read has still to fetch
cuts the read (see Cut reads). Because the sequences of one epoch
are granted in order and each takes the next entry, skipped or not, the
entry of sequence *s* of an epoch is *s* plus that epoch's offset, the entry
number at which the epoch started.

Ring writes
~~~~~~~~~~~

Frame words from word 8 on must arrive in order, and words 0 to 7 in any
order before the commit, as the transmit path writes them: payload first,
header words last. Words 8 and above are gathered four to a ring word, and a
full gather register is written to the ring in the next cycle. Words 0 to 7
fill the two held header words, a register of two ring words, because the
UDP checksum in word 5 (IPv4) or word 7 (IPv6) covers the ciphertext and
tag and is known only after the last word. The macro has no write mask, so
the ring word that holds the checksum cannot be patched later.

The commit writes a gather register that is partly filled and then the two
held header words, in up to three cycles. The entry is offered for its
first send only after the last of these writes, and the next settled grant
of the destination waits for them. A cancel drops the gather register and
the held words. The lanes of the last ring word after the frame's last word
are zero and are never read.

Ring reads and the port
~~~~~~~~~~~~~~~~~~~~~~~

A first send or resend fetches ring words in order into a prefetch buffer
of four ring words and hands them to the transmit path one 64-bit word per
cycle while ``rd_ready_i`` is high. A fetch is issued only while the
buffer, counting the fetches in flight, has room for it. One arbiter per
ring shares the one port between the write of the gather register or held
words and the fetch. A write always wins, because a full gather register
is overwritten by the next append word, while the reads have the prefetch
buffer. A fair arbiter would lose an append word.

At one word per cycle on both sides each needs one access in four cycles,
and the commit adds at most three writes in a row. A fetch issued while the
buffer holds three ring words lands READ_LATENCY cycles later, while those
three words last twelve cycles, so a fetch can wait up to 12 − READ_LATENCY
cycles, more than the writes ever hold the port, and the transmit path sees
no gap inside a frame. The writer never waits, because it has the port in
every cycle it asks for it.

Cut reads
~~~~~~~~~

A read holds no ring words. Once the tail has passed an entry that is being
read (it was acknowledged, abandoned or given up while the MAC or the wire
held the read), its ring words count as free, so the abandon rule never
waits for a read and the builder never waits for ring room. A write into a
ring word that the read has still to fetch cuts the read. The read stops
fetching, drops what it has fetched, and ends with one cut beat:
``rd_valid_o``, ``rd_last_o`` and ``rd_cut_o`` high and ``rd_keep_o`` zero.
CNT_TT_READ_CUT counts the cut once. The transmit path closes a frame it has
started with one abort beat at the MAC port (``tx_tuser_o``), as for its
other aborts, and drops a frame that has no word on the wire yet. Every
word sent before the cut was fetched before any write reached the frame, so
no frame mixes two entries. The entry is already free, so it is never
offered again.

RAMs
~~~~

The RAMs of the unit at the default size are listed below, with the macros
that synthesis of the unit alone maps them to (``make
synth-unit-tx_transport``: 128 fakeram7_256x256 and 12 fakeregfile_128x64).
The ring is written one ring word at a time and read the same way, so one
port serves both at the rates above. The descriptor RAMs are read in almost
every cycle by the offers, the tail and the abandon rule while the commit or
the allocation writes them, and they are small, so they stay on
register-file tiles.

.. table:: Transmit transport RAMs at the default size

   ===============  ======================  ====================  ================
   RAM              Size per destination    Kind                  Macros, both
                                                                  destinations
   ===============  ======================  ====================  ================
   Ring             16,384 × 256 bits       One-port SRAM,        128
                                            256 × 256 macros
   Descriptors      1,024 × 28 bits         Register file, one    8
                                            read and one write
   First ring word  1,024 × 14 bits         Register file, one    4
                                            read and one write
   ===============  ======================  ====================  ================

The entry flags are flops.

Sender rules
~~~~~~~~~~~~

A destination's entries are offered to the transmit path's scheduler in two
classes. The resend class offers the entry with resend set that is nearest
the tail, found by a search over the flags that is three cycles old when the
offer appears. The first-send class offers the entry at send, once it
is committed, when ``send - tail`` is below the send window, and not while
the epoch gate below holds. An entry at send that is no longer live is
passed over without being sent. The send window is SEND_WINDOW, limited to
TX_ENTRIES and applied from the second cycle after a write, and software must
set it no larger than the control center's receive window. A value of 0
sends nothing.

Each offer carries the frame's length in bytes for the wire guard. The offer
is checked against the flags in the cycle it is taken, so an entry freed after
it was offered is never sent. A resend offer always describes the current
entry of its table slot. When the slot is allocated to a new entry, the held
resend descriptor of that slot is dropped in that cycle, and the search loads
the new entry's descriptor once the entry is marked for resend. A read of the
slot's descriptor that is still in the descriptor RAM never meets that
allocation. A resend read of the slot's previous entry is issued at most one
cycle after that entry is freed, and a grant counts the free descriptors
from the tail as it stood READ_LATENCY − 1 cycles earlier, so the read has
landed before the slot is allocated. An assertion checks this in every
simulation. Taking an offer sets sent, clears resend
and starts the read, and the entry stays pinned until its last word has been
read. A resend of an entry that is already being read is taken after that read
ends.

The events below act on the entry flags. Within one cycle, a free wins over
a resend request for the same entry. A take is checked against the flags as
they stand before the updates of its own cycle, so a free in the cycle of
the take lets that send go on, and a later resend is never taken.

.. table:: Sender rules

   ==============================================  ==================================================
   Event                                           Effect
   ==============================================  ==================================================
   Ack of the current or the old epoch             Clear live and resend of every sent entry that the
                                                   ack's high sequence or one of its ranges names
   NAK of the current or the old epoch             Set resend of every live, sent entry that one of
                                                   its ranges names, and with the tail flag of every
                                                   one after its high sequence
   TMR_RETX expiry, a sent entry live,             Set resend of the oldest live sent entry, add one
   tries below GIVEUP                              to tries and arm the timer for its next delay
   TMR_RETX expiry, a sent entry live,             Abandon the oldest live sent entry (clear live and
   tries at GIVEUP                                 resend), count CNT_TT_GIVEUP, restart tries and
                                                   delay, arm again if a sent entry stays live
   Tail moves past a sent entry                    Restart tries and delay, arm the timer for
                                                   RETX_TIMEOUT if a sent entry stays live, else
                                                   cancel it
   First send while the timer is idle              Arm the timer for RETX_TIMEOUT
   Commit                                          Apply the abandon rule
   ==============================================  ==================================================

An ack or NAK names the data epoch in ``ack_epoch``. One for the current
epoch maps its sequences onto the entries of the current epoch, and one for
the previous epoch onto the old-epoch entries while any of those remain. Any
other ack or NAK changes nothing. Only entries of the named epoch in the
range from tail to send are touched, so sequences that were never sent or
that are already freed are ignored. While old-epoch entries remain, an ack
or NAK of the current epoch touches only the entries from the epoch boundary
on, and one of the old epoch only those before it, so a sequence of one
epoch never lands on an entry of the other (for example, an ack of sequence
2^32 − 1 of the current epoch leaves the newest old-epoch entry alone). An
ack or NAK that names a skipped sequence lands on that sequence's own entry,
which was never sent, so it changes nothing.

The retransmit delay starts at RETX_TIMEOUT ticks and doubles at each
expiry that requests a resend, up to 16 × RETX_TIMEOUT (saturated at
2^24 − 1 ticks). A GIVEUP of 0 abandons the oldest entry at its first
expiry. While the entry at the tail is no longer live but still being read,
an expiry only arms the timer again with the same delay. An expiry that
arrives while a newer arm of the same timer waits for the wheel is ignored,
because that arm brings its own expiry. The timer is TMR_RETX with the destination as its id, and the two
destinations' arms take turns on the one arm port. An arm that has not been
taken is replaced by a newer one of the same destination.

Abandon rule
~~~~~~~~~~~~

After every allocation, skip and commit, the destination's oldest entries
are abandoned until a descriptor is free and two maximum frames (564 ring
words) of ring are free beyond the newest committed entry. A filling entry
takes its words inside that reserve, because the ring head moves only at
its commit. The rule runs beside the grants (see Settled grant wait).
The rule works on the drop pointer: while ``head - drop`` is TX_ENTRIES or
more, or fewer than 564 ring words lie between the ring end of head and
the first ring word of drop, the entry at drop is abandoned if it is still
live (counted in CNT_TT_ABANDON), and drop moves one entry on. The rule
stops when drop reaches the newest entry, where abandoning frees no more
space. The entry being read may be abandoned like any other, so the rule
never waits for a read. Its descriptor and ring words are free once the
tail passes it, and an append that then reaches its ring words cuts the
read. An abandoned entry is never sent again.
The rule looks at one entry every READ_LATENCY + 2 cycles, because it reads
the first ring word of each entry from the descriptor RAM. The freed space is available
to the next grant as soon as the tail has passed it. When drop stands at
head, an allocation writes the first ring word that the rule may be reading,
and the rule then reads it again.

Buffer sizing
~~~~~~~~~~~~~

An entry holds its ring words from its commit until its ack reaches the
block. That time is its wait for the port, its time on the wire and the
control center's round trip, including the center's own ack delay. The ring
must hold the settled data written in that time beside the 564 ring words
that the abandon rule keeps free, or the oldest entries are abandoned and counted
in CNT_TT_ABANDON. The transmit path writes a settled frame faster than the
port sends it, so the wait for the port grows over the frame and most of a
large frame is in the ring at once. A frame that does not fit beside the
reserve loses its oldest entries to the abandon rule, whether they were sent
or not. An entry abandoned before its first send is passed over at send, so
its sequence never appears on the wire. At 512 streams a frame takes 2,256
ring words, more than a 64 KiB ring holds beside the reserve.

The table below gives the settled data of one destination at an MTU of
1,500 over IPv4 (10 records per segment, 174 words for a full segment), and
the time that the ring holds at 240 slots per second. The figures are
computed from the frame sizes, not measured. A resend needs the round trip
and the retransmit timeout within that time. The time shrinks about in
proportion to the number of streams and the slot rate.

.. table:: Settled data against the ring

   =======  ===============  ===========  ===========  ===============  ================
   Streams  Words per slot   Ring words   Ring words   Held by 64 KiB   Held by 512 KiB
                                          per ms at    (1,484 ring      (15,820 ring
                                          240/s        words)           words)
   =======  ===============  ===========  ===========  ===============  ================
   64       1,122            284          68.2         21.8 ms          232 ms
   512      8,920            2,256        541          2.74 ms          29.2 ms
   =======  ===============  ===========  ===========  ===============  ================

Because every frame starts on a ring word, a frame of *b* bytes takes
ceil(*b* / 32) ring words, and up to three 64-bit words after its last word
are unused. At the sizes of the table this costs 1.2 % of the ring (284
ring words per slot against 280.5 at 64 streams, 2,256 against 2,230 at
512), 0.1 % for a 9,014-byte frame and at most three words (24 bytes) for
any frame.

Epoch renewal
~~~~~~~~~~~~~

A write of the block's epoch starts a new epoch for the settled stream at the
next entry to allocate. Entries allocated before the write belong to the old
epoch. They stay in the buffer and are resent unchanged, with the old epoch,
and the acks and NAKs that name the old epoch still act on them. The epoch
gate holds while any old-epoch entry is live or its ring space is not yet
reclaimed: no entry of the new epoch is sent for the first time until then.
First sends of old-epoch entries continue normally.

A second epoch write while old-epoch entries remain makes the epoch that was
current the old epoch. The entries of the epoch before it are abandoned
through the abandon rule, which then runs up to the first entry of the new
old epoch whatever the free space, and each live one counts CNT_TT_ABANDON.

Packet limit
~~~~~~~~~~~~

Each stream may send at most 2^31 − WINDOW packets in one epoch. Past that
count a replayed old packet would compare as newer at the receiver. Because
every stream starts at sequence 0 in a new epoch, the count of a stream equals
its next sequence. The two thresholds are given below.

.. table:: Epoch thresholds

   =========  ====================  ==============================================
   Threshold  Granted sequence      Effect
   =========  ====================  ==============================================
   Warning    2^30 − 1              One pulse of IRQ_EPOCH_LIMIT
   Stop       2^31 − WINDOW − 1     One pulse of IRQ_EPOCH_LIMIT and of
                                    CNT_TT_LIMIT_STOP, then no grant on any
                                    stream of either destination
   =========  ====================  ==============================================

The warning gives software time to write a new epoch before any stream
stops. After a stop the transmit side stays stopped until the epoch is
written, which also clears the stop. Resends are not granted sequences and
continue while the stop holds.

Control packets
~~~~~~~~~~~~~~~

A committed packet from the crypto unit is a control packet of destination
*d* when its stream equals ``settled_stream`` of that destination, the
destination is enabled and its type is ACK or NAK. Any other packet on this
port counts CNT_TT_CTL_NO_DEST and changes nothing. Packets are accepted at
one per cycle.

Each destination keeps a synchronized bit, the control center's epoch and the
last control sequence accepted from it. Epochs and sequences compare by serial
arithmetic on 32 bits. The rule is applied in the order of the table below.

.. table:: Control replay rule

   ==============================================  ==============================
   Case                                            Action
   ==============================================  ==============================
   Destination not synchronized                    Load the epoch and sequence,
                                                   set synchronized, accept
   Epoch newer than the stored one                 Load the epoch and sequence,
                                                   accept
   Epoch older than the stored one                 Reject and count
   Same epoch, sequence newer than the stored one  Store the sequence, accept
   Same epoch, sequence equal or older             Reject and count
   ==============================================  ==============================

A rejected packet pulses CNT_TT_CTL_REPLAY. Clearing ``enable`` of a
destination clears its synchronized bit, so the next control packet after the
destination is enabled again is loaded. Back-to-back packets of one
destination see each other's updates.

An accepted packet enters its destination's queue of four packets, and the
destination's ack engine takes one packet at a time. The engine turns the
packet into spans of entries (the high sequence alone and each range of an
ack, each range and the tail span of a NAK), limits each span to the entries
from tail to send, and applies them to the flags one group of 64 table slots
per cycle. A packet takes 7 cycles, plus one for each group that a span
touches and one for each span that touches none. Spans that do not overlap
touch at most 22 groups (17 for the whole table and one more for each span),
so the engine needs at most 34 cycles per packet.
A minimum control packet takes 43.8 core cycles on the wire, so the queue
never fills at line rate and no ack or NAK is refused. A packet that would
find the queue full is dropped and counts CNT_TT_CTL_DROP.

The spans are limited with the tail and send of the cycle after the packet
leaves the queue.
Entries that the tail passes meanwhile are already free, and a slot that is
allocated again meanwhile has sent clear until its first send, which comes
far later than 32 cycles, so the engine never frees or marks a newer entry.

Destinations
~~~~~~~~~~~~

While a destination has ``enable`` or ``settled_en`` clear, nothing of its
buffer is offered, its timer is not armed and its entries stay. They are
sent again by NAK or timeout once the destination is enabled again. Both
bits are registered at the unit's input, so a change reaches the offers and
the timer one cycle after the configuration changes. A
change of ``peer`` does not change stored frames.

Resets
~~~~~~

A core reset clears the sequence counters, the stop, the synchronized bits,
the stored epochs and sequences, every pointer and flag of both buffers, the
control queues and the pending timer arms. A filling entry is dropped with
its gather register and held header words, and writes not yet made are not
made. The ring contents are not cleared and are never read before they are
written again. No request is
granted and no control packet is accepted while the reset lasts or in the
first cycle after it. The epoch must be written again before the next grant,
since the control unit clears ``epoch_valid`` on the same reset. A MAC reset
alone does not reach this unit. A settled frame cut off by it is resent by
the sender rules.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

The unit drives the events below. Each is a one-cycle pulse. Events of both
destinations in one cycle are counted one per cycle in the following cycles.

.. table:: Transmit transport events

   ==================  =============================================================
   Event               Pulsed when
   ==================  =============================================================
   CNT_TT_LIMIT_STOP   A stream reaches 2^31 − WINDOW packets and the transmit side
                       stops
   CNT_TT_ABANDON      A live entry is abandoned by the abandon rule or by an epoch
                       renewal
   CNT_TT_CTL_REPLAY   A control packet is rejected by the replay rule
   CNT_TT_GIVEUP       An entry is abandoned after GIVEUP retransmit timeouts
   CNT_TT_CTL_NO_DEST  A packet on the control port matches no enabled destination
   CNT_TT_BUF_FULL     A settled grant is skipped for lack of buffer room
   CNT_TT_CTL_DROP     An accepted control packet finds its destination's queue full
   CNT_TT_READ_CUT     A first send or resend is cut by an append into its ring words
   IRQ_EPOCH_LIMIT     A stream reaches 2^30 packets, or the stop above
   ==================  =============================================================

Ports
~~~~~

The ports are listed below. All are in the core clock domain. The append,
offer and read ports connect to the transmit path.

.. table:: Transmit transport ports

   ========================================  =========  ==========================================
   Port                                      Direction  Use
   ========================================  =========  ==========================================
   cfg_glb_i, cfg_dest_i, cfg_epoch_i        in         Configuration
   cfg_tmr_i                                 in         retx_timeout, giveup and send_window
   epoch_wr_i                                in         Pulse on a write of the epoch register
   seq_req_valid_i, seq_req_i                in         Sequence request {dest, settled}
   seq_gnt_o, seq_rsp_o                      out        Grant in the same cycle, {stream, epoch,
                                                        seq}
   seq_skip_o                                out        With a settled grant, discard the copy
   app_valid_i[d]                            in         Ring word write of destination d's
                                                        filling entry
   app_word_i[d], app_data_i[d]              in         Word index in the entry (0 to 1,126),
                                                        big-endian data, in order from word 8
   app_done_valid_i[d]                       in         Commit of destination d's filling entry
   app_done_bytes_i[d],                      in         Frame length in bytes (60 to 9,014), or
   app_done_cancel_i[d]                                 cancel (the entry is freed, never sent)
   offer_valid_o[d][c], offer_bytes_o        out        Entry offered by destination d in class c
                                                        (0 resend, 1 first send), frame length
   take_valid_i, take_dest_i, take_class_i   in         Offer taken, in a cycle it is offered
   rd_valid_o, rd_data_o, rd_keep_o,         out        Frame words of the taken entry, keep bit
   rd_last_o                                            i for byte i (byte 0 in bits 63:56)
   rd_cut_o                                  out        With the last beat, the read was cut and
                                                        the beat carries no byte
   rd_ready_i                                in         Word taken
   rxc_valid_i, rxc_ready_o, rxc_pkt_i       in, out,   Committed control packets from the crypto
                                             in         unit, ready from the first cycle after
                                                        reset
   tmr_arm_valid_o, tmr_arm_o                out        Arm or cancel of TMR_RETX, id the
                                                        destination
   tmr_arm_ready_i                           in         Arm taken
   tmr_exp_valid_i, tmr_exp_i                in         Expiry of TMR_RETX
   tmr_exp_ready_o                           out        Expiry taken, high from the first cycle
                                                        after reset
   cnt_evt_o, irq_evt_o                      out        Counter and interrupt events
   ========================================  =========  ==========================================

A take is legal only for an offer that is valid in that cycle, and only
while no read is in progress. The read port presents words in frame order,
one per cycle while ``rd_ready_i`` is high, the first word READ_LATENCY + 2
cycles after the take, or up to three cycles later when the writes of a
commit hold the port. ``rd_keep_o`` is 0xFF except on the last word. A
write with ``app_valid_i`` must name a destination with a filling entry and
a word below the maximum frame. A commit names the destination of the
filling entry, and words of the frame that were not written read as
unknown.

Verification
~~~~~~~~~~~~

The unit testbench plays the transmit path, the scheduler and the timer
wheel around the transport, at TX_ENTRIES of 128 and RETX_BYTES of 65,536.
Its model keeps every granted settled packet with its sequence, length,
ring position and flags, and applies the sender rules and the abandon rule
of this chapter on its own. Every frame read back is compared word for word
with the frame written for that sequence. The cases are listed below. They
run at windows of 8, 64 and 128, at a RAM read latency of 1, 2 and 4, and once
from a random register state (``make test-tx_transport``).

.. table:: Transmit transport testbench cases

   ===========================  ===================================================
   Case                         Check
   ===========================  ===================================================
   Sequences and limits         Grants by kind, no grant before the epoch or with
                                tx_en low, warning at 2^30, stop at 2^31 − WINDOW
   Control replay               Replay rule, control epoch first (M3),
                                CNT_TT_CTL_NO_DEST for a foreign stream, a data
                                packet and a disabled destination
   Window and acks              Send window, ack of high and ranges, NAK of a
                                range and with the tail flag, identical resend,
                                ack of a foreign epoch ignored
   Freed after queued           A resend request acked before it is taken is
                                never sent
   Timeout and give-up          Resend of the oldest, delays of 1, 2 and 4 times
                                the timeout, give-up counted, restart, cancel,
                                backoff bounded at 16 times
   Abandon                      Abandons on ring space and on descriptors equal
                                the model's, survivors sent in order, no skip
                                while a held read keeps the oldest descriptor,
                                the other destination unaffected
   Read held at the tail        No skip while the MAC holds the oldest read, the
                                read is cut and each cut beat is counted once,
                                and an ack of the newest sequence frees exactly
                                its own entry
   Acks around a held resend    With a resend held on an acknowledged entry, no
                                skip and the read is cut, acks of sequences on
                                both sides free exactly the named entries, and a
                                tail NAK resends only the two newest
   Epoch renewal                Old-epoch resend, new epoch held until the old
                                entries are acknowledged, second renewal abandons
                                the oldest epoch
   Random spans                 Twelve acks of random ranges, then a tail NAK
                                resends exactly the model's live entries
   Resend order                 A NAK range that wraps into the tail's own group
                                marks entries on both sides of the tail in one
                                cycle, and the resends leave oldest first, at
                                both phases of the offer alternation
   M4, M5 of the message model  Acks 2^31 away from the entries free nothing, and
                                an old-epoch ack of sequence 0 leaves the new
                                epoch's entry 0 to the timeout
   Ack queue full               Twelve acks in twelve cycles, the drops counted in
                                CNT_TT_CTL_DROP, and a tail NAK then resends
                                exactly as many entries as acks were dropped
   Every length modulo 32       Frames of 64 to 95, 1,024 to 1,055 and 8,985 to
                                9,016 bytes back to back, each with a checksum
                                in its held header words that is checked against
                                the bytes read, and no missing word inside a
                                frame
   Appends over a ring lap      Twenty 4,000-byte appends while NAKs keep resends
                                running: at least a ring lap of cycles with an
                                append word and a read word, fetches held back by
                                a full gather register, no missing word inside a
                                frame, every frame read byte for byte
   Abandon with a fetch in      The entry being resent is abandoned while a fetch
   flight                       of it is in flight, and every cut beat is counted
                                once (checked at a read latency of 2 and 4; with
                                one cycle the abandon rule's decision after a
                                commit always meets the held-word writes, and the
                                testbench says so)
   Resend held at the reserve   A 9,014-byte resend held by the MAC after 20 words
                                with the ring at its reserve while six appends go
                                on: no skip, one cut counted, the next beat is the
                                cut beat, and the 20 words were the entry's own
   Reset with a half-full       A core reset with six words in the gather
   gather register              register leaves no write pending, and the next
                                frames are sent byte for byte
   Grants beside a forced walk  Destination 1's table holds 123 live entries of
                                the first epoch, two epoch writes force them out,
                                and 32 grants of both destinations meanwhile come
                                within 13 cycles of the previous commit, with no
                                skip and as many abandons as the model
   Grants beside a tail run     One ack frees 120 entries, and 16 grants of both
                                destinations while the tail passes them come
                                within 13 cycles of the previous commit, with no
                                skip and no abandon
   ===========================  ===================================================

A monitor in the testbench measures every settled grant of every case. It
fails a grant that comes later than the 13th cycle after the previous commit
of its destination, or later than the first cycle of a request presented
after that.

A second testbench drives one retransmit buffer alone, at a RAM read latency
of 1 and 2. A resend offer of a reused slot must carry the new entry's
length, and an ack of the new epoch must leave an old-epoch entry live while
an ack of its own epoch frees it. An entry that two epoch writes force out
while its held header words are written must be abandoned once, and room
must stay high from the second cycle after its commit, while busy is still
high.
