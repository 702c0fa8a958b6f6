..
   ===========================================================================
   record_store.rst : record store
   ===========================================================================

Record store
------------

The record store (``bpdc_record_store``) holds NUM_RECORDS records of 16
64-bit words. Every word is stored with 8 SECDED check bits (Hsiao 72,64).
Two words share one 144-bit row, so the array has NUM_RECORDS x 8 rows in one
single-port RAM. The receive side writes rows on even cycles and the output
side reads rows on odd cycles, counted from the release of reset. Each side
therefore moves one word per cycle whatever the other side does, which is
2.6 times what line rate needs. A read of the array takes four cycles,
because the array is built from tiles spread over much of the die and is
registered at its inputs, after each group of tile rows and at its output.

A free list of record indices and a 3-bit reference count per record sit
beside the array in two one-read-one-write RAMs. Nothing in the unit relies
on initial RAM contents.

Ports
~~~~~

The unit's ports are listed below. Every port runs on the core clock.

.. table:: Record store ports

   ==================================  =========  =========================================
   Port                                Direction  Use
   ==================================  =========  =========================================
   resv_valid_i, resv_count_i          in         Reservation of 1 to 127 records
   resv_ok_o                           out        Answer in the same cycle
   rec_wr_valid_i, rec_wr_i            in         Record words (bpdc_rec_wr_t)
   rec_wr_ready_o                      out        Word taken into the input register
   arr_valid_o, arr_o                  out        Arrival of a complete record (bpdc_arrival_t)
   arr_ready_i                         in         Arrival taken by the aligner
   ref_valid_i, ref_i                  in         Reference count update (bpdc_ref_op_t)
   ref_ready_o                         out        Update taken
   job_valid_i, job_i                  in         Output job (bpdc_job_t)
   job_ready_o                         out        Job taken
   rd_valid_o, rd_o                    out        Words read for a job (bpdc_rec_rd_t)
   rd_ready_i                          in         Word taken
   ecc_mode_i, ecc_word_i              in         ECC_INJECT MODE and WORD
   ecc_inject_done_o                   out        Injection taken in the previous cycle
   cnt_evt_o, irq_evt_o                out        Counter and interrupt pulses
   ==================================  =========  =========================================

Reset and free list
~~~~~~~~~~~~~~~~~~~

The unit has three core reset inputs, rst_free_n_i for the free list,
rst_array_n_i for the input and read stages of the record array, whose
groups spread over the die, and rst_n_i for the rest. At the top each is
driven by a release register of its own, and all three release on the same
edge. rst_n_i must not be high while either of the others is low.

After reset the unit writes every index into the free list, one per cycle,
so the sweep takes NUM_RECORDS cycles. During the sweep resv_ok_o is low and
rec_wr_ready_o and ref_ready_o are deasserted. Jobs are taken from the
second cycle after reset, during the sweep as well, because no record
exists before the first write, so every job then reads as RSRC_NONE. A slot
whose deadline falls within the sweep is therefore not delayed by it. The
free list is a FIFO. After reset it hands out indices from 0 upwards, and
later it hands out records in the order their counts reached zero.

Reservations
~~~~~~~~~~~~

resv_ok_o is asserted in the same cycle as the request when the free records
not yet reserved number at least resv_count_i. It depends only on resv_count_i
and internal state, so it can be sampled without resv_valid_i. The path from
resv_count_i to resv_ok_o is the only combinational path through the unit,
and the constraints give it its own share of the cycle (Synthesis and
timing, section Constraints). When
resv_valid_i and resv_ok_o are both high, the whole count is reserved at once.
A refused request changes nothing. Reserved records leave the free list one
at a time, each at the first word of a record. Records freed in the cycle of
a request are counted from the next cycle.

Writes and arrivals
~~~~~~~~~~~~~~~~~~~

Words of one record arrive in order, word 0 to 15, at up to one per cycle.
Every record must be covered by an earlier reservation. Each word passes an
input register before the unit uses it, so a word taken in cycle t is used
in cycle t + 1 at the earliest. A second register takes one more word while
the first one waits, and rec_wr_ready_o is driven by a register that is
low while both hold a word. The port still moves one word per cycle. After
the free-list sweep rec_wr_ready_o rises one cycle later than the other
ready signals. The rules below apply when a word is used:

- Word 0 takes the next index from the free list and sets the record's count
  to 1, which is the hold of the arrival.
- Word 1 is the record's timestamp (bpdc_rec_time_t) and is copied into the
  arrival.
- The stream of word 0 is copied into the arrival.
- The arrival is offered once row 7 is in the array. Two arrivals can wait,
  and arr_o is driven from a register. While both places are full, word 15
  of the next record and the word after it wait in the input registers and
  no further word is taken.

Reference counts
~~~~~~~~~~~~~~~~

Each update adds its delta (-1, +1 or +2) to the count of one record in a
two-stage read-modify-write, so one update is taken per cycle. An update of
the record written in the previous cycle sees that result. When a count
reaches zero the index returns to the free list and becomes available to
reservations two cycles after the update was taken. A count leaves the list
at no other time. A count outside 0 to 7 is an assertion failure. ref_ready_o
is deasserted for one or two cycles after each word 0, while the new
record's count is written.

Reads
~~~~~

One job waits in front of the reader while another is read. A job names up
to three records, and the reader reads them in the order below, at 16 words
per record. Each source is read only if the job names it.

.. table:: Read order

   =========================  ===========================================  ===========
   Job                        Sources in order                             Words
   =========================  ===========================================  ===========
   present                    RSRC_RECORD ``job.index``                    16
   settled, present, record   RSRC_RECORD, RSRC_ANCHOR ``job.anchor``,     32 or 48
   poisoned, anchor_valid     RSRC_NEXT ``job.next_index`` if next_valid
   missing, anchor_valid      RSRC_ANCHOR, RSRC_NEXT if next_valid         16 or 32
   missing, no anchor         RSRC_NONE, 16 zero words without a RAM read  16
   =========================  ===========================================  ===========

The later end is named only by settled jobs, and only together with an
anchor (``job.next_valid`` implies ``job.anchor_valid``). A real-time job
therefore reads exactly one record or the 16 zero words. A present record of
a real-time job (``job.settled`` = 0) ends its job whether it reads clean or
poisoned, because the substitution datapath keeps a copy of every stream's
real-time anchor (substitution datapath chapter, section Anchor copies).
That unit asserts the rule for every real-time job with an anchor. A
present record that reads back poisoned without an anchor ends its job too.

Every word carries its word index, its source and the job. Word 15 of each
record carries poison when any word of that record was uncorrectable, and
word 15 of the last record carries job_last. An uncorrectable word is
delivered as stored. Every source uses the read slots at the same pace (8
bytes per cycle), so each record of a job takes 16 cycles whatever its
source, and jobs follow each other without a lost slot. When the reader is
idle and rd_ready_i is high, the first word of a job is taken 7 or 8 cycles
after the job, depending on the phase of the read slots.

The reader starts the next job as soon as the last row of a present record
is issued, before the record is checked. When the record of a settled job
with an anchor turns out poisoned, the rows already read for the next job
are discarded, the anchor and the later end are read, and the next job is
read again after them. Two read slots are lost in that case, so the
anchor's word 0 is taken 5 cycles after word 15 of the poisoned record. A
clean record and every record of a real-time job lose no slot. While the
check of a settled record is pending and the next job has started,
job_ready_o is deasserted for up to 4 cycles.

Error injection
~~~~~~~~~~~~~~~

The ECC_INJECT register lets software test the SECDED path and the poison
handling. Its MODE and WORD fields reach the store on ecc_mode_i and
ecc_word_i. When the
store uses word 0 of a record while MODE is not zero, it takes MODE and
WORD for that record and pulses ecc_inject_done_o in the next cycle, which
returns MODE to 0. The control unit ignores that pulse when ECC_INJECT was
written in the cycle of the take, so such a write applies to the next
record.
When word WORD of that record is written, bit 0 (MODE 1) or bits 0 and 1
(MODE 2) of its 72-bit code are inverted. Bit 0 of the code is data bit 0,
so a read of that word corrects it (MODE 1) or finds it uncorrectable (MODE
2). A write to the register while a record is being written applies to the
next record. A write of MODE 3 leaves MODE at 0.

Errors and events
~~~~~~~~~~~~~~~~~

Each word is checked as it is read. The events below are single-cycle
pulses. The two words of a row never pulse in the same cycle, so every word
counts once.

.. table:: Record store events

   =================  ========================================================
   Event              Pulse
   =================  ========================================================
   CNT_RS_CORRECTED   One per word with a corrected single-bit error (data or check bit)
   CNT_RS_POISON      One per uncorrectable word
   IRQ_POISON         With every CNT_RS_POISON pulse
   =================  ========================================================

The substitution datapath counts the errors of its anchor copies on
counters of its own (substitution datapath chapter, section Counters).
The store keeps no poison state. A poisoned record is treated as missing by
the substitution datapath, and it is freed by its reference count like any
other record. Its job's completion is not clean, so it never becomes an
anchor.

Verification
~~~~~~~~~~~~

The record store testbench keeps a model of every record's words, count and
place in the free list, and compares every arrival and every word read with
it. It runs at 16, 1,024 and 16,384 records and from a random register
state. Its cases are listed below.

.. table:: Record store testbench cases

   ============================  ======================================================
   Case                          Contents
   ============================  ======================================================
   Sweep and reservations        Free-list sweep after reset, reservations at the limit
   Writes and reads              Every index written once, real-time and settled jobs
                                 of every source order with output backpressure, the
                                 first word 7 or 8 cycles after the job
   Counts                        Back-to-back updates of one record, release at zero
                                 exactly two cycles after the update, reuse in release
                                 order, counts chained up to 7 and back
   Errors                        Single-bit errors corrected, a poisoned settled
                                 record replaced by its anchor and later end in its
                                 job, a poisoned anchor or later end, back-to-back
                                 jobs after a poisoned settled record with two lost
                                 read slots
   Real-time poison              Poisoned real-time records ending their jobs at
                                 every position of a close, of streams that join
                                 the lead and of one stream in closes back to back,
                                 with a corrected word in every anchor that would
                                 count if an anchor were read, and the next job
                                 following a poisoned real-time record with no lost
                                 read slot
   ECC_INJECT                    MODE 1 and 2 on words 0, 15 and one between, MODE
                                 taken once and returned to 0, a request made during a
                                 record applied to the next one, MODE 3 never taken
   Ports                         Both sides at one word per cycle, two arrivals
                                 waiting, idle bus cycles inside a record, a reset in
                                 mid-traffic with an access in the first cycle after it
   ============================  ======================================================
