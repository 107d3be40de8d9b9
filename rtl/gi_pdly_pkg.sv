// Types and constants shared by the peer delay modules

package gi_pdly_pkg;

  import gi_pkg::*;

  // Timestamp split into seconds and nanoseconds
  localparam int unsigned SplitSecW = 19;
  localparam int unsigned SplitNsW = 30;
  localparam logic [SplitNsW-1:0] Billion = SplitNsW'(NsPerSecond);

  // ceil(2^78 / 10^9): for any 48-bit count of nanoseconds N, floor(N * Recip / 2^78) = floor(N / 10^9)
  localparam int unsigned RecipShift = 78;
  localparam int unsigned RecipW = 49;
  localparam logic [RecipW-1:0] Recip = 49'h1_12E0_BE82_6D6A;

  // Generated frames
  localparam int unsigned PtpMessageBytes = 54;
  localparam int unsigned L2DataBytes = 14 + PtpMessageBytes;
  localparam int unsigned UdpDataBytes = 14 + 20 + 8 + PtpMessageBytes;
  localparam int unsigned FrameFcsBytes = 4;
  localparam int unsigned MaxFrameBytes = UdpDataBytes + FrameFcsBytes;
  localparam int unsigned MaxFrameBeats = (MaxFrameBytes + KeepW - 1) / KeepW;
  localparam int unsigned BeatIndexW = $clog2(MaxFrameBeats);

  typedef enum logic [1:0] {
    FrameRequest  = 2'd0,
    FrameResponse = 2'd1,
    FrameFollowUp = 2'd2
  } gi_pdly_frame_e;

  // Fields of one generated PTP message
  typedef struct packed {
    logic [MsgTypeW-1:0] msg_type;
    logic two_step;
    logic udp;
    logic [DomainNumW-1:0] domain_num;
    logic [SeqIdW-1:0] seq_id;
    logic [CfW-1:0] cf;
    logic [BodyTsW-1:0] body_ts;
    logic [PortIdW-1:0] req_port_id;
  } gi_pdly_frame_t;

  // Pdelay_Req held by the responder
  typedef struct packed {
    logic udp;
    logic [DomainNumW-1:0] domain_num;
    logic [SeqIdW-1:0] seq_id;
    logic [PortIdW-1:0] requester;
    logic [CfW-1:0] cf;
    logic [FrtW-1:0] t2;
  } gi_pdly_req_t;

  // Completed exchange waiting for the arithmetic engine. t2 and t3 are the received
  // timestamps, seconds above nanoseconds.
  typedef struct packed {
    logic two_step;
    logic [FrtW-1:0] t1;
    logic [FrtW-1:0] t4;
    logic [CfW-1:0] cf_resp;
    logic [CfW-1:0] cf_follow_up;
    logic [BodyTsW-1:0] t2;
    logic [BodyTsW-1:0] t3;
    logic [PortIdW-1:0] responder;
  } gi_pdly_sample_t;

  // First exchange of a neighborRateRatio window. The responder's time is t3 plus cf, the
  // correctionField of its Pdelay_Resp_Follow_Up.
  typedef struct packed {
    logic valid;
    logic [PortIdW-1:0] responder;
    logic [BodyTsW-1:0] t3;
    logic [CfW-1:0] cf;
    logic [FrtW-1:0] t4;
    logic [WindowW-1:0] count;
  } gi_pdly_anchor_t;

  typedef struct packed {
    logic [SplitSecW-1:0] sec;
    logic [SplitNsW-1:0]  ns;
  } gi_pdly_split_t;

endpackage
