..
   ===========================================================================
   out_builder.rst : output builder
   ===========================================================================

Output builder
--------------

The output builder (``bpdc_out_builder``) cuts each slot's real-time and
settled frame into segments. A frame is the run of output records from the
job with ``job.first`` set to the job with ``job.last`` set. The builder passes the
record words through unchanged, marks the first and last word of each
segment, and gives the segment's description from its first word. The
transmit path adds every header and the tag, and it starts sealing from that
first word.

Segment size
~~~~~~~~~~~~

A segment holds as many records as fit the MTU register (``cfg_out_i.mtu``,
the IP packet size, so the Ethernet frame is MTU + 14 bytes). The IP packet
of a segment is sized with the IPv6 header, which is the larger one, so one
cut serves both destinations. Its parts are listed below.

.. table:: IP packet of a segment

   =================  ==============
   Part               Bytes
   =================  ==============
   IPv6 header        40
   UDP header         8
   Transport header   32
   Segment header     16
   Records            128 each
   Tag                16
   =================  ==============

A segment of n records is therefore 112 + 128 n bytes, and it holds the
largest n that keeps this within the MTU, but never more than 69 and never
more than the records left in the frame. A segment always holds at least one
record, so an MTU below 240 gives segments of one record that exceed it. The
table below gives the size at some MTUs.

.. table:: Records per segment

   ======  ========
   MTU     Records
   ======  ========
   240     1
   576     3
   1500    10
   9000    69
   16383   69
   ======  ========

Lead segment
~~~~~~~~~~~~

The first segment of a real-time frame is the lead segment. It holds at most
``cfg_out_i.lead_records`` records (4 by default), and never more than fit
the MTU. A value of 0 acts as 1. Settled frames have no lead segment.

Segment count
~~~~~~~~~~~~~

Every job of a frame carries ``job.frame_records``, the number of records in
the frame. At the first word of each segment the builder takes the records
left in the frame (``frame_records`` at the frame's first job), limits them
to the segment size above, and so fixes the segment's record count and its
last flag before the segment's words leave. The segment ends after that many
records. A job with ``job.last`` set also ends the segment, and an assertion
reports any job whose last flag disagrees with the count.

A real-time segment takes its size from the MTU and lead size registers at
its first word, so a write during a real-time frame takes effect at the
next segment of that frame. A settled segment takes its size from the
aligner, which sends the size of each settled segment on cut_valid_i and
cut_records_i with the segment's first job. That size comes from the MTU
at the settled close and is capped by the slot period: it is the largest
number of records whose sealing bound with two copies fits three quarters
of the period, 25 records at 10 µs and 69 from 21,456 ns (aligner chapter,
sections Real-time and settled closes together and Lead bound). A settled
segment can therefore hold fewer records than a real-time segment of the
same MTU. The
sizes wait in a FIFO of eight entries, and the first word of each settled
segment takes one. The aligner has at most eight settled segments issued
and not yet sealed, so the FIFO never overflows, and an assertion reports a
size sent while it is full. The aligner pauses its settled walk only where the
builder cuts the frame, so a real-time frame can start only between two
settled segments. The builder never places records of both kinds in one
segment, and an assertion reports a record of the other kind inside an open
segment.

Settled frames
~~~~~~~~~~~~~~

A settled frame carries one record for every stream that was enabled at its
close, with the substitution code and the late bit that the substitution
datapath wrote. It has no lead segment and is never dropped. The transmit
path seals one copy of each settled segment for each destination. A
real-time frame can arrive between two segments of a settled frame, but
never inside one. The builder therefore keeps the records left and the
segment index of each kind of frame apart, and a settled frame continues
with its own count after the real-time frame.

Segment beats
~~~~~~~~~~~~~

Each record word becomes one beat on seg_beat_o. sop is set on the first
word of a segment and eop on its last word. seg_meta_o is valid on every beat
and holds the same value from sop to eop. Its fields are listed below.

.. table:: Segment description

   =============  ==============================================================
   Field          Value
   =============  ==============================================================
   settled        ``job.settled``
   lead           Set on the lead segment of a real-time frame
   last           Set on the last segment of the frame
   rate           ``cfg_slot_i.rate`` at the segment's first word
   slot           ``job.slot``
   seg_index      0 for the first segment of the frame, counting up by one
   first_stream   ``job.stream`` of the segment's first record
   records        Records in the segment
   =============  ==============================================================

A word leaves one cycle after it is taken, and two words can wait for
seg_ready_i.

Settled pace
~~~~~~~~~~~~

The builder takes the words of a settled segment at any slack. The aligner
issues a settled segment only while the slack covers a bound of the time to
build and seal it and every settled segment before it (aligner chapter,
section Lead bound), so a settled segment that reaches the builder is always
due to be sealed before the next real-time deadline. A hold here could only
push it past that deadline, where the lead would wait behind it.

The builder pulses record_built_o in the cycle after it takes the last word
of any record, sent or dropped. The aligner counts these pulses against the
jobs it has issued.

Late real-time frames
~~~~~~~~~~~~~~~~~~~~~

A real-time frame that is still being built when the next real-time deadline
arrives (a pulse on rt_deadline_i) is cut short, so a late frame never delays
the next slot. The segment in progress is finished and sent. Every later
segment of that frame is taken from sub_i at full rate and discarded. A frame
counts as being built from its first record to its last, and a pulse between
frames drops nothing.

A slack of zero (rt_slack_ns_i of the cycle before) cuts the frame in the
same way, because the deadline is then due and the transmit path drops the
frame's copies from that point (transmit path chapter, Deadline drops). The
cut holds to the frame's last record even if the slack rises again without a
pulse, as it does when alignment stops or the PHC steps back, so the copies
that leave stay a prefix of the frame.

Counters
~~~~~~~~

The builder's counters are listed below. Each pulses in the cycle after the
segment's last word is taken.

.. table:: Output builder counters

   ===============  ====================================================
   Counter          Pulse
   ===============  ====================================================
   CNT_OB_SEGMENTS  One per segment sent
   CNT_OB_RT_DROP   One per segment discarded from a late frame. The
                    transmit path adds one per copy that it drops.
   ===============  ====================================================

Verification
~~~~~~~~~~~~

The output builder testbench models the segment cut from the words that the
builder takes and compares every beat and every segment description, and the
counters, with the model. It runs from a fixed seed and from a random
register state. It covers MTUs from 0 to 9,000 bytes at both edges of the
69-record size, MTUs of 9,071 to 16,383 bytes at the 69-record limit, lead
sizes of 0 to 127, frames of 1 and 512 records, deadline pulses at and
inside frame and segment edges, a real-time frame between two segments of a
settled frame, a settled frame whose MTU changes after its first segment,
MTU writes from 9,000 to 1,500 bytes and back between a settled segment's
size and its first word, each followed by a real-time frame at the new MTU,
settled segments at a slack of 1 ns and of zero, eight settled segment
sizes sent ahead of their first words at one and three records a segment
with backpressure, a slack of zero for three cycles inside a real-time
frame, random gaps and backpressure, and a reset inside a segment. It also
counts the record_built_o pulses against the records taken.
