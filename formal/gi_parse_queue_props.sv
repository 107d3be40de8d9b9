// Checks of the ingress queue at its ports, bound into gi_parse_queue in simulation and
// instantiated by the formal harness. The formal harness marks the beats of one tracked frame
// and of the frames after it in the beat data, and every frame's record and beats with a
// marker of its own, so the checks follow single frames. In simulation a scoreboard takes
// their place.

module gi_parse_queue_props
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t,
  parameter type rec_t = gi_ing_rec_t,
  parameter type trk_rsp_t = gi_trk_rsp_t
) (
  input logic     clk,
  input logic     rst_n,
  input logic     in_valid,
  input beat_t    in_beat,
  input logic     in_first,
  input rec_t     in_record,
  input logic     in_needs_answer,
  input logic     in_lost,
  input logic     trk_rsp_valid,
  input trk_rsp_t trk_rsp,
  input logic     fab_valid,
  input beat_t    fab_beat,
  input logic     fab_ready,
  input rec_t     fab_record
);

  logic beat_out;

  assign beat_out = fab_valid && fab_ready;

  // Loss seen earlier in the frame that arrives
  logic lost_in_frame;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_in_frame <= 1'b0;
    end else if (in_valid) begin
      lost_in_frame <= !in_beat.last && (in_lost || (lost_in_frame && !in_first));
    end
  end

`ifdef FORMAL
  import gi_parse_queue_formal_pkg::*;

  typedef logic [PositionW-1:0] position_t;

  logic tracked_in;
  logic tracked_out;
  logic later_out;
  position_t out_position;

  assign tracked_in = in_valid && in_beat.data[TrackedBit];
  assign tracked_out = beat_out && fab_beat.data[TrackedBit];
  assign later_out = beat_out && fab_beat.data[LaterBit];
  assign out_position = fab_beat.data[PositionLow+:PositionW];

  // Tracked frame on the way in
  position_t in_position;
  position_t final_position;
  logic tracked_done;
  logic tracked_lost;
  logic tracked_dropped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_position <= '0;
      final_position <= '0;
      tracked_done <= 1'b0;
      tracked_lost <= 1'b0;
      tracked_dropped <= 1'b0;
    end else if (tracked_in) begin
      in_position <= in_position + 1'b1;
      final_position <= in_position;
      tracked_done <= in_beat.last;
      tracked_lost <= tracked_lost || in_lost;
      if (in_position == '0) begin
        tracked_dropped <= in_lost;
      end
    end
  end

  // Tracked frame on the way out
  position_t out_count;
  logic out_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
      out_done  <= 1'b0;
    end else if (tracked_out) begin
      out_count <= out_count + 1'b1;
      out_done  <= fab_beat.last;
    end
  end

  logic last_out;

  assign last_out = beat_out && fab_beat.last;

  a_record_own :
  assert property (@(posedge clk) !rst_n || !last_out || (fab_record.port == fab_beat.data[MarkerBit]
                                  && (fab_record.cls == ClassOverflow || fab_record.handle == fab_beat.data[MarkerBit])));

  a_beat_in_order :
  assert property (@(posedge clk) !rst_n || !tracked_out || (out_position == out_count && !out_done));

  a_last_beat_at_end :
  assert property (@(posedge clk) !rst_n || !tracked_out || !tracked_done || tracked_lost
                                  || fab_beat.last == (out_position == final_position));

  a_whole_unless_lost :
  assert property (@(posedge clk) !rst_n || !(tracked_out && fab_beat.last) || fab_record.cls == ClassOverflow
                                  || (tracked_done && !tracked_lost));

  a_cut_counted :
  assert property (@(posedge clk) !rst_n || !(tracked_out && fab_beat.last && fab_record.cls == ClassOverflow)
                                  || tracked_lost);

  a_lost_counted :
  assert property (@(posedge clk) !rst_n || !(in_valid && in_beat.last && lost_in_frame) || in_lost);

  a_frames_in_order :
  assert property (@(posedge clk) !rst_n || !later_out || out_done || (out_count == '0 && tracked_dropped));

  // Reachability
  always_comb begin
    if (rst_n) begin
      cover (tracked_out && fab_beat.last && fab_record.cls == ClassOverflow && out_position != '0);
      cover (later_out && tracked_dropped);
      cover (tracked_out && fab_beat.last && fab_record.handle_valid && out_position == 3'd5);
      cover (in_valid && in_beat.last && lost_in_frame && !in_first);
      cover (later_out && fab_beat.last && out_done && !tracked_lost);
    end
  end
`else
  // Scoreboard of the beats and records that must leave, in order
  beat_t expected_beats[$];
  rec_t expected_records[$];
  logic expected_answer[$];
  trk_rsp_t answers[$];
  logic accepted_in_frame;
  logic head_valid;
  beat_t head_beat;
  logic record_valid;
  rec_t head_record;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected_beats.delete();
      expected_records.delete();
      expected_answer.delete();
      answers.delete();
      accepted_in_frame <= 1'b0;
    end else begin
      if (in_valid && !in_lost) begin
        expected_beats.push_back(in_beat);
        if (in_beat.last) begin
          expected_records.push_back(in_record);
          expected_answer.push_back(in_needs_answer);
        end
      end else if (in_valid && !in_first && !lost_in_frame && accepted_in_frame) begin
        // A cut: the last beat written ends the frame with an Overflow record
        rec_t cut_record;
        beat_t tail_beat;
        tail_beat = expected_beats.pop_back();
        tail_beat.last = 1'b1;
        expected_beats.push_back(tail_beat);
        cut_record = '0;
        cut_record.cls = ClassOverflow;
        cut_record.port = in_record.port;
        cut_record.action = ActForward;
        expected_records.push_back(cut_record);
        expected_answer.push_back(1'b0);
      end
      if (in_valid) begin
        accepted_in_frame <= !in_beat.last && !in_lost;
      end
      if (trk_rsp_valid) begin
        answers.push_back(trk_rsp);
      end
      if (beat_out && expected_beats.size() != 0) begin
        void'(expected_beats.pop_front());
        if (fab_beat.last && expected_records.size() != 0) begin
          void'(expected_records.pop_front());
          if (expected_answer.pop_front() && answers.size() != 0) begin
            void'(answers.pop_front());
          end
        end
      end
    end
  end

  always_comb begin
    head_valid = expected_beats.size() != 0;
    head_beat = head_valid ? expected_beats[0] : '0;
    record_valid = expected_records.size() != 0;
    head_record = record_valid ? expected_records[0] : '0;
    if (record_valid && expected_answer[0] && answers.size() != 0) begin
      head_record.handle_valid = answers[0].handle_valid;
      head_record.handle = answers[0].handle;
    end
  end

  a_beat_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    beat_out |-> head_valid && fab_beat.data == head_beat.data && fab_beat.last == head_beat.last);

  a_record_own :
  assert property (@(posedge clk) disable iff (!rst_n) beat_out && fab_beat.last |-> record_valid
                                                       && fab_record == head_record);

  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_beat.last && lost_in_frame |-> in_lost);
`endif

endmodule
