..
   ===========================================================================
   ctrl.rst : control unit
   ===========================================================================

Control unit
------------

The control unit (``bpdc_ctrl``) is the APB4 slave of the block. It holds the
register file of every unit, the 64 event counters, the interrupt status and
the host receive and transmit queues. The address, direction, write data and
strobes of an access are registered in its setup cycle. In the first access
cycle the access is checked from those registers, where the error response is
registered and, for a read, each block's read mux runs and the selected word
is registered. Every access completes in the second access cycle, with
``prdata_o`` driven from that register, so reads and writes both take one wait
state. The decode, the checks and the read muxes are thus kept off the APB
input ports and the read data off the output ports. The side effects of an
access (a register write, a pop, a command pulse) take place in the cycle it
completes. The register map is given in the block interface document, section
Registers.

Configuration checks
~~~~~~~~~~~~~~~~~~~~

The configuration rules of the specification are checked against the span,
which the unit computes without a divider when CTRL.ALIGN_EN is written from
0 to 1. The span is the smallest whole number n for which n × SLOT_PERIOD is
at least HORIZON + FUTURE. Only the whole nanoseconds of the period are used,
so a period with a fraction can give a span one above the exact value, never
below it. The unit adds the period up to 32 times while ``pready_o`` is low
and stops at the first sum that reaches HORIZON + FUTURE. A span of 32 or
more, which includes a period of 0, is refused.

The outcomes of the checks are listed below. A refused write completes with
PSLVERR and changes nothing, SLOT_SPAN included.

.. table:: Configuration checks

   ===============================  ============================================
   Write                            Refused when
   ===============================  ============================================
   CTRL with ALIGN_EN from 0 to 1   span ≥ 32, span ≥ WINDOW, or
                                    STREAMS_ON × (span + 2) > NUM_RECORDS, or
                                    the aligner reports its sweep
                                    (STATUS.ALIGN_SWEEP) in the first access
                                    cycle
   Slot-shaping register            CTRL.ALIGN_EN is 1
   STREAM_CTRL enable               the stream has not drained, or ALIGN_EN is 1
                                    and (STREAMS_ON + 1) × (SLOT_SPAN + 2) >
                                    NUM_RECORDS
   STREAM_SEL                       the written 32-bit value is NUM_STREAMS
                                    or more
   ===============================  ============================================

While ALIGN_EN is 1 the slot-shaping registers and SLOT_SPAN cannot change,
so the span used by the stream enables is always the one the aligner runs
with. A stream enable while ALIGN_EN is 0 checks only the drained flag,
because the full rule is checked when the aligner is enabled.

Slot period in ticks
~~~~~~~~~~~~~~~~~~~~

The receive transport arms its arrival watchdogs for one slot period plus
ARRIVAL_ALLOW, so the unit gives it the slot period in timer ticks
(``slot_ticks_o``). The rule and its timing are given in the receive
transport chapter, section Timers and control requests. The division is done
without a divider by a shift-subtract sequence of 34 steps. It starts
whenever SLOT_PERIOD, TICK_DIV or the zero test of SLOT_FRAC differs from
the values it last took, and ``slot_ticks_o`` is loaded only when it ends,
so it always belongs to one set of register values. Its register resets to
the value of the reset registers.

Host receive queue
~~~~~~~~~~~~~~~~~~

Host and PTP frames from the receive parser are written into 16 KiB of frame
data at one 64-bit beat per cycle. The queue never stalls the parser. Each
frame starts on a beat boundary and takes ``ceil(length / 8)`` beats, and its
length, class and ingress stamp go into a descriptor FIFO of 32 entries. A
frame is committed at its last beat if the parser marks it good. A frame that
is marked bad, or that is cut by a new start of frame, is discarded by
rewinding the write pointer, and no counter changes. A frame cut by a MAC
reset is marked bad on an end beat that keeps no byte, and it is discarded
in the same way. A good frame is dropped
whole and counted on CNT_RX_HOST_DROP when it needs more beats than are free,
when it is longer than 16,376 bytes, or when 32 frames already wait. A
drop in the same cycle as another pulse of CNT_RX_HOST_DROP counts as a
second event.

Software reads the head frame one 32-bit word per HRX_DATA read, in lane
order. The word of the following read is fetched from the data RAM in the
cycle an access completes, so it is ready for the next read. Whether a read
returns a word, and whether it advances, follows the queue as the first
access cycle saw it. The space of the head frame is released only by HRX_POP.

Host transmit queue
~~~~~~~~~~~~~~~~~~~

Software builds a frame by writing words to HTX_DATA and queues it with
HTX_SEND. Two words fill one 64-bit beat of the 16 KiB data RAM, and a send
after an odd number of words pads the last beat. Up to 16 queued frames wait
in a descriptor FIFO. Beats are read from the RAM into an output stage of four
beats, and frames leave on ``htx_valid_o`` in the order they were sent, one
beat per cycle while ``htx_ready_i`` is high, with ``keep`` all ones except on
the last beat. Every beat also carries the frame's LENGTH (``length``), so
the transmit path can guard a frame from its first beat. A frame leaves the
descriptor FIFO, and its space in the RAM is freed, once its last beat has
been read into the output stage.

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

Each counter has its own incrementer, so any number of ``cnt_evt_i`` bits can
pulse in one cycle and every pulse is counted. IRQ_HOST_RX, IRQ_EGRESS_TS and
IRQ_PPS are set by the control unit from its own conditions, in addition to
any pulse on their ``irq_evt_i`` bits. The other interrupt bits are set only by
``irq_evt_i``.

Reset
~~~~~

Every register, both queues and the counters return to their reset values
while ``rst_n_i`` is low, and ``pready_o`` is low, so no transfer completes.
The first clock edge after reset raises ``pready_o``, and a transfer whose
setup cycle is the first cycle after reset completes normally, after its one
wait state. The frame
data RAMs are not reset, and nothing reads them before a frame is written.
