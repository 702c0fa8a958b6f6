..
   ===========================================================================
   time.rst : time unit
   ===========================================================================

Time unit
---------

The time unit (``bpdc_time``) keeps the PTP hardware clock (PHC) in the core
domain and a shadow of it in the MAC domain. It also captures and drives the
pulse per second and carries egress timestamps from the MAC domain to the
register file.

Ports
~~~~~

The unit has the ports below. Every port is synchronous to the clock named
in the table, except ``pps_i``.

.. table:: Time unit ports

   ===================  =====  ================  =========================================
   Port                 Dir    Clock             Function
   ===================  =====  ================  =========================================
   phc_cmd_valid_i      in     clk_core          Command strobe, one cycle
   phc_cmd_i            in     clk_core          SET or ADD, sign, seconds, ns, fraction
   phc_inc_i            in     clk_core          Increment per core cycle, 8.32 ns
   phc_o                out    clk_core          PHC seconds, nanoseconds and fraction
   phc_step_o           out    clk_core          High in the cycle a command shows
   mac_time_o           out    clk_mac           Shadow of the PHC, seconds and ns
   cfg_pps_i            in     clk_core          Capture and output enables
   pps_i                in     asynchronous      Pulse per second input
   pps_o                out    clk_core          Pulse per second output
   pps_cap_valid_o      out    clk_core          High for one cycle per capture
   pps_cap_o            out    clk_core          PHC at the rising edge of pps_i
   ets_valid_i, ets_i   in     clk_mac           Egress timestamp from the transmit path
   ets_rd_valid_o       out    clk_core          Egress timestamp FIFO not empty
   ets_rd_o             out    clk_core          Oldest egress timestamp
   ets_pop_i            in     clk_core          Removes the oldest entry
   ===================  =====  ================  =========================================

PHC
~~~

The PHC holds 48-bit seconds, 30-bit nanoseconds and a 32-bit fraction in
units of 2^-32 ns. In every core cycle it advances by ``phc_inc_i``, and the
nanoseconds roll over into the seconds at 10^9. A new increment shows in
``phc_o`` six cycles after it is presented. The fraction, nanosecond and
seconds fields are updated in successive pipeline stages, each with one
adder, and are delayed so that ``phc_o`` always shows one instant. The
nanoseconds are split into a low part of nine bits and a high part, updated
in successive cycles, because 10^9 is a multiple of 2^9 and only the high
part takes part in the rollover. The PHC never decreases except on a
command, and it is 0 after a core reset.

A command is given by a one-cycle ``phc_cmd_valid_i``. It takes effect
exactly seven cycles later, in the cycle where ``phc_step_o`` is high. No
value between the old and the new time is ever shown. The fields of
``phc_cmd_i`` are read only in the cycle of the strobe, so the register file
may leave the last command on them. The two commands are listed below.
Commands may be given in consecutive cycles, and each takes effect in its
own cycle, in order.

.. table:: PHC commands

   ============  =============================================================
   Command       Value shown with phc_step_o
   ============  =============================================================
   PHC_CMD_SET   ``sec``, ``ns`` and ``frac`` of the command
   PHC_CMD_ADD   Previous value plus the increment, plus or minus (``negative``)
                 the command's ``sec`` and ``ns``
   ============  =============================================================

ADD does not use the fraction of the command. The nanosecond field of a
command must be below 10^9. A subtraction that
would take the PHC below zero wraps modulo 2^48 seconds.

Shadow counter
~~~~~~~~~~~~~~

The shadow counter ``mac_time_o`` follows the PHC in the MAC domain. It
advances every MAC cycle by the MAC period measured in PHC time, which is
the PHC increment times 3.072, computed in the core domain. Sixteen MAC
cycles after each correction the shadow sends a request pulse through a
two-flop synchronizer and saves its own value, so an exchange takes about
24 MAC cycles. The core side takes the PHC when it sees the pulse and
returns it, with the new MAC increment, through an asynchronous FIFO. The
shadow subtracts the mean synchronizer delay (1.5 PHC increments) and its
saved value, and adds the difference to its counter. The counter adds the
nanoseconds in one cycle and the seconds in the next, and ``mac_time_o``
shows both for the same cycle. A response that arrives after 40 MAC cycles
is discarded and the request is repeated. The bounds in the next table hold
with no PHC command in progress.

.. table:: Shadow counter bounds

   =============================================  ==============  ==========
   Quantity                                       Bound           Measured
   =============================================  ==============  ==========
   mac_time_o minus phc_o, steady state           -10 to +10 ns   -2 to +3 ns
   Relock after a PHC step                        96 MAC cycles   29
   Relock after a MAC reset alone                 96 MAC cycles   48
   Relock after a core reset alone                96 MAC cycles   68
   =============================================  ==============  ==========

The difference is taken between the two outputs at the same instant, and
relock means that the difference is back within 10 ns and stays there. The
measured values come from the unit testbench (``make test-time``) at an
increment of 2.0833 ns, at an increment about 80 ppm larger and across
second boundaries. A
correction can move ``mac_time_o`` back by as much as the bound, so stamps
taken less than 10 ns apart may be out of order.

Pulse per second
~~~~~~~~~~~~~~~~

``pps_i`` passes through a two-flop synchronizer. On its rising edge, when
``cfg_pps_i.pps_cap_en`` is set, ``pps_cap_o`` is loaded with the value that
``phc_o`` showed two cycles before the synchronized edge. When the edge of
``pps_i`` meets the setup time of the first flop, that is the value that
``phc_o`` showed when ``pps_i`` rose. An edge that misses it is taken one
core clock edge later, together with the value of the next cycle. Because
the earlier value is taken, a PHC step that lands after the first flop has
taken the edge does not move the capture. ``pps_cap_valid_o`` is high for
one cycle, four cycles after the cycle in which the synchronized edge is
seen. ``pps_i`` must stay high and low for at least two core cycles each.

The capture latency and its spread are given below. Edges are rising edges
of the core clock, counted from the first one after ``pps_i`` rose.

.. table:: PPS capture timing

   ===================  =====================================  ===================
   Edge of ``pps_i``    ``pps_cap_o``                          ``pps_cap_valid_o``
   ===================  =====================================  ===================
   Meets setup          ``phc_o`` of the cycle in which        High after edge 6
                        ``pps_i`` rose
   Misses setup         ``phc_o`` of the next cycle            High after edge 7
   ===================  =====================================  ===================

The capture therefore follows the rise of ``pps_i`` by 5 to 7 core cycles
(10.4 to 14.6 ns at 480 MHz), and the captured time lies within one
increment of the PHC at the instant ``pps_i`` rose. The fraction is not
captured.

``pps_o`` is a register that is high while ``cfg_pps_i.pps_out_en`` is set
and the PHC nanoseconds are below 100,000,000. It follows ``phc_o`` by one
cycle, so the pulse is 100 ms long and starts at each second.

Egress timestamp FIFO
~~~~~~~~~~~~~~~~~~~~~

Egress timestamps written with ``ets_valid_i`` in the MAC domain cross to
the core domain through an asynchronous FIFO of 16 entries. The oldest entry
is shown on ``ets_rd_o`` while ``ets_rd_valid_o`` is high, and
``ets_pop_i`` removes it. A pop while the FIFO is empty is ignored. A
timestamp written while the FIFO is full is dropped, and the entries already
in the FIFO are kept. Entries leave in the order they were written. After
either reset ends, the FIFO takes no entry until its reset handshake has
crossed, which takes at most eleven MAC cycles after the later release,
and a timestamp written in that time is dropped. The transmit path cannot start a frame so soon after a
reset, so no stamp of a frame on the wire is lost this way.

The seconds count wraps from 2^48 - 1 to 0, the same modulo rule that an
``ADD`` with a negative offset follows.

Resets
~~~~~~

Each domain can be reset alone, with the outcomes listed below.

.. table:: Reset of one domain

   =============  ===============================================================
   Reset          Outcome
   =============  ===============================================================
   Core alone     PHC, increment and PPS capture restart from 0. The egress FIFO
                  empties, and timestamps written during the reset are dropped.
                  The shadow counter keeps counting and relocks to the PHC once
                  the core is back.
   MAC alone      The shadow counter restarts at 0 and stands still until its
                  first correction, then relocks. The egress FIFO empties.
   =============  ===============================================================
