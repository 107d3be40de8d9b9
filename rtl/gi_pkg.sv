// Shared types, formats and pipeline constants of the time engine

package gi_pkg;

  // Sizes
  localparam int unsigned NumPorts = 8;
  localparam int unsigned PortW = 3;
  localparam int unsigned DataW = 64;
  localparam int unsigned KeepW = DataW / 8;
  localparam int unsigned NumDomains = 4;
  localparam int unsigned DomainIdxW = 2;
  localparam int unsigned CycleW = 8;
  localparam int unsigned SubnsW = 10;
  localparam int unsigned HistoryDepth = 16;
  localparam int unsigned HistoryIdxW = 4;

  // Time formats
  localparam int unsigned SecW = 48;
  localparam int unsigned NsW = 32;
  localparam int unsigned PhcNsW = 30;
  localparam int unsigned PhcFracW = 32;
  localparam int unsigned TsFracW = 16;
  localparam int unsigned EpochW = 2;
  localparam int unsigned FrtW = 64;
  localparam int unsigned FrtCountW = 80;
  localparam int unsigned CfW = 64;
  localparam int unsigned RrW = 42;
  localparam int unsigned RrFracW = 40;
  localparam int unsigned LinkDelayW = 32;
  localparam int unsigned CalW = 32;
  localparam int unsigned FreqW = 32;
  localparam int unsigned SlewCyclesW = 32;
  localparam int unsigned PpsWidthW = 32;
  localparam int unsigned ResidenceLimitW = 40;
  localparam int unsigned NsPerSecond = 1_000_000_000;

  // Nominal increment, 40/17 ns in 2^-32 ns
  localparam logic [PhcNsW-1:0] IncNs = PhcNsW'(2);
  localparam logic [PhcFracW-1:0] IncFrac = 32'h5A5A_5A5A;
  localparam logic [FrtCountW-1:0] FrtInc = {46'd0, 2'd2, 32'h5A5A_5A5A};

  // PTP
  localparam int unsigned SeqIdW = 16;
  localparam int unsigned PortIdW = 80;
  localparam int unsigned FlagsW = 16;
  localparam int unsigned DomainNumW = 8;
  localparam int unsigned MsgTypeW = 4;
  localparam int unsigned BodyTsW = 80;

  // Tracker
  localparam int unsigned TrkEntries = 256;
  localparam int unsigned TrkIdxW = 8;
  // One allocation per cycle at most, and no copy acts more than about 7.15 million cycles after
  // its allocation (a Sync copy stores nothing past 2^24 ns of residence plus 2^31 units of
  // asymmetry, and a Follow_Up copy is cut off by its age), which is below 2^23. A generation
  // therefore cannot come round while a copy that holds it can still act.
  localparam int unsigned TrkGenW = 23;
  localparam int unsigned TrkHashW = 8;
  localparam int unsigned TrkAgeW = 16;
  localparam int unsigned TrkAgeTickCycles = 256;
  localparam int unsigned TrkReadLatency = 2;
  localparam int unsigned TrkCountW = 9;

  // Peer delay and servo
  localparam int unsigned MacAddrW = 48;
  localparam int unsigned Ipv4AddrW = 32;
  localparam int unsigned ClockIdW = 64;
  localparam int unsigned IntervalW = 32;
  localparam int unsigned AvgShiftW = 4;
  localparam int unsigned WindowW = 8;
  localparam int unsigned GainW = 32;
  localparam int unsigned GainFracW = 16;
  localparam int unsigned ThresholdW = 32;
  localparam int unsigned ServoOffsetW = 32;
  localparam int unsigned RunW = 8;
  localparam int unsigned EventCountW = 4;

  // Pipeline depths and the transmit ready latency derived from them
  localparam int unsigned RtcLatency = 8;
  localparam int unsigned PatchLatency = 6;
  localparam int unsigned PatchCfStage = 2;
  localparam int unsigned EarliestCfBeat = 2;
  localparam int unsigned ArbWaitMax = NumPorts - 1;
  // The MAC grant is registered at the port, and a correction request leaves with its start of
  // frame in the cycle after the grant
  localparam int unsigned GrantCycles = 1;
  localparam int unsigned ReturnCycles = 1;
  localparam int unsigned TxReadyLatency = GrantCycles + ArbWaitMax + RtcLatency + ReturnCycles
                                         + (PatchLatency - EarliestCfBeat - PatchCfStage);
  localparam int unsigned RtcRequestSpacing = NumPorts;

  // Wire accounting at 25 Gb/s, in 2^-16 ns, rounded so that the reservation is never short
  localparam int unsigned WireByteTime = 20972;
  localparam int unsigned WireCycleTime = 154202;
  localparam int unsigned WireGapBytes = 20;
  localparam int unsigned WireTimeW = 32;

  typedef enum logic [MsgTypeW-1:0] {
    MsgSync = 4'h0,
    MsgDelayReq = 4'h1,
    MsgPdelayReq = 4'h2,
    MsgPdelayResp = 4'h3,
    MsgFollowUp = 4'h8,
    MsgDelayResp = 4'h9,
    MsgPdelayRespFollowUp = 4'hA,
    MsgAnnounce = 4'hB,
    MsgSignaling = 4'hC,
    MsgManagement = 4'hD
  } gi_msg_e;

  typedef enum logic [2:0] {
    ClassNonPtp = 3'd0,
    ClassPtp = 3'd1,
    ClassUnknownDomain = 3'd2,
    ClassTruncated = 3'd3,
    ClassMalformed = 3'd4,
    ClassMacError = 3'd5,
    ClassFcsError = 3'd6,
    ClassOverflow = 3'd7
  } gi_class_e;

  typedef enum logic {
    ActForward = 1'b0,
    ActDiscard = 1'b1
  } gi_action_e;

  typedef enum logic [1:0] {
    RtcOneStep = 2'd0,
    RtcResidence = 2'd1,
    RtcTurnaround = 2'd2
  } gi_rtc_kind_e;

  typedef enum logic [1:0] {
    PatchPass = 2'd0,
    PatchCorrect = 2'd1,
    PatchFollowUp = 2'd2,
    PatchPoison = 2'd3
  } gi_patch_op_e;

  // Stream beat, lane 0 first
  typedef struct packed {
    logic [DataW-1:0] data;
    logic [KeepW-1:0] keep;
    logic last;
  } gi_beat_t;

  // Start-of-frame tag from the MAC receiver
  typedef struct packed {
    logic [CycleW-1:0] cycle;
    logic [SubnsW-1:0] subns;
  } gi_sof_tag_t;

  // PHC time and timestamps
  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [PhcNsW-1:0] ns;
    logic [PhcFracW-1:0] frac;
  } gi_phc_time_t;

  typedef struct packed {
    logic [SecW-1:0] sec;
    logic [NsW-1:0] ns;
    logic [TsFracW-1:0] frac;
    logic [EpochW-1:0] epoch;
  } gi_ts_t;

  typedef struct packed {
    logic [TrkGenW-1:0] gen;
    logic [TrkIdxW-1:0] index;
  } gi_handle_t;

  // Published time history, index 0 is the current published cycle
  typedef struct packed {
    logic [CycleW-1:0] cycle;
    logic [HistoryDepth-1:0][FrtW-1:0] frt;
    logic [HistoryDepth-1:0][$bits(gi_ts_t)-1:0] phc;
  } gi_time_hist_t;

  // Header walk result, shared by ingress and egress
  typedef struct packed {
    logic done;
    logic ptp;
    logic udp;
    logic event_port;
    logic [1:0] vlan_tags;
    logic [7:0] ptp_offset;
    logic [7:0] udp_csum_offset;
    logic ip_error;
    logic truncated;
  } gi_hdr_info_t;

  // In-band ingress record, valid with the last beat toward the fabric
  typedef struct packed {
    gi_class_e cls;
    logic [MsgTypeW-1:0] msg_type;
    logic udp;
    logic [DomainIdxW-1:0] domain_idx;
    logic two_step;
    logic [PortW-1:0] port;
    logic stamp_valid;
    logic [FrtW-1:0] stamp;
    logic [CfW-1:0] cf_in;
    logic [RrW-1:0] rr;
    logic [LinkDelayW-1:0] link_delay;
    gi_action_e action;
    logic handle_valid;
    gi_handle_t handle;
  } gi_ing_rec_t;

  // Egress metadata, valid with the first beat from the fabric
  typedef struct packed {
    gi_ing_rec_t rec;
    logic [NumPorts-1:0] dest_mask;
  } gi_egr_meta_t;

  // Event record of every PTP frame, for the tracker, peer delay and servo
  typedef struct packed {
    gi_class_e cls;
    logic [MsgTypeW-1:0] msg_type;
    logic udp;
    logic [DomainNumW-1:0] domain_num;
    logic domain_known;
    logic [DomainIdxW-1:0] domain_idx;
    logic [FlagsW-1:0] flags;
    logic [SeqIdW-1:0] seq_id;
    logic [PortIdW-1:0] src_port_id;
    logic [PortIdW-1:0] req_port_id;
    logic [CfW-1:0] cf;
    logic [BodyTsW-1:0] body_ts;
    logic stamp_valid;
    gi_ts_t phc_stamp;
    logic [FrtW-1:0] frt_stamp;
  } gi_evt_rec_t;

  // Correction pipeline
  typedef struct packed {
    gi_rtc_kind_e kind;
    logic in_stamp_valid;
    logic [FrtW-1:0] in_stamp;
    logic [FrtW-1:0] eg_stamp;
    logic [CfW-1:0] cf_in;
    logic [RrW-1:0] rr;
    logic [LinkDelayW-1:0] link_delay;
  } gi_rtc_req_t;

  typedef struct packed {
    logic [PortW-1:0] port;
    gi_rtc_kind_e kind;
    logic poison;
    logic saturated;
    logic [CfW-1:0] value;
  } gi_rtc_rsp_t;

  // Egress to rewriter, one control word with every beat. The masks select lanes of this beat.
  // cf_lane is the lane of correctionField byte 0 modulo 8, fcs_lane that of FCS byte 0 modulo 4.
  typedef struct packed {
    gi_patch_op_e op;
    logic rtc_pending;
    logic saturated;
    logic [KeepW-1:0] cf_mask;
    logic [$clog2(KeepW)-1:0] cf_lane;
    logic [KeepW-1:0] csum_mask;
    logic [KeepW-1:0] fcs_mask;
    logic [1:0] fcs_lane;
    logic [CfW-1:0] cf_value;
  } gi_patch_ctl_t;

  // Tracker interfaces, answered by the tracker
  typedef enum logic [1:0] {
    TrkAlloc  = 2'd0,
    TrkLookup = 2'd1
  } gi_trk_op_e;

  typedef struct packed {
    logic kind;
    logic [DomainNumW-1:0] domain_num;
    logic [PortW-1:0] port;
    logic [PortIdW-1:0] src_port_id;
    logic [SeqIdW-1:0] seq_id;
  } gi_trk_key_t;

  typedef struct packed {
    gi_trk_op_e  op;
    gi_trk_key_t key;
  } gi_trk_req_t;

  typedef struct packed {
    logic handle_valid;
    gi_handle_t handle;
  } gi_trk_rsp_t;

  // Operations of one egress port on its own residence slots
  typedef enum logic [1:0] {
    TrkEgrStamp   = 2'd0,
    TrkEgrRead    = 2'd1,
    TrkEgrRelease = 2'd2
  } gi_trk_egr_op_e;

  typedef struct packed {
    gi_trk_egr_op_e op;
    gi_handle_t handle;
    logic [NumPorts-1:0] dest_mask;
    logic [CfW-1:0] residence;
  } gi_trk_egr_t;

  // Answer to a slot read, TrkReadLatency cycles after it
  typedef struct packed {
    logic hit;
    logic [CfW-1:0] residence;
  } gi_trk_slot_t;

  // Locally generated frame from peer delay, valid with its first beat
  typedef struct packed {
    logic udp;
    logic turnaround;
    logic [FrtW-1:0] in_stamp;
    logic [CfW-1:0] cf_in;
    logic report_stamp;
  } gi_gen_meta_t;

  // Egress stamp of a generated frame, or word that it was discarded
  typedef struct packed {
    logic sent;
    logic [FrtW-1:0] stamp;
  } gi_stamp_report_t;

  // Measurements of peer delay, per port
  typedef struct packed {
    logic link_delay_valid;
    logic [LinkDelayW-1:0] link_delay;
    logic nrr_valid;
    logic [RrW-1:0] nrr;
  } gi_pdly_status_t;

  // Servo state and measured rate ratios
  typedef struct packed {
    logic [NumDomains-1:0] rr_valid;
    logic [NumDomains-1:0][RrW-1:0] rr;
    logic [FreqW-1:0] freq_word;
    logic [ServoOffsetW-1:0] offset;
  } gi_servo_status_t;

  // PHC step commanded by the servo
  typedef struct packed {
    logic valid;
    logic [SecW-1:0] sec;
    logic [PhcNsW-1:0] ns;
  } gi_servo_step_t;

  // PHC commands from the registers
  typedef struct packed {
    logic step;
    logic [SecW-1:0] step_sec;
    logic [PhcNsW-1:0] step_ns;
    logic slew;
    logic [FreqW-1:0] slew_word;
    logic [SlewCyclesW-1:0] slew_cycles;
  } gi_phc_cmd_t;

  typedef struct packed {
    gi_phc_time_t time_now;
    logic [EpochW-1:0] epoch;
    logic [FrtW-1:0] frt_now;
    logic [SlewCyclesW-1:0] slew_remaining;
    logic pps;
    logic [1:0] capture_valid;
    logic [1:0][$bits(gi_ts_t)-1:0] capture;
  } gi_phc_status_t;

  // Configuration
  // link_delay and rr are the values in force, register or measured
  typedef struct packed {
    logic p2p;
    logic two_step_responder;
    logic [CalW-1:0] rx_latency;
    logic [CalW-1:0] tx_latency;
    logic [CalW-1:0] asymmetry;
    logic [LinkDelayW-1:0] link_delay;
    logic pdly_enable;
    logic pdly_udp;
    logic [AvgShiftW-1:0] pdly_avg_shift;
    logic [WindowW-1:0] pdly_window;
    logic [IntervalW-1:0] pdly_interval;
    logic [IntervalW-1:0] pdly_timeout;
    logic [MacAddrW-1:0] mac_addr;
  } gi_port_cfg_t;

  typedef struct packed {
    logic valid;
    logic [DomainNumW-1:0] number;
    logic [RrW-1:0] rr;
    logic [PortW-1:0] upstream_port;
    logic [WindowW-1:0] rr_window;
  } gi_domain_cfg_t;

  typedef struct packed {
    logic [FreqW-1:0] freq_word;
    logic [PpsWidthW-1:0] pps_width;
  } gi_phc_cfg_t;

  typedef struct packed {logic [TrkAgeW-1:0] age_limit;} gi_trk_cfg_t;

  typedef struct packed {
    logic enable;
    logic [DomainIdxW-1:0] domain;
    logic path_delay_register;
    logic [LinkDelayW-1:0] path_delay;
    logic [GainW-1:0] ka;
    logic [GainW-1:0] kb;
    logic [FreqW-1:0] freq_limit;
    logic [ThresholdW-1:0] outlier_threshold;
    logic [RunW-1:0] outlier_run;
    logic [ThresholdW-1:0] step_threshold;
  } gi_servo_cfg_t;

  typedef struct packed {
    logic [ClockIdW-1:0]  clock_id;
    logic [Ipv4AddrW-1:0] ipv4_addr;
  } gi_node_cfg_t;

  typedef struct packed {
    gi_port_cfg_t [NumPorts-1:0] port;
    gi_domain_cfg_t [NumDomains-1:0] domain;
    gi_phc_cfg_t phc;
    gi_trk_cfg_t trk;
    gi_servo_cfg_t servo;
    gi_node_cfg_t node;
  } gi_cfg_t;

  // Counter events, one pulse per occurrence
  typedef struct packed {
    logic ptp_frame;
    logic truncated;
    logic malformed;
    logic mac_error;
    logic fcs_error;
    logic unknown_domain;
    logic overflow;
    logic stamp_missing;
  } gi_parse_cnt_t;

  typedef struct packed {
    logic launched;
    logic link_down_discard;
    logic fabric_underrun;
    logic header_mismatch;
    logic metadata_missing;
    logic two_step_unhandled;
    logic follow_up_dropped;
  } gi_egress_cnt_t;

  typedef struct packed {
    logic req_sent;
    logic resp_sent;
    logic exchange_done;
    logic timeout;
    logic discarded;
    logic evt_overflow;
  } gi_pdly_cnt_t;

  typedef struct packed {
    logic alloc;
    logic refused_full;
    logic refused_collision;
    logic ambiguous;
    logic lookup_hit;
    logic lookup_miss;
    logic [EventCountW-1:0] stale;
    logic [EventCountW-1:0] retired;
    logic aged;
  } gi_trk_cnt_t;

  typedef struct packed {
    logic sample;
    logic outlier;
    logic step;
    logic pair_discarded;
    logic clamped;
    logic [EventCountW-1:0] evt_overflow;
  } gi_servo_cnt_t;

  typedef struct packed {
    logic corrected;
    logic poisoned;
    logic saturated;
  } gi_patch_cnt_t;

  // Bytes held by the valid lanes of a beat
  function automatic logic [$clog2(KeepW+1)-1:0] keep_bytes(input logic [KeepW-1:0] keep);
    logic [$clog2(KeepW+1)-1:0] total;
    total = '0;
    for (int lane = 0; lane < KeepW; lane++) begin
      total = total + ($clog2(KeepW + 1))'(keep[lane]);
    end
    return total;
  endfunction

  // Shortest messageLength of each messageType, 0 for a type the engine does not know
  function automatic logic [7:0] ptp_min_length(input logic [MsgTypeW-1:0] msg_type);
    case (msg_type)
      MsgSync, MsgDelayReq, MsgFollowUp, MsgSignaling: return 8'd44;
      MsgManagement: return 8'd48;
      MsgDelayResp, MsgPdelayReq, MsgPdelayResp, MsgPdelayRespFollowUp: return 8'd54;
      MsgAnnounce: return 8'd64;
      default: return 8'd0;
    endcase
  endfunction

  // Widest vector that onehot_index takes. Narrower vectors are widened with zeros by the caller.
  localparam int unsigned OneHotW = 256;
  localparam int unsigned OneHotIndexW = $clog2(OneHotW);

  // Positions whose number has a given bit set, one mask per bit of the number
  function automatic logic [OneHotIndexW-1:0][OneHotW-1:0] onehot_masks();
    logic [OneHotIndexW-1:0][OneHotW-1:0] masks;
    for (int unsigned index_bit = 0; index_bit < OneHotIndexW; index_bit++) begin
      for (int unsigned bit_index = 0; bit_index < OneHotW; bit_index++) begin
        masks[index_bit][bit_index] = bit_index[index_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [OneHotIndexW-1:0][OneHotW-1:0] OneHotMasks = onehot_masks();

  // Position of the set bit of a one-hot vector, 0 for none. Each bit of the position is an OR
  // over a mask, which also keeps simulation to a few vector operations.
  function automatic int unsigned onehot_index(input logic [OneHotW-1:0] onehot);
    int unsigned position;
    position = 0;
    for (int unsigned index_bit = 0; index_bit < OneHotIndexW; index_bit++) begin
      if (|(onehot & OneHotMasks[index_bit])) begin
        position = position | (32'd1 << index_bit);
      end
    end
    return position;
  endfunction

endpackage
