Transmit transport
==================

The transmit transport owns the sequence numbers of the block's own output
streams and the replay state of the control packets that the control centers
send back. Each destination has two streams, a real-time stream and a settled
stream, and each stream has its own stream number and its own sequence
counter. The transmit path asks for a sequence before it seals a packet and
gets the stream number, the epoch and the sequence in the same cycle.

In this release the unit allocates sequences for both stream kinds, enforces
the packet limit of an epoch and applies the replay rule to incoming acks and
NAKs. The retransmit buffer of the settled stream, the freeing of its entries
by acks, resends on NAKs and the retransmit timeout are not yet built. Their
ports are present and idle.

Sequence allocation
-------------------

A request names a destination and a stream kind. It is granted in the cycle
it is presented, and the response below is valid in that cycle.

.. list-table:: Sequence response
   :header-rows: 1

   * - Field
     - Value
   * - stream
     - ``rt_stream`` or ``settled_stream`` of the destination, by kind
   * - epoch
     - ``cfg_epoch.epoch``
   * - seq
     - Next sequence of that stream, which then increments by one

No request is granted while any of the following holds:

* the epoch has not been written since reset (``epoch_valid`` is 0),
* ``cfg_glb.tx_en`` is 0,
* the transmit side is stopped by the packet limit,
* ``epoch_wr_i`` is asserted in that cycle,
* the unit is in reset or in the first cycle after it.

A request that is not granted may be held, and it is granted in the first
cycle in which none of these holds. All four sequence counters restart at 0
when software writes the epoch. The refusal in the cycle of the write keeps a
packet from pairing the new epoch with a sequence of the old one.

The real-time and settled stream numbers of a destination must differ,
because both streams are sealed with the destination's key. An assertion
checks this at every grant.

Packet limit
------------

Each stream may send at most 2^31 − WINDOW packets in one epoch. Past that
count a replayed old packet would compare as newer at the receiver. Because
every stream starts at sequence 0 in a new epoch, the count of a stream equals
its next sequence. The two thresholds are given in the table below.

.. list-table:: Epoch thresholds
   :header-rows: 1

   * - Threshold
     - Reached when the granted sequence is
     - Effect
   * - Warning
     - 2^30 − 1
     - One pulse of ``IRQ_EPOCH_LIMIT``
   * - Stop
     - 2^31 − WINDOW − 1
     - One pulse of ``IRQ_EPOCH_LIMIT`` and of ``CNT_TT_LIMIT_STOP``, then no
       grant on any stream of either destination

The warning gives software time to write a new epoch before any stream
stops. After a stop the transmit side stays stopped until the epoch is
written, which also clears the stop.

Control packets
---------------

A committed packet from the crypto unit is a control packet of destination
*d* when its stream equals ``settled_stream`` of that destination, the
destination is enabled and its type is ACK or NAK. Any other packet on this
port is ignored. Packets are accepted at one per cycle.

Each destination keeps a synchronized bit, the control center's epoch and the
last control sequence accepted from it. Epochs and sequences compare by serial
arithmetic on 32 bits. The rule is applied in the order of the table below.

.. list-table:: Control replay rule
   :header-rows: 1

   * - Case
     - Action
   * - Destination not synchronized
     - Load the epoch and sequence, set synchronized, accept
   * - Epoch newer than the stored one
     - Load the epoch and sequence, accept
   * - Epoch older than the stored one
     - Reject and count
   * - Same epoch, sequence newer than the stored one
     - Store the sequence, accept
   * - Same epoch, sequence equal or older
     - Reject and count

A rejected packet pulses ``CNT_TT_CTL_REPLAY``. Clearing ``enable`` of a
destination clears its synchronized bit, so the next control packet after the
destination is enabled again is loaded. Back-to-back packets of one
destination see each other's updates. The ack and NAK contents of accepted
packets are for the retransmit buffer.

Resets
------

A core reset clears the sequence counters, the stop, the synchronized bits
and the stored epochs and sequences. No request is granted and no control
packet is accepted while the reset lasts or in the first cycle after it. The
epoch must be written again before the next grant, since the control unit
clears ``epoch_valid`` on the same reset.

Counters and interrupts
-----------------------

The unit drives the events below. Each is a one-cycle pulse.

.. list-table:: Events
   :header-rows: 1

   * - Event
     - Pulsed when
   * - ``CNT_TT_LIMIT_STOP``
     - A stream reaches 2^31 − WINDOW packets and the transmit side stops
   * - ``CNT_TT_CTL_REPLAY``
     - A control packet is rejected by the replay rule
   * - ``IRQ_EPOCH_LIMIT``
     - A stream reaches 2^30 packets, or the stop above

Ports
-----

The ports are listed below. All are in the core clock domain.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``cfg_glb_i``, ``cfg_dest_i``, ``cfg_epoch_i``, ``cfg_tmr_i``
     - in
     - Configuration (``cfg_tmr_i`` is unused in this release)
   * - ``epoch_wr_i``
     - in
     - Pulse on a write of the epoch register
   * - ``seq_req_valid_i``, ``seq_req_i``
     - in
     - Sequence request {dest, settled}
   * - ``seq_gnt_o``, ``seq_rsp_o``
     - out
     - Grant in the same cycle, with {stream, epoch, seq}
   * - ``rxc_valid_i``, ``rxc_ready_o``, ``rxc_pkt_i``
     - in, out, in
     - Committed control packets from the crypto unit
   * - ``tmr_arm_*``, ``tmr_exp_*``
     - out, in
     - Retransmit timers, idle (``tmr_arm_valid_o`` is 0, ``tmr_exp_ready_o`` is 1)
   * - ``cnt_evt_o``, ``irq_evt_o``
     - out
     - Counter and interrupt events
