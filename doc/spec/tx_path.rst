..
   ===========================================================================
   tx_path.rst : transmit path unit
   ===========================================================================

Transmit path
-------------

The transmit path turns segments from the output builder, control packets
from the receive transport, stored settled frames from the transmit transport
and frames from the host queue into Ethernet frames on the MAC transmit port.
Segments are stored in a double segment buffer and sealed once for each
destination through the crypto unit's sealing service. A sealed real-time
copy is kept in a second double buffer until it is framed. A sealed settled
copy is framed at once and written whole into that destination's retransmit
buffer, from which every send of it is read. The framer adds the Ethernet, IP and UDP headers with both
checksums. A scheduler chooses the next frame, and an asynchronous FIFO of 16
beats carries the frames to the MAC clock domain, where the egress stamp is
taken.

Internal words are big-endian (byte 0 in bits 63:56) and become the MAC's
lane order (byte 0 in bits 7:0) at the FIFO. Host frames arrive and leave in
lane order unchanged.

Segments
~~~~~~~~

Segments arrive as record words with start and end markers. The segment
description (``seg_meta_i``) is valid from the first word and must hold the
same value up to the last. A segment of either kind is written into the next
half of the segment buffer (2 × 9,216 bytes), so the builder can fill one
half while the other is sealed. ``seg_ready_o`` is low only while both halves
hold segments that are still to be sealed. ``seg_idle_o`` is high while both
halves are free and no copy is being sealed, that is while every copy of
every segment taken has entered the sealing service or been dropped.
``seg_sealed_o`` pulses once for each settled segment, in the order the
segments arrived, when its half is freed: once every copy has entered the
sealing service or been skipped (``seq_skip_i``), with its last word when
no destination takes it, or when it is dropped while ``tx_en`` is 0.
Two halves freed in one cycle give two pulses in successive cycles. The
aligner issues a settled segment only after the real-time segments ahead
of it have left the buffer, as seen on ``seg_idle_o``, and only while the
slack covers a bound of the time to seal it and every settled segment that
it has issued and not yet seen on ``seg_sealed_o`` (aligner chapter,
section Lead bound). Settled copies are sealed at up to one word a cycle
and need no slot of the sealed buffer, so the last of them enters the
sealing service before the next real-time deadline, and the lead finds both
halves free and the sealer idle. An assertion in every simulation checks
that no word of a settled copy enters the sealing service from a deadline
that ``rt_slack_ns_i`` counted down to until the first word of that slot's
lead segment, or 1,024 cycles if none comes. A deadline at which
``st_unbound_i`` is high is not checked, because the aligner then has a
segment owed that it issued without heeding the slack or holds the slot's
real-time close behind a settled walk. The check also ends when
``st_unbound_i`` rises before the lead.

While ``tx_en`` is 0 no copy is requested, and every segment of either kind
is dropped: a whole segment in the buffer at once, one still being written
at its last word, and the rest of a copy already being sealed when its tag
arrives. Each dropped copy counts as below, and a settled segment is
reported on ``seg_sealed_o`` when its half is freed. The settled walks of
the aligner, and its sweep after a stop, therefore end even when
``tx_en`` is cleared together with ``align_en``.

A real-time segment is sealed once for each destination *d* that has
``enable`` and ``rt_en`` set at its first word, and a settled segment once
for each destination with ``enable`` and ``settled_en`` set, destination 0
first. The copies are fixed at the first word, so a destination disabled
after it still receives its copy. Segments are sealed in
the order they arrive, so the copies to a destination carry consecutive
sequence numbers in segment order. Sealing does not wait for the last word.
For each copy the path requests a sequence {d, kind}, then streams the
transport header (four words, marked as associated data), the segment header
(two words) and the records into the sealing service. When both halves are
free, the request for the first copy is made in the cycle of the segment's
first word. Record words are read back from the segment buffer only once they
have been written, so the first copy follows the builder seven words behind,
and the sealing service sees idle cycles within a packet whenever the builder
pauses. The sealing context of the copy is given below.

.. list-table:: Sealing context
   :header-rows: 1

   * - Field
     - Value
   * - ``key_slot``
     - 512 + d
   * - ``nonce``
     - {stream (16 bits), 15 zero bits, 1 (outbound), epoch (32 bits), seq (32 bits)}
   * - ``phase``
     - ``key_phase`` of destination d, also written into the header's key phase flag
   * - ``clear``
     - ``clear_en``, also written into the header's clear flag

The phase and the clear flag are read in the cycle the copy's sequence
number is granted, so a write of CTRL.CLEAR or DEST_CTRL.KEY_PHASE takes
effect from the next copy whose sequence is taken after it, which may be a
later segment of the same slot.

A real-time copy is sealed only when a slot of the sealed buffer (2 × 9,216
bytes) is free, so the sealing service is never held by the path. A settled
copy needs no slot. Its sequence is granted only once the destination's
previous settled frame has been committed to the retransmit buffer, and a
grant with ``seq_skip_i`` set is not sealed and counts as done. A queue of
four entries follows the kind and destination of each copy in the sealing
service, whose packets return in order, and routes its output. The sealed words and
the two tag words are written into that slot, and the UDP checksum of the
payload is summed as they arrive. The packet may be framed once the tag has
arrived, because the UDP checksum covers it.

Settled frames
~~~~~~~~~~~~~~

Each destination has a frame writer that turns its sealed settled copy into
a complete frame in the ring, in the formats of the next section. The
sealed words are written at their frame offset as they arrive, each split
across two ring words because the headers end 2 (IPv4) or 6 (IPv6) bytes
into a word. The UDP checksum of the payload is summed at the same time.
After the tag the writer adds the pseudo-header, the UDP header and, for
IPv4, the IP header terms, one 16-bit term per cycle, then writes the header
words from word 0 and commits the frame with its length. The addresses,
ports and IP version are those of the destination at the copy's first
sealed word. The writer takes about 35 cycles after the last tag word, and
the sealing service is never held.

A copy that the sealing service marks as failed, because its key phase
holds no key, is written like any other, but its commit is cancelled, so the
transport frees the entry and never sends it. The crypto unit counts it on
CNT_CR_TX_NO_KEY.

The frame in the ring is the frame on the wire without FCS. First sends and
resends read these stored words unchanged. A change of the destination's
addresses does not change frames already stored.

The transport cuts a read when an append reaches ring words it has still to
read, and ends it with one beat that has ``rd_cut_i`` and ``rd_last_i`` set
and keeps no byte. If the frame has put a word on the wire, the framer
passes that beat on, and the MAC side ends the frame with one abort beat
(``tx_tlast_o`` and ``tx_tuser_o`` set, ``tx_tkeep_o`` of 0x01, zero data),
which no frame counter counts and which takes no egress stamp. A frame cut
before its first word leaves nothing on the wire. The transport counts the
cut on CNT_TT_READ_CUT.

Frame formats
~~~~~~~~~~~~~

Every frame from this path starts with the Ethernet header below. No VLAN tag
is added.

.. list-table:: Ethernet header
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Value
   * - 0
     - 6
     - Destination MAC
     - ``peer.mac`` of the destination or of the control packet
   * - 6
     - 6
     - Source MAC
     - ``cfg_net.mac``
   * - 12
     - 2
     - EtherType
     - 0x0800 (IPv4) or 0x86DD (IPv6), from ``peer.ipv6``

An IPv4 header follows at offset 14 as shown below. Options are never sent.

.. list-table:: IPv4 header
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Value
   * - 14
     - 2
     - Version, IHL, TOS
     - 0x4500
   * - 16
     - 2
     - Total length
     - Frame length − 14
   * - 18
     - 4
     - Identification, flags, fragment offset
     - 0x0000, DF set (0x4000)
   * - 22
     - 2
     - TTL, protocol
     - 64, 17
   * - 24
     - 2
     - Header checksum
     - Ones' complement of the header sum
   * - 26
     - 4
     - Source
     - ``cfg_net.ip4``
   * - 30
     - 4
     - Destination
     - ``peer.ip[31:0]``

An IPv6 header takes its place for an IPv6 peer, as shown below.

.. list-table:: IPv6 header
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Value
   * - 14
     - 4
     - Version, traffic class, flow label
     - 0x6000_0000
   * - 18
     - 2
     - Payload length
     - UDP length
   * - 20
     - 2
     - Next header, hop limit
     - 17, 64
   * - 22
     - 16
     - Source
     - ``cfg_net.ip6``
   * - 38
     - 16
     - Destination
     - ``peer.ip``

The UDP header follows at offset 34 (IPv4) or 54 (IPv6) and is described in
the next table. The checksum covers the pseudo-header, the UDP header and the
whole payload including the tag. A computed value of 0 is sent as 0xFFFF.

.. list-table:: UDP header
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Value
   * - +0
     - 2
     - Source port
     - ``src_port`` of the destination, or ``cfg_net.port`` for control packets
   * - +2
     - 2
     - Destination port
     - ``peer.port``
   * - +4
     - 2
     - Length
     - 8 + payload bytes
   * - +6
     - 2
     - Checksum
     - Always present

The payload of a real-time or settled packet is listed below, with offsets
from the start of the UDP payload. It holds 72 + 128 × records bytes including the UDP
header, so a 4-record lead is a 618-byte frame over IPv4 and a 638-byte frame
over IPv6.

.. list-table:: Real-time payload
   :header-rows: 1

   * - Offset
     - Bytes
     - Field
     - Value
   * - 0
     - 1
     - version
     - ``ThdrVersion``
   * - 1
     - 1
     - ptype
     - ``PTYPE_DATA``
   * - 2
     - 2
     - stream
     - From the sequence response, the settled stream for a settled packet
   * - 4
     - 1
     - flags
     - 0x09 (``clear`` and ``dir_out``)
   * - 5
     - 1
     - count
     - Records in the segment
   * - 6
     - 2
     - length
     - 16 + 128 × records
   * - 8
     - 4
     - epoch
     - From the sequence response
   * - 12
     - 4
     - seq
     - From the sequence response
   * - 16
     - 16
     - ack_epoch, ack_high, ranges
     - 0
   * - 32
     - 4
     - Slot seconds
     - ``slot.sec``
   * - 36
     - 4
     - Slot nanoseconds
     - ``slot.ns``
   * - 40
     - 2
     - Segment index
     - ``seg_index``
   * - 42
     - 2
     - First stream
     - ``first_stream``
   * - 44
     - 1
     - Rate
     - ``rate`` (reports per second)
   * - 45
     - 1
     - Reserved and last
     - ``last`` in bit 0
   * - 46
     - 2
     - Slot index
     - ``slot.index``
   * - 48
     - 128 × records
     - Records
     - Sealed record words
   * - 48 + 128 × records
     - 16
     - Tag
     - From the sealing service

A control packet from the receive transport carries its 32-byte transport
header (``ctl_pkt.hdr``) as it was handed over, followed by its 16-byte tag.
Its destination is ``ctl_pkt.peer``, and its frame is 90 bytes over IPv4 or
110 bytes over IPv6. The header is sealed through the crypto unit's control
sealing port with key slot ``stream``, the phase and clear flag of the
header, and the nonce {stream, 15 zero bits, 1, epoch, seq}. The tag is added
to the UDP checksum before the packet is offered to the scheduler. A packet
that the crypto unit could not seal (fail mark) is dropped there. A sealed
real-time packet with the fail mark frees its slot of the sealed buffer
without being sent or counted as a real-time drop.

Control packets
~~~~~~~~~~~~~~~

Control packets wait in queues of their own, which hold up to 64 packets
from the handshake on ``ctl_valid_i`` until their frame starts. While 64 are
held, ``ctl_ready_o`` is low. Acks and NAKs share every queue, so they are
sealed and sent in the order they were handed over. The receive transport
gives each packet of a stream the next control sequence as it builds it, so
the acks and NAKs to each station leave in increasing control sequence with
none skipped, apart from a packet that the crypto unit could not seal. The
steps are listed below.

.. list-table:: Control packet queues
   :header-rows: 1
   :widths: 25 15 60

   * - Queue
     - Entries
     - Use
   * - To seal
     - 64
     - Acks and NAKs in the order handed over
   * - Offer
     - 1
     - The packet offered to the sealer, loaded from the head of the queue
       above. It stays until the sealer takes it.
   * - At the sealer
     - 16
     - Packets taken by the sealer, waiting for their tags. A tag can wait
       behind the output of a data packet, and 16 cover a tag latency of
       112 cycles at the sealer's intake rate.
   * - Checksum
     - 2
     - Address, header and tag summed in pairs of words in four cycles,
       then the sum of the two halves
   * - Sealed
     - 64
     - Sealed packets in sealing order, offered to the scheduler

The sealer takes a waiting control header before its next data packet
(Crypto unit, section Sealing service), so the control headers that wait
when a data packet has been sealed are all sealed before the next one. A
data packet of 1,127 words holds the sealer for about 1,130 cycles, in which
the MAC port can take 31 IPv4 control frames of 12 beats. The sealer then
takes a control header in at least 7 cycles, which the aligner's bound
counts as 10, and returns its tag about 30 cycles after the header's last
word, while a control frame leaves in 37. About 40 sealed packets
therefore keep control frames back to back across a data packet, and the
queues are 64 deep, the next power of two. Control frames have priority over
every data frame at the scheduler, so at each frame boundary the sealed
control packets leave back to back before the next data frame, and a burst
of NAKs from the receive transport leaves as one run of control frames,
broken only by the PTP and host shares and the lead window. The bound that
follows is given in the receive transport chapter (section NAK bound to the
wire).

No control header is offered to the sealer while the lead hold is set, so a
lead segment never waits behind control headers there. No control frame may
start in that time anyway. Nor is a new one offered from the cycle in which ``ctl_hold_i`` is high,
which the aligner raises in the last 3,500 ns before a deadline while
settled segments that it has issued are not yet sealed (aligner chapter,
section Lead bound), so those are sealed before the deadline without
control headers between them. The aligner lowers it once the slack reads
zero, and the lead hold follows the deadline pulse. An offer already
standing is still taken. A control header can therefore wait up to 3,500
ns before a deadline, where without the hold a control frame could still
start until the wire guard closes about 270 ns before it, and then the lead
hold. The NAK bound to the wire counts both holds and the last lead copy
in its lead window (receive transport chapter).

Scheduler
~~~~~~~~~

A new frame starts only when the previous one has been pushed into the FIFO.
The scheduler then picks the first eligible class in the order of the table
below.

.. list-table:: Priority
   :header-rows: 1

   * - Order
     - Class
     - Condition
   * - 1
     - Lead copies
     - Only class allowed while the lead hold is set
   * - 2
     - PTP or host frame whose share is due
     - 15 frames have started since the last frame of its class, and wire
       guard passed
   * - 3
     - Control packets
     - Wire guard passed
   * - 4
     - Real-time copies
     - Lead copy, or wire guard passed
   * - 5
     - Settled resends
     - Wire guard passed for the offered frame
   * - 6
     - Settled first sends
     - Wire guard passed for the offered frame
   * - 7
     - PTP and host frames
     - Wire guard passed

PTP and host frames share one input and leave in the order of the host queue.
The class in the first beat decides which share applies, so each class gets at
least one frame in every sixteen while it has a frame waiting. A share that
has come due while the head's guard verdict is still forming waits those
cycles, up to three, rather than let a control packet take its turn. Real-time copies
leave in the order they were sealed, so a segment goes to the primary and then
to the backup before the next segment.

Each settled class is offered by both destinations' retransmit buffers (the
transmit transport chapter gives which entry each one offers). Within a class
the destinations take turns: after a frame of destination *d* starts, the
other destination goes first in that class while it has an offer. One
destination's backlog of resends therefore takes at most every second
resend slot, and a destination with nothing to offer never holds the other.
A settled frame is taken with ``take_valid_o``, ``take_dest_o`` and
``take_class_o`` (0 resend, 1 first send) in a cycle its offer is valid, and
its words are then read from ``rd_*`` and pushed unchanged, at one word per
cycle while the FIFO has room.

Lead hold
~~~~~~~~~

A real-time deadline sets the lead hold when at least one destination has
``enable`` and ``rt_en`` set. While the hold is set only copies of a lead
segment may start. It clears when the last lead copy starts, or 1,024 cycles
after the deadline if none does. This keeps every other frame off the wire
between the deadline and the two leads, and between the primary's lead and
the backup's.

Wire guard
~~~~~~~~~~

Before a real-time deadline no frame starts whose time on the wire could
overlap the lead segments of that slot. With ``S`` the slack in ns
(``rt_slack_ns_i``) and ``L`` the frame length in bytes without FCS, a frame
may start when

   L + 24 + B ≤ 1.25 × S

The 24 bytes are the FCS, preamble and gap. ``B`` is 200 bytes, the FIFO and
MAC output register backlog with a margin for the guard's three-cycle
pipeline. A settled frame is guarded with its own length, which comes with
its offer. Its verdict is used once that length has been offered unchanged
for two cycles and only while it still is, so an offer that changes in the
cycle a start becomes possible waits for its own verdict. A host or PTP frame
is guarded with the LENGTH that software gave it in HTX_SEND, which the host
queue repeats on every beat (``htx_beat_i.length``). Its verdict is used once
the head beat has been valid with that length for three cycles. A frame shorter than 60 bytes counts as 60, because the MAC pads it
to that length. A host frame longer than 9,018 bytes, which HTX_SEND accepts,
is held back for its whole length as well. Lead copies are not guarded. A
drop of the slack by more than 8 ns from one cycle to the next (a new
deadline or a clock step) holds every start in the three cycles after the
one that shows it. A start in the cycle of the drop is decided on the slack
before it, as a start in the cycle before would be. ``B`` covers only the
countdown of the slack, which moves by 2.6 bytes a cycle.

Deadline drops
~~~~~~~~~~~~~~

At each real-time deadline every copy of a real-time segment that has not
started on the way to the FIFO is dropped. Settled segments and copies are
never dropped at a deadline.

This includes segments that the builder has not yet handed over. A frame
whose lead arrived before or with the last deadline is late, and every later
real-time segment that arrives before the next lead belongs to it. Such a
segment is dropped whole from its first word, even after the next close is
taken, because the builder finishes the segment it was building at the
deadline and the path may be holding it back. This keeps the copies on the
wire a prefix of the frame's sealing order.

While ``rt_slack_ns_i`` reads zero, a deadline is due and the aligner has not
yet taken its close, so the builder can only be finishing the slot before it.
In that state every real-time segment and copy other than a lead is dropped
as at a deadline. Without this rule such copies would wait for a wire guard
that cannot pass before the close is taken, while the close waits for the
builder, and the builder for room in the path. This covers segments in the
segment buffer, copies waiting in the sealed buffer and copies that are still
being sealed, which are dropped when their tag arrives. A segment still being
written by the builder at the deadline is dropped when it is complete. If its
first copy was already being sealed, that copy is sealed to the end and
dropped when its tag arrives. Each
dropped copy, at a deadline or while ``tx_en`` is 0, adds one to
``CNT_OB_RT_DROP``, and ``IRQ_RT_DROP`` pulses in every cycle in which
copies are dropped. The output builder adds one to the same counter for
each segment that it discards from a late frame, which never reaches this
path. A copy already being framed is sent
whole.

MAC side
~~~~~~~~

The MAC side presents the FIFO's beats on the AXI4-Stream port and keeps a
beat until ``tx_tready_i`` accepts it. The core side pushes a frame at one
beat per core cycle, three times the port rate, so the FIFO does not run dry
in the middle of a frame unless the host queue pauses.

A frame is open at the port from its first accepted beat up to an accepted
beat with ``tx_tlast_o``. Every open frame is closed either by its own last
beat, whole and unchanged, or by one abort beat (see Resets), whatever the
spacing of core resets. A MAC reset ends an open frame instead, because the
MAC drops the frame it is taking, and the port restarts with no frame open.
An assertion of the MAC side checks this rule in every simulation.

The shadow time (``mac_time_i``) is captured when the first beat of a frame
is accepted. When the frame is a PTP event message, one stamp {msg_type,
seq_id, stamp} is pushed on ``ets_valid_o`` and ``ets_o`` in the MAC clock
domain after the last beat is accepted. The recognized forms are listed below.
VLAN-tagged frames and IPv4 headers with options are not recognized.

.. list-table:: PTP event messages
   :header-rows: 1

   * - Form
     - Match
     - messageType at
     - sequenceId at
   * - Layer 2
     - EtherType 0x88F7
     - 14
     - 44
   * - IPv4
     - 0x0800, IHL 5, protocol 17, UDP destination port 319
     - 42
     - 72
   * - IPv6
     - 0x86DD, next header 17, UDP destination port 319
     - 62
     - 92

Only messageType values 0 to 3 are stamped.

Resets
~~~~~~

A MAC reset alone empties the MAC side and the FIFO, and ``tx_tvalid_o`` is
low while it lasts. The core side sees it through the FIFO's reset flag. A
frame that is being pushed while the flag is set is dropped whole and counted
in ``CNT_TX_RESET_DROP``, and no new frame starts until the flag clears.
Frames that were already complete in the FIFO are lost without a count. After
the reset the MAC side skips beats up to the next start of frame.

A core reset alone clears every core-side buffer, including a settled frame
being written (the transport forgets its entry on the same reset), and
``seg_ready_o``,
``ctl_ready_o``, ``htx_ready_o`` and ``seal_out_ready_o`` are low from the
reset until the first cycle after it. The MAC side is not in reset and
behaves as follows.

* Until it sees the reset through the FIFO, on the fourth MAC clock edge
  after the reset asserts at the latest (see Reset crossing), it goes on
  presenting beats that were written before the reset. A frame whose last
  beat is among them ends whole.
* A beat that is being presented stays until it is accepted.
* If a frame is open, it is then ended with one beat that has ``tx_tlast_o``
  and ``tx_tuser_o`` set (abort), ``tx_tkeep_o`` of 0x01 and zero data. This
  holds even when the MAC accepts the presented beat only after the core
  reset has ended.
* ``tx_tvalid_o`` then stays low for the rest of the reset, and no new frame
  is presented.

The MAC side keeps each abort until the clock-crossing FIFO shows the core
side out of reset, and then reports it across the clock domains. The core
side answers a report only while the FIFO shows the MAC side running,
because until the FIFO's reset handshake has crossed the report it sees may
be one that the MAC side is about to withdraw. Each abort adds one to
``CNT_TX_ABORT`` a few core cycles after the handshake has crossed or after
the abort beat is loaded, whichever is later. A core reset that starts
before the report is taken withdraws it once the MAC side sees the reset,
and the report is made again after that reset. A count already taken is cleared by a later core
reset like every other counter. Up to three aborts can wait for the core
side.

A MAC reset clears the MAC side's abort state with the rest of it. An abort
whose report is still waiting is then not counted. An abort beat that the MAC
has not accepted is dropped with its frame, and it is counted only if its
report was taken before the MAC reset.

Latency
~~~~~~~

A lead copy leaves once its last sealed word and its UDP checksum exist. The
payload sum is formed as the sealed words arrive and is ready two cycles after
the last tag word. The first header word enters the FIFO in the cycle the
frame is chosen, and the words from the fourth on wait until both checksums
are through their pipeline. A real-time frame takes the rest of both
checksums from sums kept for each destination, so they are ready four cycles
after it is chosen, which is before the MAC needs them. The backup's lead
leaves right behind the primary's on the wire.

In the block the lead's first word comes from the builder about 100 cycles
after the deadline, however many streams are draining, because the aligner
issues the jobs of the enabled streams before it visits draining streams
(aligner chapter, section Closing). The latency from ``rt_deadline_i`` to
the first beat of each destination's lead at the MAC port was measured in
the unit testbench. Its builder model
delivers the lead 120 cycles after the deadline at one word per cycle, its
sealing model returns the last tag word four cycles after the last word in,
and the MAC accepts every beat. The results are given below in core cycles,
against a budget of 480.

.. list-table:: Lead latency
   :header-rows: 1

   * - Lead records
     - Primary, backup
     - Primary
     - Backup
   * - 4
     - IPv6, IPv4
     - 207
     - 452
   * - 4
     - IPv4, IPv6
     - 209
     - 448
   * - 3
     - IPv4, IPv4
     - 190
     - 381

The steps of the 4-record lead with an IPv4 primary are listed below.

.. list-table:: Lead timeline
   :header-rows: 1

   * - Cycle
     - Step
   * - 120
     - First word from the builder, sequence granted
   * - 183
     - Last word from the builder
   * - 190
     - Last word into the sealing service
   * - 194
     - Last tag word back from the sealing model
   * - 196
     - UDP sum ready, frame chosen, first beat into the clock-crossing FIFO
   * - 209
     - First beat of the primary accepted by the MAC
   * - 448
     - First beat of the backup, after the primary's 78 beats

The path adds about 22 cycles to the builder's last word, plus the sealing
service's own latency. Of these, 7 are the header words ahead of the records,
2 the payload sum and about 13 the clock crossing and the MAC side's output
register, which move in steps of one MAC cycle (3.07 core cycles). The
primary's lead then holds the port for 78 beats (IPv4) or 80 beats (IPv6)
before the backup's.

The worst case measured leaves 28 cycles of the budget. The sealing service
may therefore take up to 32 cycles from the last word in to the last tag word
before the backup lead behind an IPv6 primary misses 480 cycles, or 36 cycles
behind an IPv4 primary. An AES-GCM pipeline that returns its tag about 30
cycles after the last word leaves about 2 cycles behind an IPv6 primary, less
than one MAC cycle, so any further latency there must come out of the cycles
before the builder's first word.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

The path drives the events below. Each is a one-cycle pulse in the core clock
domain.

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Pulsed when
   * - ``CNT_TX_FRAMES``
     - A frame has been pushed whole into the FIFO
   * - ``CNT_TX_RT``, ``CNT_TX_CONTROL``, ``CNT_TX_PTP``, ``CNT_TX_HOST``
     - The same, by class
   * - ``CNT_TX_SETTLED``, ``CNT_TX_RETX``
     - The same, for a settled first send and a settled resend
   * - ``CNT_TX_RESET_DROP``
     - A frame was dropped by a MAC reset
   * - ``CNT_TX_ABORT``
     - The MAC side aborted a frame cut by a core reset
   * - ``CNT_OB_RT_DROP``
     - Once for each real-time copy dropped at a deadline, and for each copy
       of either kind dropped while ``tx_en`` is 0
   * - ``IRQ_RT_DROP``
     - Copies were dropped in that cycle

``dest_sent_o[d]`` pulses when a real-time, settled or resent frame of
destination *d* has been pushed whole into the FIFO. The control unit counts
these pulses in DEST_TX_COUNT.

Ports
~~~~~

The ports are listed below. Ports in the MAC clock domain are marked.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cfg_glb_i``, ``cfg_net_i``, ``cfg_dest_i``
     - in
     - Configuration (``tx_en`` gates sealing, and segments are dropped
       while it is 0)
   * - ``rt_deadline_i``, ``rt_slack_ns_i``
     - in
     - Real-time deadline pulse and ns to the next deadline
   * - ``seg_valid_i``, ``seg_ready_o``, ``seg_beat_i``, ``seg_meta_i``
     - in, out, in, in
     - Segments from the output builder
   * - ``seg_idle_o``
     - out
     - No segment is held to be sealed
   * - ``seg_sealed_o``
     - out
     - Every copy of a settled segment has entered the sealing service, or
       the segment was dropped
   * - ``ctl_hold_i``
     - in
     - No new control header is offered to the sealer
   * - ``st_unbound_i``
     - in
     - A settled segment that the aligner issued without heeding the slack
       is owed, or a real-time close waits for a settled walk, for the lead
       check
   * - ``seq_req_valid_o``, ``seq_req_o``, ``seq_gnt_i``, ``seq_rsp_i``,
       ``seq_skip_i``
     - out, out, in, in, in
     - Sequence requests, held until granted, and the skip of a settled copy
   * - ``app_*``
     - out
     - Settled frame words and commits per destination, into the transmit
       transport
   * - ``ring_valid_i``, ``ring_bytes_i``
     - in
     - Settled offers per destination and class, with the frame length
   * - ``take_valid_o``, ``take_dest_o``, ``take_class_o``
     - out
     - Offer taken
   * - ``rd_valid_i``, ``rd_data_i``, ``rd_keep_i``, ``rd_last_i``,
       ``rd_cut_i``, ``rd_ready_o``
     - in, in, in, in, in, out
     - Words of the taken settled frame, and the cut beat of a cut read
   * - ``ctl_valid_i``, ``ctl_ready_o``, ``ctl_pkt_i``
     - in, out, in
     - Control packets from the receive transport
   * - ``htx_valid_i``, ``htx_ready_o``, ``htx_beat_i``
     - in, out, in
     - Host and PTP frames in lane order, with the frame length on every
       beat
   * - ``seal_in_*``, ``seal_out_*``
     - out, in
     - Sealing service of the crypto unit
   * - ``mac_time_i``, ``ets_valid_o``, ``ets_o``
     - in, out (MAC)
     - Shadow time and egress stamps
   * - ``tx_t*``
     - out, in (MAC)
     - AXI4-Stream to the MAC, ``tx_tuser_o`` marks an abort
   * - ``dest_sent_o``
     - out
     - A data frame of the destination was sent
   * - ``cnt_evt_o``, ``irq_evt_o``
     - out
     - Counter and interrupt events
