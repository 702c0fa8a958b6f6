..
   ===========================================================================
   crypto.rst : crypto unit
   ===========================================================================

Crypto unit
-----------

The crypto unit (``bpdc_crypto``) opens every sealed transport packet from
the receive parser, holds it until its verdict is known and hands committed
packets on in commit order. It also holds the key slots and seals every
packet the block sends. Sealing is AES-256-GCM with the 96-bit nonce, the
32-byte header as associated data and the 16-byte tag given in the interface
specification, and matches a standard AES-GCM implementation bit for bit.

One AES-256 pipeline serves the receive direction, the transmit direction
and key commits. Each direction has its own GHASH engine. The receive side
issues the counter blocks of a packet as soon as its nonce is known and
delays the packet's words until their keystream is ready, so it never
pauses the transport words.

Ports
~~~~~

The unit runs on the core clock. Its ports are listed below. Every
valid and ready pair follows the usual rule: a transfer takes place in a
cycle where both are high, and a valid output holds its payload until then.

.. table:: Crypto unit ports

   ======================  ===  ==================  ==========================================
   Port                    Dir  Type                Use
   ======================  ===  ==================  ==========================================
   ``clk_i``               in   logic               Core clock
   ``rst_n_i``             in   logic               Core reset, active low, asynchronous
   ``cfg_glb_i``           in   bpdc_cfg_glb_t      ``clear_en`` (clear-text mode)
   ``cfg_dest_i``          in   bpdc_cfg_dest_t     Stream numbers of each destination
   ``key_wr_valid_i``      in   logic               Key commit, one cycle
   ``key_wr_i``            in   bpdc_key_wr_t       Slot, phase and key of the commit
   ``key_busy_o``          out  logic               A commit is in progress
   ``tp_valid_i``          in   logic               Transport word from the receive parser
   ``tp_beat_i``           in   bpdc_tp_beat_t      Word, start, end and frame good bit
   ``tp_peer_i``           in   bpdc_peer_t         Sender's address, valid with the start
   ``rxd_*``               out  bpdc_rx_pkt_t       Committed data packet, valid and ready
   ``verdict_*``           in   bpdc_rx_verdict_t   Verdict on the oldest committed data packet
   ``rec_wr_*``            out  bpdc_rec_wr_t       Record words into the record store
   ``rxc_*``               out  bpdc_rx_pkt_t       Committed ack or NAK, valid and ready
   ``seal_in_*``           in   bpdc_seal_beat_t    Words of a packet to seal, valid and ready
   ``seal_in_ctx_i``       in   bpdc_seal_ctx_t     Context, valid with the first word
   ``seal_out_*``          out  bpdc_seal_beat_t    Sealed words and tag, valid and ready
   ``seal_out_fail_o``     out  logic               Packet not sealed, valid with its last word
   ``ctl_seal_*``          in   bpdc_thdr_t         Header of an ack or NAK to seal, valid
                                                    and ready, with ``ctl_seal_ctx_i``
   ``ctl_tag_*``           out  logic [127:0]       Tag of the ack or NAK, valid and ready
   ``ctl_tag_fail_o``      out  logic               Ack or NAK not sealed, valid with the tag
   ``cnt_evt_o``           out  logic [63:0]        Counter events, one cycle each
   ======================  ===  ==================  ==========================================

Key slots
~~~~~~~~~

The key RAM holds two phases for each slot. Each phase stores the 256-bit
key, its hash key H = AES(K, 0) and the powers H², H³ and H⁴, and has a
valid bit that reset clears. The slots are numbered as in the table below.

.. table:: Key slots

   ========================================  ================
   Packet                                    Slot
   ========================================  ================
   Data on stream s, from or to its station  s
   Acks and NAKs to station s                s
   Data to destination d (real-time and      NUM_STREAMS + d
   settled), acks and NAKs from its
   control center
   ========================================  ================

The key RAM is a one-port RAM with one 768-bit word per slot and phase, so
a lookup reads a key and its four powers in one access. A key commit
(``key_wr_valid_i``) clears the valid bit of its slot and phase in the same
cycle and raises ``key_busy_o`` in the next. The unit then encrypts the zero
block with the new key through the AES pipeline, forms H² on the multiplier
of the transmit GHASH engine, then H³ and H⁴ from it, writes the key and the
four powers in one RAM write and sets the valid bit. ``key_busy_o`` falls in
the cycle after that write. A commit while ``key_busy_o`` is high is an
assertion failure, because the register file refuses it. Keys cannot be
read back.

A packet reads its key once, at its start. A packet that read the old key
before a commit of its slot and phase keeps that key to its end. A packet
whose lookup falls between the commit and the RAM write finds no key.

Lookups and the commit's write share the RAM port. A receive lookup always
takes it, a transmit lookup takes a cycle without a receive lookup, and the
write takes a cycle without either. A receive lookup comes on the second
word of a packet, so two of them are at least two cycles apart and a
transmit lookup waits at most one cycle. The transmit side looks up at most
once in four cycles, so the write waits at most three cycles. This bound
holds by construction and is checked by an assertion in every simulation.

A commit is also delayed by the blocks of the owner of each AES cycle and
by the blocks of the transmit GHASH engine. The times from the commit to a
usable phase are given in the table below.

.. table:: Commit times

   ==================================================  ======  ====================
   Condition                                           Cycles  Measured by
   ==================================================  ======  ====================
   Pipeline, multiplier and RAM port free              43      ``make test-crypto``
   Longest, sealed receive packets and lookups every   44      ``make test-crypto``
   other cycle
   Longest, minimum-size sealed packets in both        47      ``make test-gcm``
   directions at line rate
   Longest, sealed traffic with random gaps            120     ``make test-gcm``
   ==================================================  ======  ====================

AES pipeline and arbitration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline takes one 128-bit block per cycle with its own 256-bit key.
Each of the 14 rounds has two stages: SubBytes in the first, ShiftRows,
MixColumns and AddRoundKey in the second. The round keys are expanded beside
the block in the same stages, so consecutive blocks may use different keys.
With an input register and an output register a result leaves exactly 30
cycles after its block is taken. The S-box is a constant table written by
``rtl/crypto/gen_aes_sbox.py``.

The pipeline takes at most one block per cycle, granted as below. Even
cycles belong to the receive direction and odd cycles to the transmit
direction. The owner of a cycle goes first, then a key commit, and the other
direction takes the cycle when neither has a block. Each direction is
therefore guaranteed one block every two cycles, which the table below
compares with its demand.

.. table:: AES demand against the guaranteed share

   ===================  =======================================  ==============
   User                 Demand                                   Guaranteed
   ===================  =======================================  ==============
   Receive              n + 1 blocks for a packet of 2n + 6      1 in 2 cycles
                        words, at most one word per cycle
   Transmit             n + 1 blocks for a packet of 2n + 4      1 in 2 cycles
                        words, at most one word per cycle
   Key commit           1 block per commit                       owner's unused
                                                                 cycles
   ===================  =======================================  ==============

A key commit waits only while the owner of each cycle has a block of its
own. At the full port rate the receive direction uses at most 0.17 blocks
per cycle on average, about a third of its own cycles, so a commit finds a
cycle within a few cycles even while the transmit direction seals without a
pause.

GHASH engines
~~~~~~~~~~~~~

Each direction has a GHASH engine built around a four-stage Karatsuba
multiplier over GF(2¹²⁸) that accepts one product per cycle. A packet of m
blocks (two header blocks, n ciphertext blocks and the length block) is
spread over four lanes by block index. Block i (counted from 0) is
multiplied by H⁴ while four or more blocks follow it, and otherwise by
H^(m-i), and the four lane results add up to GHASH. Each block is formed
from two words, so no three blocks reach an engine in consecutive cycles,
and two packet starts are at least three cycles apart. A lane's product
therefore returns before the lane's next block, and the accumulator is
read without a bypass. The engine takes the powers from
the key slot at the start of the packet. A packet that ends early is closed
with one empty product, so every started packet yields exactly one result.

Receive
~~~~~~~

Transport words arrive at one word per cycle at most and are never
stalled. On the second word of a packet the unit looks up its key (slot
from the stream and type, phase from the key phase flag). In the next cycle
it decides whether the packet is opened, which needs the sealed flag, a
well-formed first word, a valid key and no new start of packet in the
cycle after its second word. An opened packet issues J0 at once
and the counter block of ciphertext block k when word 2k + 3 arrives, and
its header and ciphertext are hashed two cycles behind the words. The words
themselves pass a delay of 36 cycles, after which they are checked,
decrypted into the hold buffer with the keystream queued for them, and the
tag is compared on the last word. Every keystream block issued for a packet
is used or discarded by its last word, or by the start of packet that cuts
it, so a short, long or cut packet leaves nothing behind for the next one.

The packet is committed only if every check in the table below passes. The
first check that fails decides the counter, and the packet leaves no trace
in any other unit.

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
   Tag correct, for a sealed packet                             CNT_CR_AUTH_FAIL
   The records fit in the hold buffer and a descriptor is free  CNT_CR_HOLD_FULL
   ===========================================================  ======================

A frame whose good bit is clear was already counted by the receive parser and
is dropped without a crypto counter. A committed data packet counts
CNT_CR_DATA and a committed ack or NAK counts CNT_CR_CONTROL. The tag of a
clear-text packet is not checked. Clear-text mode is the ``clear_en`` bit of
the global control register, and it is off after reset.

Hold buffer
~~~~~~~~~~~

The hold buffer holds 4,096 64-bit words (32 KiB). It holds only the
decrypted record words of data packets, written one per cycle from the fifth
word on. Header fields and the sender's address go into a descriptor queue
of 32 entries when the packet commits. The free space is checked on the
second word of the packet against the record words that are committed and
not yet read out. A packet that does not fit is dropped whole, and a later
smaller packet can still be committed. A packet that fails writes its words
but rewinds the write pointer at its last word, so they are overwritten.

Committed packets leave in commit order. A data packet is offered on
``rxd_pkt_o`` (header and peer) and an ack or NAK on ``rxc_pkt_o``. Up to
eight data packets can wait for their verdicts. The receive transport returns
one verdict per data packet in the same order. On accept, the packet's
records go to the record store on ``rec_wr_o`` at one word per cycle, with
the word index within the record (0 to 15) and the stream. On reject, its
words are skipped in one cycle. Space is released in order as words are read
or skipped.

The buffer is a one-port RAM of 1,024 rows of four words. A packet's records
always start on a row, because the write pointer moves only by whole
records. Writes gather the four words of a row in a register, and the row
is written when its last word arrives. A read of a row's first word fetches
the row, and its other three words are read from a row register, so the
read side takes the port at most once in four cycles and keeps its rate of
one word per cycle. The read goes first. A row write that meets it is made
in the next cycle, which no read can take.

Sealing service
~~~~~~~~~~~~~~~

The transmit path sends each data packet on ``seal_in`` with its context on
the first word: the four header words (marked as associated data), then the
plaintext, whose length must be a whole number of 16-byte blocks and equal
the header's length field. The unit returns the header, the ciphertext and
two tag words on ``seal_out``, with the end mark on the last tag word. An
ack or NAK is sealed by handing its header and context to ``ctl_seal``, and
its tag is returned on ``ctl_tag``. A waiting control header is taken
before the next data packet, one whole packet at a time, and packets leave
in the order taken. The transmit path offers a control header only while its
sealed control queue has room (Transmit path, section Control packets).

The context selects the outcome as in the table below.

.. table:: Seal outcomes

   =======================================  ===========================  =====================
   Context                                  Output                       Counter
   =======================================  ===========================  =====================
   ``clear`` set                            Words unchanged, zero tag    none
   ``clear`` clear, phase holds a key       Ciphertext and tag           none
   ``clear`` clear, phase holds no key      Words unchanged, zero tag,   CNT_CR_TX_NO_KEY
                                            fail mark
   =======================================  ===========================  =====================

A packet with the fail mark (``seal_out_fail_o`` or ``ctl_tag_fail_o``) must
not be sent, and its sequence number is skipped. The header's clear and key
phase flags are set by the transmit path from the same register values as
the context.

Each packet looks up its key when it is taken, three cycles before its first
word is accepted. J0 and then every counter block of the packet are issued
at once, limited only by the transmit share of the pipeline and by a
keystream queue of 32 blocks, so the keystream is normally ready before the
plaintext arrives. The next packet is looked up only when the last one's
blocks are all issued. Words wait in a queue of 60, and ``seal_in_ready_o``
falls only when it is full. A word leaves when it is at the head of the
queue, ``seal_out`` has room and, for plaintext, its keystream is present.

Latency
~~~~~~~

The figures below hold by construction for an idle unit and were not
measured separately. A packet is committed 38 cycles after its last word is
presented on ``tp_beat_i``. A clear word leaves on ``seal_out`` two cycles
after it is taken, and the tag words follow in the next two cycles. A sealed
word leaves two cycles after it is taken or 32 cycles after its counter
block is issued, whichever is later. The last tag word leaves about ten
cycles after the last ciphertext word, and the tag of an ack or NAK about
40 cycles after its header is taken, most of which is the pipeline's
latency for J0.

The lead latency target of the transmit path is at most 480 cycles from the
real-time deadline to the first word of each destination's lead at the MAC.
With clear sealing the path measured 157 cycles for the primary and 397 for
the backup. A four-record lead is 70 words and needs 34 blocks. At the
guaranteed share these are issued within 68 cycles of the lookup, so the
last keystream block is ready about 32 cycles after the last word is taken,
and the tag about 40 cycles later than with clear sealing. The backup's
words enter the queue while the primary's are still being sealed, so the
same 40 cycles apply to it, for an expected worst case of 197 cycles for
the primary and 437 for the backup. With sealing on, ``make
top-latency-seeds`` measured 193 to 196 cycles for the primary and 433 to
435 for the backup over seeds 1 to 5.

Shared resources
~~~~~~~~~~~~~~~~

Requests that meet on one resource are ordered as in the table below.

.. table:: Order of meeting requests

   ========================================  ===========================================
   Requests                                  Outcome
   ========================================  ===========================================
   Receive and transmit key lookups          Receive first, transmit one cycle later
   Commit write and a lookup                 The lookup first, the write in the next
                                             cycle without a lookup
   Commit write and a lookup of the same     The lookup sees no key (valid bit already
   slot and phase                            clear)
   AES blocks of both directions and a       Owner of the cycle, then the commit,
   commit                                    then the other direction
   Transmit GHASH block and a commit         The block, the product waits a cycle
   product
   Data packet and control header at the     Control header first
   seal intake
   ========================================  ===========================================

A change of a destination's stream numbers while one of its control packets
is in the unit may give that packet the old or the new slot. Software
changes them only while the destination is disabled.

Resets
~~~~~~

A core reset clears every valid bit of the key RAM, the valid bits of the
pipeline, both GHASH engines, the hold buffer pointers and every queue. Keys
must be committed again after a core reset. A packet cut by the reset
leaves no trace, and the first packet after it is handled normally.
