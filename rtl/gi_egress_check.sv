// Header check and rewriter control of one egress port. The header walk and the PTP header
// fields follow the beats as they are taken, and a record per frame tag keeps what they found.
// Launched beats run down a fixed delay line, at whose end the record is held against the
// metadata and the control word for the rewriter is built beat by beat. The record of the frame
// being taken also gives an early verdict for a Follow_Up that waits in the hold register.

module gi_egress_check
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t,
  parameter type ctl_t = gi_patch_ctl_t,
  parameter int unsigned TagW = 4
) (
  input  logic                 clk,
  input  logic                 rst_n,

  // Beats taken into the frame path, and what the metadata asks of a first beat
  input  logic                 take,
  input  beat_t                take_beat,
  input  logic                 take_first,
  input  logic [TagW-1:0]      take_tag,
  input  logic [TagW-1:0]      frame_tag,
  input  logic                 source_gap,
  input  logic                 first_check,
  input  logic                 first_correct,
  input  logic                 first_follow_up,
  input  logic                 first_residence,
  input  logic                 first_udp,
  input  logic [MsgTypeW-1:0]  first_msg_type,

  // Early verdict on the frame being taken
  output logic                 early_decided,
  output logic                 early_pass,

  // Launched beats
  input  logic                 launch,
  input  logic                 launch_first,
  input  beat_t                launch_beat,
  input  logic [KeepW-1:0]     launch_fcs_mask,
  input  logic [1:0]           launch_fcs_lane,

  // Follow_Up correction, in frame order
  input  logic [CfW-1:0]       follow_up_value,
  input  logic                 follow_up_saturated,
  output logic                 follow_up_pop,

  // Verdict on each residence frame, and header mismatches
  output logic                 verdict_valid,
  output logic                 verdict_pass,
  output logic                 mismatch,

  // Toward the rewriter
  output logic                 dl_valid,
  output beat_t                dl_beat,
  output logic                 ctl_valid,
  output ctl_t                 ctl
);

  localparam int unsigned LineStages = TxReadyLatency - PatchLatency - GrantCycles - 1;
  localparam int unsigned Tags = 2 ** TagW;
  localparam int unsigned LaneW = $clog2(KeepW);
  localparam int unsigned OffsetW = 8;
  localparam int unsigned BeatIndexW = OffsetW - LaneW + 1;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned FcsLaneW = $clog2(FcsBytes);
  localparam int unsigned PtpHeaderBytes = 34;
  localparam int unsigned PtpVersion = 2;
  localparam int unsigned LengthW = 16;
  localparam int unsigned ChecksumBytes = 2;

  typedef logic [KeepW-1:0][7:0] lanes_t;

  typedef enum logic [1:0] {
    CheckPending,
    CheckPassed,
    CheckFailed
  } check_e;

  // Per-frame record, from first beat to the end of the delay line
  typedef struct packed {
    logic check;
    logic correct;
    logic follow_up;
    logic residence;
    logic udp;
    logic underrun;
    logic walk_done;
    logic walk_ptp;
    logic walk_udp;
    logic [OffsetW-1:0] ptp_offset;
    logic [OffsetW-1:0] csum_offset;
    logic head_seen;
    logic head_ok;
    logic length_seen;
    logic length_ok;
    logic long_enough;
  } frame_t;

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

  // Header walk over every beat taken. The take comes late from the fabric valid, so the walk
  // registers it before it selects the state.
  gi_hdr_info_t walk;

  gi_hdr_walk #(
    .beat_t  (beat_t),
    .LateTake(1'b1)
  ) u_walk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(take),
    .beat (take_beat),
    .info (walk)
  );

  // Frame length with the FCS, counted like the walk so that both describe the frame of
  // frame_tag
  logic [OffsetW-1:0] taken_bytes;
  logic [OffsetW:0] taken_sum;
  logic long_enough;

  assign taken_sum   = {1'b0, taken_bytes} + (OffsetW + 1)'(keep_bytes(take_beat.keep));
  assign long_enough = {1'b0, taken_bytes} >= {1'b0, walk.ptp_offset} + (OffsetW + 1)'(PtpHeaderBytes + FcsBytes);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_bytes <= '0;
    end else if (take) begin
      if (take_first) begin
        taken_bytes <= OffsetW'(keep_bytes(take_beat.keep));
      end else if (taken_sum[OffsetW]) begin
        taken_bytes <= '1;
      end else begin
        taken_bytes <= taken_sum[OffsetW-1:0];
      end
    end
  end

  // Last beat taken. The walk learns where the PTP header starts at the latest from the beat
  // that holds its first byte, so its fields are read from this register a cycle later.
  logic [DataW-1:0] last_data;
  logic [BeatIndexW-1:0] last_index;
  logic [MsgTypeW-1:0] frame_msg_type;
  logic [1:0] end_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_index <= '0;
      end_age    <= '0;
    end else begin
      if (take && take_first) begin
        last_index <= '0;
      end else if (take && (last_index != '1)) begin
        last_index <= last_index + 1'b1;
      end

      if (take) begin
        end_age <= take_beat.last ? 2'd1 : 2'd0;
      end else if (end_age == 2'd1) begin
        end_age <= 2'd2;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      last_data <= take_beat.data;
    end
    if (take && take_first) begin
      frame_msg_type <= first_msg_type;
    end
  end

  // PTP header fields
  lanes_t last_lanes;
  logic ptp_known;
  logic [LaneW-1:0] version_lane;
  logic [OffsetW-1:0] length_offset;
  logic head_here;
  logic length_here;
  logic [MsgTypeW-1:0] head_type;
  logic [3:0] head_version;
  logic [LengthW-1:0] head_length;
  logic head_ok;
  logic length_ok;

  assign last_lanes    = lanes_t'(last_data);
  assign ptp_known     = (walk.ptp_offset != '0);
  assign version_lane  = walk.ptp_offset[LaneW-1:0] + LaneW'(1);
  assign length_offset = walk.ptp_offset + OffsetW'(2);
  assign head_here     = ptp_known && (last_index == BeatIndexW'(walk.ptp_offset[OffsetW-1:LaneW]));
  assign length_here   = ptp_known && (last_index == BeatIndexW'(length_offset[OffsetW-1:LaneW]));
  assign head_type     = last_lanes[walk.ptp_offset[LaneW-1:0]][MsgTypeW-1:0];
  assign head_version  = last_lanes[version_lane][3:0];
  assign head_length   = {last_lanes[length_offset[LaneW-1:0]], last_lanes[length_offset[LaneW-1:0]+LaneW'(1)]};
  assign head_ok       = (head_type == frame_msg_type) && (head_version == 4'(PtpVersion));
  assign length_ok     = ({1'b0, head_length} >= min_length(frame_msg_type));

  // Frame records. The walk result describes the frame of frame_tag one cycle after the beat,
  // and holds until the next first beat is taken.
  //
  // The record of a first beat is registered beside the array in every cycle, and the take only
  // marks it valid. In the cycle after the take it stands for the entry of frame_tag, which the
  // launch has moved to the new tag, and it is written there with that cycle's updates. Every
  // read sees the records as if the take had written them, while the take drives no enable of
  // the array.
  frame_t frames[Tags];
  frame_t opened_frame;
  logic opened;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opened <= 1'b0;
    end else begin
      opened <= take && take_first;
    end
  end

  always_ff @(posedge clk) begin
    opened_frame <= '{
        check: first_check,
        correct: first_correct,
        follow_up: first_follow_up,
        residence: first_residence,
        udp: first_udp,
        default: '0
    };
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frames <= '{default: '0};
    end else begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (frame_tag == TagW'(tag)) begin
          if (opened) begin
            frames[tag] <= opened_frame;
          end
          if (walk.done) begin
            frames[tag].walk_done   <= 1'b1;
            frames[tag].walk_ptp    <= walk.ptp;
            frames[tag].walk_udp    <= walk.udp;
            frames[tag].ptp_offset  <= walk.ptp_offset;
            frames[tag].csum_offset <= walk.udp_csum_offset;
          end
          frames[tag].long_enough <= long_enough;
          if (head_here) begin
            frames[tag].head_seen <= 1'b1;
            frames[tag].head_ok   <= head_ok;
          end
          if (length_here) begin
            frames[tag].length_seen <= 1'b1;
            frames[tag].length_ok   <= length_ok;
          end
          if (source_gap) begin
            frames[tag].underrun <= 1'b1;
          end
        end
      end
    end
  end

  // Early verdict on the frame being taken, the same test the end of the delay line makes at
  // the header beat. Every input to it is final two cycles after the last beat is taken.
  frame_t current;
  logic   header_ok_now;
  logic   header_bad;

  assign current = opened ? opened_frame : frames[frame_tag];
  assign header_ok_now = current.walk_done && current.walk_ptp && (current.walk_udp == current.udp) && current.head_ok
                       && current.length_ok && current.long_enough;
  assign header_bad    = (current.walk_done && (!current.walk_ptp || (current.walk_udp != current.udp)))
                       || (current.head_seen && !current.head_ok) || (current.length_seen && !current.length_ok);
  assign early_pass = header_ok_now;
  assign early_decided = header_ok_now || header_bad || (end_age == 2'd2);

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
        beat: launch_beat,
        first: launch_first,
        tag: frame_tag,
        fcs_mask: launch_fcs_mask,
        fcs_lane: launch_fcs_lane
    };
    for (int stage = 2; stage <= LineStages; stage++) begin
      line[stage] <= line[stage-1];
    end
  end

  // Tail, check of the walk against the metadata and the control word
  line_t tail;
  logic tail_valid;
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
  logic writes;
  logic [KeepW-1:0] cf_mask;
  logic [KeepW-1:0] csum_mask;
  gi_patch_op_e write_op;

  assign tail = line[LineStages];
  assign tail_valid = line_valid[LineStages];
  assign tail_frame = (opened && (tail.tag == frame_tag)) ? opened_frame : frames[tail.tag];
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
  // length is known by then as well, because the source has handed over the fifth beat past
  // the header beat within four cycles of its launch. Only a frame with a gap can still be
  // short of its end here, and it fails too.
  always_comb begin
    check_next = check_in;
    if (tail_frame.check && (check_in == CheckPending)) begin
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
  assign writes   = passed && (tail_frame.correct || tail_frame.follow_up);
  assign mismatch = tail_valid && (check_in == CheckPending) && (check_next == CheckFailed);

  always_comb begin
    cf_mask   = '0;
    csum_mask = '0;
    if (writes && (tail_index == ptp_beat + BeatIndexW'(1))) begin
      cf_mask = lanes_from(ptp_lane);
    end else if (writes && (tail_index == ptp_beat + BeatIndexW'(2))) begin
      cf_mask = ~lanes_from(ptp_lane);
    end
    if (writes && tail_frame.walk_udp && (tail_index == csum_beat)) begin
      csum_mask = KeepW'({ChecksumBytes{1'b1}}) << csum_lane;
    end
    cf_mask   = cf_mask & tail.beat.keep;
    csum_mask = csum_mask & tail.beat.keep;
  end

  assign write_op = tail_frame.follow_up ? PatchFollowUp : PatchCorrect;

  // The correctionField is written whole or not at all. A gap seen after its first beat has
  // left poisons only the beats behind its second one, and the FCS still comes out inverted.
  logic cf_started_q;
  logic cf_started;
  logic cf_finish;
  gi_patch_op_e beat_op;

  assign cf_started = !tail.first && cf_started_q;
  assign cf_finish  = cf_started && (|cf_mask);

  always_comb begin
    if (cf_finish) begin
      beat_op = write_op;
    end else if (tail_frame.underrun) begin
      beat_op = PatchPoison;
    end else if (|(cf_mask | csum_mask)) begin
      beat_op = write_op;
    end else begin
      beat_op = PatchPass;
    end
  end

  // A residence frame is judged at its last beat, where its underrun flag is final
  assign verdict_valid = tail_valid && tail.beat.last && tail_frame.residence;
  assign verdict_pass  = passed && !tail_frame.underrun;
  assign follow_up_pop = tail_valid && tail.beat.last && tail_frame.follow_up && passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_index_q <= '0;
      check_q      <= CheckPending;
      cf_started_q <= 1'b0;
      dl_valid     <= 1'b0;
      ctl_valid    <= 1'b0;
    end else begin
      if (tail_valid) begin
        tail_index_q <= tail_index;
        check_q      <= check_next;
        cf_started_q <= cf_started || ((|cf_mask) && (beat_op != PatchPoison));
      end
      dl_valid  <= tail_valid;
      ctl_valid <= tail_valid;
    end
  end

  always_ff @(posedge clk) begin
    dl_beat         <= tail.beat;
    ctl.op          <= beat_op;
    ctl.rtc_pending <= tail_frame.correct;
    ctl.saturated   <= tail_frame.follow_up && follow_up_saturated;
    ctl.cf_mask     <= cf_mask;
    ctl.cf_lane     <= ptp_lane;
    ctl.csum_mask   <= csum_mask;
    ctl.fcs_mask    <= tail.fcs_mask;
    ctl.fcs_lane    <= tail.fcs_lane;
    ctl.cf_value    <= tail_frame.follow_up ? follow_up_value : '0;
  end

  logic unused_walk;
  assign unused_walk = ^{walk.udp, walk.event_port, walk.vlan_tags, walk.ip_error, walk.truncated, current, tail_frame};

`ifndef SYNTHESIS
  a_ctl_with_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_valid == dl_valid);

  a_line_latency :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> ##(LineStages+1) dl_valid);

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
  assert property (@(posedge clk) disable iff (!rst_n) take && take_first |-> !tag_in_line(take_tag));

  // The record of a first beat stands for the tag the launch moves to with the take
  a_opened_tag :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_first |=> opened && (frame_tag == $past(take_tag)));

  // When the PTP header beat of a checked frame reaches the tail, its length flag is final:
  // the frame is long enough, or its end was written along with the flag, or the source left
  // a gap in it.
  logic frame_ended[Tags];
  logic frame_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
    end else if (take) begin
      frame_open <= !take_beat.last;
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < Tags; tag++) begin
      if (frame_tag == TagW'(tag)) begin
        frame_ended[tag] <= !frame_open;
      end
      if (take && take_first && (take_tag == TagW'(tag))) begin
        frame_ended[tag] <= 1'b0;
      end
    end
  end

  a_length_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tail_valid && tail_frame.check && (check_in == CheckPending) && tail_frame.walk_done
                   && tail_frame.walk_ptp && (tail_index == ptp_beat)
                   |-> tail_frame.long_enough || frame_ended[tail.tag] || tail_frame.underrun);

  // Lanes are rewritten only in a frame that holds the whole PTP header and its FCS
  a_write_in_header :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tail_valid && (|(cf_mask | csum_mask)) |-> tail_frame.long_enough);

  // Only frames that write or report are checked
  a_check_flags :
  assert property (@(posedge clk) disable iff (!rst_n)
                   take && take_first |-> first_check == (first_correct || first_follow_up || first_residence));
`endif

endmodule
