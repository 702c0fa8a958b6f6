// =============================================================================
// bpdc_pkg.sv : shared types, widths and enums
// =============================================================================

package bpdc_pkg;

  // ===========================================================================
  // Build limits
  // ===========================================================================

  localparam int unsigned MaxStreams = 512;
  localparam int unsigned StreamW = 9;
  localparam int unsigned MaxRecords = 16384;
  localparam int unsigned RecordW = 14;
  localparam int unsigned MaxWindow = 128;
  localparam int unsigned MaxPhasors = 12;
  localparam int unsigned NumDest = 2;
  localparam int unsigned DestW = 1;
  localparam int unsigned RingSlots = 32;
  localparam int unsigned RingW = 5;

  localparam int unsigned DataW = 64;
  localparam int unsigned KeepW = 8;
  localparam int unsigned EccW = 8;
  localparam int unsigned CodeW = DataW + EccW;

  localparam int unsigned RecordBytes = 128;
  localparam int unsigned RecordWords = 16;
  localparam int unsigned WordIdxW = 4;
  localparam int unsigned ThdrBytes = 32;
  localparam int unsigned ThdrWords = 4;
  localparam int unsigned SegHdrBytes = 16;
  localparam int unsigned TagBytes = 16;
  localparam int unsigned MtuW = 14;
  localparam int unsigned HostLenW = 14;
  localparam int unsigned MaxSegRecords = 69;
  localparam int unsigned RecCountW = 7;

  localparam int unsigned KeySlotW = 10;

  // Settled gaps up to eight slots: anchor to later end at most 9 slots
  localparam int unsigned MaxGap = 9;
  localparam int unsigned GapW = 4;

  localparam int unsigned ApbAddrW = 16;
  localparam int unsigned ApbDataW = 32;

  // Clock-crossing FIFO hold after a reset, in cycles of the side's own
  // clock: two plus four periods of the other clock, rounded up, for the
  // 480 MHz core clock and the 156.25 MHz MAC clock
  localparam int unsigned CdcHoldCore = 15;
  localparam int unsigned CdcHoldMac = 4;

  // ===========================================================================
  // Time
  // ===========================================================================

  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 30;
  localparam int unsigned FracW = 32;
  localparam int unsigned NsPerSec = 1_000_000_000;

  typedef struct packed {
    logic [SecW-1:0]  sec;
    logic [NsW-1:0]   ns;
    logic [FracW-1:0] frac;
  } bpdc_phc_t;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0]  ns;
  } bpdc_tstamp_t;

  // Order of two seconds values modulo 2^48, taken in two stages. The first
  // registers these flags of a - b, the second reads its sign from them.
  typedef struct packed {
    logic equal;
    logic borrow;
    logic high_neg;
    logic high_dec_neg;
  } bpdc_sec_order_t;

  // PHC commands from the register file
  typedef enum logic [1:0] {
    PHC_CMD_NONE = 2'd0,
    PHC_CMD_SET  = 2'd1,
    PHC_CMD_ADD  = 2'd2
  } bpdc_phc_op_e;

  typedef struct packed {
    bpdc_phc_op_e     op;
    logic             negative;
    logic [SecW-1:0]  sec;
    logic [NsW-1:0]   ns;
    logic [FracW-1:0] frac;
  } bpdc_phc_cmd_t;

  typedef struct packed {
    logic [7:0]       ns;
    logic [FracW-1:0] frac;
  } bpdc_phc_inc_t;

  // PTP event message seen on egress
  typedef struct packed {
    logic [3:0]   msg_type;
    logic [15:0]  seq_id;
    bpdc_tstamp_t stamp;
  } bpdc_egress_ts_t;

  // ===========================================================================
  // Transport header (32 bytes, big-endian, the associated data)
  // ===========================================================================

  localparam logic [7:0] ThdrVersion = 8'h01;

  typedef enum logic [7:0] {
    PTYPE_DATA = 8'h01,
    PTYPE_ACK  = 8'h02,
    PTYPE_NAK  = 8'h03
  } bpdc_ptype_e;

  typedef struct packed {
    logic [3:0] reserved;
    logic       clear;
    logic       tail;
    logic       key_phase;
    logic       dir_out;
  } bpdc_tflags_t;

  typedef struct packed {
    logic [7:0] offset;
    logic [7:0] length;
  } bpdc_range_t;

  localparam int unsigned NumRanges = 4;

  typedef struct packed {
    logic [7:0]                  version;
    bpdc_ptype_e                 ptype;
    logic [15:0]                 stream;
    bpdc_tflags_t                flags;
    logic [7:0]                  count;
    logic [15:0]                 length;
    logic [31:0]                 epoch;
    logic [31:0]                 seq;
    logic [31:0]                 ack_epoch;
    logic [31:0]                 ack_high;
    bpdc_range_t [NumRanges-1:0] ranges;
  } bpdc_thdr_t;

  // ===========================================================================
  // Record (128 bytes, sixteen big-endian words)
  // ===========================================================================

  localparam int unsigned RecWordHead = 0;
  localparam int unsigned RecWordTime = 1;
  localparam int unsigned RecWordFreq = 2;
  localparam int unsigned RecWordPh0 = 3;
  localparam int unsigned RecWordSpare = 15;

  typedef enum logic [2:0] {
    SUBST_NONE   = 3'd0,
    SUBST_HELD   = 3'd1,
    SUBST_EXTRAP = 3'd2,
    SUBST_INTERP = 3'd3,
    SUBST_NODATA = 3'd4
  } bpdc_subst_e;

  typedef struct packed {
    bpdc_subst_e code;
    logic        late;
    logic        offnom;
    logic [2:0]  reserved;
  } bpdc_rflags_t;

  typedef struct packed {
    logic [15:0]  station;
    logic [15:0]  status;
    logic [7:0]   phasors;
    bpdc_rflags_t flags;
    logic [15:0]  stream;
  } bpdc_rec_head_t;

  typedef struct packed {
    logic [31:0] sec;
    logic [31:0] ns;
  } bpdc_rec_time_t;

  typedef struct packed {
    logic signed [31:0] freq;
    logic signed [31:0] rocof;
  } bpdc_rec_freq_t;

  typedef struct packed {
    logic signed [31:0] re;
    logic signed [31:0] im;
  } bpdc_phasor_t;

  // ===========================================================================
  // Output segment header (16 bytes after the transport header)
  // ===========================================================================

  typedef struct packed {
    logic [31:0] slot_sec;
    logic [31:0] slot_ns;
    logic [15:0] seg_index;
    logic [15:0] first_stream;
    logic [7:0]  rate;
    logic [6:0]  reserved;
    logic        last;
    logic [15:0] slot_index;
  } bpdc_seg_hdr_t;

  // ===========================================================================
  // Network addresses
  // ===========================================================================

  typedef struct packed {
    logic         ipv6;
    logic [47:0]  mac;
    logic [127:0] ip;
    logic [15:0]  port;
  } bpdc_peer_t;

  // ===========================================================================
  // Receive path beats
  // ===========================================================================

  // Transport payload, realigned so the transport header starts a word
  typedef struct packed {
    logic [DataW-1:0] data;
    logic             sop;
    logic             eop;
    logic             good;
  } bpdc_tp_beat_t;

  typedef enum logic [1:0] {
    HCLASS_HOST = 2'd0,
    HCLASS_PTP  = 2'd1
  } bpdc_hclass_e;

  // Host frames keep the MAC's lane order (byte 0 in bits 7:0)
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic             sop;
    logic             eop;
    logic             good;
    bpdc_hclass_e     hclass;
    bpdc_tstamp_t     stamp;
  } bpdc_host_beat_t;

  // The frame's length stands on every beat for the transmit wire guard
  typedef struct packed {
    logic [DataW-1:0]    data;
    logic [KeepW-1:0]    keep;
    logic                last;
    bpdc_hclass_e        hclass;
    logic [HostLenW-1:0] length;
  } bpdc_host_tx_beat_t;

  // Committed packet handed from the crypto unit to a transport
  typedef struct packed {
    bpdc_thdr_t hdr;
    bpdc_peer_t peer;
  } bpdc_rx_pkt_t;

  // Verdict of the receive transport on the oldest committed data packet
  typedef struct packed {
    logic               accept;
    logic [StreamW-1:0] stream;
  } bpdc_rx_verdict_t;

  // Record words from the hold buffer into the store
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [WordIdxW-1:0] word;
    logic [StreamW-1:0] stream;
  } bpdc_rec_wr_t;

  // A record written into the store, on its way to the aligner
  typedef struct packed {
    logic [StreamW-1:0] stream;
    logic [RecordW-1:0] index;
    bpdc_rec_time_t     ts;
  } bpdc_arrival_t;

  // Reference count update
  typedef struct packed {
    logic [RecordW-1:0] index;
    logic signed [2:0]  delta;
  } bpdc_ref_op_t;

  // ===========================================================================
  // Slots and output jobs
  // ===========================================================================

  typedef struct packed {
    logic [31:0]    sec;
    logic [NsW-1:0] ns;
    logic [15:0]    index;
  } bpdc_slot_t;

  typedef struct packed {
    logic       settled;
    bpdc_slot_t slot;
  } bpdc_close_t;

  typedef struct packed {
    logic               settled;
    bpdc_slot_t         slot;
    logic [StreamW-1:0] stream;
    logic               present;
    logic [RecordW-1:0] index;
    logic               late;
    logic               offnom;
    logic               anchor_valid;
    logic [RecordW-1:0] anchor;
    logic               first;
    logic               last;
    logic [StreamW:0]   frame_records;
    // Later end of a settled gap, gap_pos slots after the anchor and
    // gap_len slots from anchor to it
    logic               next_valid;
    logic [RecordW-1:0] next_index;
    logic [GapW-1:0]    gap_pos;
    logic [GapW-1:0]    gap_len;
  } bpdc_job_t;

  typedef enum logic [1:0] {
    RSRC_RECORD = 2'd0,
    RSRC_ANCHOR = 2'd1,
    RSRC_NONE   = 2'd2,
    RSRC_NEXT   = 2'd3
  } bpdc_rsrc_e;

  // Record words read for a job
  typedef struct packed {
    logic [DataW-1:0]    data;
    logic [WordIdxW-1:0] word;
    bpdc_rsrc_e          src;
    logic                poison;
    logic                job_last;
    bpdc_job_t           job;
  } bpdc_rec_rd_t;

  // Output record words with their job
  typedef struct packed {
    logic [DataW-1:0]    data;
    logic [WordIdxW-1:0] word;
    bpdc_job_t           job;
  } bpdc_sub_word_t;

  // Completion of every job after its read: the aligner releases the
  // slot's hold on the record and moves the anchor if the read was clean
  typedef struct packed {
    logic               settled;
    logic [StreamW-1:0] stream;
    logic               present;
    logic [RecordW-1:0] index;
    logic               clean;
  } bpdc_anchor_upd_t;

  // Segment words from the builder to the transmit path
  typedef struct packed {
    logic [DataW-1:0] data;
    logic             sop;
    logic             eop;
  } bpdc_seg_beat_t;

  // Segment description, valid from the first word and held to the last;
  // the transmit path writes the transport and segment headers from it
  typedef struct packed {
    logic                 settled;
    logic                 lead;
    logic                 last;
    logic [7:0]           rate;
    bpdc_slot_t           slot;
    logic [15:0]          seg_index;
    logic [15:0]          first_stream;
    logic [RecCountW-1:0] records;
  } bpdc_seg_meta_t;

  // Sealing service of the crypto unit
  typedef struct packed {
    logic [KeySlotW-1:0] key_slot;
    logic                phase;
    logic [95:0]         nonce;
    logic                clear;
  } bpdc_seal_ctx_t;

  typedef struct packed {
    logic [DataW-1:0] data;
    logic             sop;
    logic             eop;
    logic             aad;
  } bpdc_seal_beat_t;

  // ===========================================================================
  // Transmit transport
  // ===========================================================================

  typedef struct packed {
    logic [DestW-1:0] dest;
    logic             settled;
  } bpdc_seq_req_t;

  typedef struct packed {
    logic [15:0] stream;
    logic [31:0] epoch;
    logic [31:0] seq;
  } bpdc_seq_rsp_t;

  // Control packet to send (ack or NAK to a station)
  typedef struct packed {
    bpdc_thdr_t hdr;
    bpdc_peer_t peer;
  } bpdc_ctl_pkt_t;

  // ===========================================================================
  // Timers
  // ===========================================================================

  typedef enum logic [1:0] {
    TMR_ACK     = 2'd0,
    TMR_NAK     = 2'd1,
    TMR_ARRIVAL = 2'd2,
    TMR_RETX    = 2'd3
  } bpdc_tmr_kind_e;

  localparam int unsigned TimerIdW = 10;
  localparam int unsigned TimerDelayW = 24;

  typedef struct packed {
    bpdc_tmr_kind_e         kind;
    logic [TimerIdW-1:0]    id;
    logic                   cancel;
    logic [TimerDelayW-1:0] delay;
  } bpdc_tmr_arm_t;

  typedef struct packed {
    bpdc_tmr_kind_e      kind;
    logic [TimerIdW-1:0] id;
  } bpdc_tmr_exp_t;

  // ===========================================================================
  // Keys
  // ===========================================================================

  typedef struct packed {
    logic [KeySlotW-1:0] slot;
    logic                phase;
    logic [255:0]        key;
  } bpdc_key_wr_t;

  // ===========================================================================
  // Configuration, written through the register file
  // ===========================================================================

  typedef struct packed {
    logic clear_en;
    logic align_en;
    logic tx_en;
    logic hold_mode;
  } bpdc_cfg_glb_t;

  typedef struct packed {
    logic [47:0]  mac;
    logic [31:0]  ip4;
    logic [127:0] ip6;
    logic [15:0]  port;
  } bpdc_cfg_net_t;

  typedef struct packed {
    logic [7:0]       rate;
    logic [NsW-1:0]   base_ns;
    logic [31:0]      recip;
    logic [NsW-1:0]   period_ns;
    logic [FracW-1:0] period_frac;
    logic [NsW-1:0]   deadline_ns;
    logic [NsW-1:0]   horizon_ns;
    logic [NsW-1:0]   future_ns;
    logic [NsW-1:0]   offnom_ns;
    logic [RingW:0]   span;
  } bpdc_cfg_slot_t;

  typedef struct packed {
    logic [15:0]            tick_div;
    logic [TimerDelayW-1:0] ack_delay;
    logic [TimerDelayW-1:0] nak_delay;
    logic [TimerDelayW-1:0] nak_backoff_max;
    logic [7:0]             giveup;
    logic [TimerDelayW-1:0] arrival_allow;
    logic [TimerDelayW-1:0] retx_timeout;
    logic [15:0]            send_window;
  } bpdc_cfg_tmr_t;

  typedef struct packed {
    logic        enable;
    logic        rt_en;
    logic        settled_en;
    bpdc_peer_t  peer;
    logic [15:0] src_port;
    logic [15:0] rt_stream;
    logic [15:0] settled_stream;
    logic        key_phase;
  } bpdc_cfg_dest_t;

  typedef struct packed {
    logic [MtuW-1:0]      mtu;
    logic [RecCountW-1:0] lead_records;
  } bpdc_cfg_out_t;

  typedef struct packed {
    logic        epoch_valid;
    logic [31:0] epoch;
  } bpdc_cfg_epoch_t;

  typedef struct packed {
    logic pps_out_en;
    logic pps_cap_en;
  } bpdc_cfg_pps_t;

  // ===========================================================================
  // Counters and interrupts
  // ===========================================================================

  typedef enum int unsigned {
    CNT_RX_FRAMES        = 0,
    CNT_RX_FIFO_DROP     = 1,
    CNT_RX_MAC_ERROR     = 2,
    CNT_RX_IP4_CSUM      = 3,
    CNT_RX_UDP_CSUM      = 4,
    CNT_RX_MALFORMED     = 5,
    CNT_RX_OTHER         = 6,
    CNT_RX_HOST          = 7,
    CNT_RX_PTP           = 8,
    CNT_RX_HOST_DROP     = 9,
    CNT_CR_DATA          = 10,
    CNT_CR_CONTROL       = 11,
    CNT_CR_CLEAR_REFUSED = 12,
    CNT_CR_AUTH_FAIL     = 13,
    CNT_CR_NO_KEY        = 14,
    CNT_CR_HOLD_FULL     = 15,
    CNT_CR_BAD_FRAME     = 16,
    CNT_RXT_ACCEPT       = 17,
    CNT_RXT_STALE        = 18,
    CNT_RXT_DUPLICATE    = 19,
    CNT_RXT_TOO_OLD      = 20,
    CNT_RXT_CTL_REPLAY   = 21,
    CNT_RXT_NO_RECORDS   = 22,
    CNT_RXT_DISABLED     = 23,
    CNT_RS_CORRECTED     = 24,
    CNT_RS_POISON        = 25,
    CNT_AL_RECORDS       = 26,
    CNT_AL_DUPLICATE     = 27,
    CNT_AL_FUTURE        = 28,
    CNT_AL_PAST          = 29,
    CNT_AL_LATE          = 30,
    CNT_AL_OFFNOM        = 31,
    CNT_AL_DRAIN_DROP    = 32,
    CNT_AL_RT_CLOSE      = 33,
    CNT_AL_ST_CLOSE      = 34,
    CNT_SB_HELD          = 35,
    CNT_SB_EXTRAP        = 36,
    CNT_SB_INTERP        = 37,
    CNT_SB_NODATA        = 38,
    CNT_OB_SEGMENTS      = 39,
    CNT_OB_RT_DROP       = 40,
    CNT_TX_FRAMES        = 41,
    CNT_TX_RT            = 42,
    CNT_TX_SETTLED       = 43,
    CNT_TX_CONTROL       = 44,
    CNT_TX_RETX          = 45,
    CNT_TX_PTP           = 46,
    CNT_TX_HOST          = 47,
    CNT_TX_ABORT         = 48,
    CNT_TT_LIMIT_STOP    = 49,
    CNT_TT_ABANDON       = 50,
    CNT_TX_RESET_DROP    = 51,
    CNT_TT_CTL_REPLAY    = 52,
    CNT_CR_TX_NO_KEY     = 53,
    CNT_RX_RESET_DROP    = 55,
    CNT_SB_CORRECTED     = 56,
    CNT_SB_POISON        = 57,
    CNT_TT_GIVEUP        = 58,
    CNT_TT_CTL_NO_DEST   = 59,
    CNT_TT_BUF_FULL      = 60,
    CNT_TT_CTL_DROP      = 61,
    CNT_TT_READ_CUT      = 62
  } bpdc_cnt_e;

  localparam int unsigned NumCnt = 64;

  typedef enum int unsigned {
    IRQ_HOST_RX     = 0,
    IRQ_EGRESS_TS   = 1,
    IRQ_PPS         = 2,
    IRQ_EPOCH_LIMIT = 3,
    IRQ_POISON      = 4,
    IRQ_RT_DROP     = 5,
    IRQ_MAC_RESET   = 6,
    IRQ_HOST_TX     = 7
  } bpdc_irq_e;

  localparam int unsigned NumIrq = 8;

  // ===========================================================================
  // Register map (byte addresses)
  // ===========================================================================

  localparam logic [ApbAddrW-1:0] RegId = 16'h0000;
  localparam logic [ApbAddrW-1:0] RegBuild0 = 16'h0004;
  localparam logic [ApbAddrW-1:0] RegBuild1 = 16'h0008;
  localparam logic [ApbAddrW-1:0] RegCtrl = 16'h0010;
  localparam logic [ApbAddrW-1:0] RegStatus = 16'h0014;
  localparam int unsigned StatusAlignSweep = 5;
  localparam logic [ApbAddrW-1:0] RegIrqStatus = 16'h0018;
  localparam logic [ApbAddrW-1:0] RegIrqEnable = 16'h001C;
  localparam logic [ApbAddrW-1:0] RegEpoch = 16'h0020;
  localparam logic [ApbAddrW-1:0] RegEccInject = 16'h0024;

  localparam logic [ApbAddrW-1:0] RegMacLo = 16'h0040;
  localparam logic [ApbAddrW-1:0] RegMacHi = 16'h0044;
  localparam logic [ApbAddrW-1:0] RegIp4 = 16'h0048;
  localparam logic [ApbAddrW-1:0] RegUdpPort = 16'h004C;
  localparam logic [ApbAddrW-1:0] RegIp6Base = 16'h0050;

  localparam logic [ApbAddrW-1:0] RegSlotRate = 16'h0080;
  localparam logic [ApbAddrW-1:0] RegSlotBase = 16'h0084;
  localparam logic [ApbAddrW-1:0] RegSlotRecip = 16'h0088;
  localparam logic [ApbAddrW-1:0] RegSlotPeriod = 16'h008C;
  localparam logic [ApbAddrW-1:0] RegSlotFrac = 16'h0090;
  localparam logic [ApbAddrW-1:0] RegDeadline = 16'h0094;
  localparam logic [ApbAddrW-1:0] RegHorizon = 16'h0098;
  localparam logic [ApbAddrW-1:0] RegFuture = 16'h009C;
  localparam logic [ApbAddrW-1:0] RegOffnomTol = 16'h00A0;
  localparam logic [ApbAddrW-1:0] RegSlotSpan = 16'h00A4;

  localparam logic [ApbAddrW-1:0] RegTickDiv = 16'h00C0;
  localparam logic [ApbAddrW-1:0] RegAckDelay = 16'h00C4;
  localparam logic [ApbAddrW-1:0] RegNakDelay = 16'h00C8;
  localparam logic [ApbAddrW-1:0] RegNakBackoff = 16'h00CC;
  localparam logic [ApbAddrW-1:0] RegGiveup = 16'h00D0;
  localparam logic [ApbAddrW-1:0] RegArrivalAllow = 16'h00D4;
  localparam logic [ApbAddrW-1:0] RegRetxTimeout = 16'h00D8;
  localparam logic [ApbAddrW-1:0] RegSendWindow = 16'h00DC;
  localparam logic [ApbAddrW-1:0] RegMtu = 16'h00E0;
  localparam logic [ApbAddrW-1:0] RegLeadRecords = 16'h00E4;

  localparam logic [ApbAddrW-1:0] RegDestBase = 16'h0100;
  localparam logic [ApbAddrW-1:0] RegDestStride = 16'h0040;
  localparam logic [ApbAddrW-1:0] DestCtrl = 16'h0000;
  localparam logic [ApbAddrW-1:0] DestMacLo = 16'h0004;
  localparam logic [ApbAddrW-1:0] DestMacHi = 16'h0008;
  localparam logic [ApbAddrW-1:0] DestIp4 = 16'h000C;
  localparam logic [ApbAddrW-1:0] DestIp6Base = 16'h0010;
  localparam logic [ApbAddrW-1:0] DestPorts = 16'h0020;
  localparam logic [ApbAddrW-1:0] DestStreams = 16'h0024;
  localparam logic [ApbAddrW-1:0] DestTxCount = 16'h0028;

  localparam logic [ApbAddrW-1:0] RegPhcCmd = 16'h0200;
  localparam logic [ApbAddrW-1:0] RegPhcSecHi = 16'h0204;
  localparam logic [ApbAddrW-1:0] RegPhcSecLo = 16'h0208;
  localparam logic [ApbAddrW-1:0] RegPhcNs = 16'h020C;
  localparam logic [ApbAddrW-1:0] RegPhcFrac = 16'h0210;
  localparam logic [ApbAddrW-1:0] RegPhcIncNs = 16'h0214;
  localparam logic [ApbAddrW-1:0] RegPhcIncFrac = 16'h0218;
  localparam logic [ApbAddrW-1:0] RegPpsCtrl = 16'h0220;
  localparam logic [ApbAddrW-1:0] RegPpsCapSecHi = 16'h0224;
  localparam logic [ApbAddrW-1:0] RegPpsCapSecLo = 16'h0228;
  localparam logic [ApbAddrW-1:0] RegPpsCapNs = 16'h022C;
  localparam logic [ApbAddrW-1:0] RegEtsStatus = 16'h0230;
  localparam logic [ApbAddrW-1:0] RegEtsInfo = 16'h0234;
  localparam logic [ApbAddrW-1:0] RegEtsSecHi = 16'h0238;
  localparam logic [ApbAddrW-1:0] RegEtsSecLo = 16'h023C;
  localparam logic [ApbAddrW-1:0] RegEtsNs = 16'h0240;
  localparam logic [ApbAddrW-1:0] RegEtsPop = 16'h0244;

  localparam logic [ApbAddrW-1:0] RegStreamSel = 16'h0300;
  localparam logic [ApbAddrW-1:0] RegStreamCtrl = 16'h0304;
  localparam logic [ApbAddrW-1:0] RegStreamsOn = 16'h0308;

  localparam logic [ApbAddrW-1:0] RegKeyStage = 16'h0400;
  localparam logic [ApbAddrW-1:0] RegKeyCmd = 16'h0420;
  localparam logic [ApbAddrW-1:0] RegKeyStatus = 16'h0424;

  localparam logic [ApbAddrW-1:0] RegCntBase = 16'h0800;

  localparam logic [ApbAddrW-1:0] RegHrxStatus = 16'h0C00;
  localparam logic [ApbAddrW-1:0] RegHrxData = 16'h0C04;
  localparam logic [ApbAddrW-1:0] RegHrxSecHi = 16'h0C08;
  localparam logic [ApbAddrW-1:0] RegHrxSecLo = 16'h0C0C;
  localparam logic [ApbAddrW-1:0] RegHrxNs = 16'h0C10;
  localparam logic [ApbAddrW-1:0] RegHrxPop = 16'h0C14;
  localparam logic [ApbAddrW-1:0] RegHtxData = 16'h0C20;
  localparam logic [ApbAddrW-1:0] RegHtxSend = 16'h0C24;
  localparam logic [ApbAddrW-1:0] RegHtxStatus = 16'h0C28;

  localparam logic [31:0] BlockId = 32'h4250_4443;

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // MAC lane order (byte 0 in bits 7:0) to big-endian word order
  function automatic logic [DataW-1:0] bpdc_lane_swap(input logic [DataW-1:0] word);
    logic [DataW-1:0] swapped;
    for (int b = 0; b < KeepW; b++) begin
      swapped[8*(KeepW-1-b)+:8] = word[8*b+:8];
    end
    return swapped;
  endfunction

  // Serial-number compare on 32 bits: a is newer than b
  function automatic logic bpdc_seq_newer(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] diff;
    diff = a - b;
    return (diff != 32'd0) && !diff[31];
  endfunction

  // First stage of a seconds compare: the low words borrow, and the high
  // words are subtracted with and without that borrow
  function automatic bpdc_sec_order_t bpdc_sec_order(input logic [SecW-1:0] a,
                                                     input logic [SecW-1:0] b);
    bpdc_sec_order_t order;
    logic [SecW-33:0] high_diff;
    logic [SecW-33:0] high_dec;
    high_diff          = a[SecW-1:32] - b[SecW-1:32];
    high_dec           = a[SecW-1:32] - b[SecW-1:32] - 1'b1;
    order.equal        = a == b;
    order.borrow       = a[31:0] < b[31:0];
    order.high_neg     = high_diff[SecW-33];
    order.high_dec_neg = high_dec[SecW-33];
    return order;
  endfunction

  // Second stage: a is before b, at most 2^47 - 1 seconds apart. The sign
  // needs no equality flag.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic bpdc_sec_before(input bpdc_sec_order_t order);
    /* verilator lint_on UNUSEDSIGNAL */
    return order.borrow ? order.high_dec_neg : order.high_neg;
  endfunction

  function automatic logic bpdc_sec_after(input bpdc_sec_order_t order);
    return !order.equal && !bpdc_sec_before(order);
  endfunction

  // Slot a is later than slot b, with serial-number seconds on 32 bits
  function automatic logic bpdc_slot_later(input logic [31:0] a_sec, input logic [NsW-1:0] a_ns,
                                           input logic [31:0] b_sec, input logic [NsW-1:0] b_ns);
    return bpdc_seq_newer(a_sec, b_sec) || (a_sec == b_sec && a_ns > b_ns);
  endfunction

  // Ones' complement add for checksums
  function automatic logic [15:0] bpdc_csum_add(input logic [15:0] a, input logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

endpackage
