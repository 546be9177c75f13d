// Sideband encodings shared between units and on the host streams. doc/interfaces.rst gives
// the timing of each field; this file fixes the bit positions.
// Host TX TUSER (s_axis_tx_tuser), sampled on the first beat except ABORT (any beat).
// Included inside each module that uses it (no include guard: localparams are module scope).
localparam integer VG_TXU_W          = 11;
localparam integer VG_TXU_TSCMD_LSB  = 0;  // [1:0] timestamp command
localparam integer VG_TXU_TSCMD_W    = 2;
localparam integer VG_TXU_TSID_LSB   = 2;  // [9:2] timestamp ID
localparam integer VG_TXU_TSID_W     = 8;
localparam integer VG_TXU_ABORT_BIT  = 10; // abort this frame
// Timestamp commands.
localparam [1:0]   VG_TSCMD_NONE     = 2'd0;
localparam [1:0]   VG_TSCMD_TWO_STEP = 2'd1; // capture, report on the completion stream
localparam [1:0]   VG_TSCMD_ONE_STEP = 2'd2; // add the residence to the correctionField in flight
localparam [1:0]   VG_TSCMD_ORIGIN   = 2'd3; // one-step Sync: egress time into originTimestamp
// PTP timestamp: seconds [79:32] (48 bits), nanoseconds [31:0].
localparam integer VG_TS_W           = 80;
localparam integer VG_TS_NS_W        = 32;
localparam integer VG_TS_SEC_W       = 48;
// RX frame status, low 16 bits of RX TUSER on the last beat and of the RX MAC status word.
localparam integer VG_RXS_W          = 16;
localparam integer VG_RXS_FCS_ERR    = 0;  // FCS (or mCRC of the last fragment) wrong
localparam integer VG_RXS_CODE_ERR   = 1;  // /E/ or unexpected control character in frame
localparam integer VG_RXS_RUNT       = 2;  // shorter than 64 octets
localparam integer VG_RXS_JABBER     = 3;  // over the jabber limit, truncated
localparam integer VG_RXS_OVERSIZE   = 4;  // over the maximum frame length
localparam integer VG_RXS_PMAC       = 5;  // received by the preemptable MAC
localparam integer VG_RXS_VLAN       = 6;  // carried a VLAN tag (set by the classifier)
localparam integer VG_RXS_TS_VALID   = 7;  // timestamp field valid
localparam integer VG_RXS_MATCH_LSB  = 8;  // [9:8] address match kind (classifier)
localparam integer VG_RXS_LINK_ERR   = 10; // ended by block-lock loss or hi_ber
localparam integer VG_RXS_FRAG_ERR   = 11; // SMD, fragment count or reassembly error
localparam integer VG_RXS_MAC_CTRL   = 12; // MAC control frame (Ethertype 0x8808)
localparam integer VG_RXS_SFD_ERR    = 13; // preamble or SFD/SMD not as specified
// Address match kinds.
localparam [1:0]   VG_MATCH_UCAST    = 2'd0; // unicast table hit
localparam [1:0]   VG_MATCH_MCAST    = 2'd1; // multicast hash hit
localparam [1:0]   VG_MATCH_BCAST    = 2'd2; // broadcast
localparam [1:0]   VG_MATCH_PROMISC  = 2'd3; // accepted only because of promiscuous mode
// Status bits that make a frame bad (dropped unless forwarding of bad frames is on).
localparam [15:0]  VG_RXS_BAD_MASK   = 16'h2c1b; // FCS, code, jabber, oversize, link, frag, SFD
// Host RX TUSER: status [15:0], timestamp [95:16].
localparam integer VG_RXU_W          = VG_RXS_W + VG_TS_W;
localparam integer VG_RXU_TS_LSB     = VG_RXS_W;
// Completion stream TDATA: timestamp [79:0], ID [87:80], status [95:88].
localparam integer VG_CPL_W          = 96;
localparam integer VG_CPL_ID_LSB     = 80;
localparam integer VG_CPL_ST_LSB     = 88;
localparam integer VG_CPL_ST_VALID   = 0;  // timestamp captured
localparam integer VG_CPL_ST_ONESTEP = 1;  // frame was sent one-step
localparam integer VG_CPL_ST_LOST    = 2;  // completions were dropped before this one
localparam integer VG_CPL_ST_ABORTED = 3;  // the frame was aborted (no timestamp)
localparam integer VG_CPL_ST_NOT_PTP = 4;  // one-step command on a frame that is no PTP event
localparam integer VG_CPL_ST_NO_RECORD = 5;  // no phase record returned (given up)
// Statistics event record, the same on every source port (doc/interfaces.rst, "Statistics
// events"): <src>_st_valid, <src>_st_len[13:0], <src>_st_class[2:0], <src>_st_flags[15:0],
// <src>_st_vec[7:0]. The flag bits below are per source.
localparam integer VG_ST_LEN_W       = 14;
localparam integer VG_ST_FLAGS_W     = 16;
localparam integer VG_ST_VEC_W       = 8;
// TX framer, one event per frame end on the line (txfr_st_*).
localparam integer VG_STF_W          = 16;
localparam integer VG_STF_OK         = 0;  // frame good
localparam integer VG_STF_BCAST      = 1;
localparam integer VG_STF_MCAST      = 2;
localparam integer VG_STF_VLAN       = 3;
localparam integer VG_STF_MAC_CTRL   = 4;
localparam integer VG_STF_PMAC       = 5;
localparam integer VG_STF_ERR        = 6;  // ended with /E/
localparam integer VG_STF_PAD        = 7;  // padded
localparam integer VG_STF_PAUSE      = 8;  // PAUSE frame sent (opcode 0x0001)
localparam integer VG_STF_PFC        = 9;  // PFC frame sent (opcode 0x0101); vec = class enables
// RX MAC, one event per frame end, after reassembly (rxm_st_*).
localparam integer VG_STR_OK         = 0;  // frame good (no bad status bit)
localparam integer VG_STR_BCAST      = 1;
localparam integer VG_STR_MCAST      = 2;
localparam integer VG_STR_VLAN       = 3;
localparam integer VG_STR_MAC_CTRL   = 4;
localparam integer VG_STR_PMAC       = 5;
localparam integer VG_STR_FCS_ERR    = 6;
localparam integer VG_STR_CODE_ERR   = 7;
localparam integer VG_STR_RUNT       = 8;
localparam integer VG_STR_JABBER     = 9;
localparam integer VG_STR_OVERSIZE   = 10;
localparam integer VG_STR_SFD_ERR    = 11;
localparam integer VG_STR_LINK_ERR   = 12;
localparam integer VG_STR_PAUSE      = 13; // good PAUSE frame received
localparam integer VG_STR_PFC        = 14; // good PFC frame received; vec = class enables
localparam integer VG_STR_FC_UNSUP   = 15; // MAC control frame with another opcode
// TX MAC merge (txmm_st_*), Clause 30 merge counters.
localparam integer VG_STM_FRAG_TX    = 0;  // an mPacket after the first of a frame was sent
localparam integer VG_STM_HOLD       = 1;  // a hold request took effect
localparam integer VG_STM_VERIFY_TX  = 2;  // verify mPacket sent
localparam integer VG_STM_RESPOND_TX = 3;  // respond mPacket sent
localparam integer VG_STM_VERIFY_OK  = 4;  // verification succeeded
localparam integer VG_STM_VERIFY_FAIL = 5; // verification failed
localparam integer VG_STM_LINK_ABORT = 6;  // a suspended preemptable frame ended by a link failure
// RX MAC merge (rxm_mm_st_*), one event per mPacket end where a flag applies.
localparam integer VG_SRM_ASM_OK     = 0;  // a multi-fragment frame was reassembled
localparam integer VG_SRM_ASM_ERR    = 1;  // an open reassembly was discarded
localparam integer VG_SRM_SMD_ERR    = 2;  // unknown SMD, or SMD-C/SMD-S out of sequence
localparam integer VG_SRM_FRAG_RX    = 3;  // a continuation fragment was received
localparam integer VG_SRM_VERIFY_RX  = 4;  // verify mPacket received
localparam integer VG_SRM_RESPOND_RX = 5;  // respond mPacket received
// TX queue (txq_st_*), frames dropped or cut before the line.
localparam integer VG_STQ_ABORT      = 0;  // store-and-forward frame aborted by the host
localparam integer VG_STQ_OVERSIZE   = 1;  // store-and-forward frame over the maximum length
localparam integer VG_STQ_LIMIT      = 2;  // queue limit reached
localparam integer VG_STQ_CT_UNDERRUN = 3; // cut-through frame ran dry (or host abort), /E/
localparam integer VG_STQ_CT_TRUNC   = 4;  // cut-through frame over the maximum, /E/
localparam integer VG_STQ_TAIL       = 5;  // frame tail discarded after a datapath reset
// RX classifier (rxc_st_*), one event per frame end.
localparam integer VG_STC_ACCEPT     = 0;  // stored in its class queue (class, len)
localparam integer VG_STC_FILTER     = 1;  // no address match, dropped
localparam integer VG_STC_TAIL_DROP  = 2;  // buffer or class limit, dropped (class)
localparam integer VG_STC_BAD_DROP   = 3;  // bad status, dropped
localparam integer VG_STC_DISCARD    = 4;  // reassembly discarded (preemptable context)
localparam integer VG_STC_PSFP_DROP  = 5;  // discarded by stream filtering and policing
// Stream filtering and policing (psf_st_*), one event per frame that matched a stream filter.
localparam integer VG_STP_W          = 8;
localparam integer VG_STP_MATCH      = 0;  // matched the filter (MatchingFramesCount)
localparam integer VG_STP_PASS       = 1;  // passed the stream gate (PassingFramesCount)
localparam integer VG_STP_GATE_DROP  = 2;  // discarded by the gate (NotPassingFramesCount)
localparam integer VG_STP_SDU_PASS   = 3;  // passed the maximum SDU size (PassingSDUCount)
localparam integer VG_STP_SDU_DROP   = 4;  // over the maximum SDU size (NotPassingSDUCount)
localparam integer VG_STP_RED        = 5;  // discarded red by the flow meter (REDFramesCount)
// Time-stamp unit (tsu_st_*).
localparam integer VG_STS_CPL_DROP   = 0;  // completion dropped, FIFO full
// TX timestamp end status (txfr_ts_status).
localparam integer VG_TXTS_ABORTED   = 0;  // frame ended with /E/
localparam integer VG_TXTS_NOT_PTP   = 1;  // one-step asked for, frame not a PTP event message
// PTP time on the time bus: seconds 48 bits, nanoseconds 30 bits (below 10^9), fraction 16.
localparam integer VG_PTP_NS_W       = 30;
localparam integer VG_PTP_FNS_W      = 16;
// RS link-fault reaction towards the TX framer.
localparam [1:0]   VG_RS_TX_NORMAL   = 2'd0;
localparam [1:0]   VG_RS_TX_SEND_RF  = 2'd1; // local fault received: send remote fault
localparam [1:0]   VG_RS_TX_SEND_IDLE = 2'd2; // remote fault received: send idle only
// RX rate-adapter link-fault state.
localparam [1:0]   VG_RS_OK          = 2'd0;
localparam [1:0]   VG_RS_LOCAL_FAULT = 2'd1;
localparam [1:0]   VG_RS_REMOTE_FAULT = 2'd2;
