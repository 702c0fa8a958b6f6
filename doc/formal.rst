..
   ===========================================================================
   formal.rst : formal proofs of the RTL
   ===========================================================================

Formal proofs
=============

.. sectnum::

Proof setup
-----------

The proofs run SymbiYosys on the RTL at the proof sizes: 4 streams, a
window of 8 and 16 records. Yosys reads the SystemVerilog with read_slang
and with BPDC_NO_SVA defined, so each module's own concurrent assertions
drop out. Each property is written as an immediate assertion in a formal
wrapper (``dv/formal/sby/<unit>_fv.sv``) that instantiates the unit and
constrains its inputs. The same property is written as concurrent SVA in a
bind file (``dv/formal/sby/<unit>_sva.sv``), which a simulation adds to its
file list to check it on every run. ``make formal`` runs every proof and
fails on a failed, undecided or timed-out proof. Each proof file also has a
cover task, which shows that the situations its assertions look for are
reachable within the proof's depth, so that a bounded proof is not empty.

Every proof starts with one reset in the first cycle, and every other input
is free in every cycle unless the table of assumptions below limits it.

.. list-table:: Assumptions of the proofs
   :header-rows: 1
   :widths: 25 75

   * - Unit
     - Assumption
   * - Receive transport
     - Stream numbers of packets, stream resets and timer expiries are below
       the stream count. On the watched stream, epochs stay within 2^30 of
       the watched epoch, and sequences of the watched epoch stay within
       2^30 of the watched sequence. This is narrower than the sender's
       limit of 2^31 minus the window per epoch, which allows distances up
       to that limit from a sequence at one end.
   * - Record store
     - Records leave the free list only against a reservation, at most one
       per two cycles. Reference count updates name held records, use deltas
       of -1, +1 and +2, keep the count within 0 to 7, and never meet the
       allocation of their own record.
   * - Timer wheel
     - The global and slot registers hold still after reset, because
       software writes the slot registers only while the aligner is
       disabled. The rate is 10 to 240 and the period is not zero. The PHC
       is free within a second, so forward and backward steps are covered.

Properties
----------

The properties are listed below with the unit, the proof and the result.
A bounded proof holds for every trace of the stated number of cycles from
reset.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 28 14 12 14 32

   * - Property
     - Unit
     - Size
     - Proof
     - Result
   * - Each sequence is delivered at most once between resets of its stream
       (``a_once``)
     - Receive transport
     - 4 streams, window 8
     - Bounded, 21 cycles
     - See the run table
   * - A sequence is never delivered once a sequence W or more above it was
       delivered in the same epoch (``a_in_window``)
     - Receive transport
     - 4 streams, window 8
     - Bounded, 21 cycles
     - See the run table
   * - Every data packet gets one verdict, five cycles after its handshake,
       for its own stream (``a_verdict_per_packet``, ``a_verdict_stream``)
     - Receive transport
     - 4 streams, window 8
     - Bounded, 21 cycles
     - See the run table
   * - Real-time and settled closes each leave in increasing slot time
       (``a_close_order``)
     - Timer wheel
     - 4 streams
     - Bounded, 64 cycles
     - Empty so far, see the run table
   * - A record leaves the free list only when no holder has it, so its
       reference count starts from its own allocation (``a_exclusive``)
     - Record store free list
     - 16 records
     - Bounded, 33 cycles
     - See the run table
   * - A granted reservation never exceeds the records that no holder has
       and no earlier reservation claims (``a_reserve_covered``)
     - Record store free list
     - 16 records
     - Bounded, 33 cycles
     - See the run table

A watched stream, epoch and sequence are chosen by the solver and held for
the whole trace, so the receive transport's properties cover every stream
and sequence. A stream reset ends the watch, because the unit may then
accept the same packet again. A reset request can wait behind three others
for up to four cycles each, so the verdicts of packets of that stream taken
before the request or within 16 cycles after it do not count.

Runs
----

The last runs of each proof are given below. Times are on a shared machine.

.. list-table:: Proof runs
   :header-rows: 1
   :widths: 26 14 60

   * - Run
     - Time
     - Result
   * - rx_transport bmc
     - 376 s
     - Pass, 21 cycles
   * - rx_transport cover
     - 42 s
     - Pass, both covers reached at cycle 14
   * - timer_wheel bmc
     - 1,411 s
     - Pass at 64 cycles with the bitwuzla engine, but empty (see the
       cover run)
   * - timer_wheel cover
     - 573 s
     - Failed, no second close of one kind in 90 cycles (run at depth 90
       with the yices engine)
   * - record_store bmc
     - 212 s
     - Pass, 33 cycles
   * - record_store cover
     - 3 s
     - Pass, covers reached at cycles 20 and 21

The timer wheel proof is not yet a proof. A further cover run found no
close of either kind in the first 77 cycles after reset. After reset the
slot mapping derives its constants in a 30-step divider, and the close
trackers are then loaded, so the first closes come later than the deepest
cycle reached so far. The proof needs a depth that covers them, or a start
from loaded trackers, and a cover that is reached.

The first runs of the receive transport proof failed on the wrapper, not on
the unit. A stream reset wider than the build's stream count reset a stream
that the wrapper did not clear, and a packet taken before a reset request
was counted after the reset. Both were fixed in the wrapper.

Bind files in simulation
------------------------

The bind files were run with the unit testbenches in the simulator, with no
assertion failure in any run. The runs are listed below.

.. list-table:: Simulation runs with the bind files
   :header-rows: 1
   :widths: 30 40 30

   * - Bind file
     - Testbench and build
     - Testbench result
   * - Receive transport
     - Unit testbench, window 8, seed 1
     - 7053 passed, 0 failed
   * - Receive transport
     - Unit testbench, window 64, seed 3
     - 7329 passed, 0 failed
   * - Receive transport
     - Corner-case testbench, 4 streams, window 8, seed 8
     - 38 passed, 0 failed
   * - Timer wheel
     - Unit testbench, seed 1
     - 811138 passed, 0 failed
   * - Record store free list
     - Unit testbench, seed 1
     - 11 passed, 0 failed

The unit test targets do not list the bind files yet.

Not proved
----------

The properties below are required at the proof sizes and are not yet in
``make formal``.

* A retransmit entry is freed only when acknowledged or abandoned and is
  never sent after that (transmit transport). The messages model checks the
  rule, but no wrapper exists yet.
* A record handed out a second time. A released record returns to the tail
  of the free list, so its reuse needs sixteen allocations at two cycles
  each, beyond the record store proof's 33 cycles.
* A record whose count reaches zero returns to the free list. This is a
  liveness property, which the bounded proof of the record store does not
  cover. Its reference model counts a record as free from the update that
  brings its count to zero.
* A NAK leaves within a stated bound (receive transport with the timer
  wheel).
