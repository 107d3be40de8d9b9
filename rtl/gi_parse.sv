// Ingress classifier of one port. Frames from the MAC are realigned to lane 0, walked, checked
// and stamped at one beat per cycle, then queued toward the fabric with their record on the
// last beat. The pipeline is align, R (walk and FCS remainder), W (PTP fields and FCS register)
// and X (class, record, event and tracker request), and the stamp is computed beside it in step
// with the first beat.

module gi_parse
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type rec_t = gi_ing_rec_t,
  parameter type evt_t = gi_evt_rec_t,
  parameter type trk_req_t = gi_trk_req_t,
  parameter type trk_rsp_t = gi_trk_rsp_t
) (
  input  logic          clk,
  input  logic          rst_n,
  input  gi_cfg_t       cfg,
  input  gi_time_hist_t hist,

  // MAC receive
  input  logic          rx_valid,
  input  beat_t         rx_beat,
  input  logic          rx_error,
  input  gi_sof_tag_t   rx_tag,

  // Fabric ingress
  output logic          fab_valid,
  output beat_t         fab_beat,
  input  logic          fab_ready,
  output rec_t          fab_record,

  // Event records
  output logic          evt_valid,
  output evt_t          evt,
  input  logic          evt_ready,

  // Tracker
  output logic          trk_req_valid,
  output trk_req_t      trk_req,
  input  logic          trk_req_ready,
  input  logic          trk_rsp_valid,
  input  trk_rsp_t      trk_rsp,

  output gi_parse_cnt_t cnt
);

  localparam int unsigned IndexW = 5;
  localparam int unsigned LengthW = 16;
  localparam int unsigned BeatDepth = 48;
  localparam int unsigned RecordDepth = BeatDepth / 8;
  localparam int unsigned EventDepth = 2;

  // Every tracker request belongs to a frame whose record waits in the queue for the answer, so
  // a request FIFO as deep as the record FIFO never refuses one, however long the tracker stalls.
  localparam int unsigned RequestDepth = RecordDepth;

  localparam int unsigned CrcW = 32;
  localparam int unsigned ByteCountW = $clog2(KeepW + 1);
  localparam logic [CrcW-1:0] CrcInit = 32'hFFFF_FFFF;
  localparam logic [CrcW-1:0] CrcResidue = 32'hDEBB_20E3;
  localparam logic [LengthW-1:0] PtpHeaderBytes = LengthW'(34);
  localparam logic [LengthW-1:0] FcsBytes = LengthW'(4);
  localparam int unsigned TwoStepBit = 9;

  gi_port_cfg_t port_cfg;

  assign port_cfg = cfg.port[PortIndex];

  // Realignment
  logic  select_load;
  logic  low_load;
  logic  r_valid;
  beat_t r_beat;
  logic  r_first;
  logic  r_error;

  gi_parse_align #(
    .beat_t(beat_t)
  ) u_align (
    .clk        (clk),
    .rst_n      (rst_n),
    .rx_valid   (rx_valid),
    .rx_beat    (rx_beat),
    .rx_error   (rx_error),
    .select_load(select_load),
    .low_load   (low_load),
    .out_valid  (r_valid),
    .out_beat   (r_beat),
    .out_first  (r_first),
    .out_error  (r_error)
  );

  // Header walk and FCS remainder, stage R
  gi_hdr_info_t info;
  logic [CrcW-1:0] r_remainder;
  logic [ByteCountW-1:0] r_bytes;

  gi_hdr_walk #(
    .beat_t(beat_t)
  ) u_walk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(r_valid),
    .beat (r_beat),
    .info (info)
  );

  always_comb begin
    r_bytes = '0;
    for (int lane = 0; lane < KeepW; lane++) begin
      r_bytes = r_bytes + ByteCountW'(r_beat.keep[lane]);
    end
  end

  gi_crc32_data u_crc_data (
    .data     (r_beat.data),
    .bytes    (r_bytes),
    .remainder(r_remainder)
  );

  // Stage W
  logic w_valid;
  beat_t w_beat;
  logic w_first;
  logic w_error;
  logic [CrcW-1:0] w_remainder;
  logic [ByteCountW-1:0] w_bytes;
  logic [IndexW-1:0] index_q;
  logic [IndexW-1:0] w_index;
  logic [LengthW-1:0] length_q;
  logic [LengthW-1:0] length_next;
  logic error_q;
  logic error_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_beat  <= '0;
      w_first <= 1'b0;
      w_error <= 1'b0;
    end else begin
      w_valid <= r_valid;
      if (r_valid) begin
        w_beat  <= r_beat;
        w_first <= r_first;
        w_error <= r_error;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      w_remainder <= r_remainder;
      w_bytes     <= r_bytes;
    end
  end

  // The FCS check in stage X takes the fold output, which already covers the frame through w_beat
  logic [CrcW-1:0] crc_q;
  logic [CrcW-1:0] crc_next;

  gi_crc32_fold u_crc_fold (
    .crc_in   (w_first ? CrcInit : crc_q),
    .bytes    (w_bytes),
    .remainder(w_remainder),
    .crc_out  (crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (w_valid) begin
      crc_q <= crc_next;
    end
  end

  always_comb begin
    w_index = w_first ? '0 : index_q;
    error_next = (w_first ? 1'b0 : error_q) || w_error;
    if (w_first) begin
      length_next = LengthW'(w_bytes);
    end else if (length_q > '1 - LengthW'(KeepW)) begin
      length_next = '1;
    end else begin
      length_next = length_q + LengthW'(w_bytes);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q  <= '0;
      length_q <= '0;
      error_q  <= 1'b0;
    end else if (w_valid) begin
      index_q  <= (w_index == '1) ? w_index : w_index + 1'b1;
      length_q <= length_next;
      error_q  <= error_next;
    end
  end

  // PTP header fields
  logic [MsgTypeW-1:0] msg_type;
  logic version_bad;
  logic type_bad;
  logic length_short;
  logic [16:0] length_end;
  logic [DomainNumW-1:0] domain_num;
  logic domain_known;
  logic [DomainIdxW-1:0] domain_idx;
  logic [FlagsW-1:0] flags;
  logic [CfW-1:0] cf;
  logic [PortIdW-1:0] src_port_id;
  logic [SeqIdW-1:0] seq_id;
  logic [BodyTsW-1:0] body_ts;
  logic [PortIdW-1:0] req_port_id;

  gi_parse_fields #(
    .IndexW(IndexW)
  ) u_fields (
    .clk         (clk),
    .rst_n       (rst_n),
    .domains     (cfg.domain),
    .valid       (w_valid),
    .data        (w_beat.data),
    .index       (w_index),
    .ptp_offset  (info.ptp_offset),
    .msg_type    (msg_type),
    .version_bad (version_bad),
    .type_bad    (type_bad),
    .length_short(length_short),
    .length_end  (length_end),
    .domain_num  (domain_num),
    .domain_known(domain_known),
    .domain_idx  (domain_idx),
    .flags       (flags),
    .cf          (cf),
    .src_port_id (src_port_id),
    .seq_id      (seq_id),
    .body_ts     (body_ts),
    .req_port_id (req_port_id)
  );

  // Stage X
  logic  x_valid;
  beat_t x_beat;
  logic  x_first;
  logic  x_ptp;
  logic  x_udp;
  logic  x_done;
  logic  x_walk_truncated;
  logic  x_ip_error;
  logic  x_fcs_ok;
  logic  x_mac_error;
  logic  x_header_short;
  logic  x_length_over;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_valid <= 1'b0;
      x_beat <= '0;
      x_first <= 1'b0;
      x_ptp <= 1'b0;
      x_udp <= 1'b0;
      x_done <= 1'b0;
      x_walk_truncated <= 1'b0;
      x_ip_error <= 1'b0;
      x_fcs_ok <= 1'b0;
      x_mac_error <= 1'b0;
      x_header_short <= 1'b0;
      x_length_over <= 1'b0;
    end else begin
      x_valid <= w_valid;
      if (w_valid) begin
        x_beat <= w_beat;
        x_first <= w_first;
        x_ptp <= info.ptp;
        x_udp <= info.udp;
        x_done <= info.done;
        x_walk_truncated <= info.truncated;
        x_ip_error <= info.ip_error;
        x_fcs_ok <= (crc_next == CrcResidue);
        x_mac_error <= error_next;
        x_header_short <= length_next < LengthW'(info.ptp_offset) + PtpHeaderBytes + FcsBytes;
        x_length_over <= {1'b0, length_next} < length_end;
      end
    end
  end

  // Stamp, one stage per first beat
  logic stamp_valid;
  logic [FrtW-1:0] frt_stamp;
  logic [FrtW-1:0] frt_stamp_asym;
  gi_ts_t phc_stamp;

  gi_parse_stamp u_stamp (
    .clk           (clk),
    .rst_n         (rst_n),
    .rx_latency    (port_cfg.rx_latency),
    .asymmetry     (port_cfg.asymmetry),
    .hist          (hist),
    .tag           (rx_tag),
    .load_select   (select_load),
    .load_low      (low_load),
    .load_high     (r_valid && r_first),
    .load_final    (w_valid && w_first),
    .stamp_valid   (stamp_valid),
    .frt_stamp     (frt_stamp),
    .frt_stamp_asym(frt_stamp_asym),
    .phc_stamp     (phc_stamp)
  );

  // Class
  logic frame_end;
  logic lost;
  logic truncated;
  logic malformed;
  gi_class_e cls;

  assign frame_end = x_valid && x_beat.last;
  assign truncated = x_walk_truncated || (x_ptp && (x_header_short || x_length_over));
  assign malformed = x_ip_error || (x_ptp && (version_bad || type_bad || length_short));

  always_comb begin
    if (lost) begin
      cls = ClassOverflow;
    end else if (x_mac_error) begin
      cls = ClassMacError;
    end else if (!x_fcs_ok) begin
      cls = ClassFcsError;
    end else if (truncated) begin
      cls = ClassTruncated;
    end else if (malformed) begin
      cls = ClassMalformed;
    end else if (!x_ptp) begin
      cls = ClassNonPtp;
    end else if (!domain_known) begin
      cls = ClassUnknownDomain;
    end else begin
      cls = ClassPtp;
    end
  end

  // Pdelay messages of a p2p port belong to peer delay
  logic pdelay;
  logic consumed;

  assign pdelay   = (msg_type == MsgPdelayReq) || (msg_type == MsgPdelayResp) || (msg_type == MsgPdelayRespFollowUp);
  assign consumed = ((cls == ClassPtp) || (cls == ClassUnknownDomain)) && port_cfg.p2p && pdelay;

  // Tracker request
  logic ptp_class;
  logic two_step;
  logic pdelay_kind;
  logic allocate;
  logic look_up;
  logic request_push;
  logic request_full;
  logic request_empty;
  trk_req_t request;
  logic [$clog2(RequestDepth+1)-1:0] request_count;

  assign ptp_class = (cls == ClassPtp) || (cls == ClassUnknownDomain);
  assign two_step = (cls == ClassPtp) && flags[TwoStepBit];
  assign pdelay_kind = (msg_type == MsgPdelayResp) || (msg_type == MsgPdelayRespFollowUp);
  assign allocate = two_step && ((msg_type == MsgSync) || (msg_type == MsgPdelayResp && !consumed));
  assign look_up = ptp_class && ((msg_type == MsgFollowUp) || (msg_type == MsgPdelayRespFollowUp && !consumed));
  assign request_push = frame_end && (allocate || look_up) && !request_full;

  always_comb begin
    request = '0;
    request.op = allocate ? TrkAlloc : TrkLookup;
    request.key.kind = pdelay_kind;
    request.key.domain_num = domain_num;
    request.key.port = PortW'(PortIndex);
    request.key.src_port_id = src_port_id;
    request.key.seq_id = seq_id;
  end

  gi_fifo #(
    .T    (trk_req_t),
    .Depth(RequestDepth)
  ) u_requests (
    .clk  (clk),
    .rst_n(rst_n),
    .push (request_push),
    .wdata(request),
    .full (request_full),
    .pop  (trk_req_valid && trk_req_ready),
    .rdata(trk_req),
    .empty(request_empty),
    .count(request_count)
  );

  assign trk_req_valid = !request_empty;

  // Ingress record
  rec_t record;

  always_comb begin
    record = '0;
    record.cls = cls;
    record.msg_type = msg_type;
    record.udp = x_udp;
    record.domain_idx = domain_idx;
    record.two_step = flags[TwoStepBit];
    record.port = PortW'(PortIndex);
    record.stamp_valid = stamp_valid;
    record.stamp = frt_stamp_asym;
    record.cf_in = cf;
    record.rr = cfg.domain[domain_idx].rr;
    record.link_delay = (port_cfg.p2p && (msg_type == MsgSync || msg_type == MsgFollowUp)) ? port_cfg.link_delay : '0;
    record.action = consumed ? ActDiscard : ActForward;
  end

  gi_parse_queue #(
    .beat_t     (beat_t),
    .rec_t      (rec_t),
    .trk_rsp_t  (trk_rsp_t),
    .BeatDepth  (BeatDepth),
    .RecordDepth(RecordDepth),
    .AnswerDepth(RecordDepth)
  ) u_queue (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (x_valid),
    .in_beat        (x_beat),
    .in_first       (x_first),
    .in_record      (record),
    .in_needs_answer(request_push),
    .in_lost        (lost),
    .trk_rsp_valid  (trk_rsp_valid),
    .trk_rsp        (trk_rsp),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_ready      (fab_ready),
    .fab_record     (fab_record)
  );

  // Event record of every frame the walk finds to be PTP
  logic event_push;
  logic event_full;
  logic event_empty;
  evt_t event_record;
  logic [$clog2(EventDepth+1)-1:0] event_count;

  assign event_push = frame_end && x_ptp && !event_full;

  always_comb begin
    event_record = '0;
    event_record.cls = cls;
    event_record.msg_type = msg_type;
    event_record.udp = x_udp;
    event_record.domain_num = domain_num;
    event_record.domain_known = domain_known;
    event_record.domain_idx = domain_idx;
    event_record.flags = flags;
    event_record.seq_id = seq_id;
    event_record.src_port_id = src_port_id;
    event_record.req_port_id = req_port_id;
    event_record.cf = cf;
    event_record.body_ts = body_ts;
    event_record.stamp_valid = stamp_valid;
    event_record.phc_stamp = phc_stamp;
    event_record.frt_stamp = frt_stamp;
  end

  gi_fifo #(
    .T    (evt_t),
    .Depth(EventDepth)
  ) u_events (
    .clk  (clk),
    .rst_n(rst_n),
    .push (event_push),
    .wdata(event_record),
    .full (event_full),
    .pop  (evt_valid && evt_ready),
    .rdata(evt),
    .empty(event_empty),
    .count(event_count)
  );

  assign evt_valid = !event_empty;

  // Inputs and outputs this unit has no use for
  logic unused_signals;

  assign unused_signals = ^{
    cfg.phc,
    cfg.trk,
    cfg.servo,
    cfg.node,
    port_cfg.two_step_responder,
    port_cfg.tx_latency,
    port_cfg.pdly_enable,
    port_cfg.pdly_udp,
    port_cfg.pdly_avg_shift,
    port_cfg.pdly_window,
    port_cfg.pdly_interval,
    port_cfg.pdly_timeout,
    port_cfg.mac_addr,
    request_count,
    event_count,
    info.vlan_tags,
    info.event_port,
    info.udp_csum_offset
  };

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt <= '0;
    end else begin
      cnt.ptp_frame <= frame_end && ptp_class;
      cnt.truncated <= frame_end && (cls == ClassTruncated);
      cnt.malformed <= frame_end && (cls == ClassMalformed);
      cnt.mac_error <= frame_end && (cls == ClassMacError);
      cnt.fcs_error <= frame_end && (cls == ClassFcsError);
      cnt.unknown_domain <= frame_end && (cls == ClassUnknownDomain);
      cnt.overflow <= frame_end && (cls == ClassOverflow);
      cnt.stamp_missing <= frame_end && ptp_class && !stamp_valid;
    end
  end

`ifndef SYNTHESIS
  logic [3:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + 4'(trk_req_valid && trk_req_ready) - 4'(trk_rsp_valid);
    end
  end

  // Handshake cycles of the requests still waiting for their answer, oldest at the read pointer
  localparam int unsigned TrkAnswerLimit = 24;
  localparam int unsigned PendingDepth = 8;

  logic [31:0] cycle_q;
  logic [31:0] handshake_at[PendingDepth];
  logic [$clog2(PendingDepth)-1:0] pending_wr;
  logic [$clog2(PendingDepth)-1:0] pending_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q    <= '0;
      pending_wr <= '0;
      pending_rd <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      if (trk_req_valid && trk_req_ready) begin
        handshake_at[pending_wr] <= cycle_q;
        pending_wr <= pending_wr + 1'b1;
      end
      if (trk_rsp_valid) begin
        pending_rd <= pending_rd + 1'b1;
      end
    end
  end

  logic request_waits;
  logic fab_last;

  assign request_waits = trk_req_valid && !trk_req_ready;
  assign fab_last = fab_valid && fab_beat.last;

  a_trk_hold :
  assert property (@(posedge clk) disable iff (!rst_n) request_waits |=> trk_req_valid && $stable(trk_req));

  a_trk_answer_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trk_rsp_valid |-> outstanding_q != '0 || (trk_req_valid && trk_req_ready));

  a_trk_answer_time :
  assert property (@(posedge clk) disable iff (!rst_n)
                   outstanding_q != '0 |-> cycle_q - handshake_at[pending_rd] <= TrkAnswerLimit);

  a_trk_pending_room :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(outstanding_q) < PendingDepth);

  a_trk_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && (allocate || look_up) |-> !request_full);

  a_evt_hold :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(evt));

  a_evt_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && x_ptp |-> !event_full);

  a_walk_done :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end |-> x_done);

  a_fab_last_record :
  assert property (@(posedge clk) disable iff (!rst_n) fab_last |-> fab_record.port == PortW'(PortIndex));

  // A PTP record carries a known stamp, valid or not, because an egress port reads it either way
  a_record_stamp_known :
  assert property (@(posedge clk) disable iff (!rst_n) frame_end && ptp_class |-> !$isunknown(record.stamp));
`endif

endmodule
