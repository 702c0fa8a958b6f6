..
   ===========================================================================
   timer_wheel.rst : timer wheel
   ===========================================================================

Timer wheel
-----------

The timer wheel (``bpdc_timer_wheel``) raises the real-time and settled
closes of every slot from the PHC. Two trackers, one for each kind, hold the
next slot to close and its close time, which is the slot time plus
deadline_ns for the real-time kind and plus horizon_ns for the settled kind.
Each tracker compares its close time with the PHC every cycle, so a close is
exact to one cycle and the slots of each kind close in increasing order by
construction. The slot arithmetic is the aligner's, described in the
aligner chapter, and the two units share the slot mapper.

The NAK, ack-delay, arrival and retransmit timers run on a separate wheel of
1,024 buckets that counts a free-running tick, so a PHC step does not move
them.

Ports
~~~~~

The unit's ports are listed below. Every port runs on the core clock.

.. table:: Timer wheel ports

   ==================================  =========  ==============================================
   Port                                Direction  Use
   ==================================  =========  ==============================================
   cfg_glb_i, cfg_slot_i               in         align_en and the slot registers
   cfg_tmr_i                           in         tick_div, the tick length in core cycles
   phc_i                               in         PHC seconds, ns and fraction
   close_valid_o, close_o              out        Slot close (bpdc_close_t)
   close_ready_i                       in         Close taken by the aligner
   rt_deadline_o                       out        One-cycle pulse with each real-time close
   rt_slack_ns_o                       out        ns to the next real-time close, saturating
   rx_tmr_arm_valid_i, rx_tmr_arm_i    in         Arm or cancel from the receive transport
   rx_tmr_arm_ready_o                  out        Arm taken
   rx_tmr_exp_valid_o, rx_tmr_exp_o    out        Expiry of an ack, NAK or arrival timer
   rx_tmr_exp_ready_i                  in         Expiry taken
   tx_tmr_arm_valid_i, tx_tmr_arm_i    in         Arm or cancel from the transmit transport
   tx_tmr_arm_ready_o                  out        Arm taken
   tx_tmr_exp_valid_o, tx_tmr_exp_o    out        Expiry of a retransmit timer
   tx_tmr_exp_ready_i                  in         Expiry taken
   ==================================  =========  ==============================================

Closes
~~~~~~

close_o.slot holds the slot's seconds (low 32 bits), its ns rounded down and
its index j within the base period. When the PHC reaches a close time and
the previous close has been taken, close_valid_o rises in the third cycle
after the first cycle in which phc_i is at or past the close time. The close
is held until close_ready_i. After a close is taken, its tracker needs 12
cycles to compute its next slot, so a backlog drains at about one close of
each kind every 13 cycles while the aligner keeps up.

Close times, the PHC and the slots of a restart search are compared on all
48 bits of their seconds, modulo 2^48. A time less than 2^47 seconds ahead
of another is the later one, so the carry of the seconds into bit 32 and
their wrap from 2^48 - 1 to 0 are like any other second. Each compare takes
two pipeline stages. The first compares the low 32 bits and subtracts the
upper 16 bits with and without a borrow, and the second picks the sign.

When both kinds are due, the close with the earlier close time goes first,
and on equal times the real-time close goes first. With a consumer that
takes closes at once, the settled close of such a tie follows two cycles
after the real-time close.

rt_deadline_o pulses in the cycle in which a real-time close is first
offered. rt_slack_ns_o is the real-time close time minus the PHC of three
cycles earlier, rounded down to whole ns and saturated at 2^24 - 1, with the
seconds subtracted modulo 2^48 as above. It reads
zero while the next real-time close is due, offered or being computed, and
all ones while alignment is off.

Start and stop
~~~~~~~~~~~~~~

While align_en is 0, nothing closes. When it rises, and once the slot mapper
has its derived constants, both trackers start at the first slot whose
real-time close time is later than the PHC of that cycle. The aligner finds
the same slot from the same PHC value. When align_en falls, both trackers
stop and a close that is offered is withdrawn.

PHC steps
~~~~~~~~~

A forward step of the PHC closes every slot whose close time it passes, in
slot order, at the backlog rate above. When a kind's next close is 32 periods
or more overdue (the PHC is at or past its close time plus 32 x P), that
tracker restarts at the first slot whose slot time is later than the PHC
minus the kind's offset minus 32 x P. At most the last 32 due slots of that
kind then close, one for each ring position, and older slots can hold no
records. Both kinds finish such a restart before any close is offered.
While a backlog drains, a close can pass a close of the other kind that was
due earlier, by less than one period, because each tracker offers its next
close as soon as it is computed.

A backward step only delays the next close until the PHC reaches its close
time again. No slot closes twice. The restart search samples the PHC two
cycles after the PHC first reached the jump time, so a step back in between
can make the search find a slot before the tracker's next slot. The tracker
then keeps its next slot, and a new search starts if the jump time is still
passed. A forward step of 2^47 seconds or more acts as a backward step,
because seconds are compared modulo 2^48.

Transport timers
~~~~~~~~~~~~~~~~

Each timer is named by its kind and id, where the id is the stream for
TMR_ACK, TMR_NAK and TMR_ARRIVAL and the destination for TMR_RETX. One RAM
entry per kind and id holds the timer's expiry tick and its links in a
doubly linked list, and a RAM of 1,024 bucket heads holds one list per
bucket. A timer that expires at tick E sits in bucket E mod 1,024. The
bucket count is the parameter BUCKETS of ``bpdc_tmr_buckets``, a power of
two, which is 1,024 in every build and smaller only in a proof.

The tick is tick_div core cycles long, and never shorter than 16 cycles. An
arm with delay D ticks (D = 0 counts as 1) sets the expiry to the current
tick plus D. An arm of a timer that is already running replaces its expiry,
and an arm with cancel set stops it, so a timer expires at most once for its
last arm. At every tick the bucket of that tick is walked, and every timer
whose expiry is that tick is unlinked and sent out. Timers of a later round
stay in the bucket. Expiries of the receive kinds leave on the rx_tmr_exp
port and retransmit expiries on the tx_tmr_exp port, each in tick order,
through a queue of four. A full queue stalls the walk.

One sequencer owns the RAMs. An arm holds it for five cycles after it is
taken (two for a cancel), an empty bucket for three and each timer in a
walked bucket for two. When both wait, arms and walk steps take turns, and
the two arm ports take turns as well.

The transmit transport arms one TMR_RETX timer per destination (id 0 or 1)
for its retransmit timeout, and cancels it when nothing is outstanding. Its
expiries leave on the tx_tmr_exp port, which the transport takes in the
cycle they are offered.

Delivery bound
~~~~~~~~~~~~~~

The bound below follows from the step costs above. N is the number of armed
timers, at most 3 × NUM_STREAMS + 2. Over any 1,024 consecutive buckets the
walk makes at most 1,024 + N steps: one per bucket for its head and one per
timer, because every timer lies in exactly one bucket. Each step costs at most
3 cycles, and at most one arm of 6 cycles (the cycle it is taken and five
more) goes between two steps. One round of the wheel therefore takes at most

   W = 9 × 1,024 + 8 × N cycles

of sequencer time. When the tick is at least W / 1,024 cycles, the walk is
never more than W cycles behind the tick, and a timer leaves the wheel at
most W cycles after the start of the tick in which it is due, provided its
expiry port takes each expiry at once. The transmit transport does. The
receive transport takes an expiry within 4 cycles unless a stream reset goes
first, which adds at most 4 cycles for each receive timer in the round.

.. table:: Delivery bound

   ============  ======  ===================  ====================  =====================
   NUM_STREAMS   N       W (cycles)           With receive waits    Shortest tick, cycles
   ============  ======  ===================  ====================  =====================
   16            50      9,616                9,808                 16 (the minimum)
   64            194     10,768               11,536                16 (the minimum)
   512           1,538   21,520               27,664                22
   ============  ======  ===================  ====================  =====================

At the reset value of TICK_DIV (480 cycles) a TMR_RETX expiry leaves within
21,520 cycles (45 µs) of its tick at 512 streams. The bound assumes that no
arm removes the entry under the walk's cursor at the end of its list, which
makes the walk start its bucket again. Such a restart is not counted above.

Every unit and top-level simulation checks the bound as a concurrent
assertion, without the cycles in which the walk waits for room in a full
expiry queue, and checks that no timer is sent out before its tick. The
bound is proved only on a reduced wheel of 2 buckets with one running timer
(26 cycles, to a depth of 68 cycles), with arms free in every cycle. At
1,024 buckets, and with more than one running timer, it is not proved
(Formal proofs, sections Properties and Not proved).

After reset the sequencer clears the bucket heads and the entries, one word
per cycle (2^max(10, 2 + log2 NUM_STREAMS) cycles), and takes no arm until
it is done. The tick starts counting when the clear ends.

Verification
~~~~~~~~~~~~

The timer wheel testbench drives a PHC that advances 2.083 ns a cycle and
compares every close with a model of the slot times. The runs are listed
below.

.. table:: Timer wheel testbench runs

   ===========================================  =============================================
   Case                                         Check
   ===========================================  =============================================
   50 per second with ties every slot, 60, 120  Slot of every close, close_valid_o exactly
   and 240 per second, base lengths 10^6 and    three cycles after the PHC reaches the close
   2 x 10^6 ns                                  time, real-time first on ties, time order
   Slack                                        rt_slack_ns_o within 8 ns below the model
   Forward step of 5 slots                      Every slot closes in order, and a close
                                                passes the other kind by less than a period
   Forward step of 500 slots                    The first close of each kind is the 32nd
                                                last due slot, then no gap
   Backward step of 3 slots                     No close until the PHC catches up, then the
                                                next slot
   Forward step of 40 slots undone after one    The restart search finds a slot behind the
   or two cycles, four times                    tracker, which keeps its next slot, so no
                                                slot is skipped or closed twice
   Forward step of 40 slots undone after three  The real-time tracker restarts from the
   or four cycles                               stepped PHC, the settled one restarts or
                                                keeps its next slot, then no gap
   Consumer that stalls 3 cycles in 4           Closes wait and stay in order
   align_en low, then high                      No close while off, start slot on enable
   Reset in mid-operation                       No close, arm or expiry in reset, arms taken
                                                after the clear, start after enable
   Seconds 2^32 - 1, 0xEC93_FFFF_FFFF and       Slot of every close and its exact timing,
   2^48 - 1 from 60 us before their end, 14     rt_slack_ns_o zero for at most 24 cycles
   slots at 10 us (L = 200,000 ns, R = 20)      while the model's slack exceeds 64 ns
   Forward step of 100 slots across the carry   The first close of each kind is the 32nd
   at 2^32 and across the wrap at 2^48          last due slot
   Random start state                           Flops of the wheel, then of the trackers
   ===========================================  =============================================

The transport timers have a testbench of their own, run at 16 and 512
streams, with two seeds and with a random start state. It makes 6,000 arms
at random over every kind and id, with delays of 0 to 3,000 ticks (crossing
the 1,024 buckets), re-arms and cancels, a tick of 40 cycles and consumers
that stall one cycle in four. Each expiry must belong to a running timer,
come at or after its tick and within 200 cycles of it, and keep tick order on
its port. Every timer must have expired when the run ends.
