..
   ===========================================================================
   interface_registers.rst : register map of the APB port
   ===========================================================================

Every register is 32 bits wide and sits at a word-aligned byte address on the
APB port. A read or a write takes one wait state. A read's value is taken in
the first access cycle of the transfer, where every access is also checked.
A write takes effect in the cycle the transfer completes. Bits
that are not listed read as 0 and are ignored on write. The access types used
in the tables are listed below.

.. table:: Access types

   ======  ====================================================================
   Type    Behaviour
   ======  ====================================================================
   RW      Read and write
   RO      Read only. A write completes with PSLVERR and changes nothing
   WO      Write only. A read returns 0 and has no effect
   W1C     Read. Writing 1 to a bit clears it, writing 0 leaves it
   ST      A write loads a staging register, a read returns the last snapshot
   ======  ====================================================================

An access to an address that no table lists, including an address that is
not word-aligned, completes with PSLVERR. A read returns 0 and a write
changes nothing. A write with ``pstrb_i`` other than ``4'b1111`` completes with
PSLVERR and changes nothing on every register. ``pprot_i`` is ignored.

Identification and control
--------------------------

The registers below identify the build and hold the global mode bits.

.. table:: Identification and control registers

   =======  ===========  ======  ============  ===========================================
   Offset   Name         Access  Reset         Fields
   =======  ===========  ======  ============  ===========================================
   0x0000   ID           RO      0x4250_4443   Block identifier ("BPDC")
   0x0004   BUILD0       RO      build         [31:24] WINDOW, [16:7] NUM_STREAMS,
                                               [6:0] number of counters (64)
   0x0008   BUILD1       RO      build         [31:24] NUM_PHASORS, [23:16] number of
                                               interrupt sources (8), [15:0] NUM_RECORDS
   0x0010   CTRL         RW      0x0000_0000   [0] CLEAR_EN, [1] ALIGN_EN, [2] TX_EN,
                                               [3] HOLD_MODE
   0x0014   STATUS       RO,     0x0000_0000   [0] HRX_AVAIL, [1] ETS_AVAIL, [2] HTX_BUSY,
                         W1C                   [3] PHC_STEP (W1C), [4] EPOCH_VALID,
                                               [5] ALIGN_SWEEP
   0x0018   IRQ_STATUS   W1C     0x0000_0000   [7:0] one bit per interrupt source
   0x001C   IRQ_ENABLE   RW      0x0000_0000   [7:0] one enable per interrupt source
   0x0020   EPOCH        RW      0x0000_0000   [31:0] transmit epoch
   0x0024   ECC_INJECT   RW      0x0000_0000   [1:0] MODE, [19:16] WORD
   =======  ===========  ======  ============  ===========================================

CLEAR_EN accepts clear-text transport packets. ALIGN_EN enables the aligner,
TX_EN the transmit transport, and HOLD_MODE makes substitutes that would be
extrapolated hold the last value instead. Interpolation is not affected. A write that sets ALIGN_EN while
it is 0 runs the span check of the configuration rules. PREADY is then held
low for at most 36 cycles, and the write either completes with PSLVERR and
changes nothing, or sets every CTRL bit written and loads SLOT_SPAN.

In STATUS, HRX_AVAIL is set while the host receive queue holds a frame,
ETS_AVAIL while an egress timestamp is waiting, and HTX_BUSY while the host
transmit queue holds words or frames not yet sent. PHC_STEP is set by every
step of the PHC and is cleared by writing 1. EPOCH_VALID is set by the first
write to EPOCH after reset. A write to EPOCH also gives the transmit
transport a one-cycle ``epoch_wr`` pulse.

ALIGN_SWEEP is set from the cycle after a write that clears ALIGN_EN until
the aligner has released every record still held in its slot ring. The
sweep starts once the closes taken before the stop have been walked, and
then takes up to about 36 µs at 512 streams. Up to 32 settled closes can
be queued at the stop. With TX_EN set each still sends its frame, about
110 µs at 512 streams and MTU 240 with one destination, so ALIGN_SWEEP can
stay set for up to about 3.5 ms. With TX_EN clear, also when CTRL clears
both bits in one write, the frames are dropped and the queued closes take
up to about 0.6 ms at 512 streams. In either case ALIGN_SWEEP clears
without another register write. A write that sets ALIGN_EN while
ALIGN_SWEEP is 1 completes with PSLVERR and changes nothing. Software polls
STATUS before it enables the aligner again. Slot registers can be written
during the sweep.

ECC_INJECT corrupts the next record written into the record store, for
software tests of the SECDED check and of poison handling. MODE 1 inverts
bit 0 and MODE 2 bits 0 and 1 of the stored code of word WORD (0 to 15) of
that record. MODE reads 0 again once the store has taken it, at word 0 of
the record. A write of MODE 3 leaves MODE at 0.

Network
-------

The block's own addresses are held in the registers below. IP6_0 holds the
most significant word of the IPv6 address.

.. table:: Network registers

   ===============  ========  ======  ============  ===============================
   Offset           Name      Access  Reset         Fields
   ===============  ========  ======  ============  ===============================
   0x0040           MAC_LO    RW      0x0000_0000   [31:0] MAC address bits 31:0
   0x0044           MAC_HI    RW      0x0000_0000   [15:0] MAC address bits 47:32
   0x0048           IP4       RW      0x0000_0000   [31:0] IPv4 address
   0x004C           UDP_PORT  RW      0x0000_0000   [15:0] local UDP port
   0x0050 + 4 × i   IP6_i     RW      0x0000_0000   [31:0] IPv6 address bits
                                                    (127 - 32i):(96 - 32i)
   ===============  ========  ======  ============  ===============================

Slot shaping
------------

The slot registers below can be written only while ALIGN_EN is 0. A write
while it is 1 completes with PSLVERR and changes nothing. Times are in
nanoseconds. The reset values describe 50 reports per second with a 20 ms
deadline and a 100 ms horizon. The reciprocal must be written by software
before the aligner is enabled. HORIZON must not be below DEADLINE. The span
check of the ALIGN_EN write compares them, and a HORIZON below DEADLINE makes
that write complete with PSLVERR.

.. table:: Slot registers

   =======  ============  ======  ============  ==========================================
   Offset   Name          Access  Reset         Fields
   =======  ============  ======  ============  ==========================================
   0x0080   SLOT_RATE     RW      0x0000_0032   [7:0] reports per second (50)
   0x0084   SLOT_BASE     RW      0x3B9A_CA00   [29:0] base length L (10^9 ns)
   0x0088   SLOT_RECIP    RW      0x0000_0000   [31:0] reciprocal of L
   0x008C   SLOT_PERIOD   RW      0x0131_2D00   [29:0] slot period, whole ns (20 ms)
   0x0090   SLOT_FRAC     RW      0x0000_0000   [31:0] slot period, fraction of a ns
   0x0094   DEADLINE      RW      0x0131_2D00   [29:0] real-time deadline (20 ms)
   0x0098   HORIZON       RW      0x05F5_E100   [29:0] settled horizon (100 ms)
   0x009C   FUTURE        RW      0x0131_2D00   [29:0] future window (20 ms)
   0x00A0   OFFNOM_TOL    RW      0x000F_4240   [29:0] off-nominal tolerance (1 ms)
   0x00A4   SLOT_SPAN     RO      0x0000_0000   [5:0] span loaded by the last
                                                successful ALIGN_EN write
   =======  ============  ======  ============  ==========================================

Timers and output
-----------------

The transport timers count ticks of the core clock divided by TICK_DIV. The
reset values give a 1 µs tick at 480 MHz.

.. table:: Timer and output registers

   =======  =============  ======  ============  ======================================
   Offset   Name           Access  Reset         Fields
   =======  =============  ======  ============  ======================================
   0x00C0   TICK_DIV       RW      0x0000_01E0   [15:0] core cycles per tick (480)
   0x00C4   ACK_DELAY      RW      0x0000_03E8   [23:0] ack delay in ticks (1000)
   0x00C8   NAK_DELAY      RW      0x0000_07D0   [23:0] first NAK delay in ticks (2000)
   0x00CC   NAK_BACKOFF    RW      0x0000_3E80   [23:0] largest NAK delay (16000)
   0x00D0   GIVEUP         RW      0x0000_0008   [7:0] NAKs or resends before give-up
   0x00D4   ARRIVAL_ALLOW  RW      0x0000_1388   [23:0] allowance added to one slot period
                                                 for the arrival watchdog (5000)
   0x00D8   RETX_TIMEOUT   RW      0x0000_4E20   [23:0] retransmit timeout (20000)
   0x00DC   SEND_WINDOW    RW      0x0000_0040   [15:0] send window in sequences (64)
   0x00E0   MTU            RW      0x0000_05DC   [13:0] largest segment in bytes (1500)
   0x00E4   LEAD_RECORDS   RW      0x0000_0004   [6:0] records in the lead segment
   =======  =============  ======  ============  ======================================

Destinations
------------

Each of the two destinations (d = 0 for the primary, 1 for the backup) has
the block of registers below at 0x0100 + 0x40 × d. The IPv4 or the IPv6
address is used as DEST_CTRL.IPV6 selects. KEY_PHASE selects the phase of
the destination's key that seals its real-time and settled data packets.

.. table:: Destination registers (offset from the destination's base)

   ===========  ==============  ======  ============  ====================================
   Offset       Name            Access  Reset         Fields
   ===========  ==============  ======  ============  ====================================
   0x00         DEST_CTRL       RW      0x0000_0000   [0] ENABLE, [1] IPV6, [2] RT_EN,
                                                      [3] SETTLED_EN, [4] KEY_PHASE
   0x04         DEST_MAC_LO     RW      0x0000_0000   [31:0] MAC address bits 31:0
   0x08         DEST_MAC_HI     RW      0x0000_0000   [15:0] MAC address bits 47:32
   0x0C         DEST_IP4        RW      0x0000_0000   [31:0] IPv4 address
   0x10 + 4×i   DEST_IP6_i      RW      0x0000_0000   [31:0] IPv6 address bits
                                                      (127 - 32i):(96 - 32i)
   0x20         DEST_PORTS      RW      0x0000_0000   [31:16] peer UDP port,
                                                      [15:0] source UDP port
   0x24         DEST_STREAMS    RW      0x0000_0000   [31:16] settled stream number,
                                                      [15:0] real-time stream number
   0x28         DEST_TX_COUNT   RO      0x0000_0000   [31:0] packets sent to the
                                                      destination
   ===========  ==============  ======  ============  ====================================

DEST_TX_COUNT counts the data packets sent to the destination: every
real-time copy, settled first send and settled resend whose frame was pushed
whole towards the MAC. A frame cut off by a MAC reset is not counted. The
count wraps and is cleared by a core reset.

Time
----

The PHC, PPS and egress timestamp registers are listed below. Seconds are 48
bits wide and are split into a high and a low register.

.. table:: Time registers

   =======  ===============  ======  ============  ========================================
   Offset   Name             Access  Reset         Fields
   =======  ===============  ======  ============  ========================================
   0x0200   PHC_CMD          WO      0x0000_0000   [0] SNAPSHOT, [1] SET, [2] ADD,
                                                   [3] NEGATIVE
   0x0204   PHC_SEC_HI       ST      0x0000_0000   [15:0] seconds bits 47:32
   0x0208   PHC_SEC_LO       ST      0x0000_0000   [31:0] seconds bits 31:0
   0x020C   PHC_NS           ST      0x0000_0000   [29:0] nanoseconds
   0x0210   PHC_FRAC         ST      0x0000_0000   [31:0] fraction of a ns, in 2^-32 ns
   0x0214   PHC_INC_NS       RW      0x0000_0002   [7:0] increment per cycle, whole ns
   0x0218   PHC_INC_FRAC     RW      0x1555_5555   [31:0] increment per cycle, fraction
   0x0220   PPS_CTRL         RW      0x0000_0000   [0] OUT_EN, [1] CAP_EN
   0x0224   PPS_CAP_SEC_HI   RO      0x0000_0000   [15:0] seconds bits 47:32
   0x0228   PPS_CAP_SEC_LO   RO      0x0000_0000   [31:0] seconds bits 31:0
   0x022C   PPS_CAP_NS       RO      0x0000_0000   [29:0] nanoseconds
   0x0230   ETS_STATUS       RO      0x0000_0000   [0] VALID
   0x0234   ETS_INFO         RO      undefined     [19:16] PTP message type,
                                                   [15:0] PTP sequence ID
   0x0238   ETS_SEC_HI       RO      undefined     [15:0] seconds bits 47:32
   0x023C   ETS_SEC_LO       RO      undefined     [31:0] seconds bits 31:0
   0x0240   ETS_NS           RO      undefined     [29:0] nanoseconds
   0x0244   ETS_POP          WO      0x0000_0000   Any write removes the entry shown
   =======  ===============  ======  ============  ========================================

A PHC_CMD write with SNAPSHOT copies the PHC, as it is in the cycle the write
completes, into the registers that PHC_SEC_HI to PHC_FRAC read. SET loads the
staged seconds, nanoseconds and fraction into the PHC together, and ADD adds
the staged seconds and nanoseconds, or subtracts them when NEGATIVE is also 1.
ADD leaves the fraction of the PHC as it is. The staging registers keep their
values after a command. The write completes with PSLVERR and changes nothing if SET and ADD
are both 1, or if either is 1 while the staged nanoseconds are 10^9 or more.
SNAPSHOT may be combined with SET or ADD and then reads the PHC before the
step. The reset increment is 2.0833 ns, one cycle at 480 MHz.

The PPS capture registers hold the PHC at the last captured pulse. The ETS
registers show the oldest egress timestamp and read undefined values while
ETS_STATUS.VALID is 0. A write to ETS_POP while no entry is valid completes
normally and does nothing.

Streams and keys
----------------

Streams are enabled one at a time through a selector. The key registers
stage a 256-bit key and commit it whole into a key slot.

.. table:: Stream and key registers

   ================  ============  ======  ============  ==================================
   Offset            Name          Access  Reset         Fields
   ================  ============  ======  ============  ==================================
   0x0300            STREAM_SEL    RW      0x0000_0000   [8:0] selected stream
   0x0304            STREAM_CTRL   RW      0x0000_0002   [0] ENABLE, [1] DRAINED (read only),
                                                         [2] TX_PHASE
   0x0308            STREAMS_ON    RO      0x0000_0000   [9:0] number of enabled streams
   0x0400 + 4 × i    KEY_STAGE_i   WO      0x0000_0000   [31:0] key bits
                                                         (255 - 32i):(224 - 32i)
   0x0420            KEY_CMD       WO      0x0000_0000   [31] COMMIT, [16] PHASE,
                                                         [9:0] SLOT
   0x0424            KEY_STATUS    RO      0x0000_0000   [0] BUSY
   ================  ============  ======  ============  ==================================

STREAM_CTRL reads the enable and the drained flag of the selected stream.
DRAINED reads 0 while the stream is enabled, and DRAINED reads 1 once a
disabled stream holds nothing.
Writing ENABLE = 1 to a disabled stream enables it, unless the control unit's
configuration checks refuse the write. A successful enable gives the receive
transport a one-cycle ``stream_reset`` pulse naming the stream. Writing
ENABLE = 0 disables the stream, and the aligner then drains it. Writing the
state a stream already has completes normally and does nothing. TX_PHASE
selects the phase of the stream's key that seals the block's acks and NAKs
to its station. It is written with every STREAM_CTRL write that completes
without PSLVERR and does not change the handling of ENABLE.

A KEY_CMD write with COMMIT = 1 writes the staged key into key slot SLOT with
key phase PHASE and then clears the staging registers. Slots 0 to
NUM_STREAMS - 1 belong to the input streams, and slot NUM_STREAMS + d to
destination d. Any other slot completes with PSLVERR and changes nothing. A
write with COMMIT = 0 does nothing.

The commit makes the slot's phase unusable at once and sets KEY_STATUS.BUSY
while the crypto unit computes the hash key and its powers. The phase is usable again when BUSY clears. A KEY_CMD commit while
BUSY is set completes with PSLVERR and changes nothing, staging registers
included. Rekeying is hitless when software writes the phase that is not in
use, waits for BUSY to clear and then switches DEST_CTRL.KEY_PHASE or
STREAM_CTRL.TX_PHASE. The sender's own key phase flag selects the phase of
each received packet.

Counters
--------

Counter i of the 64 event counters is read at 0x0800 + 4 × i. Every counter
is 32 bits wide, read only, counts from 0 at reset and wraps. The counters in
use are listed below, and the others read 0.

.. table:: Event counters

   =====  ====================  =====  ====================  =====  ====================  =====  ====================
   Index  Name                  Index  Name                  Index  Name                  Index  Name
   =====  ====================  =====  ====================  =====  ====================  =====  ====================
   0      CNT_RX_FRAMES         16     CNT_CR_BAD_FRAME      32     CNT_AL_DRAIN_DROP     48     CNT_TX_ABORT
   1      CNT_RX_FIFO_DROP      17     CNT_RXT_ACCEPT        33     CNT_AL_RT_CLOSE       49     CNT_TT_LIMIT_STOP
   2      CNT_RX_MAC_ERROR      18     CNT_RXT_STALE         34     CNT_AL_ST_CLOSE       50     CNT_TT_ABANDON
   3      CNT_RX_IP4_CSUM       19     CNT_RXT_DUPLICATE     35     CNT_SB_HELD           51     CNT_TX_RESET_DROP
   4      CNT_RX_UDP_CSUM       20     CNT_RXT_TOO_OLD       36     CNT_SB_EXTRAP         52     CNT_TT_CTL_REPLAY
   5      CNT_RX_MALFORMED      21     CNT_RXT_CTL_REPLAY    37     CNT_SB_INTERP         53     CNT_CR_TX_NO_KEY
   6      CNT_RX_OTHER          22     CNT_RXT_NO_RECORDS    38     CNT_SB_NODATA
   7      CNT_RX_HOST           23     CNT_RXT_DISABLED      39     CNT_OB_SEGMENTS       55     CNT_RX_RESET_DROP
   8      CNT_RX_PTP            24     CNT_RS_CORRECTED      40     CNT_OB_RT_DROP        56     CNT_SB_CORRECTED
   9      CNT_RX_HOST_DROP      25     CNT_RS_POISON         41     CNT_TX_FRAMES         57     CNT_SB_POISON
   10     CNT_CR_DATA           26     CNT_AL_RECORDS        42     CNT_TX_RT             58     CNT_TT_GIVEUP
   11     CNT_CR_CONTROL        27     CNT_AL_DUPLICATE      43     CNT_TX_SETTLED        59     CNT_TT_CTL_NO_DEST
   12     CNT_CR_CLEAR_REFUSED  28     CNT_AL_FUTURE         44     CNT_TX_CONTROL        60     CNT_TT_BUF_FULL
   13     CNT_CR_AUTH_FAIL      29     CNT_AL_PAST           45     CNT_TX_RETX           61     CNT_TT_CTL_DROP
   14     CNT_CR_NO_KEY         30     CNT_AL_LATE           46     CNT_TX_PTP            62     CNT_TT_READ_CUT
   15     CNT_CR_HOLD_FULL      31     CNT_AL_OFFNOM         47     CNT_TX_HOST
   =====  ====================  =====  ====================  =====  ====================  =====  ====================

CNT_RX_HOST_DROP also counts every frame that the host receive queue drops
because it does not fit. CNT_RS_CORRECTED and CNT_RS_POISON count the words
in error read from the record store, and CNT_SB_CORRECTED and CNT_SB_POISON
those of the substitution datapath's anchor copies, counted only for a copy
that replaced a poisoned real-time record. IRQ_POISON is set with both
poison counters. CNT_RXT_CTL_REPLAY stays 0, because control packets
reach the block only from the control centers, and their replays count on
CNT_TT_CTL_REPLAY. CNT_CR_TX_NO_KEY counts every packet the block did not
send because the key phase chosen for it holds no key. CNT_TT_GIVEUP counts
settled entries abandoned after GIVEUP retransmit timeouts, CNT_TT_ABANDON
those abandoned to make room or at an epoch renewal, CNT_TT_BUF_FULL settled
copies not stored for lack of room, CNT_TT_CTL_NO_DEST packets on the control
port that match no enabled destination and CNT_TT_CTL_DROP acks and NAKs that
found their queue full. CNT_TT_READ_CUT counts settled first sends and
resends cut by an append into ring words they had still to read, each of
which ends at the MAC port with an abort beat if it had started there.

Interrupts
----------

Each interrupt source sets one bit of IRQ_STATUS. ``irq_o`` is a registered
level that is high one cycle after any bit is set in both IRQ_STATUS and
IRQ_ENABLE. The sources are listed below.

.. table:: Interrupt sources

   ===  ===============  =====================================================
   Bit  Name             Set by
   ===  ===============  =====================================================
   0    IRQ_HOST_RX      The host receive queue going from empty to not empty
   1    IRQ_EGRESS_TS    An egress timestamp becoming available
   2    IRQ_PPS          A PPS capture
   3    IRQ_EPOCH_LIMIT  An event pulse from the unit that owns the source,
   4    IRQ_POISON       as its own chapter of the specification describes
   5    IRQ_RT_DROP
   6    IRQ_MAC_RESET    Never set in this release
   7    IRQ_HOST_TX      Never set in this release
   ===  ===============  =====================================================

Bits 0 to 2 are set when their condition becomes true, so software clears
the bit before it drains the queue or reads the entry.

Host queues
-----------

The host receive and transmit queues are reached through the registers
below. Data words keep the MAC lane order, with frame byte 4k in bits 7:0 of
word k.

.. table:: Host queue registers

   =======  ===========  ======  ============  =============================================
   Offset   Name         Access  Reset         Fields
   =======  ===========  ======  ============  =============================================
   0x0C00   HRX_STATUS   RO      0x0000_0000   [0] AVAIL, [29:16] LENGTH in bytes,
                                               [31] PTP
   0x0C04   HRX_DATA     RO      0x0000_0000   [31:0] next word of the head frame
   0x0C08   HRX_SEC_HI   RO      0x0000_0000   [15:0] ingress seconds bits 47:32
   0x0C0C   HRX_SEC_LO   RO      0x0000_0000   [31:0] ingress seconds bits 31:0
   0x0C10   HRX_NS       RO      0x0000_0000   [29:0] ingress nanoseconds
   0x0C14   HRX_POP      WO      0x0000_0000   Any write discards the head frame
   0x0C20   HTX_DATA     WO      0x0000_0000   [31:0] next word of the frame being built
   0x0C24   HTX_SEND     WO      0x0000_0000   [13:0] LENGTH in bytes, [16] PTP
   0x0C28   HTX_STATUS   RO      0x0000_4000   [14:0] free bytes in the transmit queue
   =======  ===========  ======  ============  =============================================

Every read of HRX_DATA returns the next word of the head frame and advances.
Bytes past the end of the frame read as 0, and once every word has been
read, HRX_DATA returns 0 without advancing. The head frame stays until
HRX_POP is written, whatever has been read of it. HRX_STATUS and the stamp
registers read 0 while the queue is empty, and HRX_POP then does nothing.

A write to HTX_DATA when fewer than 4 bytes are free completes with PSLVERR.
HTX_SEND queues the words pushed since the last send as one frame of LENGTH
bytes. It completes with PSLVERR and queues nothing if LENGTH is below 14,
above four times the number of words pushed, or if 16 frames already wait.
A frame stops waiting once its last beat has moved into the transmit output
stage of four beats. Words pushed past LENGTH are discarded.

Queued frames, PTP and host alike, leave on tx_t* in the order they were
sent. Ahead of a real-time deadline a frame starts only if it leaves the wire
before the lead segments of that slot. With L equal to LENGTH, or 60 if
LENGTH is below 60, the frame starts only while

   (L + 224) × 0.8 ns ≤ T

where T is the time left to the deadline when the frame could start (it is
at the head of the queue and the port is free). The 224 bytes cover the FCS,
preamble and gap, and the beats that can still be ahead of the frame in the
transmit path. A frame that does not fit waits until the deadline has
passed and the lead segments of that slot have started. Because the bound is taken from a time value a few
core cycles old, a test should leave 20 ns on either side of it.

Shared registers
----------------

The table below gives the outcome wherever an APB access and a hardware
event meet on one register in the same cycle.

.. table:: Outcomes of simultaneous access and event

   ======================================  ============================================
   Case                                    Outcome
   ======================================  ============================================
   Counter read while its event pulses     The value read includes pulses up to the
                                           cycle before the setup cycle and excludes
                                           those in the setup and access cycles
   IRQ_STATUS W1C in the cycle a source    The bit stays set
   sets the same bit
   STATUS write of PHC_STEP in the cycle   The bit stays set
   of a PHC step
   PHC snapshot                            The PHC value of the completing cycle
   PPS capture during a read of the        The read may mix the old and the new
   PPS_CAP registers                       capture across registers
   HRX_STATUS read while a frame           The read shows the queue as it was in the
   commits                                 first access cycle
   ETS_POP then an ETS read                The next transfer already shows the next
                                           entry
   HRX_DATA or HRX_POP while a frame       The access acts on the queue as it was in
   commits                                 the first access cycle, so a read of an
                                           empty queue returns 0 and removes nothing,
                                           even if the frame is there in the
                                           completing cycle
   ETS_POP while an entry arrives          Only an entry present in the first access
                                           cycle is removed
   Stream enable while the aligner         The enable is refused if the stream was not
   reports the stream draining             drained in the first access cycle
   ALIGN_EN set while the sweep ends       The write is refused if ALIGN_SWEEP was set
                                           in the first access cycle
   ======================================  ============================================
