// Egress front end of one port. A one-beat hold register launches every beat into a granted
// MAC slot while the beat behind it is already known, which locates an FCS that straddles two
// beats, and a short queue behind it keeps taking the frame from the fabric while slots are
// withheld, so the header walk reaches the fifth beat past a launched beat within four cycles.
// A start of frame waits for the wire accounting and, for a correctable frame, sends one
// request to the correction pipeline. The last stage of a fixed delay line checks the header
// walk against the metadata and builds the rewriter's control word for each beat.

module gi_egress
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type meta_t = gi_egr_meta_t,
  parameter type rtc_req_t = gi_rtc_req_t,
  parameter type ctl_t = gi_patch_ctl_t
) (
  input  logic                clk,
  input  logic                rst_n,
  input  gi_cfg_t             cfg,
  input  logic                link_up,
  input  logic [FrtW-1:0]     frt_lead,

  // Fabric egress
  input  logic                fab_valid,
  input  beat_t               fab_beat,
  input  logic                fab_meta_valid,
  input  meta_t               fab_meta,
  output logic                fab_ready,

  // Generated frames
  input  logic                gen_valid,
  input  beat_t               gen_beat,
  input  gi_gen_meta_t        gen_meta,
  output logic                gen_ready,
  output logic                stamp_report_valid,
  output gi_stamp_report_t    stamp_report,

  // MAC transmit slot grants
  input  logic                mac_ready,
  input  logic [SubnsW-1:0]   mac_slot_subns,

  // Correction requests
  output logic                rtc_req_valid,
  output rtc_req_t            rtc_req,
  input  logic                rtc_grant,

  // Tracker copy reports
  output logic                trk_egr_valid,
  output gi_trk_egr_t         trk_egr,
  input  logic                trk_slot_valid,
  input  gi_trk_slot_t        trk_slot,

  // Delay line toward the rewriter
  output logic                dl_valid,
  output beat_t               dl_beat,
  output logic                ctl_valid,
  output ctl_t                ctl,

  output gi_egress_cnt_t      cnt
);

  localparam int unsigned LineStages = TxReadyLatency - PatchLatency - 1;
  localparam int unsigned TagW = 4;
  localparam int unsigned Tags = 2 ** TagW;
  localparam int unsigned LaneW = $clog2(KeepW);
  localparam int unsigned ByteCountW = $clog2(KeepW + 1);
  localparam int unsigned OffsetW = 8;
  localparam int unsigned BeatIndexW = OffsetW - LaneW + 1;
  localparam int unsigned SpacingW = $clog2(RtcRequestSpacing);
  localparam int unsigned WaitW = $clog2(ArbWaitMax + 2);
  localparam int unsigned SubnsShift = 8;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned FcsLaneW = $clog2(FcsBytes);
  localparam int unsigned PtpHeaderBytes = 34;
  localparam int unsigned PtpVersion = 2;
  localparam int unsigned LengthW = 16;
  localparam int unsigned AheadDepth = 4;
  localparam int unsigned ChecksumBytes = 2;
  localparam int unsigned StampHalfW = FrtW / 2;
  localparam int unsigned StampCarryW = 2;
  localparam int unsigned StampLowW = StampHalfW + StampCarryW;
  localparam int unsigned StampCarries = 3;
  localparam logic [WireTimeW-1:0] CycleTime = WireCycleTime;
  localparam logic signed [WireTimeW-1:0] WireFloor = -(2 ** (WireTimeW - 2));
  localparam int unsigned WireNetEntries = KeepW + WireGapBytes + 1;

  // Wire time of a number of bytes less one cycle
  typedef logic signed [WireNetEntries-1:0][WireTimeW-1:0] wire_net_table_t;

  function automatic wire_net_table_t wire_net_table();
    for (int count = 0; count < WireNetEntries; count++) begin
      wire_net_table[count] = $signed(count * WireByteTime - WireCycleTime);
    end
  endfunction

  localparam wire_net_table_t WireNet = wire_net_table();

  typedef logic [KeepW-1:0][7:0] lanes_t;

  typedef enum logic [1:0] {
    CheckPending,
    CheckPassed,
    CheckFailed
  } check_e;

  // Per-frame record, from first beat to the tail of the delay line
  typedef struct packed {
    logic correct;
    logic udp;
    logic underrun;
    logic walk_done;
    logic walk_ptp;
    logic walk_udp;
    logic [OffsetW-1:0] ptp_offset;
    logic [OffsetW-1:0] csum_offset;
    logic head_ok;
    logic length_ok;
    logic long_enough;
  } frame_t;

  // Beat waiting behind the hold register
  typedef struct packed {
    beat_t beat;
    logic [TagW-1:0] tag;
  } ahead_t;

  // One delay line stage
  typedef struct packed {
    beat_t beat;
    logic first;
    logic [TagW-1:0] tag;
    logic [KeepW-1:0] fcs_mask;
    logic [FcsLaneW-1:0] fcs_lane;
  } line_t;

  // Lanes at or above a lane index
  function automatic logic [KeepW-1:0] lanes_from(input logic [LaneW-1:0] lane);
    return {KeepW{1'b1}} << lane;
  endfunction

  // Smallest messageLength of each messageType, one bit wider than the field so that an
  // unknown type is never long enough
  function automatic logic [LengthW:0] min_length(input logic [MsgTypeW-1:0] msg_type);
    logic [7:0] shortest;
    shortest = ptp_min_length(msg_type);
    return (shortest == '0) ? {1'b1, LengthW'(0)} : (LengthW + 1)'(shortest);
  endfunction

  // Wire time of a beat, with the gap behind a last beat, less one cycle. A table of
  // constants, so no multiplier sits behind the fabric inputs.
  function automatic logic signed [WireTimeW-1:0] beat_wire_net(input logic [ByteCountW-1:0] bytes, input logic last);
    beat_wire_net = '0;
    for (int count = 0; count <= KeepW; count++) begin
      if (bytes == ByteCountW'(count)) begin
        if (last) begin
          beat_wire_net = WireNet[count+WireGapBytes];
        end else begin
          beat_wire_net = WireNet[count];
        end
      end
    end
  endfunction

  // Wire time left after this cycle. Inside a frame the count may go negative but stops at a
  // floor, and between frames it stops at zero.
  function automatic logic signed [WireTimeW-1:0] wire_limit(input logic signed [WireTimeW-1:0] value,
                                                             input logic continues);
    wire_limit = value;
    if (value < WireFloor) begin
      wire_limit = WireFloor;
    end
    if (!continues && (value < 0)) begin
      wire_limit = '0;
    end
  endfunction

  // Out of reset
  logic running;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Metadata decode
  gi_ing_rec_t fab_rec;
  logic fab_ptp;
  logic fab_one_step;
  logic fab_two_step;
  logic fab_correct;

  assign fab_rec     = fab_meta.rec;
  assign fab_ptp     = fab_meta_valid && (fab_rec.cls == ClassPtp);
  assign fab_correct = fab_ptp && (fab_rec.action == ActForward) && fab_one_step;

  always_comb begin
    fab_one_step = 1'b0;
    fab_two_step = 1'b0;
    case (fab_rec.msg_type)
      MsgSync: begin
        fab_one_step = !fab_rec.two_step;
        fab_two_step = fab_rec.two_step;
      end
      MsgDelayReq, MsgPdelayReq: fab_one_step = 1'b1;
      MsgPdelayResp: begin
        fab_one_step = !fab_rec.two_step;
        fab_two_step = fab_rec.two_step;
      end
      MsgFollowUp, MsgPdelayRespFollowUp: fab_two_step = 1'b1;
      default: ;
    endcase
  end

  // Hold register, look-ahead queue and the frame waiting to start
  logic synced;
  logic accept_open;
  logic dropping;
  logic hold_valid;
  beat_t hold_beat;
  logic [TagW-1:0] hold_tag;
  logic signed [WireTimeW-1:0] hold_wire_net;
  logic [ByteCountW-1:0] hold_bytes;
  logic [BeatIndexW-1:0] hold_index;
  logic sending;
  logic [TagW-1:0] accept_tag;

  logic pend_correct;
  logic pend_two_step;
  gi_ing_rec_t pend_rec;

  logic ahead_push;
  logic ahead_pop;
  logic ahead_full;
  logic ahead_empty;
  ahead_t ahead_head;
  logic [$clog2(AheadDepth+1)-1:0] ahead_count;
  ahead_t ahead_in;

  // Launch decision
  logic hold_first;
  logic [WireTimeW-1:0] slot_time;
  logic signed [WireTimeW-1:0] wire_busy;
  logic [SpacingW-1:0] spacing;
  logic wire_free;
  logic spacing_free;
  logic start;
  logic discard;
  logic drop;
  logic launch;

  assign hold_first   = hold_valid && !sending && !dropping;
  assign slot_time    = WireTimeW'({mac_slot_subns, SubnsShift'(0)});
  assign wire_free    = $signed(slot_time) >= wire_busy;
  assign spacing_free = !pend_correct || (spacing == '0);
  assign start        = hold_first && link_up && mac_ready && wire_free && spacing_free;
  assign discard      = hold_first && !link_up;
  assign drop         = dropping && hold_valid;
  assign launch       = start || (sending && hold_valid && mac_ready);

  // Beat behind the hold register
  logic  next_valid;
  beat_t next_beat;

  assign next_valid = !ahead_empty || fab_valid;
  assign next_beat  = ahead_empty ? fab_beat : ahead_head.beat;

  // Fabric side. A first beat waits for an empty queue and goes straight into the hold
  // register, which keeps the queue to the rest of the frame being held.
  logic accept;
  logic accept_first;
  logic walk_take;
  logic store_direct;
  logic hold_load;
  logic hold_free;
  logic first_room;
  logic next_room;
  logic fab_gap;
  logic [TagW-1:0] beat_tag;

  assign hold_free     = !hold_valid || launch || discard || drop;
  assign first_room    = hold_free && ahead_empty;
  assign next_room     = hold_free || !ahead_full;
  assign fab_ready     = running && (!synced || (accept_open ? next_room : first_room));
  assign accept        = fab_valid && fab_ready;
  assign walk_take     = accept && (synced || fab_meta_valid);
  assign accept_first  = !accept_open;
  assign beat_tag      = accept_first ? accept_tag + 1'b1 : accept_tag;
  assign store_direct  = walk_take && ahead_empty && hold_free;
  assign ahead_push    = walk_take && !store_direct;
  assign ahead_pop     = hold_free && !ahead_empty;
  assign hold_load     = store_direct || ahead_pop;

  // Ready cycle inside a frame without a beat
  assign fab_gap       = synced && accept_open && fab_ready && !fab_valid;

  assign ahead_in.beat = fab_beat;
  assign ahead_in.tag  = beat_tag;

  gi_fifo #(
    .T    (ahead_t),
    .Depth(AheadDepth)
  ) u_ahead (
    .clk  (clk),
    .rst_n(rst_n),
    .push (ahead_push),
    .wdata(ahead_in),
    .full (ahead_full),
    .pop  (ahead_pop),
    .rdata(ahead_head),
    .empty(ahead_empty),
    .count(ahead_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced      <= 1'b0;
      accept_open <= 1'b0;
      accept_tag  <= '0;
      hold_valid  <= 1'b0;
      sending     <= 1'b0;
      dropping    <= 1'b0;
    end else begin
      if (accept && fab_meta_valid) begin
        synced <= 1'b1;
      end
      if (walk_take) begin
        accept_open <= !fab_beat.last;
        accept_tag  <= beat_tag;
      end

      if (hold_load) begin
        hold_valid <= 1'b1;
      end else if (hold_free) begin
        hold_valid <= 1'b0;
      end

      if (launch) begin
        sending <= !hold_beat.last;
      end

      // A discarded frame leaves the hold register one beat per cycle
      if (discard || drop) begin
        dropping <= !hold_beat.last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      hold_beat     <= next_beat;
      hold_tag      <= ahead_empty ? beat_tag : ahead_head.tag;
      hold_bytes    <= keep_bytes(next_beat.keep);
      hold_wire_net <= beat_wire_net(keep_bytes(next_beat.keep), next_beat.last);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_index <= '0;
    end else if (store_direct && accept_first) begin
      hold_index <= '0;
    end else if (hold_load && (hold_index != '1)) begin
      hold_index <= hold_index + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_correct  <= 1'b0;
      pend_two_step <= 1'b0;
    end else if (walk_take && accept_first) begin
      pend_correct  <= fab_correct;
      pend_two_step <= fab_ptp && fab_two_step;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_take && accept_first) begin
      pend_rec <= fab_rec;
    end
  end

  // Wire accounting, in 2^-16 ns from the start of the slot granted now. Inside a frame the
  // count may go negative, because the MAC paces the frame's bytes from its start of frame and
  // a grant gap must not push the next start back. The three outcomes are formed side by side,
  // so the grant inputs only select among them.
  logic signed [WireTimeW-1:0] wire_on_start;
  logic signed [WireTimeW-1:0] wire_on_launch;
  logic signed [WireTimeW-1:0] wire_on_idle;
  logic signed [WireTimeW-1:0] wire_next;

  assign wire_on_start  = wire_limit($signed(slot_time) + hold_wire_net, !hold_beat.last);
  assign wire_on_launch = wire_limit(wire_busy + hold_wire_net, !hold_beat.last);
  assign wire_on_idle   = wire_limit(wire_busy - $signed(CycleTime), sending);

  always_comb begin
    if (start) begin
      wire_next = wire_on_start;
    end else if (launch) begin
      wire_next = wire_on_launch;
    end else begin
      wire_next = wire_on_idle;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_busy <= '0;
    end else begin
      wire_busy <= wire_next;
    end
  end

  // Correction request. The stamp is added in two halves, and the upper half of the lead time
  // is prepared for every carry the lower half can give, which keeps the grant inputs off a
  // 64-bit carry chain.
  logic request;
  logic [StampLowW-1:0] stamp_low;
  logic [StampCarries-1:0][StampHalfW-1:0] stamp_high;
  logic [FrtW-1:0] egress_stamp;
  logic [WaitW-1:0] request_wait;

  assign request = start && pend_correct;
  assign stamp_low = StampLowW'(frt_lead[StampHalfW-1:0]) + StampLowW'(slot_time)
                   + StampLowW'(cfg.port[PortIndex].tx_latency);

  for (genvar carry = 0; carry < StampCarries; carry++) begin : g_stamp_high
    assign stamp_high[carry] = frt_lead[FrtW-1:StampHalfW] + StampHalfW'(carry);
  end

  assign egress_stamp = {stamp_high[stamp_low[StampHalfW+:StampCarryW]], stamp_low[StampHalfW-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtc_req_valid <= 1'b0;
      spacing       <= '0;
      request_wait  <= '0;
    end else begin
      if (request) begin
        rtc_req_valid <= 1'b1;
      end else if (rtc_grant) begin
        rtc_req_valid <= 1'b0;
      end

      if (request) begin
        spacing <= SpacingW'(RtcRequestSpacing - 1);
      end else if (spacing != '0) begin
        spacing <= spacing - 1'b1;
      end

      if (rtc_req_valid && !rtc_grant) begin
        request_wait <= request_wait + 1'b1;
      end else begin
        request_wait <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      rtc_req.kind           <= RtcOneStep;
      rtc_req.in_stamp_valid <= pend_rec.stamp_valid;
      rtc_req.in_stamp       <= pend_rec.stamp;
      rtc_req.eg_stamp       <= egress_stamp;
      rtc_req.cf_in          <= pend_rec.cf_in;
      rtc_req.rr             <= pend_rec.rr;
      rtc_req.link_delay     <= pend_rec.link_delay;
    end
  end

  // Header walk over every beat taken from the fabric
  gi_hdr_info_t walk;

  gi_hdr_walk #(
    .beat_t(beat_t)
  ) u_walk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(walk_take),
    .beat (fab_beat),
    .info (walk)
  );

  // Frame length on the fabric side with the FCS, counted like the walk so that both describe
  // the frame of accept_tag
  logic [OffsetW-1:0] fab_bytes;
  logic [OffsetW:0] fab_bytes_sum;
  logic long_enough;

  assign fab_bytes_sum = {1'b0, fab_bytes} + (OffsetW + 1)'(keep_bytes(fab_beat.keep));
  assign long_enough   = {1'b0, fab_bytes} >= {1'b0, walk.ptp_offset} + (OffsetW + 1)'(PtpHeaderBytes + FcsBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_bytes <= '0;
    end else if (walk_take) begin
      if (accept_first) begin
        fab_bytes <= OffsetW'(keep_bytes(fab_beat.keep));
      end else if (fab_bytes_sum[OffsetW]) begin
        fab_bytes <= '1;
      end else begin
        fab_bytes <= fab_bytes_sum[OffsetW-1:0];
      end
    end
  end

  // PTP header fields, read while their beat sits in the hold register. The walk has taken
  // that beat already and still describes the same frame, because the next frame cannot enter
  // before the hold register and the queue are empty.
  lanes_t hold_lanes;
  logic ptp_known;
  logic [LaneW-1:0] version_lane;
  logic [OffsetW-1:0] length_offset;
  logic head_seen;
  logic length_seen;
  logic [MsgTypeW-1:0] head_type;
  logic [3:0] head_version;
  logic [LengthW-1:0] head_length;
  logic head_ok;
  logic length_ok;

  assign hold_lanes    = lanes_t'(hold_beat.data);
  assign ptp_known     = (walk.ptp_offset != '0);
  assign version_lane  = walk.ptp_offset[LaneW-1:0] + LaneW'(1);
  assign length_offset = walk.ptp_offset + OffsetW'(2);
  assign head_seen     = hold_valid && ptp_known && (hold_index == BeatIndexW'(walk.ptp_offset[OffsetW-1:LaneW]));
  assign length_seen   = hold_valid && ptp_known && (hold_index == BeatIndexW'(length_offset[OffsetW-1:LaneW]));
  assign head_type     = hold_lanes[walk.ptp_offset[LaneW-1:0]][MsgTypeW-1:0];
  assign head_version  = hold_lanes[version_lane][3:0];
  assign head_length   = {hold_lanes[length_offset[LaneW-1:0]], hold_lanes[length_offset[LaneW-1:0]+LaneW'(1)]};
  assign head_ok       = (head_type == pend_rec.msg_type) && (head_version == 4'(PtpVersion));
  assign length_ok     = ({1'b0, head_length} >= min_length(pend_rec.msg_type));

  // Frame records. The walk result describes the frame of accept_tag one cycle after the
  // beat, and holds until the next first beat is taken.
  frame_t frames[Tags];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames <= '{default: '0};
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (walk.done && (accept_tag == TagW'(tag))) begin
          frames[tag].walk_done   <= 1'b1;
          frames[tag].walk_ptp    <= walk.ptp;
          frames[tag].walk_udp    <= walk.udp;
          frames[tag].ptp_offset  <= walk.ptp_offset;
          frames[tag].csum_offset <= walk.udp_csum_offset;
        end
        if (accept_tag == TagW'(tag)) begin
          frames[tag].long_enough <= long_enough;
        end
        if (head_seen && (hold_tag == TagW'(tag))) begin
          frames[tag].head_ok <= head_ok;
        end
        if (length_seen && (hold_tag == TagW'(tag))) begin
          frames[tag].length_ok <= length_ok;
        end
        if (fab_gap && (accept_tag == TagW'(tag))) begin
          frames[tag].underrun <= 1'b1;
        end
        if (walk_take && accept_first && (beat_tag == TagW'(tag))) begin
          frames[tag] <= '{correct: fab_correct, udp: fab_rec.udp, default: '0};
        end
      end
    end
  end

  // Lanes of the FCS in a launched beat. A last beat of fewer than four bytes leaves the
  // start of the FCS in the beat before it.
  logic [KeepW-1:0] launch_fcs_mask;
  logic [FcsLaneW-1:0] launch_fcs_lane;
  logic next_short;
  logic [ByteCountW-1:0] next_bytes;

  assign next_bytes = keep_bytes(next_beat.keep);
  assign next_short = next_valid && next_beat.last && (next_bytes < ByteCountW'(FcsBytes));

  always_comb begin
    launch_fcs_mask = '0;
    launch_fcs_lane = hold_bytes[FcsLaneW-1:0];
    if (hold_beat.last) begin
      launch_fcs_mask = hold_beat.keep & ~(hold_beat.keep >> FcsBytes);
    end else if (next_short) begin
      launch_fcs_mask = {KeepW{1'b1}} << (FcsBytes + 32'(next_bytes));
      launch_fcs_lane = next_bytes[FcsLaneW-1:0];
    end
  end

  // Delay line
  logic [LineStages:1] line_valid;
  line_t line[1:LineStages];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_valid <= '0;
    end else begin
      line_valid <= {line_valid[LineStages-1:1], launch};
    end
  end

  always_ff @(posedge clk) begin
    line[1] <= '{
        beat: hold_beat,
        first: start,
        tag: hold_tag,
        fcs_mask: launch_fcs_mask,
        fcs_lane: launch_fcs_lane
    };
    for (int stage = 2; stage <= LineStages; stage++) begin
      line[stage] <= line[stage-1];
    end
  end

  // Tail, check of the walk against the metadata and the control word
  line_t tail;
  frame_t tail_frame;
  logic [BeatIndexW-1:0] tail_index_q;
  logic [BeatIndexW-1:0] tail_index;
  check_e check_q;
  check_e check_in;
  check_e check_next;
  logic [BeatIndexW-1:0] ptp_beat;
  logic [LaneW-1:0] ptp_lane;
  logic [BeatIndexW-1:0] csum_beat;
  logic [LaneW-1:0] csum_lane;
  logic header_ok;
  logic passed;
  logic [KeepW-1:0] cf_mask;
  logic [KeepW-1:0] csum_mask;
  logic mismatch;

  assign tail = line[LineStages];
  assign tail_frame = frames[tail.tag];
  assign tail_index = tail.first ? '0 : (tail_index_q == '1) ? tail_index_q : tail_index_q + 1'b1;
  assign check_in = tail.first ? CheckPending : check_q;
  assign ptp_beat = BeatIndexW'(tail_frame.ptp_offset[OffsetW-1:LaneW]);
  assign ptp_lane = tail_frame.ptp_offset[LaneW-1:0];
  assign csum_beat = BeatIndexW'(tail_frame.csum_offset[OffsetW-1:LaneW]);
  assign csum_lane = tail_frame.csum_offset[LaneW-1:0];
  assign header_ok  = tail_frame.walk_ptp && (tail_frame.walk_udp == tail_frame.udp) && tail_frame.head_ok
                    && tail_frame.length_ok && tail_frame.long_enough;

  // The walk is settled one cycle after the beat behind the PTP header start is taken, which
  // is before that header beat reaches the tail. A frame still unsettled there fails. The
  // length is known by then as well, because the fabric has handed over the fifth beat past
  // the header beat within four cycles of its launch. Only a frame with a fabric gap can
  // still be short of its end here, and it fails too.
  always_comb begin
    check_next = check_in;
    if (tail_frame.correct && (check_in == CheckPending)) begin
      if (tail_frame.walk_done && !tail_frame.walk_ptp) begin
        check_next = CheckFailed;
      end else if (tail_frame.walk_done && (tail_index == ptp_beat)) begin
        check_next = header_ok ? CheckPassed : CheckFailed;
      end else if ((tail_frame.walk_done && (tail_index > ptp_beat)) || tail.beat.last) begin
        check_next = CheckFailed;
      end
    end
  end

  assign passed   = (check_next == CheckPassed);
  assign mismatch = line_valid[LineStages] && (check_in == CheckPending) && (check_next == CheckFailed);

  always_comb begin
    cf_mask   = '0;
    csum_mask = '0;
    if (passed && (tail_index == ptp_beat + BeatIndexW'(1))) begin
      cf_mask = lanes_from(ptp_lane);
    end else if (passed && (tail_index == ptp_beat + BeatIndexW'(2))) begin
      cf_mask = ~lanes_from(ptp_lane);
    end
    if (passed && tail_frame.walk_udp && (tail_index == csum_beat)) begin
      csum_mask = KeepW'({ChecksumBytes{1'b1}}) << csum_lane;
    end
    cf_mask   = cf_mask & tail.beat.keep;
    csum_mask = csum_mask & tail.beat.keep;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_index_q <= '0;
      check_q      <= CheckPending;
      dl_valid     <= 1'b0;
      ctl_valid    <= 1'b0;
    end else begin
      if (line_valid[LineStages]) begin
        tail_index_q <= tail_index;
        check_q      <= check_next;
      end
      dl_valid  <= line_valid[LineStages];
      ctl_valid <= line_valid[LineStages];
    end
  end

  always_ff @(posedge clk) begin
    dl_beat         <= tail.beat;
    ctl.op          <= tail_frame.underrun ? PatchPoison : (|(cf_mask | csum_mask)) ? PatchCorrect : PatchPass;
    ctl.rtc_pending <= tail_frame.correct;
    ctl.cf_mask     <= cf_mask;
    ctl.cf_lane     <= ptp_lane;
    ctl.csum_mask   <= csum_mask;
    ctl.fcs_mask    <= tail.fcs_mask;
    ctl.fcs_lane    <= tail.fcs_lane;
    ctl.cf_value    <= '0;
  end

  // Counters. A frame with fabric gaps counts once, at its start or at its first gap after it,
  // so a frame that is discarded never counts.
  logic frame_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_gap <= 1'b0;
    end else if (walk_take && accept_first) begin
      frame_gap <= 1'b0;
    end else if (fab_gap) begin
      frame_gap <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt <= '0;
    end else begin
      cnt.launched           <= start;
      cnt.link_down_discard  <= discard;
      cnt.fabric_underrun    <= (start && (frame_gap || fab_gap)) || (fab_gap && sending && !frame_gap);
      cnt.header_mismatch    <= mismatch;
      cnt.metadata_missing   <= walk_take && accept_first && !fab_meta_valid;
      cnt.two_step_unhandled <= start && pend_two_step;
    end
  end

  // Features still to come
  assign gen_ready          = 1'b0;
  assign stamp_report_valid = 1'b0;
  assign stamp_report       = '0;
  assign trk_egr_valid      = 1'b0;
  assign trk_egr            = '0;

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg, gen_valid, gen_beat, gen_meta, trk_slot_valid, trk_slot, fab_meta, walk, pend_rec, hold_bytes[ByteCountW-1:FcsLaneW], ahead_count
  };

  // A testbench that provokes an underrun on purpose defines GI_ALLOW_UNDERRUN
`ifdef GI_ALLOW_UNDERRUN
  localparam bit CheckUnderrun = 1'b0;
`else
  localparam bit CheckUnderrun = 1'b1;
`endif

`ifndef SYNTHESIS
  // Fabric contract, a beat in every ready cycle within a frame
  a_fabric_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) CheckUnderrun |-> !fab_gap);

  a_meta_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) synced && accept && fab_meta_valid |-> !accept_open);

  a_fabric_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fab_valid |-> (fab_beat.last ? (fab_beat.keep[0] && ((fab_beat.keep & (fab_beat.keep + 1'b1)) == '0))
                                                : (fab_beat.keep == '1)));

  a_fabric_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fab_valid && !fab_ready |=> fab_valid && $stable(
      {fab_beat, fab_meta_valid, fab_meta}
  ));

  a_no_ready_in_reset :
  assert property (@(posedge clk) !running |-> !fab_ready);

  // The hold register and the queue carry one frame, the one the walk describes
  a_first_beat_direct :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take && accept_first |-> store_direct);

  a_hold_frame :
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid |-> hold_tag == accept_tag);

  a_ahead_frame :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead_empty |-> hold_valid && (ahead_head.tag == hold_tag));

  a_ahead_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push |-> accept_open);

  a_wire_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !sending |-> (wire_busy >= 0) && (wire_busy < 2 ** (WireTimeW - 2)));

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_req_valid && !rtc_grant |=> rtc_req_valid);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_req_valid && !rtc_grant |=> $stable(rtc_req));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_grant |-> rtc_req_valid);

  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> !rtc_req_valid || rtc_grant);

  a_request_wait :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(request_wait) <= ArbWaitMax);

  a_egress_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   request |-> egress_stamp == frt_lead + FrtW'(slot_time) + FrtW'(cfg.port[PortIndex].tx_latency));

  a_ctl_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid == dl_valid);

  a_line_latency :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> ##(TxReadyLatency-PatchLatency) dl_valid);

  // Records stay unique while their frames are in the delay line
  function automatic int frames_in_line();
    int count;
    count = 0;
    for (int stage = 1; stage <= LineStages; stage++) begin
      count += int'(line_valid[stage] && line[stage].first);
    end
    return count;
  endfunction

  a_tags_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) frames_in_line() < Tags - 2);

  // A new tag never names a frame that still has beats in the delay line
  function automatic logic tag_in_line(input logic [TagW-1:0] tag);
    tag_in_line = 1'b0;
    for (int stage = 1; stage <= LineStages; stage++) begin
      if (line_valid[stage] && (line[stage].tag == tag)) begin
        tag_in_line = 1'b1;
      end
    end
  endfunction

  a_tag_free :
  assert property (@(posedge clk) disable iff (!rst_n) walk_take && accept_first |-> !tag_in_line(beat_tag));

  // When the PTP header beat of a frame marked for correction reaches the tail, its length
  // flag is final: the frame is long enough, or its end was written along with the flag, or
  // the fabric left a gap in it.
  logic frame_ended[Tags];

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < Tags; tag++) begin
      if (accept_tag == TagW'(tag)) begin
        frame_ended[tag] <= !accept_open;
      end
      if (walk_take && accept_first && (beat_tag == TagW'(tag))) begin
        frame_ended[tag] <= 1'b0;
      end
    end
  end

  a_length_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_valid[LineStages] && tail_frame.correct && (check_in == CheckPending) && tail_frame.walk_done
                   && tail_frame.walk_ptp && (tail_index == ptp_beat)
                   |-> tail_frame.long_enough || frame_ended[tail.tag] || tail_frame.underrun);

  // Lanes are rewritten only in a frame that holds the whole PTP header and its FCS
  a_write_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
                   line_valid[LineStages] && (|(cf_mask | csum_mask)) |-> tail_frame.long_enough);

  // Wire rule on exact times, scaled by 17 * 25 * 2^16 so that a cycle (40/17 ns), a sub-cycle
  // step (2^-8 ns) and a byte (0.32 ns) are whole numbers. It is independent of the rounded
  // accounting above, which may only start a frame later than this.
  localparam longint unsigned ScaledCycle = 40 * 25 * 65536;
  localparam longint unsigned ScaledSubns = 17 * 25 * 256;
  localparam longint unsigned ScaledByte = 8 * 17 * 65536;

  longint unsigned grant_time;
  longint unsigned frame_start_time;
  longint unsigned frame_bytes;
  longint unsigned wire_free_time;
  longint unsigned slot_cross_time;

  assign slot_cross_time = grant_time + longint'(mac_slot_subns) * ScaledSubns;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_time       <= '0;
      frame_start_time <= '0;
      frame_bytes      <= '0;
      wire_free_time   <= '0;
    end else begin
      grant_time <= grant_time + ScaledCycle;
      if (start) begin
        frame_start_time <= slot_cross_time;
      end
      if (launch) begin
        frame_bytes <= (start ? '0 : frame_bytes) + longint'(hold_bytes);
      end
      if (launch && hold_beat.last) begin
        wire_free_time <= (start ? slot_cross_time : frame_start_time)
                        + ((start ? '0 : frame_bytes) + longint'(hold_bytes) + longint'(WireGapBytes)) * ScaledByte;
      end
    end
  end

  a_wire_rule :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> slot_cross_time >= wire_free_time);
`endif

endmodule
