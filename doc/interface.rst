..
   ===========================================================================
   interface.rst : ports, formats and timing seen at the block's edge
   ===========================================================================

##########################
Bhilai-PDC block interface
##########################

.. sectnum::

Ports
=====

The block has two clock domains. Everything except the MAC streams and the
shadow time counter runs on the core clock, including the APB port. Each
domain has its own active-low asynchronous reset, which is released
synchronously inside the block. The ports of ``bpdc_top`` are listed below.

.. table:: Ports of bpdc_top

   ================  =====  ======  ==============================================
   Port              Dir    Width   Description
   ================  =====  ======  ==============================================
   clk_core_i        in     1       Core clock, 480 MHz
   rst_core_n_i      in     1       Core reset, active low, asynchronous
   clk_mac_i         in     1       MAC interface clock, 156.25 MHz
   rst_mac_n_i       in     1       MAC reset, active low, asynchronous
   rx_tvalid_i       in     1       Receive beat valid (no TREADY exists)
   rx_tdata_i        in     64      Receive data, byte 0 in bits 7:0
   rx_tkeep_i        in     8       Receive byte enables
   rx_tlast_i        in     1       Last beat of a frame
   rx_tuser_i        in     1       Frame error, meaningful on the last beat
   tx_tvalid_o       out    1       Transmit beat valid
   tx_tdata_o        out    64      Transmit data, byte 0 in bits 7:0
   tx_tkeep_o        out    8       Transmit byte enables
   tx_tlast_o        out    1       Last beat of a frame
   tx_tuser_o        out    1       Abort, meaningful on the last beat
   tx_tready_i       in     1       MAC accepts the beat
   psel_i            in     1       APB select
   penable_i         in     1       APB enable
   pwrite_i          in     1       APB write
   paddr_i           in     16      APB byte address
   pwdata_i          in     32      APB write data
   pstrb_i           in     4       APB write strobes
   pprot_i           in     3       APB protection (ignored)
   prdata_o          out    32      APB read data
   pready_o          out    1       APB ready
   pslverr_o         out    1       APB error
   irq_o             out    1       Interrupt, level, core clock
   pps_i             in     1       Pulse per second input, asynchronous
   pps_o             out    1       Pulse per second output, core clock
   ================  =====  ======  ==============================================

Build parameters
----------------

The parameters below size the block. The default build uses the largest value
of each. Every value inside a range is legal, except that RETX_BYTES and
TX_ENTRIES must be powers of two. The proof build uses 4 streams,
a window of 8 and 16 records.

.. table:: Parameters of bpdc_top

   ===========  ==========  ================  ================================
   Parameter    Default     Range             Meaning
   ===========  ==========  ================  ================================
   NUM_STREAMS  512         16 to 512         Input streams
   WINDOW       64          16 to 128         Receive window in sequences
   NUM_RECORDS  16384       1,024 to 16,384   Records in the record store
   NUM_PHASORS  12          4 to 12           Phasors per record
   RETX_BYTES   524288      65536 to 524288   Retransmit buffer per destination
   TX_ENTRIES   1024        128 to 1024       Transmit descriptors per destination
   ===========  ==========  ================  ================================

Interface timing
================

MAC receive
-----------

The receive port is a 64-bit AXI4-Stream without TREADY, so the block can
never push back on the MAC. Frames carry no preamble and no FCS. Byte 0 of a
frame is in ``rx_tdata_i[7:0]``. On the last beat, ``rx_tkeep_i`` is
contiguous from bit 0, and ``rx_tuser_i`` set marks the frame as bad. A bad
frame is never delivered anywhere as good. Beats of one frame may have idle
cycles between them.

The block accepts every frame at the full rate of the port with the minimum
inter-frame gap. A frame that starts while the core domain is in reset is
dropped whole and counted. A frame that is cut by either reset is never
delivered as good.

MAC transmit
------------

The transmit port is a 64-bit AXI4-Stream with TREADY. A beat is held, with
its data stable, until ``tx_tready_i`` accepts it. A frame that cannot be
completed because the core domain enters reset ends with one beat that has
both ``tx_tlast_o`` and ``tx_tuser_o`` set, and the MAC must discard it. No
beat that has been presented is ever withdrawn. While the core domain is in
reset, no new frame is started.

APB
---

The APB4 port runs on the core clock. ``paddr_i``, ``pwrite_i``, ``pwdata_i``
and ``pstrb_i`` are registered in the setup cycle. Every read and every write
takes exactly one wait state, with ``pready_o`` low in the first access cycle
and high in the second, and ``prdata_o`` is driven from a register. The only
exception is a write that needs a multi-cycle check (the enable of the
aligner), which holds ``pready_o`` low for up to 40 cycles. While the core
domain is in reset, ``pready_o`` is low, so no transfer completes. An access
to an unmapped address, a write to a read-only register, a write with
``pstrb_i`` other than ``4'b1111`` and a write that breaks a configuration
rule complete with ``pslverr_o`` set and change nothing.

Pulse per second
----------------

``pps_i`` is synchronized to the core clock. Its rising edge captures the PHC
when capture is enabled. ``pps_o`` is high for the first 100 ms of every PHC
second while the output is enabled.

Transport header
================

Every transport packet starts with a 32-byte header, which is also the
associated data of its seal. All fields are big-endian. The header layout is
given below.

.. table:: Transport header

   ======  =====  ==========  ==========================================================
   Offset  Bytes  Field       Meaning
   ======  =====  ==========  ==========================================================
   0       1      version     1
   1       1      type        1 data, 2 ack, 3 NAK
   2       2      stream      Stream number
   4       1      flags       Bit 0 direction (1 from the block), bit 1 key phase,
                              bit 2 tail NAK, bit 3 clear text, bits 7:4 zero
   5       1      count       Records in a data packet, ranges in an ack or NAK
   6       2      length      Bytes after the header, tag excluded
   8       4      epoch       Sender's epoch
   12      4      sequence    Data sequence, or the control sequence of an ack or NAK
   16      4      ack epoch   Data epoch that an ack or NAK refers to, else 0
   20      4      ack high    Highest data sequence accepted, else 0
   24      8      ranges      Four ranges of (offset, length), one byte each
   ======  =====  ==========  ==========================================================

A data packet carries ``count`` records after the header (``length`` is
128 times ``count``, from 1 to 69 records). An ack or NAK carries no payload
(``length`` is 0). Every packet ends with a 16-byte tag. A range covers the
sequences from ``ack high - offset - length + 1`` to ``ack high - offset``.
In an ack the ranges list received sequences, and in a NAK they list missing
ones. A NAK with the tail flag set also asks for every sequence after
``ack high``.

The 96-bit nonce of the seal is the stream number (16 bits), a direction
byte padded to 16 bits (1 from the block), the epoch and the sequence, in
that order. Packets with the clear-text flag carry a zero tag, and are
accepted only while clear-text mode is on.

The key phase flag names the phase of the sender's key. The block opens a
received packet with the key of the stream's slot (data) or of the
destination's slot (acks and NAKs from a control center) in the phase the
flag names. It seals its data packets to a destination in the phase set by
DEST_CTRL.KEY_PHASE and its acks and NAKs to a station in the phase set by
that stream's STREAM_CTRL.TX_PHASE. While clear-text mode is on, the block
sends every packet in clear text. Otherwise a packet whose phase holds no
key is not sent, and its sequence number is skipped.

Record format
=============

A record is 128 bytes, held as sixteen big-endian 64-bit words. The format
is the same on input and output. On input, the flags and stream fields must
be zero and are ignored. On output, the block writes them.

.. table:: Record words

   ======  ==========================================================================
   Word    Contents
   ======  ==========================================================================
   0       station (16), status (16), phasor count (8), flags (8), stream (16)
   1       timestamp seconds, low 32 bits of PTP seconds (32), nanoseconds (32)
   2       frequency deviation from nominal in µHz, signed (32), ROCOF in µHz/s,
           signed (32)
   3..14   phasor 0 to 11, real part (32) and imaginary part (32), signed, full scale
           is 2^31
   15      zero
   ======  ==========================================================================

The flags byte describes how the record was made. Its fields are given below.

.. table:: Record flags byte

   ====  ===========  ===============================================================
   Bits  Field        Meaning
   ====  ===========  ===============================================================
   7:5   code         0 measured, 1 held, 2 extrapolated, 3 interpolated, 4 no data
   4     late         The real-time stream carried a substitute for this slot
   3     off-nominal  The timestamp is further than the tolerance from the slot time
   2:0   zero
   ====  ===========  ===============================================================

A substitute carries the slot time in word 1 and clear late and
off-nominal bits. A substitute made from an earlier record (codes 1 to 3)
copies that record's station, status, phasor count, frequency and ROCOF, and
its phasors past that phasor count are zero. A record with code 4 has
station, status, phasor count, frequency, ROCOF and every phasor zero. A
record sent with code 0 in the settled stream has the late bit set when the
real-time stream carried a substitute for it.

Output streams
==============

Each slot closes twice, and each close produces one frame per enabled
destination. The real-time frame is sent once at the real-time deadline. The
settled frame is sent on the reliable transport after the settled horizon,
usually within a period of it. Under a load near the port's rate its frames
can trail the horizon by several periods.
Every enabled stream contributes exactly one record to each frame, in stream
index order. A frame is split into segments, each a data packet of its own.

Segment format
--------------

A segment is a data packet whose payload starts with a 16-byte segment header
followed by its records. The transport header's ``count`` is the number of
records and its ``length`` is 16 plus 128 per record. The segment header is
given below.

.. table:: Segment header

   ======  =====  ============  ====================================================
   Offset  Bytes  Field         Meaning
   ======  =====  ============  ====================================================
   0       4      slot seconds  Slot time, low 32 bits of PTP seconds
   4       4      slot ns       Slot time nanoseconds, rounded down
   8       2      segment       Segment index within the frame, from 0
   10      2      first stream  Stream index of the first record
   12      1      rate          Reports per second
   13      1      flags         Bit 0 last segment of the frame
   14      2      slot index    Slot number within its base period
   ======  =====  ============  ====================================================

A segment holds as many records as fit in an IP packet of the configured MTU,
counting a 40-byte IP header, so that one segmentation serves IPv4 and IPv6
destinations, but never more than 69 and never fewer than one. A settled
segment also holds no more than the cap of the slot period: the largest
number of records whose sealing bound, with two copies, takes at most three
quarters of the period (aligner chapter, section Lead bound). The cap is 69
records from a period of 21,456 ns and 25 records at 10 µs. Below a period
of 3,908 ns settled segments hold one record, and the lead's latency is not
promised. The first real-time segment of a slot, the lead segment, holds
at most the configured lead size (4 records by default). The lead segment is
sent to the primary destination and then to the backup, before any other
segment of the slot.

A write to MTU or LEAD_RECORDS during a real-time frame takes effect at the
next segment of that frame. A settled frame is cut with the MTU that held
36 core cycles after the aligner took its settled close, which is 3 cycles
after the close time unless 32 settled closes are already waiting, so a
later write takes effect from the next settled close.

Frames on the wire
------------------

Every packet that the block sends is Ethernet II without a VLAN tag, IPv4
(IHL 5, DF set, TTL 64, header checksum filled in) or IPv6 (hop limit 64),
and UDP with its checksum filled in. The destination's registers give the
MAC and IP addresses and the ports. Data and control packets use the
destination's own stream numbers, which differ between the real-time and the
settled stream of one destination.

Events at a slot close
======================

An event that meets a slot close goes to one side of it. The table below
gives the side for each kind of event, with the event's cycle counted from
the close cycle, which is the first core cycle in which the PHC is at or
past the slot time plus deadline_ns. A register write counts from the cycle
in which its APB transfer completes, and a PHC step from the cycle in which
it reaches the PHC, 8 cycles after its PHC_CMD write completes. At or before
the first bound the event goes before the close, at or after the second it
goes after it, and in between either side may be taken. The records of a
packet meet the closes as the specification's aligner chapter gives in
section Records at a close.

.. table:: Events at a real-time close

   ==========================  ======  =====  ===========================  ==============================
   Event                       Before  After  Before the close             After the close
   ==========================  ======  =====  ===========================  ==============================
   Stream disable              +10     +65    The slot's real-time frame   The frame holds the stream's
                                              has no record of the stream  record
   Destination disable         +70     +130   No real-time packet of the   The lead segment goes to the
                                              slot goes to it              destination
   KEY_PHASE change of the     +145    +205   The backup's lead copy is    The backup's lead copy is
   backup, primary enabled                    sealed in the new phase      sealed in the old phase
   Backward PHC step           -25     +30    The close waits until the    The close keeps its cycle and
                                              PHC reaches the close time   the slot does not close again
                                              again
   ==========================  ======  =====  ===========================  ==============================

Whichever side is taken, each frame stays whole and agrees with it. The
frame holds one record for each stream that it counts, a disabled stream
drains and is absent from every later frame, every copy opens with the key
of the phase its header names, and no slot closes twice. The bounds leave
about 25 cycles beyond the cycles at which the side was seen to change,
which were +37 and +38 for a stream disable, +99 and +101 for a destination
disable, +173 and +176 for the backup's key phase and +1 and +2 for a PHC
step (``make top-deadline_variants`` with BPDC_DEADLINE_MEASURE=1, seed 1).
A segment after the lead takes its destinations and its phase later, as the
transmit path chapter of the specification gives.

Timing targets
==============

The figures below are met at the ports. Each is measured by a test named in
the README.

.. table:: Timing targets

   =============================================  ==============================
   Figure                                         Target
   =============================================  ==============================
   Receive rate                                   Full 10 Gb/s of minimum
                                                  packets, no drop
   Real-time deadline to the first beat of each   At most 1 µs (480 core cycles)
   destination's lead segment at tx_t*, with
   LEAD_RECORDS of 4 or less
   =============================================  ==============================

Registers
=========

.. include:: interface_registers.rst
