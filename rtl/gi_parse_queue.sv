// Elastic buffer toward the fabric. Beats, records and tracker answers wait in their own FIFOs,
// and a frame's last beat leaves only together with its record and, where the record asks for
// one, its tracker answer. The newest beat of a frame is kept in a tail register until the next
// one arrives, so that when the beat FIFO runs full we can still mark it as the last beat of a
// cut frame. Beat data and beat control sit in two FIFOs that move in step, which lets the data
// part map onto a 64-bit wide register file.

module gi_parse_queue
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t,
  parameter type rec_t = gi_ing_rec_t,
  parameter type trk_rsp_t = gi_trk_rsp_t,
  parameter int unsigned BeatDepth = 32,
  parameter int unsigned RecordDepth = 8,
  parameter int unsigned AnswerDepth = 8
) (
  input  logic     clk,
  input  logic     rst_n,

  // Beats from the classify stage, the record with the last beat
  input  logic     in_valid,
  input  beat_t    in_beat,
  input  logic     in_first,
  input  rec_t     in_record,
  input  logic     in_needs_answer,
  output logic     in_lost,

  // Tracker answers, in request order
  input  logic     trk_rsp_valid,
  input  trk_rsp_t trk_rsp,

  output logic     fab_valid,
  output beat_t    fab_beat,
  input  logic     fab_ready,
  output rec_t     fab_record
);

  typedef struct packed {
    rec_t record;
    logic needs_answer;
  } entry_t;

  localparam int unsigned LaneW = $clog2(KeepW);

  // Byte count of a beat less one, and its last flag
  typedef struct packed {
    logic last;
    logic [LaneW-1:0] size;
  } control_t;

  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned RecordCountW = $clog2(RecordDepth + 1);
  localparam int unsigned AnswerCountW = $clog2(AnswerDepth + 1);

  // FIFO ports
  logic beat_push;
  beat_t beat_wdata;
  logic beat_full;
  logic beat_pop;
  beat_t beat_head;
  logic beat_empty;
  logic [BeatCountW-1:0] beat_count;
  control_t control_wdata;
  control_t control_head;
  logic control_full;
  logic control_empty;
  logic [BeatCountW-1:0] control_count;

  logic record_push;
  entry_t record_wdata;
  logic record_full;
  logic record_pop;
  entry_t record_head;
  logic record_empty;
  logic [RecordCountW-1:0] record_count;

  logic answer_full;
  logic answer_pop;
  trk_rsp_t answer_head;
  logic answer_empty;
  logic [AnswerCountW-1:0] answer_count;

  // Write side state
  logic tail_valid_q;
  beat_t tail_beat_q;
  logic lost_q;

  logic start_ok;
  logic tail_load;
  logic tail_cut;
  logic tail_drain;
  logic lost_next;
  logic cut_record;
  rec_t overflow_record;

  assign start_ok = (!tail_valid_q || !beat_full) && !record_full;

  always_comb begin
    overflow_record = '0;
    overflow_record.cls = ClassOverflow;
    overflow_record.port = in_record.port;
    overflow_record.action = ActForward;
  end

  // Each beat either starts a frame, follows the tail, or is dropped with the rest of its frame
  always_comb begin
    beat_push = 1'b0;
    record_push = 1'b0;
    cut_record = 1'b0;
    tail_load = 1'b0;
    tail_cut = 1'b0;
    tail_drain = 1'b0;
    lost_next = lost_q;
    in_lost = 1'b0;

    if (in_valid && in_first) begin
      if (start_ok) begin
        beat_push   = tail_valid_q;
        tail_load   = 1'b1;
        lost_next   = 1'b0;
        record_push = in_beat.last;
      end else begin
        lost_next = 1'b1;
        in_lost   = 1'b1;
      end
    end else if (in_valid && !lost_q) begin
      if (!beat_full) begin
        beat_push   = 1'b1;
        tail_load   = 1'b1;
        record_push = in_beat.last;
      end else begin
        tail_cut = 1'b1;
        record_push = 1'b1;
        cut_record = 1'b1;
        lost_next = 1'b1;
        in_lost = 1'b1;
      end
    end else if (in_valid) begin
      in_lost = 1'b1;
    end

    // A complete tail leaves as soon as there is room
    if (!tail_load && !tail_cut && tail_valid_q && tail_beat_q.last && !beat_full) begin
      beat_push  = 1'b1;
      tail_drain = 1'b1;
    end

    beat_wdata = tail_beat_q;
    record_wdata.record = cut_record ? overflow_record : in_record;
    record_wdata.needs_answer = !cut_record && in_needs_answer;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_valid_q <= 1'b0;
      tail_beat_q <= '0;
      lost_q <= 1'b0;
    end else begin
      lost_q <= lost_next;
      if (tail_load) begin
        tail_valid_q <= 1'b1;
        tail_beat_q  <= in_beat;
      end else if (tail_cut) begin
        tail_beat_q.last <= 1'b1;
      end else if (tail_drain) begin
        tail_valid_q <= 1'b0;
      end
    end
  end

  always_comb begin
    control_wdata.last = beat_wdata.last;
    control_wdata.size = '0;
    for (int lane = 1; lane < KeepW; lane++) begin
      if (beat_wdata.keep[lane]) begin
        control_wdata.size = LaneW'(lane);
      end
    end
  end

  gi_fifo #(
    .T    (logic [DataW-1:0]),
    .Depth(BeatDepth)
  ) u_beat_data (
    .clk  (clk),
    .rst_n(rst_n),
    .push (beat_push),
    .wdata(beat_wdata.data),
    .full (beat_full),
    .pop  (beat_pop),
    .rdata(beat_head.data),
    .empty(beat_empty),
    .count(beat_count)
  );

  gi_fifo #(
    .T    (control_t),
    .Depth(BeatDepth)
  ) u_beat_control (
    .clk  (clk),
    .rst_n(rst_n),
    .push (beat_push),
    .wdata(control_wdata),
    .full (control_full),
    .pop  (beat_pop),
    .rdata(control_head),
    .empty(control_empty),
    .count(control_count)
  );

  always_comb begin
    beat_head.last = control_head.last;
    for (int lane = 0; lane < KeepW; lane++) begin
      beat_head.keep[lane] = (LaneW'(lane) <= control_head.size);
    end
  end

  gi_fifo #(
    .T    (entry_t),
    .Depth(RecordDepth)
  ) u_records (
    .clk  (clk),
    .rst_n(rst_n),
    .push (record_push),
    .wdata(record_wdata),
    .full (record_full),
    .pop  (record_pop),
    .rdata(record_head),
    .empty(record_empty),
    .count(record_count)
  );

  gi_fifo #(
    .T    (trk_rsp_t),
    .Depth(AnswerDepth)
  ) u_answers (
    .clk  (clk),
    .rst_n(rst_n),
    .push (trk_rsp_valid),
    .wdata(trk_rsp),
    .full (answer_full),
    .pop  (answer_pop),
    .rdata(answer_head),
    .empty(answer_empty),
    .count(answer_count)
  );

  // Read side
  logic record_ready;

  assign record_ready = !record_empty && (!record_head.needs_answer || !answer_empty);
  assign fab_valid = !beat_empty && (!beat_head.last || record_ready);
  assign fab_beat = beat_head;
  assign beat_pop = fab_valid && fab_ready;
  assign record_pop = beat_pop && beat_head.last;
  assign answer_pop = record_pop && record_head.needs_answer;

  always_comb begin
    fab_record = record_head.record;
    if (record_head.needs_answer) begin
      fab_record.handle_valid = answer_head.handle_valid;
      fab_record.handle = answer_head.handle;
    end
  end

`ifndef SYNTHESIS
  a_fab_hold :
  assert property (@(posedge clk) disable iff (!rst_n) fab_valid && !fab_ready |=> fab_valid && $stable(fab_beat));

  // The record only counts with the last beat
  logic last_waits;

  assign last_waits = fab_valid && !fab_ready && fab_beat.last;

  a_fab_record_hold :
  assert property (@(posedge clk) disable iff (!rst_n) last_waits |=> $stable(fab_record));

  a_tail_complete_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> !tail_valid_q || tail_beat_q.last);

  a_tail_inside_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
                   in_valid && !in_first && !lost_q |-> tail_valid_q && !tail_beat_q.last);

  a_record_with_last :
  assert property (@(posedge clk) disable iff (!rst_n) fab_valid && fab_beat.last |-> !record_empty);

  a_answer_room :
  assert property (@(posedge clk) disable iff (!rst_n) trk_rsp_valid |-> !answer_full);

  a_control_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   control_count == beat_count && control_full == beat_full && control_empty == beat_empty);

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(record_count) <= RecordDepth && 32'(beat_count) <= BeatDepth
                   && 32'(answer_count) <= AnswerDepth);
`endif

endmodule
