..
   ===========================================================================
   aligner.rst : aligner
   ===========================================================================

Aligner
-------

The aligner (``bpdc_aligner``) places each arriving record in the slot of
its timestamp, closes slots when the timer wheel says so, and issues one job
per enabled stream at each real-time and each settled close. It keeps the
slot table, a presence bitmap per stream and two anchors per stream, and it
sends each change of a record's holders to the record store as a reference
operation.

Arrivals, closes and completions share one table pipeline that takes one
operation per cycle. A completion is taken before a walk step, and a walk
step before an arrival. Before it reaches the table, each arrival and each
close passes through the slot mapper, which adds a fixed 32 cycles.

Ports
~~~~~

The unit's ports are listed below. Every port runs on the core clock.

.. table:: Aligner ports

   ==================================  =========  ==============================================
   Port                                Direction  Use
   ==================================  =========  ==============================================
   cfg_glb_i, cfg_slot_i               in         align_en and the slot registers
   phc_i                               in         PHC seconds, ns and fraction
   stream_en_i                         in         One enable bit per stream
   stream_drained_o                    out        Stream is disabled and holds nothing
   sweep_o                             out        Ring not yet released after a stop
   arr_valid_i, arr_i                  in         Record written to the store (bpdc_arrival_t)
   arr_ready_o                         out        Arrival taken
   ref_valid_o, ref_o                  out        Reference operation (bpdc_ref_op_t)
   ref_ready_i                         in         Operation taken
   close_valid_i, close_i              in         Slot close from the timer wheel (bpdc_close_t)
   rt_slack_ns_i                       in         ns to the next real-time close
   cfg_out_i                           in         MTU, for the settled walk's segments
   seg_idle_i                          in         Transmit path holds no segment to seal
   seg_sealed_i                        in         Every copy of a settled segment has entered
                                                  the sealing service, or the segment was
                                                  dropped
   st_dest_en_i                        in         Destinations that take settled frames
                                                  (enable and settled_en)
   st_unbound_o                        out        A settled segment issued without heeding
                                                  the slack is owed, or a real-time close
                                                  waits for a pending settled close
   ctl_hold_o                          out        Transmit path takes no control header into
                                                  the sealer
   cut_valid_o, cut_records_o          out        Size of a settled segment, with its first job
   close_ready_o                       out        Close taken
   job_valid_o, job_o                  out        Output job (bpdc_job_t)
   job_ready_i                         in         Job taken
   anc_valid_i, anc_i                  in         Completion of a job (bpdc_anchor_upd_t)
   anc_ready_o                         out        Completion taken
   record_built_i                      in         Output builder took a record's last word
   cnt_evt_o                           out        Counter pulses
   ==================================  =========  ==============================================

Slot mapping
~~~~~~~~~~~~

A slot is defined by the rate R (10 to 240 reports per second) and the base
length L in ns. L must divide 10^9 and lie between 5,000 and 10^9 (10^9 in
normal operation). A time T is split into whole base periods and a remainder,
T = b x L + t with 0 <= t < L. Its slot is j = round(t x R / L), where a
value exactly half-way between two slots goes to the later one. Slot j = R is
slot 0 of base period b + 1. The slot time is b x L + j x P, where the period
P is held as period_ns and a 32-bit fraction period_frac. Slot times restart
from b x L in every base period, so rounding in P never builds up.

Software computes the three derived registers from L and R as below. The
fraction is rounded up, which keeps the whole ns of every slot time exact.
The reciprocal fits 32 bits for every allowed L.

.. table:: Derived slot registers

   ===========  ========================================
   Register     Value written by software
   ===========  ========================================
   recip        floor(2^44 / L)
   period_ns    floor(L / R)
   period_frac  ceil((L mod R) x 2^32 / R)
   ===========  ========================================

The mapper divides by L with two products by recip, each followed by one
correcting compare against L. Each product is split into 16 x 16-bit partial
products with one 32-bit add per stage. Inside the unit a slot is named by
its number since the PHC epoch, modulo 2^16, which is seconds x (10^9 / L) x
R plus the slot within the second. The mapper finds 10^9 / L itself by
restoring division after any change of L, R or recip. This takes about 40
cycles, and alignment does not start until it is done.

A record carries the low 32 bits of its seconds. The aligner extends them
with the upper 16 bits of the PHC to the value nearest the PHC, and a record
exactly 2^31 seconds from the PHC is taken as behind it. The slot seconds of
a close are extended the same way. The future test takes the distance to the
PHC modulo 2^32, which equals that of the extended seconds. The horizon test
subtracts the PHC on all 48 bits modulo 2^48, in two stages as in the timer
wheel. The carry of the seconds into bit 32 and their wrap at 2^48 are
therefore like any other second. A record further than offnom_ns from its
slot time is still placed in that slot and is flagged off-nominal. The
distance is compared with the fraction of the slot time, so a record exactly
offnom_ns before a slot time with a nonzero fraction is off-nominal.

The ring
~~~~~~~~

The slot table is a ring of 32 positions. Slot n uses position n mod 32.
Each position has a tag, the slot number that it serves, and a real-time
closed bit, both in flops. The entries are a one-read-one-write RAM of
32 x NUM_STREAMS words, each with the record index, a late bit and an
off-nominal bit. The presence bitmap is a RAM of one 32-bit word per stream.
A per-stream flag marks streams whose bitmap is not empty, and a stream
without the flag reads as empty, so nothing depends on RAM contents after
reset.

When alignment starts, the aligner and the timer wheel both take the first
slot whose real-time deadline is still ahead of the PHC, n0. The tags are
set to the 32 slots from n0. Both units take the slot registers through one
input register and run the same slot mapper from the same reset, so after a
change of those registers both mappers are ready in the same cycle. An
enable, even one while the mappers derive, therefore starts both units from
the PHC of the same cycle, and the wheel's first real-time close is that of
n0. A settled close of slot k retags its position to k + 32 when its walk
ends, and a releasing real-time close (section Closes after a clock step)
retags its position to its own slot when its walk starts. A record is
accepted only for the slot that its position serves,
which is always less than 32 slots above the oldest slot not yet closed by
its settled close. A record for a later slot is never placed over an older
slot's entry, even after a long forward step of the PHC.

Placement
~~~~~~~~~

Each arrival issues one reference operation. The first rule that
applies in the table below decides the outcome.

.. table:: Arrival outcomes

   ========================================================  ===========  =====  ==================
   Condition                                                 Outcome      Delta  Counter
   ========================================================  ===========  =====  ==================
   Stream not enabled, or alignment off or starting          Dropped      -1     CNT_AL_DRAIN_DROP
   ns field of 10^9 or more, or T - PHC > future_ns          Dropped      -1     CNT_AL_FUTURE
   PHC - slot time >= horizon_ns                             Dropped      -1     CNT_AL_PAST
   Position under a settled or a releasing close             Dropped      -1     CNT_AL_PAST
   Position serves a later slot                              Dropped      -1     CNT_AL_PAST
   Position serves an earlier slot                           Dropped      -1     CNT_AL_FUTURE
   Entry of this stream and slot already present             Dropped      -1     CNT_AL_DUPLICATE
   Real-time close of the slot already taken                 Placed late  0      CNT_AL_LATE
   Otherwise                                                 Placed       +1
   ========================================================  ===========  =====  ==================

A position is under a close from the start of that close's walk until its
end. A settled close that waits in the queue does not hold its position, so
a record that passes the horizon test meanwhile, for example after a
backward step of the PHC, is placed and sent in that close's frame.

CNT_AL_RECORDS counts placed records, late or not, and CNT_AL_OFFNOM the
placed records flagged off-nominal. The future test uses the PHC of the
cycle in which the arrival is taken. The horizon test uses the PHC 28 cycles
later, as phc_i passes an input register on its way to that test. The slot
registers (cfg_slot_i) pass the same kind of register, as in the timer
wheel, so a change of them takes effect one cycle after it reaches the port.

While align_en is 0, arr_ready_o is high and all records are dropped as
draining. From the rise of align_en until the start slot is known (about 35
cycles), arr_ready_o is low.

Closing
~~~~~~~

Each slot is closed twice, and each close issues one job per enabled stream
in stream index order. A real-time close is taken from the timer wheel into
a request register and is mapped to its slot number on the way. A settled
close is mapped in the same way and then waits in a queue (section Real-time
and settled closes together). A walk of either kind starts only when
every job of earlier closes of the same kind has come back as a completion,
so the anchor named in a job is still held when the record store reads it,
and a settled job names the anchor left by the settled close before it. The
table pipeline is left empty for one cycle before a walk starts.

The walk visits the enabled streams and the disabled streams that still
hold entries or anchors (section Draining). It issues the jobs of the
enabled streams first, in stream index order, and visits the draining
streams after its last job in a second pass, also in stream index order.
Each pass finds the next stream with a find-first over 64-stream groups, so
streams that are not visited cost no cycles, and each group visited in a
pass costs one extra cycle. Draining streams therefore never delay a job of
the close, wherever they lie among the enabled ones. The fields that both
kinds of job share are set as below.

.. table:: Job fields of both kinds

   ===============  ===========================================================
   Field            Value
   ===============  ===========================================================
   slot             Slot of the close (seconds, ns rounded down, slot index j)
   stream           Stream
   first, last      First and last job of this close
   frame_records    Number of jobs of this close, the same in every job
   ===============  ===========================================================

The job count is taken from the same stream masks as the walk, when the walk
starts, in a three-stage population count that is ready before the first job
leaves. It therefore equals the number of jobs issued even when an enable
changes during the walk, and the output builder can size every segment from
the first job of the frame.

Real-time closes
~~~~~~~~~~~~~~~~

A real-time job has the fields below. A late entry is left for the settled
close, and its real-time job is sent as missing. In the normal case the
first job is offered 38 cycles after the close is taken, however many
streams are draining.

.. table:: Real-time job fields

   ================================  ===========================================
   Field                             Value
   ================================  ===========================================
   settled                           0
   present, index                    Record placed on time in this slot, if any
   offnom                            Off-nominal flag of that record
   late                              0
   anchor_valid, anchor              Real-time anchor of the stream
   next_valid, gap_pos, gap_len      0
   ================================  ===========================================

Settled closes
~~~~~~~~~~~~~~

A settled close sends every record of its slot, on time or late, and a
substitute job for each enabled stream that has none. It releases the
presence bits of its position as it walks and retags the position to the
slot 32 above once the walk is done. A settled job has the fields below.

.. table:: Settled job fields

   ================================  ===========================================
   Field                             Value
   ================================  ===========================================
   settled                           1
   present, index                    Record placed in this slot, on time or late
   offnom                            Off-nominal flag of that record
   late                              Set when that record was placed after the
                                     real-time close of its slot
   anchor_valid, anchor              Settled anchor of the stream
   next_valid, next_index            Later end of the gap, found as below
   gap_pos                           Slot of the close minus the settled
                                     anchor's slot, when next_valid is set
   gap_len                           Slot of the later end minus the settled
                                     anchor's slot, when next_valid is set
   ================================  ===========================================

The settled anchor keeps the slot number of the record that it names. With
the close at slot k and the anchor at slot a, the later end is the record in
the earliest slot b with k < b <= a + 9 for which the stream's presence bit
is set and whose ring position serves slot b. It is searched only when the
anchor exists and 1 <= k - a <= 8. Then next_valid is set, gap_pos is k - a
(1 to 8) and gap_len is b - a (2 to 9), so at most eight slots between the
two ends lack a clean record. Otherwise next_valid, next_index, gap_pos and
gap_len are 0. A present job gets the same later end, which the substitution
datapath needs only if the record reads back poisoned.

The later end comes from the presence word that the step reads in any case.
The eight bits after position k mod 32 are taken, masked to the positions
that serve their slot, limited to b <= a + 9 and passed through a
find-first. The entry of the slot found is read in a second pass through
the table pipeline two cycles later, so a settled job takes three table
cycles. A record placed between the two passes in a slot before b is not
used as the later end. The record at b stays held by its settled slot, which
is not released before this close's completions are in.

Real-time and settled closes together
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Settled closes are taken from the wheel whenever the settled queue has
room, so a settled close that waits for the settled walk in hand does not
hold the wheel's output, or the real-time close behind it. The queue holds
32 mapped closes, and the settled walks take them in order. A settled walk
is in hand from the cycle its close leaves the queue until its walk ends,
including any pause before its first segment. The settled closes in hand
or queued are pending, and the oldest of them is the one in hand, or the
queue head while no walk is in hand.

A real-time close passes a settled walk, except where its ring position
still serves a pending settled close. Its walk does not start while

* the settled walk in hand is on the same ring position, or
* its slot number minus that of the oldest pending settled close, modulo
  2^16, is at least 32 and below 2^15.

The second test is registered. It takes the number of a real-time close
from the cycle in which the close leaves the slot mapper, so it holds from
the first cycle in which the close could start. A settled frame is
therefore never overtaken by the real-time close that reuses its position,
however long the settled walks lag. The real-time close then waits for the
settled walks, and the settled walks stop heeding the slack (below).

The settled walk is cut into the segments that the output builder will
make of its frame, using the segment size of the output builder chapter,
capped as in section Lead bound. The size is taken from the MTU register as
it reads 36 cycles after the close is taken from the wheel, is kept with
the close in the queue and is held until its walk ends. With the first job
of each segment the aligner pulses cut_valid_o with that size on
cut_records_o, and the builder cuts the frame with it. A write to the MTU
register therefore changes nothing in the frame of a settled close that has
been taken, even one that still waits in the queue, and it takes effect
from the next settled close.

Settled segments follow each other through the output path. The aligner
keeps the bound of each segment issued and not yet reported on
seg_sealed_i, which the transmit path pulses once for each settled segment,
in the order the segments were issued, when every copy has entered the
sealing service or the segment was dropped. Before the first job of each
segment the walk pauses while any of the following holds:

* a real-time close has been taken and its walk has not started, unless it
  waits for a pending settled close as above,
* a real-time walk is in hand,
* a real-time job issued before is not yet built, or seg_idle_i has not
  been seen high since the last such job was built,
* eight settled segments are owed,
* the segment is not bounded (section Lead bound) and neither exemption
  below applies.

Two exemptions let the walk go on without heeding the slack, at every slot
period:

* more than one settled close waits in the queue behind the walk in hand,
  which is the case whenever a settled close waits at the wheel for room,
* a real-time close waits for a pending settled close as above.

The first exemption keeps the settled walks from falling further behind
once the walk in hand trails its close by about two periods, and it ends
the stall in which a full queue holds the real-time closes at the wheel
while the slack reads zero. The second lets the walks that a real-time
close waits for end. A segment issued under an exemption is flagged, and
st_unbound_o is high while such a segment is owed. st_unbound_o is also
high from the cycle after a real-time close is found waiting for a pending
settled close until its walk starts, because the settled walks then go
ahead of that close's lead by design.

A job counts as built once the output builder has taken the last word of
its record, sent or dropped, which the builder reports on record_built_i.
seg_idle_i is high while the transmit path's segment buffer holds no
segment. The real-time segments ahead leave that buffer only as the port
frees the sealed buffer, so a settled segment is never issued behind them.
A real-time walk runs while the settled walk is paused, and the settled
walk continues after it. A real-time walk also runs once the settled walk
has issued its last job, and the settled walk's visits to draining streams
then take only the table cycles that the real-time walk leaves. They open
no segment and do not pause.

Lag of the settled walks
~~~~~~~~~~~~~~~~~~~~~~~~

The settled close of slot k is taken at its horizon, t_k + H, and its
ring position is next needed by slot k + 32, whose records may arrive from
t_k + 32P - F and whose real-time close comes at t_k + 32P + D. The lag
of a settled walk is the time from its close to its end. Nothing is lost
while every lag stays below 32P - H - F, which the configuration rules keep
at one period or more. Beyond it the following happens, and each loss is
counted.

.. table:: Settled lag

   ====================================  ====================================  ===================
   Lag of the walk of slot k             Outcome                               Counter
   ====================================  ====================================  ===================
   Two periods or more                   The settled walks stop heeding the    none
                                         slack while more than one close is
                                         queued
   Above 32P - H - F                     Records of slot k + 32 that arrive    CNT_AL_FUTURE,
                                         before the walk ends are dropped      CNT_AL_PAST while
                                                                               the walk runs
   Above 32P + D - H                     The real-time close of slot k + 32    none, the frame
                                         waits for the walk, and its frame     is sent late
                                         leaves late
   ====================================  ====================================  ===================

No settled frame is lost for its ring position, and every record that a
lag costs is counted as CNT_AL_FUTURE or CNT_AL_PAST.

Lead bound
~~~~~~~~~~

At a real-time deadline that the slack counted down to, every settled copy
issued before it is already in the sealing service, unless a segment issued
under an exemption is still owed. The lead's first word reaches the
transmit path about 100 cycles after the deadline and finds the segment
buffer and the sealer free, and settled copies need no slot of the sealed
buffer, so the egress load does not lengthen the lead's path and its
latency is that of an idle path at any load (transmit path chapter, section
Latency).

A settled segment is bounded while the slack covers a bound of the time
from its first job until the last copy of every owed segment and of itself
is in the sealing service:

   B = F + sum of c(n) over the owed segments and the new one

   c(n) = max(52 n + 7, 106 + 16 n) + (q - 1) × (106 + 16 n) cycles

where n is the segment size of each and q its copies. A segment's first
copy follows the builder seven words behind, so a segment costs the longer
of its reads and its first copy, and then its second copy if it has one.
q is 2 while both destinations have enable and settled_en set and 1
otherwise, as st_dest_en_i reads four cycles before the segment's first
job. The
transmit path fixes a segment's destinations at its first word, later
still, so a destination that is given settled_en while segments are owed
can make one of them cost a copy more than its bound. The terms come from
the specified timing of the units on the path, in core cycles as below.

.. table:: Terms of the settled bound

   ===========================  ======================================================  ============
   Term                         Source                                                  Cycles
   ===========================  ======================================================  ============
   Passage of the first job     Table and job queue 3, the record store's first word    101, in F
                                8 (record store chapter, section Reads), the
                                substitution datapath's settled output 70 after the
                                job's last word (substitution chapter, section
                                Latency), 17 for its 16 words, the builder and the
                                segment buffer 3
   Control headers              A full queue of 64 control headers taken before the     640, in F
                                copies, 10 cycles of the sealer each
   Margin                                                                               30, in F
   Reads of a record            48 words of a poisoned record with an anchor and a      52 n
                                later end, and two lost read slots
   Each copy                    Grant behind the commit of the destination's previous   106 + 16 n
                                copy: the tag 42 after the last word (keystream at the
                                guaranteed share, 32, and the tag, 10), the frame
                                writer 40, and the grant at most 13 after the commit,
                                whatever the abandon rule and the tail are doing
                                (transmit transport chapter, section Settled grant
                                wait). Then the sealer's intake 5, the header words 6
                                and the record words
   ===========================  ======================================================  ============

A control header is counted as 10 cycles of the sealer throughout: the
sealer takes it in at least 7 cycles (transmit path chapter, section
Control packets), and the rest is margin for the gaps between headers.
Each control frame that leaves the port, at most one in 36 cycles, makes
room for one more control header. Every cycle of the bound is therefore
stretched by 36 / 26 and counted as 2.084 ns, which allows the PHC to run
up to 320 ppm fast. The aligner uses 2,955 / 1,024 ns a cycle, just above
that product. F is rounded up to 2,225 ns once, and the term c(n) of each
segment is rounded up to whole ns on its own and kept with the segment, so
B is the sum of these rounded terms. With two copies c(n) is 705 ns at one
record, 2,289 ns at ten and 13,866 ns at 69, so one segment with nothing
owed needs 2,930 ns, 4,514 ns and 16,091 ns. With one copy it is 353 ns,
1,521 ns and 10,375 ns.

A segment is bounded when any of the following holds, where the slack is
rt_slack_ns_i as it read two cycles before the segment's first job:

* the slack is at or above B,
* the slack is below 3,500 ns and at or above B_held,
* no segment is owed and the slack is at or above 3P/4, taken as
  floor(P / 2) + floor(P / 4) for P = period_ns.

In the last 3,500 ns before a deadline, while any settled segment is owed
or a cut has just been made, the aligner raises ctl_hold_o and the
transmit path offers no new control header to the sealer (transmit path
chapter, section Control packets). ctl_hold_o follows rt_slack_ns_i two
cycles late: it is high while that slack was above zero and below 3,500 ns
and a segment is owed or was cut in the cycle before, and low once the
slack reads zero, where the transmit path's lead hold takes over,
so a real-time close that waits at the timer wheel does not prolong it. A
segment issued in that time is bounded without the control queue and its
rate:

   B_held = 378 ns + floor(200 × S / 256)

where S is the sum of the rounded terms c(n) of the owed segments and the
new one. The fixed 378 ns are the passage, the margin and 50 cycles for the
control headers already in the sealer when the hold starts, at 2.084 ns a
cycle. The factor 200 / 256 lies above 26 / 36, which removes the stretch
for control frames. The 3,500 ns are at or above the bound of one segment
of up to four records, so a walk of small segments passes from B to B_held
without a gap. A control header therefore waits at most 3,500 ns before a
deadline, and then the lead hold, while settled segments are owed. The NAK
bound counts this wait in its lead window (receive transport chapter,
section NAK bound to the wire).

Each settled close's segment size is capped at the largest n for which
4/3 of the bound of one segment of n records with two copies and nothing
owed fits the slot period, that is F + c(n) <= floor(P / 2) + floor(P /
4). The cap is found by a scan over every size, one a cycle, and settles
within 150 cycles of a change of period_ns. It is 69 records from a period
of 21,456 ns, 25 records at 10 µs and one record from 3,908 ns, and with
it one segment always starts by the third rule above. Below a period of
3,908 ns even one record exceeds the cap, the segment size is one record, and the
lead bound is not promised: a lead can then wait for the settled segments
issued before its deadline.

An assertion in every simulation checks that no settled copy enters the
sealer from a deadline that the slack counted down to until the lead
segment's first word. It leaves out deadlines that the slack did not count
down to, after a clock step or an enable, and deadlines at which
st_unbound_o is high, because a segment issued under an exemption is owed.
The check of a deadline also ends when st_unbound_o rises before the lead.
This happens when the deadline's real-time close waits for a pending
settled close, whose walk issues segments against the slack of the next
deadline and whose copies enter the sealer ahead of the late lead. The
leads measured under egress load are given below.

.. table:: Leads under egress load

   ===========================================  =====================  ============================
   Load                                         Lead, cycles           Target
   ===========================================  =====================  ============================
   Primary alone, MTU 240, 18 stations in 10    178 to 181             ``top-lead_load_one_dest``
   µs slots, 12 slots
   The same over 24 slots                       178 to 181             ``top-lead_load_long``
   The same with 20 stations                    178 to 181             ``top-lead_load_one_dest_20``
   Both destinations, MTU 240, 11 stations      178 to 182, 271 to     ``top-lead_load_two_dest``
                                                274
   Primary alone, MTU 576, 24 stations          210 to 212             ``top-lead_load_mtu576``
   Primary alone, MTU 9,000, 113 stations in    227                    ``top-lead_load_jumbo``
   40 µs slots
   Both destinations, MTU 240, 10 stations      178 to 181, 271 to     ``top-lead_egress_load``
                                                273
   Both destinations, MTU 9,000, 72 streams,    227 to 229, 466 to     ``top-lead_settled_copies``
   each settled walk starting 5.8 µs before a   468
   deadline
   ===========================================  =====================  ============================

In the last row the first segment of each walk, 69 records, is not bounded
at 5.8 µs, so it waits through the deadline and the real-time walk and
is issued once the slack of the next deadline covers B.

Settled progress
~~~~~~~~~~~~~~~~

Up to eight settled segments are in the output path at once, so the sealer
takes the next settled copy as soon as the previous copy to the same
destination has been committed. With one destination and one record a
segment that is about one copy every 104 cycles: 21 cycles from the copy's
first word to its last, about 38 to its tag, about 32 for the frame writer
and 13 to the first word of the next copy. The frame takes 99 cycles on the
port. With two destinations the copies alternate, so each waits only for
the commit of its own destination.

Settled segments are sealed between the time the real-time frame of the
slot has left the segment buffer, which the port sets, and the point where
the slack no longer covers B_held. The pace measured is given below as the
time from each settled close to the last beat of its frame on the port.

.. table:: Settled pace under egress load

   ============================================  =======================  ============================
   Load                                          Settled frame after its  Target
                                                 close (periods)
   ============================================  =======================  ============================
   Primary alone, MTU 240, 18 stations           0.43 to 0.50             ``top-lead_load_one_dest``
   The same over 24 slots                        0.43 to 0.50             ``top-lead_load_long``
   Primary alone, MTU 240, 20 stations, 12       0.47 to 1.37, growing    ``top-lead_load_one_dest_20``
   slots
   Both destinations, MTU 240, 11 stations       0.47 to 0.57             ``top-lead_load_two_dest``
   Primary alone, MTU 576, 24 stations           0.38 to 0.46             ``top-lead_load_mtu576``
   Primary alone, MTU 9,000, 113 stations in     0.37 to 0.38             ``top-lead_load_jumbo``
   40 µs slots
   ============================================  =======================  ============================

The settled frames keep pace while the frames of a slot, with the control
frames, fit the port within the period. With one destination over IPv4 at
MTU 240, each station adds a real-time and a settled frame of 234 bytes
and, with an ack for every packet, a control frame of 90 bytes, or 630
bytes a slot on the wire with FCS, preamble and gap. A 10 µs period carries
12,500 bytes, so 20 stations need 100.8 % of the port and the trail grows
until the exemptions of section Real-time and settled closes together and
the losses of section Lag of the settled walks apply. An ACK_DELAY longer
than the period lets each ack cover several packets, which leaves more of
the port to the settled frames. The limit is the port and not the sealing,
so sealing settled segments ahead of a real-time segment that waits for a
sealed-buffer slot would not raise it.

Closes after a clock step
~~~~~~~~~~~~~~~~~~~~~~~~~

After a forward step of the PHC a close can find its position still serving
an older slot. The close then releases all entries of that position (both
holds of an entry whose real-time close never came) and sends all jobs as
missing. A settled close in this case still looks for a later end. A close
whose position already serves a later slot is counted and does nothing
else. Records for a position that arrive while such a releasing close
walks are dropped as past. CNT_AL_RT_CLOSE and CNT_AL_ST_CLOSE count each
close as its walk starts.

A real-time walk is not started while its ring position still serves a
pending settled close (section Real-time and settled closes together). A
settled walk that lags by a whole ring, after a forward step or while the
output path is stalled, could otherwise have its position's entries
released and retagged under it. A releasing real-time close retags its
position to its own slot when its walk starts.

A real-time close finds its position serving a later slot only when the
settled close of that slot, or of a later slot at the same position, came
first and its walk has ended. The wheel
offers a slot's settled close first only when horizon_ns is below
deadline_ns, a setting that the register interface refuses at the aligner
enable but that the aligner still handles. Every real-time
close whose settled walk has ended is then skipped, and no real-time frame
is sent for its slot. With horizon_ns at or above deadline_ns, a settled
close never precedes the real-time close of its slot, because both kinds
start at n0 and each closes in time order. This follows from the close
order and has not been proved.

Records at a close
~~~~~~~~~~~~~~~~~~

Whether a record makes a close is decided where its arrival and the close
meet in the table pipeline. For a user of the block this follows from the
cycle in which the last beat of the record's packet reaches the MAC receive
port. From that beat, the first record of a packet that finds the receive
path idle reaches arr_valid_i after the receive parser (40.5 ns at line
rate), the crypto unit's commit (38 cycles after the parser's last word), the
receive transport's verdict (5 cycles) and the record's 16 words into the
record store, about 78 cycles in all. The close is offered three cycles
after the close cycle, which is the first cycle in which the PHC is at or
past the close time, and both pass the slot mapper. The horizon test reads
the PHC 28 cycles after the arrival is taken.

The outcomes are given below, with the cycle of the last beat counted from
the close cycle. Inside the window either outcome may occur. Each record
that is ahead of this one in the hold buffer, in its own packet or in an
earlier one, moves every bound 16 cycles earlier.

.. table:: Records at a close

   ==================  ==================  ============  =============================
   Close               Last beat           Outcome       Counters
   ==================  ==================  ============  =============================
   Real-time deadline  -110 or earlier     On time       CNT_AL_RECORDS
   Real-time deadline  -109 to -46         Either
   Real-time deadline  -45 or later        Late          CNT_AL_RECORDS, CNT_AL_LATE
   Settled horizon     -140 or earlier     Placed late   CNT_AL_RECORDS, CNT_AL_LATE
   Settled horizon     -139 to -76         Either
   Settled horizon     -75 or later        Dropped       CNT_AL_PAST
   ==================  ==================  ============  =============================

The bounds leave about 30 cycles on either side of the cycles at which the
outcome was seen to change, which were -78 and -76 or -77 at a deadline
(-110 and -109 with two records ahead in the packet) and -111 or -110 and
-109 or -108 at a horizon
(``make top-deadline_sweep`` at seeds 1 and 2 and ``make
top-deadline_ahead`` at seed 1, with BPDC_DEADLINE_MEASURE=1). The settled rows assume that the
slot's real-time close has passed. The frames agree with whichever outcome
occurred. A late record is replaced in the real-time frame by a flagged
substitute and is sent in the settled frame with its late bit set. A dropped
record is replaced in the settled frame by a substitute. No record is sent
twice in one frame, and the counters count each record once.

Anchors and reference counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A record's count starts at 1 when the store writes it. The aligner's
operations keep the count equal to the number of holders listed below.

.. table:: Holders of a record

   ==================  =================================  ==========================================
   Holder              Taken                              Released
   ==================  =================================  ==========================================
   Real-time slot      Placement on time (+1)             Completion of its real-time job, a
                                                          close that sends no job for the entry,
                                                          a releasing close of either kind, or
                                                          the sweep after a stop
   Settled slot        Arrival (the store's initial 1)    Completion of its settled job, a
                                                          settled close that sends no job for the
                                                          entry (draining), a releasing close of
                                                          either kind (after a clock step), or
                                                          the sweep after a stop
   Real-time anchor    Clean real-time completion         Next clean real-time completion, or a
                       (from the slot)                    close that visits the stream while it
                                                          drains
   Settled anchor      Clean settled completion           As the real-time anchor, with settled
                       (from the slot)                    completions
   ==================  =================================  ==========================================

A completion with present set and clean set, for a stream that is enabled,
makes the record the anchor of its kind. The slot's hold passes to the
anchor, so the only operation is -1 on the old anchor. Any other completion
of a present record sends -1 for the record. An anchor moves only after a
clean read. A settled anchor takes the slot number of the settled close
whose completions are coming in. Every operation has a delta of -1, 0 or
+1, so releasing two holds at once takes two operations. Operations leave
in the order the table pipeline made them, and the +1 of a placement always
leaves before any release of that record.

Draining
~~~~~~~~

A stream whose enable is cleared while it holds entries or anchors drains.
Its new records are dropped, and it gets no jobs. A real-time close releases
the real-time hold of its on-time entry, and a settled close releases the
settled hold and the presence bit. A close releases these holds when its walk
visits the stream, after the last job of the close, so a settled release
can come microseconds after the close, because the walk waits for the
settled walks queued ahead of it and its segments wait for the real-time
frames ahead of them to leave the transmit path's segment buffer. The first
close that visits it while no job of the other close kind is out releases
both of its anchors. A job of the other kind that was issued before the
stream was disabled can still name one of them, so a close that visits the
stream while such jobs are out keeps the anchors for a later close. A visit
to a stream that was enabled again after its walk started keeps the
anchors, which the stream's new jobs may have made. stream_drained_o is
high when the stream is disabled, its bitmap is empty and it has no anchor.
The register file refuses to enable a stream again until then. A completion
that arrives for a stream after it was disabled releases the record and
does not move the anchor.

Stop and restart
~~~~~~~~~~~~~~~~

Clearing align_en stops the closes, and the aligner then releases every ring
entry that still holds a record. This release sweep starts once the closes
taken before the stop have walked, which can wait for the completions of
earlier jobs. The wheel is off after the stop, so the slack reads its
maximum and the walks do not pause for it. With tx_en set each settled
close still sends its frame, which takes its segments' time on the port,
about 104 cycles a record with one destination at MTU 240. At 512 streams
that is about 110 µs a close, so 32 settled closes queued at the stop
delay the sweep by up to about 3.5 ms. With tx_en clear the transmit path
drops every segment (transmit path chapter, section Segments), and a close
then takes about 17 cycles a record, the pace of the substitution datapath,
or about 0.6 ms for 32 closes at 512 streams. It takes one ring position at a time, lowest first, and visits
the streams that hold entries in stream index order, one stream per cycle.
A visit to a stream that holds a record there clears its presence bit and
releases its slot holds: two for a record placed on time whose real-time
close was not taken, one for any other. No job is issued and no close is
counted. The cost is one cycle per visited stream and per held position,
one per 64-stream group and about 14 per position, so at 512 streams with
every entry held the sweep takes about 17,000 cycles (36 us). That figure is
computed from these costs. ``make test-aligner`` logs the length of every
sweep it runs, for example 850 cycles for 386 records of 13 streams.

The anchors are kept, so the first substitutes after a restart can come from
records held before the stop. They are released later by the rules of the
holder table.

sweep_o is high from the first cycle in which align_en reads 0 until the
sweep has ended, no close is waiting and no arrival placed before the stop
is still in the table pipeline. The register file refuses an enable while
sweep_o is high. Records that arrive meanwhile are dropped as draining.
When align_en rises again the ring is empty, every position takes the tag of
its slot from the new start slot, and the records of the first lap are
placed like any others.

The sweep runs at the stop rather than at the enable. A record accepted
just before an enable reaches the table within about 100 cycles, long
before a sweep of the whole ring would end, and it would find the present
bit of a record from before the stop and be dropped as a duplicate.

Events
~~~~~~

Each counter pulse of the table below lasts one cycle.

.. table:: Aligner events

   =================  ===============================================
   Event              Pulse
   =================  ===============================================
   CNT_AL_RECORDS     Record placed, on time or late
   CNT_AL_LATE        Record placed after its real-time close
   CNT_AL_OFFNOM      Record placed with the off-nominal flag
   CNT_AL_DUPLICATE   Second record of a stream for one slot
   CNT_AL_FUTURE      Record too far ahead, or bad ns field
   CNT_AL_PAST        Record past the horizon or for a closed slot
   CNT_AL_DRAIN_DROP  Record of a disabled stream, or alignment off
   CNT_AL_RT_CLOSE    Real-time close walked
   CNT_AL_ST_CLOSE    Settled close walked
   =================  ===============================================

Verification
~~~~~~~~~~~~

The slot mapper has its own testbench, which compares every output with an
integer model at 10, 25, 50, 60, 120 and 240 reports per second, with base
lengths of 10^9 and 10^6 ns, and 8 x 10^6 ns at 60 per second. It drives
random times and, for two base periods, each slot time, the ns either side
of it, the half-way point and the ns either side of that, the last ns of
each base period and the off-nominal tolerance minus one, exact and plus one
on both sides.

The aligner testbench drives the real timer wheel for its closes, a PHC that
advances 2.083 ns a cycle, and a model of the record store that counts every
record's holders and completes every job after a random delay, one in ten
of them not clean. A model of the output builder reports each job built, in
job order, 8 to 20 cycles after it is taken, and holds job_ready_i low while
32 jobs wait. A model of the transmit path holds seg_idle_i low from each
record built until 8 to 40 cycles later, and pulses seg_sealed_i for each
settled segment, in order, 8 to 40 cycles after its last record is built. A
gate holds closes back while a burst of arrivals is
decided, and the bursts start only once every walk has issued its jobs, so
the model's prediction of each outcome is exact. The model predicts the
jobs of a close when its walk starts, which the close counter marks. The
runs are listed below.

.. table:: Aligner testbench runs

   ==================================  ==================================================
   Run                                 Contents
   ==================================  ==================================================
   16 streams, 50 per second, two      On-time, late, duplicate, future, past, bad-ns and
   seeds                               draining records, a stream drained and enabled
                                       again, the lowest quarter of the streams and
                                       every second stream above it draining while
                                       the others stay enabled, forward steps of 3 and
                                       100 slots, a
                                       backward step of 2 slots, a stop with records
                                       in every ring position and a restart, an
                                       enable while the slot mappers derive with a
                                       real-time deadline in the cycle after the
                                       start sample, a horizon below the deadline,
                                       a start just before the PHC seconds carry
                                       into bit 32, with records of the last slot
                                       before the carry sent after it while its
                                       horizon is ahead, a core reset in
                                       mid-traffic with an arrival in the first cycle
                                       after it, wind-down to zero holds
   4 and 512 streams                   The same at the ends of NUM_STREAMS
   240 per second                      The same with a period that is not whole ns,
                                       one destination taking settled frames and
                                       the segment size capped at two records by
                                       the period
   10 per second, 64 streams           The same with the longest period and MTU
                                       9,000, so segments of 69 records
   64 streams, settled close 1,500 ns  The same with three records per segment, so
   before a real-time deadline         real-time frames pass settled frames mid-walk
                                       (at least one such pass is required)
   Random start state                  Flops of the aligner, then of its table, random
   ==================================  ==================================================

Each run checks the delta of every arrival's operation, every job of both
kinds against the model's (present, late, off-nominal, anchor, later end,
gap_pos, gap_len and frame_records), that the jobs from first to last number
exactly frame_records, that sweep_o rises in the cycle of a stop and that
the sweep leaves every record with exactly the holds of its anchors, that no
record of the first lap after a restart is dropped for its ring position,
that the slot mappers of the aligner and the timer wheel are ready in the
same cycles, that the first slot after an enable while the mappers derive
is walked with a job for every enabled stream, that every real-time close is skipped while
the horizon is below the deadline,
that a real-time frame starts inside a settled frame
only after a whole number of settled segments, that each settled segment's
size is sent once, before its first job, equal to the MTU's size capped by
the period, only after the real-time jobs ahead were built and seg_idle_i
was seen high, with fewer than eight segments owed and, unless an
exemption applies, with a slack that covers the bound of section Lead
bound with the copies of the destinations driven (within 8 ns for the two
cycles of the decision), that ctl_hold_o is high
while segments are owed in the last 3,500 ns before a deadline and low while
the slack reads zero, that the first job of each of three real-time closes
walked while many streams drain ahead of and between the enabled ones is
offered exactly 38 cycles after the close is taken, with the aligner idle
and the close let through alone, that a real-time close taken once a
settled walk has issued its last job, inside a segment, offers its first
job while that walk still visits its draining streams (checked where 32 or
more streams drain, at 64 and 512 streams, where that pass outlasts the
close's way to its first job), that
no operation or job
names a free record and no count goes negative, that every record is free
at the end, that some settled job had a later end, and every counter
total. Each run logs the most settled segments owed at a cut (two to eight),
the deepest settled close queue (30 or 31 after the step of 100 slots), the
cycles in which a real-time close waited for a pending settled close of its
ring position (87 to 15,063), the streams that drain ahead of and between the
enabled ones (5 and 5 at 16 streams, 129 and 191 at 512) and the first job
of the real-time close beside the settled walk (38 or 39 cycles).
Concurrent assertions check the handshakes, the FIFOs, the close order of
each kind and a count of outstanding holds, which must be zero whenever the
aligner is idle and holds nothing.
