// Formal harness of the ingress queue with 2 beats, 2 records and 2 tracker answers

module gi_parse_queue_formal
  import gi_pkg::*;
  import gi_parse_queue_formal_pkg::*;
(
  input logic           clk,
  input logic           in_valid,
  input gi_beat_t       in_beat,
  input logic           in_first,
  input formal_rec_t    in_record,
  input logic           in_needs_answer,
  input logic           trk_rsp_valid,
  input formal_answer_t trk_rsp,
  input logic           fab_ready,
  input logic           pick
);

  localparam int unsigned BeatDepth = 2;
  localparam int unsigned RecordDepth = 2;
  localparam int unsigned PendingDepth = 2;

  logic rst_n;
  logic in_lost;
  logic fab_valid;
  gi_beat_t fab_beat;
  formal_rec_t fab_record;

  gi_parse_queue #(
    .beat_t     (gi_beat_t),
    .rec_t      (formal_rec_t),
    .trk_rsp_t  (formal_answer_t),
    .BeatDepth  (BeatDepth),
    .RecordDepth(RecordDepth),
    .AnswerDepth(RecordDepth)
  ) u_queue (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_beat        (in_beat),
    .in_first       (in_first),
    .in_record      (in_record),
    .in_needs_answer(in_needs_answer),
    .in_lost        (in_lost),
    .trk_rsp_valid  (trk_rsp_valid),
    .trk_rsp        (trk_rsp),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_ready      (fab_ready),
    .fab_record     (fab_record)
  );

  gi_parse_queue_props #(
    .beat_t   (gi_beat_t),
    .rec_t    (formal_rec_t),
    .trk_rsp_t(formal_answer_t)
  ) u_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_beat        (in_beat),
    .in_first       (in_first),
    .in_record      (in_record),
    .in_needs_answer(in_needs_answer),
    .in_lost        (in_lost),
    .trk_rsp_valid  (trk_rsp_valid),
    .trk_rsp        (trk_rsp),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_ready      (fab_ready),
    .fab_record     (fab_record)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Frames on the way in, one of them tracked, and the frames after it
  logic frame_open;
  logic picked;
  logic tracked_open;
  logic later_open;
  logic marker_open;
  logic frame_tracked;
  logic frame_later;

  assign frame_tracked = in_first ? (pick && !picked) : tracked_open;
  assign frame_later = in_first ? picked : later_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      picked <= 1'b0;
      tracked_open <= 1'b0;
      later_open <= 1'b0;
      marker_open <= 1'b0;
    end else if (in_valid) begin
      frame_open <= !in_beat.last;
      picked <= picked || frame_tracked;
      tracked_open <= frame_tracked;
      later_open <= frame_later;
      marker_open <= in_record.port;
    end
  end

  // Markers of the requests that wait for a tracker answer
  logic [PendingDepth-1:0] pending_marker;
  logic [$clog2(PendingDepth+1)-1:0] pending_count;
  logic request;

  assign request = in_valid && in_beat.last && in_needs_answer && !in_lost;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_count <= '0;
    end else begin
      pending_count <= pending_count + request - trk_rsp_valid;
      if (trk_rsp_valid) begin
        pending_marker <= pending_marker >> 1;
      end
      if (request) begin
        pending_marker[pending_count-trk_rsp_valid] <= in_record.port;
      end
    end
  end

  always_comb begin
    if (rst_n && in_valid) begin
      assume (in_first == !frame_open);
      assume (in_beat.data == {'0, frame_tracked ? u_props.in_position : 3'd0, frame_later, frame_tracked,
                               in_record.port});
      assume (in_first || in_record.port == marker_open);
      assume (in_record.handle == in_record.port);
      assume (in_record.cls != ClassOverflow);
      assume (!frame_tracked || u_props.in_position != '1 || in_beat.last);
    end
    if (rst_n) begin
      assume (!trk_rsp_valid || (pending_count != '0 && trk_rsp.handle == pending_marker[0]));
      assume (32'(pending_count) <= PendingDepth);
    end
    if (!rst_n) begin
      assume (!in_valid && !trk_rsp_valid);
    end
  end

endmodule
