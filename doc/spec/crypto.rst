..
   ===========================================================================
   crypto.rst : crypto unit
   ===========================================================================

Crypto unit
-----------

The crypto unit (``bpdc_crypto``) checks every transport packet from the
receive parser, holds it until its verdict is known and hands committed
packets on in commit order. It also holds the key slots and seals the
packets of the transmit path. In this release only clear-text packets pass.
The AES-256-GCM datapath is not built, so every sealed packet is dropped and
counted, and sealing produces a zero tag.

Receive checks
~~~~~~~~~~~~~~

Transport words arrive at one word per cycle and cannot be stalled. The first
four words are the transport header. A packet is committed only if every
check in the table below passes. The first check that fails decides the
counter, and the packet leaves no trace in any other unit.

.. table:: Receive checks, in order

   ===========================================================  ======================
   Check                                                        Counter on failure
   ===========================================================  ======================
   No new start of packet before the end of this one            CNT_CR_BAD_FRAME
   Frame good bit set on the last word                          none
   Version ``ThdrVersion`` and direction bit 0                  CNT_CR_BAD_FRAME
   Type data with 1 to 69 records and length 128 x count, or    CNT_CR_BAD_FRAME
   type ack or NAK with count 0 to 4 and length 0
   A key slot exists for the stream                             CNT_CR_BAD_FRAME
   Exactly 32 + length + 16 bytes                               CNT_CR_BAD_FRAME
   Clear-text mode on, for a clear-text packet                  CNT_CR_CLEAR_REFUSED
   Key phase valid, for a sealed packet                         CNT_CR_NO_KEY
   Tag correct, for a sealed packet (always fails for now)      CNT_CR_AUTH_FAIL
   The records fit in the hold buffer and a descriptor is free  CNT_CR_HOLD_FULL
   ===========================================================  ======================

A frame whose good bit is clear was already counted by the receive parser and
is dropped without a crypto counter. A committed data packet counts
CNT_CR_DATA and a committed ack or NAK counts CNT_CR_CONTROL. The tag of a
clear-text packet is not checked. Clear-text mode is the ``clear_en`` bit of
the global control register, and it is off after reset.

Hold buffer
~~~~~~~~~~~

The hold buffer is a RAM of 4,096 64-bit words (32 KiB). It holds only the
record words of data packets, written one per cycle from the fifth word on.
Header fields and the sender's address go into a descriptor queue of 32
entries when the packet commits. The free space is checked on the second
word of the packet against the record words that are committed and not yet
read out. A packet that does not fit is dropped whole, and a later smaller
packet can still be committed. A packet that fails writes its words but
rewinds the write pointer at its last word, so they are overwritten.

Committed packets leave in commit order. A data packet is offered on
``rxd_pkt_o`` (header and peer) and an ack or NAK on ``rxc_pkt_o``. Up to
eight data packets can wait for their verdicts. The receive transport returns
one verdict per data packet in the same order. On accept, the packet's
records go to the record store on ``rec_wr_o`` at one word per cycle, with
the word index within the record (0 to 15) and the stream. On reject, its
words are skipped in one cycle. Space is released in order as words are read
or skipped.

Key slots
~~~~~~~~~

The key RAM holds two phases for each slot, and each phase has a valid bit
that reset clears. A key write (``key_wr_i``) carries a whole 256-bit key and
sets its phase valid. The slots are numbered as in the table below.

.. table:: Key slots

   ========================================  ================
   Packet                                    Slot
   ========================================  ================
   Data on stream s, s < NUM_STREAMS         s
   Ack or NAK on the real-time or settled    NUM_STREAMS + d
   stream of destination d
   ========================================  ================

A packet's slot is found from its first word. The phase named by the key
phase flag is read once, on the second word, so a key written during a
packet does not affect it. A write in the same cycle as that read is not
seen.

Seal service
~~~~~~~~~~~~

The transmit path sends each packet on ``seal_in`` with its context on the
first word. The unit returns the same words on ``seal_out`` followed by two
16-byte tag words, with the end-of-packet mark moved to the last tag word.
Only clear sealing exists (context ``clear`` set, tag all zero), and a sealed
request is an assertion failure. The service passes one word per cycle with
valid and ready on both sides.

Latency
~~~~~~~

A packet is committed one cycle after its last word is presented on
``tp_beat_i``. The receive side accepts one word per cycle without pause, and the read side
delivers one record word per cycle while ``rec_wr_ready_i`` is high.
