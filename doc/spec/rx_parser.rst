..
   ===========================================================================
   rx_parser.rst : receive parser
   ===========================================================================

Receive parser
--------------

The receive parser (``bpdc_rx_parser``) takes frames from the MAC's receive
stream, stamps them, carries them into the core domain and parses their
Ethernet, IP and UDP headers. Transport frames leave as realigned payload
words, PTP and host frames leave whole with their stamp, and everything else
is dropped and counted. The parser never stalls the MAC, and neither output
can be stalled.

Ports
~~~~~

The unit has the ports below.

.. table:: Receive parser ports

   ===================  =====  ========  ===============================================
   Port                 Dir    Clock     Function
   ===================  =====  ========  ===============================================
   rx_tvalid_i          in     clk_mac   Beat valid, no TREADY
   rx_tdata_i           in     clk_mac   Eight bytes, byte 0 in bits 7:0
   rx_tkeep_i           in     clk_mac   Byte enables, contiguous from bit 0
   rx_tlast_i           in     clk_mac   Last beat of the frame
   rx_tuser_i           in     clk_mac   Frame error, valid with the last beat
   mac_time_i           in     clk_mac   Shadow PHC from the time unit
   cfg_net_i            in     clk_core  Local MAC, IPv4, IPv6 address and UDP port
   tp_valid_o           out    clk_core  Transport word valid
   tp_beat_o            out    clk_core  Word (big-endian), sop, eop, good
   tp_peer_o            out    clk_core  Sender of the frame, valid from sop on
   hrx_valid_o          out    clk_core  Host beat valid
   hrx_beat_o           out    clk_core  Beat in MAC lane order, keep, sop, eop, good,
                                         class, ingress stamp
   cnt_evt_o            out    clk_core  Counter events
   ===================  =====  ========  ===============================================

The MAC delivers frames without FCS. Every beat but the last has all eight
bytes, and beats of one frame may have idle cycles between them.

Ingress path
~~~~~~~~~~~~

The MAC side captures ``mac_time_i`` at the first beat of each frame as its
ingress stamp and writes every beat into an asynchronous FIFO of 8 entries,
with the stamp beside the first beat. The core side reads one entry in
every cycle, three times the rate at which the MAC can write, so the FIFO
never fills. An assertion checks that it never does.

The core side holds the first beats of each frame in a FIFO of 16 beats
until the frame is classified. This happens at the ninth beat, which ends
the longest UDP header (VLAN and IPv6, byte 66), or at the last beat of a
shorter frame. The last beat of each frame also waits for the checksum
verdict, which is ready six cycles after the beat enters the hold FIFO.
Beats then leave at one per cycle. Once the FIFO holds a frame's first nine
beats, neither wait stalls it again, so the core side keeps up with one beat
in every core cycle and the FIFO never fills. The unit testbench measured
the figures below with frames back to back, first at line rate and then
with the MAC clock period shortened to 2.09 ns, which feeds the core side a
beat in nearly every cycle.

.. table:: Measured core-side figures

   ==============================================  ==========  ==============
   Quantity                                        Line rate   Full core rate
   ==============================================  ==========  ==============
   Hold FIFO occupancy                             9 beats     10 beats
   Last beat at the MAC port to eop at an output   40.5 ns     36.2 ns
   ==============================================  ==========  ==============

Classification
~~~~~~~~~~~~~~

A frame is classified from its headers by the rules below, the first rule
that applies deciding. One 802.1Q tag (0x8100) is allowed before the
EtherType. A frame is UDP over IPv4 when the header has version 4, IHL 5,
MF clear, fragment offset 0 and protocol 17, and UDP over IPv6 when the
header has version 6 and next header 17. In both cases the whole UDP
header must be in the frame. The local addresses and port come from
``cfg_net_i``.

.. table:: Classification rules

   ====  ========================================================  ==========
   Rule  Condition                                                 Class
   ====  ========================================================  ==========
   1     Shorter than its Ethernet header (14 bytes, 18 with a     dropped
         VLAN tag)
   2     Destination MAC not local, broadcast or a PTP multicast   dropped
   3     EtherType 0x88F7                                          PTP
   4     UDP to the local IP address and the local UDP port        transport
   5     UDP to the local IP address or to any IP multicast group  PTP
         (224.0.0.0/4, FF00::/8), destination port 319 or 320
   6     Destination MAC local or broadcast                        host
   7     Any other frame                                           dropped
   ====  ========================================================  ==========

The PTP multicast MAC addresses are 01-1B-19-00-00-00, 01-80-C2-00-00-0E,
01-00-5E-00-01-81, 01-00-5E-00-00-6B, 33-33-00-00-01-81 and
33-33-00-00-00-6B.

Frame checks
~~~~~~~~~~~~

Every transport, PTP and host frame carries a good bit on its last beat.
The bit is set only when every check that applies to the frame passes.
Dropped frames are not checked.

.. table:: Frame checks

   =========================================================  =====================  ================
   Check                                                      Applies to             Counter
   =========================================================  =====================  ================
   rx_tuser_i clear on the last beat                          every frame            CNT_RX_MAC_ERROR
   IPv4 header checksum                                       IPv4 with IHL 5        CNT_RX_IP4_CSUM
   UDP checksum over the pseudo-header, header and payload    transport, PTP on UDP  CNT_RX_UDP_CSUM
   IPv4 total length = UDP length + 20, IPv6 payload length   transport, PTP on UDP  CNT_RX_MALFORMED
   = UDP length, UDP length at least 8 and within the frame
   Payload a multiple of 8 bytes and at least 48 bytes        transport              CNT_RX_MALFORMED
   =========================================================  =====================  ================

A UDP checksum of zero means none over IPv4 and passes. Over IPv6 it fails.
The UDP length marks the end of the payload, and bytes after it (Ethernet
padding) are ignored. Each counter counts a frame once, whatever the number
of its failing checks of that kind.

Transport output
~~~~~~~~~~~~~~~~

A transport frame leaves as its UDP payload in big-endian 64-bit words, the
first payload byte (the transport header) in bits 63:56 of the first word.
The payload starts at byte 42, 46, 62 or 66 of the frame, and the words are
built from two adjacent beats. ``tp_peer_o`` holds the source MAC, the
source IP address (IPv4 in bits 31:0, upper bits zero), the source UDP port
and the IPv6 flag. It is valid with the sop word and stays until the next
sop. The last word carries eop and the good bit. The stream has no keep,
and a frame that is not good may be cut short or carry words beyond its
payload. A frame that is not good and holds no complete payload word is not
delivered at all.

Host and PTP output
~~~~~~~~~~~~~~~~~~~

A host or PTP frame leaves whole, in the MAC's lane order, with its keep,
sop on the first beat and eop and good on the last. Every beat carries the
class (``HCLASS_HOST`` or ``HCLASS_PTP``) and the ingress stamp. Every beat
but the last keeps all eight bytes, and the last keeps at least byte 0. The
one exception is the end beat of a frame cut by a MAC reset, which keeps no
byte and has the good bit clear.

Counters
~~~~~~~~

The parser raises the counter events below, each once per frame.

.. table:: Receive parser counters

   ==================  ==============================================================
   Counter             Frame counted
   ==================  ==============================================================
   CNT_RX_FRAMES       Every frame that reaches the core side whole
   CNT_RX_FIFO_DROP    Dropped by the MAC side while the core side was in reset, or
                       cut by a MAC reset after its first beat reached the core side
   CNT_RX_RESET_DROP   Dropped by the MAC side after its reset, before the first idle
                       cycle or last beat
   CNT_RX_MAC_ERROR    rx_tuser_i set
   CNT_RX_IP4_CSUM     IPv4 header checksum wrong
   CNT_RX_UDP_CSUM     UDP checksum wrong
   CNT_RX_MALFORMED    Dropped by classification rule 1, or a length check failed
   CNT_RX_OTHER        Dropped by classification rule 2 or 7
   CNT_RX_HOST         Classified as a host frame, good or not, whether the host
                       queue keeps it or not
   CNT_RX_PTP          Classified as a PTP frame, good or not, whether the host
                       queue keeps it or not
   ==================  ==============================================================

Resets
~~~~~~

No frame cut by a reset is ever delivered with the good bit set. The
outcomes of a reset of one domain are given below.

.. table:: Reset of one domain

   =============  ===============================================================
   Reset          Outcome
   =============  ===============================================================
   Core alone     While the MAC side sees the core side in reset, it drops every
                  frame whose first beat arrives and the rest of any frame in
                  progress. It counts these frames (up to 255) and reports the
                  count to CNT_RX_FIFO_DROP in an idle cycle once the core side
                  is back. After its reset the core side discards beats until a
                  start of frame. Both outputs stop at once, without eop.
                  The MAC side sees the reset on the fourth MAC clock edge
                  after it asserts at the latest. Beats it writes before then
                  are lost with the FIFO, and a frame whose last beat is among
                  them is lost without a count.
   MAC alone      The FIFO empties. A frame in progress on the core side is
                  closed with an eop beat that has the good bit clear (on the
                  host output, with no byte kept), or is dropped if it is not
                  yet classified, and counts CNT_RX_FIFO_DROP. After its reset
                  the MAC side drops beats up to the first idle cycle or last
                  beat, since it cannot tell the middle of a frame from its
                  start. A frame whose first beat is in the first cycle after
                  the reset is therefore dropped whole. The beats dropped this
                  way up to a last beat count once on CNT_RX_RESET_DROP, which
                  the MAC side reports in its next drop marker. A frame whose
                  first beat comes within 11 MAC cycles after rst_mac_n_i rises
                  may be dropped whole, and is then counted on
                  CNT_RX_RESET_DROP.
   =============  ===============================================================

A MAC reset also clears the FIFO. Every frame whose first beat has reached
the core side is closed and counted as above. A frame that lies whole in the
FIFO when the reset starts, which only a runt of one or two beats can do
because the core side reads three entries per MAC cycle, is lost without a
count, and so is a drop marker waiting in the FIFO with its count. The reset
clears the write pointer before the core side can read those entries, so
they cannot be counted.

A start of frame that arrives on the core side inside an open frame, which a
correct MAC side never sends, closes that frame in the same way and drops the
new frame whole. Each of the two frames counts CNT_RX_FIFO_DROP once.
