..
   ===========================================================================
   subst.rst : substitution datapath
   ===========================================================================

Substitution datapath
---------------------

The substitution datapath (``bpdc_subst``) turns the words that the record
store reads for each job into exactly one output record of 16 words. The
words of a job are collected in one of two job buffers. Once the job's last
word is in, the unit knows which records read back clean and chooses the
substitution code. It then emits the job's words through a fixed pipeline
that rotates, interpolates or passes them, and sends the record on sub_o with
the job and the word index. The other buffer fills with the next job
meanwhile.

Every word of a job takes the same path, whether it is measured or
substituted. The time from a job's last word to its output therefore depends
only on the kind of the job (real-time or settled), never on which records
were missing, and records leave in job order.

A real-time substitute is made from the stream's real-time anchor. The unit
keeps a copy of that anchor for every stream, so that a real-time record that
reads back poisoned is replaced without a read of its anchor (section Anchor
copies).

The unit runs on the core clock and is reset with it. A reset empties the
buffers and the pipeline and drops any job in flight. It leaves the anchor
copies as they are, and no job uses one before a clean record written after
the reset has replaced it, because the aligner's anchors are reset with the
unit.

Ports
~~~~~

The parameters are NUM_STREAMS (the number of anchor copies) and
NUM_PHASORS. The unit's ports are listed below.

.. table:: Substitution datapath ports

   ==================================  =========  ==============================================
   Port                                Direction  Use
   ==================================  =========  ==============================================
   cfg_glb_i                           in         hold_mode, sampled at the first word of a job
   rd_valid_i, rd_i                    in         Record words read for a job (bpdc_rec_rd_t)
   rd_ready_o                          out        Word taken
   sub_valid_o, sub_o                  out        Output record words (bpdc_sub_word_t)
   sub_ready_i                         in         Word taken
   anc_valid_o, anc_o                  out        Completion of a job (bpdc_anchor_upd_t)
   anc_ready_i                         in         Completion taken
   cnt_evt_o                           out        Counter pulses
   irq_evt_o                           out        Interrupt pulses (IRQ_POISON)
   ==================================  =========  ==============================================

Word order on rd_i
~~~~~~~~~~~~~~~~~~

A job is one to three records of 16 words each, word 0 first. The record
store reads them in the order record, anchor, later end, and marks each word
with its source (``rd_i.src``). Word 15 of each record carries its poison
bit, and word 15 of the job's last record carries job_last. The sequences
below are the ones the store produces.

.. table:: Records of a job

   ======================================================  ====================
   Job                                                     Records on rd_i
   ======================================================  ====================
   Present record, read clean                              RECORD
   Present record, poisoned, no anchor                     RECORD
   Real-time, present record, poisoned, anchor             RECORD
   Settled, present record, poisoned, anchor               RECORD, ANCHOR
   Settled, present record, poisoned, anchor, later end    RECORD, ANCHOR, NEXT
   Missing record, anchor                                  ANCHOR
   Missing record, anchor, later end                       ANCHOR, NEXT
   Missing record, no anchor                               NONE
   ======================================================  ====================

Only settled jobs have a later end (``job.next_valid``). A real-time job
with a present record and ``job.anchor_valid`` must end at its RECORD,
clean or poisoned. Its word 15 carries job_last and no ANCHOR or NEXT word
follows, because the anchor comes from the stream's copy (section Anchor
copies). Apart from that rule, the unit also accepts a NEXT record after
NONE or after a poisoned RECORD with no anchor, and the job then gets the
no-data code. Records that follow a clean RECORD in the same job are taken
and ignored, and the job is sent as measured. The sources must keep the
order RECORD, ANCHOR or NONE, NEXT. Assertions check the order, the rule
for real-time jobs with an anchor and that job_last is set only on word 15.

Substitution codes
~~~~~~~~~~~~~~~~~~

The code is chosen at the job's last word by the first rule of the table
below that applies. A record reads clean when its word 15 carries no poison.
The anchor copy of a real-time job counts as an ANCHOR that read clean when
all of its words were read with no uncorrectable error and its tag equals
``job.anchor``. Any other copy counts as a poisoned ANCHOR.

.. table:: Choice of the code

   ====  ============  ==================================================================
   Rule  Code          Condition
   ====  ============  ==================================================================
   1     SUBST_NONE    The RECORD read clean
   2     SUBST_INTERP  Settled job, ANCHOR and NEXT read clean, ``job.next_valid`` set,
                       2 <= gap_len <= 9, 1 <= gap_pos < gap_len, and the anchors' time
                       span is within the limit
   3     SUBST_HELD    ANCHOR read clean, and hold mode was set at the job's first word
                       or the anchor's age is outside the limit
   4     SUBST_EXTRAP  ANCHOR read clean
   5     SUBST_NODATA  Otherwise (no anchor, or the anchor poisoned)
   ====  ============  ==================================================================

Hold mode (``cfg_glb_i.hold_mode``) is sampled when a job's first word is
taken, so a change between two slots takes effect at the first job that
starts after it. Hold mode does not stop interpolation.

Times are differences in ns of two record time words (seconds, low 32 bits,
and nanoseconds). The anchor's age is dt = slot time minus the anchor's time,
with the slot time taken as ``job.slot.sec`` and ``job.slot.ns``. The time
span of a settled gap is T = tB minus tA, the later end's time minus the
anchor's. Either value is within the limit when 0 <= value < 2^30 ns. A
seconds difference of more than 2 is always outside it.

Arithmetic
~~~~~~~~~~

Phasors are signed 32-bit (re, im) pairs, full scale 2^31. Frequency words
are deviations from nominal in µHz, signed 32-bit. Angles inside the unit
are held in turns, as unsigned 32-bit fractions (units of 2^-32 turn), so an
angle wraps exactly once per turn.

Extrapolation rotates each phasor p of the anchor through the angle

   theta = 2 pi x dfA x 10^-6 x dt x 10^-9 rad,

with dfA the anchor's frequency word. Interpolation uses the anchor A (the
earlier end), the later end B, n = gap_len, j = gap_pos and w = j / n. For
each phasor, mA, mB and aA, aB are the magnitudes and angles of the two
ends, and

   R     = 2 pi x ((dfA + dfB) / 2) x 10^-6 x T x 10^-9 rad
   Delta = R + wrap(aB - aA - R)
   m     = mA + w x (mB - mA)
   a     = aA + w x Delta

where wrap() maps an angle into [-pi, pi). The number of whole turns between
the ends is thus the one that the mean frequency predicts. The substitute is
m x exp(j a).

Results are rounded to the nearest integer and saturated to the signed 32-bit
range. Every substituted phasor component is within 2^-20 of full scale
(2,048 LSB) of a float64 evaluation of the formulas above. The one exception
is an interpolated phasor whose step aB - aA - R lies within 2^-20 turn of a
half turn. Its wrap depends on the last bits of the angles, so either wrap
may be taken, and only its magnitude is held to the target. Ends on the
axes are exact, so ends exactly half a turn apart wrap to -pi as in the
float64 model.

Implementation
~~~~~~~~~~~~~~

Three angle products are formed per job in a pipelined multiplier, from the
record's time and frequency words while the rest of the record is still
arriving: theta from the anchor or its copy, R and w x R from the later end.
Each product is taken exactly as an integer (df x dt, at most 63 bits),
multiplied by a 44-bit constant and reduced to one turn by keeping the
fraction. The
constant is 10^-15, 10^-15 / 2 and j / (2n) x 10^-15 turns per µHz ns,
scaled by 2^93. The per-phasor part w x Delta is split into w x R and
w x wrap(aB - aA - R), so a large R never costs precision.

A real-time substitute passes each anchor phasor through a gain-corrected
rotation CORDIC. A settled job's words first pass two vectoring CORDICs side
by side (anchor and later end), which give magnitude and angle. Each
vectoring CORDIC first shifts both parts of its phasor left together until
the larger one fills 31 bits, and shifts the magnitude back at the end, so a
small phasor keeps the full angle precision. A phasor on an axis gets its
exact angle (0, a quarter, half or three quarters of a turn), and the zero
phasor gets angle 0. The magnitude and angle are then combined as above.
Settled extrapolation is the same step with w = 0 and theta added to aA. The
result is brought back to (re, im) by the same rotation CORDIC.

Each CORDIC has 24 iterations, one per pipeline stage, on 38-bit values with
4 fraction bits. The adders of an iteration are carry-select adders, whose
upper half is summed for both carries out of the lower half, so that one
iteration fits the core clock with margin. The rotation first takes out the
nearest quarter turn exactly, which leaves at most an eighth of a turn for
the iterations, and the vectoring CORDIC first turns the left half-plane by
half a turn. The CORDIC gain is taken out by a constant multiply before the
rotation (1 / K for real-time, 1 / K^2 for settled words, K = 1.64676).

The error budget below covers the worst case.

.. table:: Error budget per phasor component

   ==========================================  ======
   Source                                      LSB
   ==========================================  ======
   Rotation residual, atan(2^-23) x 2^31.5     362
   Vectoring angle residual (settled only)     362
   Angle products and weights                  1
   Shift truncation and rounding               8
   Total                                       733
   ==========================================  ======

The worst error measured is 576 LSB in ``make test-subst`` and 563 LSB in
``make test-subst-accuracy``.

Output words
~~~~~~~~~~~~

Word 0 is the record header (bpdc_rec_head_t). Its flags byte holds the code
in bits 7:5, the late bit in bit 4 and the off-nominal bit in bit 3. Bits
2:0 are written as zero. The stream field is always replaced by
``job.stream``. The other words are rewritten as in the table below. A
substitute made from an anchor copies header fields from the anchor (for
interpolation, from the earlier anchor A).

.. table:: Output words by code

   =================  ================  ==============  ===============  ===========
   Field              NONE              HELD            EXTRAP, INTERP   NODATA
   =================  ================  ==============  ===============  ===========
   station, status    Record            Anchor          Anchor           0
   phasor count       Record            Anchor          Anchor           0
   late bit           ``job.late``      0               0                0
   off-nominal bit    ``job.offnom``    0               0                0
   word 1 (time)      Record            Slot time       Slot time        Slot time
   word 2 (freq)      Record            Anchor          Anchor           0
   phasor p           Record            Anchor          Computed         0
   word 15            Record            0               0                0
   =================  ================  ==============  ===============  ===========

The slot time is ``job.slot.sec`` in the upper 32 bits and ``job.slot.ns``
in the lower 32 bits. Phasor p of a substitute is zero when p is not below
the anchor's phasor count or NUM_PHASORS. A record present in the settled
stream that was missing at the real-time deadline is sent with code NONE and
the late bit (``job.late``, set by the aligner).

Latency
~~~~~~~

The latency of each job kind is given below, from the cycle in which the
job's last word is taken to the cycle in which its output word 0 is first
offered on sub_o, with sub_ready_i high. The other words follow one per
cycle.

.. table:: Output latency

   ==========  =======
   Job         Cycles
   ==========  =======
   Real-time   35
   Settled     70
   ==========  =======

A one-record job whose words come one per cycle therefore offers word 0 of
its output 50 cycles (real-time) or 85 cycles (settled) after its first word.
A real-time job whose record is poisoned is a one-record job like a clean
one. A settled job whose record is poisoned adds its anchor's 16 words and
the store's two lost read slots, and a settled job with a later end adds 16
words.

A real-time job that follows a settled job is emitted no earlier than 36
cycles after the settled job's last word entered the pipeline, which keeps
the two pipelines from meeting and the output in job order. The output queue
holds 64 words, and a word enters the pipeline only if it will have a place
there. The job of each output record waits in a queue of 8 entries until the
record's last word leaves. Word 0 of a record enters the pipeline only while
that queue has a free entry, counted by a credit counter. The 64 words in
flight or queued can belong to at most 5 records, counting one that is
partly emitted and one that is partly sent, so the credits never run out at
these sizes. A proof and an assertion in every simulation check that bound. Real-time jobs run at one word per cycle. Settled jobs of present
records can run slightly slower (64 words in 68 cycles), which the settled
bound of the aligner covers because it counts 52 cycles of reads for each
record of a settled segment.

Anchor copies
~~~~~~~~~~~~~

The unit keeps a copy of the real-time anchor of each of the NUM_STREAMS
streams in a one-port RAM of four rows per stream. Row r holds words 4r to
4r + 3 of the record, each with 8 SECDED check bits (Hsiao 72,64), so a row
is 288 bits wide and the RAM is NUM_STREAMS x 4 rows. Word 15 of a
substitute is always zero, so the copy holds the record index in place of
the record's word 15, as the tag of the copy.

Reads and writes of the RAM take alternate cycles. A write loads the RAM's
input register in even cycles and a read in odd cycles, counted from the
release of the unit's reset (cycle 0 is the first cycle with rst_n_i high).
The RAM makes the access in the next cycle, and a row read reaches the
anchor buffer four cycles after its load. Writes and reads both take a copy
in row order, row 0 first, one row in each of their cycles. Copies are read
and written as below.

* Every real-time job with a present record and ``job.anchor_valid`` reads
  the copy of ``job.stream``, and no other job reads a copy. The read
  starts with the job's first word, whether the record turns out clean or
  poisoned, because its poison bit comes with its last word. The rows are
  decoded into an anchor buffer of the job buffer. The extrapolation angle
  is requested from row 0 (time and frequency words) 4 or 5 cycles after
  the first word is taken, and the tag in row 3 is checked 10 or 11 cycles
  after it, before the record's word 15 can arrive.
* Every real-time job whose RECORD reads clean writes its words 0 to 14 and
  ``job.index`` into the copy of ``job.stream``. The words are encoded as
  they are taken and wait in a stage of their job buffer until the record
  is known to be clean. Row 0 is loaded in the cycle of the job's last word
  if that cycle is even, otherwise in the next cycle.
* If the record reads poisoned, its word 15 ends the job, the code is chosen
  as for a poisoned record with an ANCHOR, and the job's words are emitted
  from the anchor buffer.

The next job's first word is taken one cycle after the last word of the job
before at the earliest, and its read loads row 0 in the first odd cycle from
then on. Row 0 of the read is thus loaded at least one cycle after row 0 of
the previous job's write, and both advance one row every two cycles, so the
RAM writes every row before the next job reads it. A record that reads
poisoned directly after a clean record of its stream therefore finds that
record in the copy. An assertion checks that no row is loaded for a read
while a write of the same row is pending.

A copy with an uncorrectable word or a tag other than ``job.anchor`` gives
the job the outcome of a poisoned anchor, the no-data code. Single-bit
errors in data or check bits are corrected. The SECDED events of a copy
count only when its job uses it, that is when the record reads poisoned.
Each word of that copy then counts once, a corrected word on
CNT_SB_CORRECTED and an uncorrectable one on CNT_SB_POISON and IRQ_POISON
(section Counters). A copy read for a clean record counts nothing, whatever
it holds.

The aligner moves a stream's real-time anchor only on the completion of a
clean real-time read of the stream, and that read has written the stream's
copy (aligner chapter, sections Anchors and reference counts, and
Draining). A completion that arrives after its stream was disabled leaves
the anchor where it was, but the stream then gets no job until both of its
anchors have been released, and a stream is enabled again only once it has
none. A stop and restart keeps the anchors, and the copies with them. The
copy of a stream therefore always holds ``job.anchor`` for every job that
reads it. An assertion in every simulation checks the tag of every copy
read whose tag word is not uncorrectable.

At NUM_STREAMS = 512 the RAM holds 589,824 bits in eight fakeram7_2048x39
tiles (specification, section Storage). The stage and the anchor buffer
hold two records each, in flops.

Lead latency
~~~~~~~~~~~~

The real-time pipeline sets the part of the lead latency that this unit
owns. Every job of a real-time close has the same latency from its last
word, and a poisoned real-time record ends its job at its own word 15
whatever position it holds in the close, so the lead leaves at the same time
whether its records are measured, extrapolated or poisoned. A poisoned
real-time record never reads its anchor from the record store.

The lead latencies measured with the seal are given below with the IP
version of the primary and of the backup (limit 480 core cycles). The
top-level testbench counts each from the first core cycle at which its PHC
model reaches the real-time deadline to the core cycle count sampled at the
MAC clock edge that takes the first beat of the lead segment. The count
therefore moves in steps of one MAC cycle (3.07 core cycles), and a
measurement taken at the ports can differ from it by a cycle or two.

.. table:: Lead latency with substitutes

   ========================================  ============  ========================  ===================================
   Lead records                              Destinations  Primary, backup (cycles)  Test
   ========================================  ============  ========================  ===================================
   Every record extrapolated (missing)       IPv4, IPv4    227 to 229, 467 to 468    ``make top-subst_latency``
   None to four records poisoned             IPv4, IPv4    226 to 228, 466 to 468    ``make top-lead_poison``
   (ECC_INJECT MODE 2), six streams, 10 µs
   slots
   None to four records poisoned, the lead   IPv4, IPv4    226 to 228, 466 to 468    ``make top-lead_shift``
   streams moved one position down by a
   stream enabled below them
   One, two and four poisoned records of     IPv4, IPv4    226 to 228, 466 to 468    ``make top-lead_join_poison``
   streams joining the lead, 16 streams
   The same                                  IPv6, IPv4    226 to 230, 472 to 476    ``make top-lead_join_poison_ip6``
   ========================================  ============  ========================  ===================================

The last close of ``make top-lead_shift``, in which stream 0 drains and the
record at position 3 is poisoned, gives leads of 228 and 467 cycles.

Completions
~~~~~~~~~~~

Every job produces one completion on anc_o once its last word has been
taken. Completions leave in job order, and up to two can wait. The last word
of a job is not taken while both places are full.

.. table:: Completion fields

   ========  ===============================================================
   Field     Value
   ========  ===============================================================
   settled   ``job.settled``
   stream    ``job.stream``
   present   ``job.present``
   index     ``job.index``
   clean     Set when the job's RECORD read back clean
   ========  ===============================================================

Counters
~~~~~~~~

The unit pulses the events below. Real-time and settled jobs count alike,
so a record missing at both closes counts twice.

.. table:: Substitution datapath events

   ==================================  =============================================================
   Event                               Pulse
   ==================================  =============================================================
   CNT_SB_HELD, CNT_SB_EXTRAP,         One per job with that code, in the cycle after the job's last
   CNT_SB_INTERP, CNT_SB_NODATA        word is taken
   CNT_SB_CORRECTED                    One per corrected word of an anchor copy that a job used
   CNT_SB_POISON                       One per uncorrectable word of an anchor copy that a job used
   IRQ_POISON                          With every CNT_SB_POISON pulse
   ==================================  =============================================================

The words of a used copy are counted as its rows are decoded and pulsed
after the job's last word, one per cycle for each counter, all within 16
cycles. A reset of the unit drops pulses that still wait. The copies do
not pulse CNT_RS_CORRECTED and CNT_RS_POISON, because the record store can
pulse those in the same cycle and the counter pulses of the units are ORed
into one vector, so that two pulses of one counter in one cycle would count
once. A job that uses its copy counts its code like any other job.

Shared resources
~~~~~~~~~~~~~~~~

The angle multiplier takes one product per cycle. An anchor issues one
product at its word 2 and a later end two, at its word 2 and the next cycle.
The anchor copy of a real-time record issues one while the record is taken,
when no other record of the job can issue, so two requests never meet. A
job buffer is refilled only after its previous job's last word has entered
the pipeline. The per-job
angles are taken from the buffer as each word enters the pipeline (real-time)
or when the first phasor word enters (settled), so a refill never changes a
job already in flight.

Verification
~~~~~~~~~~~~

The unit testbench drives rd_i directly and checks every output word against
a model written in the testbench from the rules above. It checks the codes,
the word rewrites, the latency of each job kind, the completions and the
counters. Its model keeps the last clean real-time record of each stream,
and the testbench names it as the anchor of every real-time job, as the
aligner does. It checks poisoned real-time records replaced from their
copies at every position of a close, for streams that join the lead and
for one read outside the lead, the same stream in closes back to back in
both phases of the copy RAM, a corrected and an uncorrectable bit in every
word of a copy, every word of three copies in error used back to back, a
copy with another record's tag, and resets while a copy is written and
read. It counts the copy events of every used copy against the words in
error and checks that a clean record's read of a copy counts nothing. Substituted phasors are compared with a float64 model
within 2,048 LSB. It runs at 16 streams and at 512. The runs cover the
edges listed below with random phasors, hold mode toggled between jobs,
poison on each source, backpressure on sub_o and anc_o, and a random
register state at reset.

.. table:: Arithmetic edges in the unit testbench

   ======================================  ============================================
   Edge                                    Values
   ======================================  ============================================
   Magnitude                               Full scale (-2^31 on both parts), zero, 1 LSB
   Angle                                   At and across +pi and -pi, on the axes
   Frequency                               Zero, negative, full 32-bit range
   Anchor age dt                           0, the longest at 10 per second, 2^30 - 1,
                                           2^30, negative
   Gap                                     n = 2 (one slot) and n = 9 (eight slots)
   Angle difference of the ends            More than one turn
   ======================================  ============================================
