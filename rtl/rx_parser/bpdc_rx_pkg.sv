// =============================================================================
// bpdc_rx_pkg.sv : receive parser internal types
// =============================================================================

package bpdc_rx_pkg;
  import bpdc_pkg::*;

  // ===========================================================================
  // Sizes
  // ===========================================================================

  localparam int unsigned BeatIdxW = 12;
  localparam int unsigned PosW = BeatIdxW + 3;
  localparam int unsigned HdrBeats = 9;
  localparam int unsigned HdrBytes = 8 * HdrBeats;
  localparam int unsigned WordCntW = 11;
  localparam int unsigned DropCntW = 8;

  // The UDP header ends by byte 66, in the ninth beat
  localparam int unsigned DecideBeat = 8;

  // ===========================================================================
  // Protocol constants
  // ===========================================================================

  localparam logic [15:0] EtypeVlan = 16'h8100;
  localparam logic [15:0] EtypeIp4 = 16'h0800;
  localparam logic [15:0] EtypeIp6 = 16'h86DD;
  localparam logic [15:0] EtypePtp = 16'h88F7;
  localparam logic [7:0] ProtoUdp = 8'd17;
  localparam logic [15:0] PortPtpEvent = 16'd319;
  localparam logic [15:0] PortPtpGeneral = 16'd320;

  localparam int unsigned MinTransportPayload = 48;

  // PTP multicast MAC addresses: over Ethernet, peer delay, IPv4 224.0.1.129
  // and 224.0.0.107, IPv6 FF0x::181 and FF02::6B
  localparam int unsigned NumPtpMac = 6;
  localparam logic [NumPtpMac-1:0][47:0] PtpMac = '{
      48'h01_1B_19_00_00_00,
      48'h01_80_C2_00_00_0E,
      48'h01_00_5E_00_01_81,
      48'h01_00_5E_00_00_6B,
      48'h33_33_00_00_01_81,
      48'h33_33_00_00_00_6B
  };

  // ===========================================================================
  // MAC to core entries
  // ===========================================================================

  // A marker entry carries the count of frames that the MAC side dropped
  // while the core side was in reset, in data[DropCntW-1:0]
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             last;
    logic             user;
    logic             sop;
    logic             marker;
    bpdc_tstamp_t     stamp;
  } rx_entry_t;

  // ===========================================================================
  // Core-side beats and frame records
  // ===========================================================================

  // cut marks the closing beat of a frame that lost its tail to a MAC reset
  typedef struct packed {
    logic [DataW-1:0]    data;
    logic [KeepW-1:0]    keep;
    logic                last;
    logic                user;
    logic                cut;
    logic [BeatIdxW-1:0] idx;
  } rx_beat_t;

  typedef enum logic [1:0] {
    RCLASS_DROP      = 2'd0,
    RCLASS_HOST      = 2'd1,
    RCLASS_PTP       = 2'd2,
    RCLASS_TRANSPORT = 2'd3
  } rx_class_e;

  typedef struct packed {
    rx_class_e           rclass;
    bpdc_peer_t          peer;
    bpdc_tstamp_t        stamp;
    logic [BeatIdxW-1:0] first_beat;
    logic                shift6;
    logic [WordCntW-1:0] words;
  } rx_record_t;

  // Regions of the two checksums, as byte positions in the frame
  typedef struct packed {
    logic [PosW-1:0] ip_start;
    logic [PosW-1:0] ip_end;
    logic [PosW-1:0] udp_start;
    logic [PosW-1:0] udp_end;
  } rx_regions_t;

  // What the end of frame needs besides the sums
  typedef struct packed {
    rx_class_e   rclass;
    logic        runt;
    logic        cut;
    logic        user;
    logic        malformed;
    logic        check_ip4;
    logic        check_udp;
    logic        ipv6;
    logic        udp_zero;
    logic [15:0] udp_len;
  } rx_frame_end_t;

  typedef struct packed {logic good;} rx_verdict_t;

endpackage
