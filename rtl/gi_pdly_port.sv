// Peer delay state of one port. Every Pdelay record is judged in the cycle it arrives: a
// request joins the responder's two-entry queue, and a response is matched against the open
// exchange, so a completed exchange leaves at once as one sample for the shared engine. The
// responder and the requester take turns at the port's frame builder.

module gi_pdly_port
  import gi_pkg::*;
  import gi_pdly_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type evt_t = gi_evt_rec_t,
  parameter type beat_t = gi_beat_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  gi_port_cfg_t           cfg,
  input  logic [ ClockIdW-1:0]   clock_id,
  input  logic [Ipv4AddrW-1:0]   ipv4_addr,
  input  logic [          15:0]  ipv4_checksum,

  // Event records of this port
  input  logic                   evt_valid,
  input  evt_t                   evt,

  // Generated frames and their egress stamps
  output logic                   gen_valid,
  output beat_t                  gen_beat,
  output gi_gen_meta_t           gen_meta,
  input  logic                   gen_ready,
  input  logic                   report_valid,
  input  gi_stamp_report_t       report,

  // Arithmetic engine
  output logic                   sample_req,
  output gi_pdly_sample_t        sample,
  input  logic                   sample_take,
  output logic                   restart,
  input  logic                   engine_discard,
  input  logic                   engine_exchange,

  output gi_pdly_cnt_t           cnt
);

  localparam int unsigned TwoStepBit = 9;
  localparam int unsigned RequestDepth = 2;
  localparam int unsigned BacklogW = 3;
  localparam logic [15:0] PortNumber = 16'(PortIndex + 1);
  localparam int unsigned CfChunks = CfW / TsFracW;
  localparam int unsigned ChunkCountW = $clog2(CfChunks + 1);
  localparam int unsigned CfPaddedW = (2 ** ChunkCountW) * TsFracW;

  typedef enum logic [2:0] {
    RespIdle,
    RespSplitT2,
    RespSend,
    RespSending,
    RespSplitT3,
    RespFollowUp,
    RespFollowUpSending
  } resp_state_e;

  typedef enum logic [1:0] {
    ExchClosed,
    ExchWaitResp,
    ExchWaitFollowUp
  } exch_state_e;

  // Requester enable and timer
  logic active;
  logic active_q;
  logic [IntervalW-1:0] timer_q;
  logic tick;

  assign active  = cfg.p2p && cfg.pdly_enable;
  assign restart = active && !active_q;
  assign tick    = active && active_q && (cfg.pdly_interval != '0) && (timer_q >= cfg.pdly_interval);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      timer_q  <= '0;
    end else begin
      active_q <= active;
      if (!active) begin
        timer_q <= '0;
      end else if (restart || tick) begin
        timer_q <= 1;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  // Responder queue
  gi_pdly_req_t request_in;
  gi_pdly_req_t head;
  logic request_push;
  logic request_pop;
  logic request_full;
  logic request_empty;
  logic [$clog2(RequestDepth+1)-1:0] request_count;

  gi_fifo #(
    .T    (gi_pdly_req_t),
    .Depth(RequestDepth)
  ) u_requests (
    .clk  (clk),
    .rst_n(rst_n),
    .push (request_push),
    .wdata(request_in),
    .full (request_full),
    .pop  (request_pop),
    .rdata(head),
    .empty(request_empty),
    .count(request_count)
  );

  assign request_in = '{
          udp: evt.udp,
          domain_num: evt.domain_num,
          seq_id: evt.seq_id,
          requester: evt.src_port_id,
          cf: evt.cf,
          t2: evt.frt_stamp
      };

  // Record judging
  logic good_class;
  logic ours;
  logic is_request;
  logic is_response;
  logic is_follow_up;
  logic response_one_step;
  logic response_two_step;
  logic follow_up_match;
  logic complete;
  logic intake_discard;
  logic slot_write;
  logic overflow;
  exch_state_e exch_q;
  logic [SeqIdW-1:0] open_seq_q;
  logic [PortIdW-1:0] responder_q;

  assign good_class = (evt.cls == ClassPtp) || (evt.cls == ClassUnknownDomain);
  assign ours = (evt.req_port_id == {clock_id, PortNumber}) && (evt.seq_id == open_seq_q);
  // Records of frames that failed a check are no messages at all and are ignored
  assign is_request = evt_valid && cfg.p2p && good_class && (evt.msg_type == MsgPdelayReq);
  assign is_response = evt_valid && cfg.p2p && good_class && (evt.msg_type == MsgPdelayResp);
  assign is_follow_up = evt_valid && cfg.p2p && good_class && (evt.msg_type == MsgPdelayRespFollowUp);

  assign request_push = is_request && evt.stamp_valid && (!request_full || request_pop);
  assign response_one_step = is_response && evt.stamp_valid && (exch_q == ExchWaitResp) && ours
                             && !evt.flags[TwoStepBit];
  assign response_two_step = is_response && evt.stamp_valid && (exch_q == ExchWaitResp) && ours
                             && evt.flags[TwoStepBit];
  assign follow_up_match = is_follow_up && (exch_q == ExchWaitFollowUp) && ours && (evt.src_port_id == responder_q);
  assign complete = response_one_step || follow_up_match;
  assign intake_discard = (is_request && !request_push) || (is_response && !response_one_step && !response_two_step)
                          || (is_follow_up && !follow_up_match);

  // Sample handed to the engine
  logic slot_full_q;

  assign slot_write = complete && (!slot_full_q || sample_take);
  assign overflow   = complete && !slot_write;
  assign sample_req = slot_full_q;

  // Frame builder arbitration
  resp_state_e resp_state_q;
  gi_pdly_frame_e frame_kind_q;
  logic request_pending_q;
  logic frame_busy;
  logic frame_done;
  logic start_response;
  logic start_request;
  logic frame_start;

  // A request waits while a response stamp is split, so a response and its Follow_Up go out at
  // a fixed distance from the frames they follow
  assign start_response = !frame_busy && ((resp_state_q == RespSend) || (resp_state_q == RespFollowUp));
  assign start_request = !frame_busy && !start_response && request_pending_q
                         && (resp_state_q != RespSplitT2) && (resp_state_q != RespSplitT3);
  assign frame_start = start_response || start_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_kind_q <= FrameRequest;
      request_pending_q <= 1'b0;
    end else begin
      if (start_response) begin
        frame_kind_q <= (resp_state_q == RespSend) ? FrameResponse : FrameFollowUp;
      end else if (start_request) begin
        frame_kind_q <= FrameRequest;
      end

      if (!active || start_request) begin
        request_pending_q <= 1'b0;
      end else if (tick) begin
        request_pending_q <= 1'b1;
      end
    end
  end

  // Requester exchange
  logic report_request;
  logic report_response;
  logic request_sent_q;
  logic request_sent;
  logic [SeqIdW-1:0] request_seq_q;
  logic request_udp_q;
  logic [FrtW-1:0] t1_q;
  logic [FrtW-1:0] t4_q;
  logic [CfW-1:0] cf_resp_q;
  logic [BodyTsW-1:0] t2_q;
  logic [IntervalW-1:0] wait_q;
  logic timeout;

  assign report_request = report_valid && (frame_kind_q == FrameRequest);
  assign request_sent = report_request ? report.sent : request_sent_q;
  assign report_response = report_valid && (frame_kind_q == FrameResponse);
  assign timeout = active && (exch_q != ExchClosed) && (wait_q >= cfg.pdly_timeout) && !complete && !response_two_step;

  // An exchange opens when its request has left, and the next request to leave closes it. The wait
  // counts cycles from the launch, which was the cycle before the report.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exch_q         <= ExchClosed;
      open_seq_q     <= '0;
      request_seq_q  <= '0;
      request_udp_q  <= 1'b0;
      request_sent_q <= 1'b0;
      wait_q         <= '0;
    end else begin
      if (wait_q != '1) begin
        wait_q <= wait_q + 1'b1;
      end

      if (!active || restart) begin
        exch_q <= ExchClosed;
      end else if (report_request && report.sent) begin
        exch_q     <= ExchWaitResp;
        open_seq_q <= request_seq_q;
        wait_q     <= 2;
      end else if (complete || timeout) begin
        exch_q <= ExchClosed;
      end else if (response_two_step) begin
        exch_q <= ExchWaitFollowUp;
      end

      if (start_request) begin
        request_udp_q <= cfg.pdly_udp;
      end
      if (report_request) begin
        request_sent_q <= report.sent;
      end
      if (frame_done && (frame_kind_q == FrameRequest) && request_sent) begin
        request_seq_q <= request_seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report_request && report.sent) begin
      t1_q <= report.stamp;
    end
    if (response_two_step) begin
      t4_q        <= evt.frt_stamp;
      cf_resp_q   <= evt.cf;
      t2_q        <= evt.body_ts;
      responder_q <= evt.src_port_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= 1'b0;
    end else if (slot_write) begin
      slot_full_q <= 1'b1;
    end else if (sample_take) begin
      slot_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      if (follow_up_match) begin
        sample <= '{
            two_step: 1'b1,
            t1: t1_q,
            t4: t4_q,
            cf_resp: cf_resp_q,
            cf_follow_up: evt.cf,
            t2: t2_q,
            t3: evt.body_ts,
            responder: responder_q
        };
      end else begin
        sample <= '{
            two_step: 1'b0,
            t1: t1_q,
            t4: evt.frt_stamp,
            cf_resp: evt.cf,
            cf_follow_up: '0,
            t2: '0,
            t3: '0,
            responder: evt.src_port_id
        };
      end
    end
  end

  // Responder
  logic two_step_q;
  logic response_sent_q;
  logic response_sent;
  logic split_pending_q;
  logic [FrtW-1:0] t3_q;
  logic [CfW-1:0] response_cf_q;
  logic [ChunkCountW-1:0] follow_up_chunk_q;
  logic [CfPaddedW-1:0] cf_padded;
  logic follow_up_carry_q;
  logic follow_up_ready;
  logic [TsFracW:0] follow_up_sum;
  logic [CfW-1:0] follow_up_cf_q;
  gi_pdly_split_t split_q;
  logic split_take;
  logic [FrtW-1:0] split_stamp;
  logic split_done;

  assign response_sent = report_response ? report.sent : response_sent_q;
  assign follow_up_ready = (follow_up_chunk_q == ChunkCountW'(CfChunks));
  assign cf_padded = CfPaddedW'(head.cf);
  assign follow_up_sum = {1'b0, cf_padded[TsFracW*follow_up_chunk_q+:TsFracW]}
                       + ((follow_up_chunk_q == '0) ? {1'b0, t3_q[TsFracW-1:0]} : (TsFracW + 1)'(follow_up_carry_q));
  assign request_pop = frame_done && (((frame_kind_q == FrameResponse) && !(two_step_q && response_sent))
                                      || (frame_kind_q == FrameFollowUp));
  assign split_take = split_pending_q;
  assign split_stamp = (resp_state_q == RespSplitT3) ? t3_q : head.t2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_state_q    <= RespIdle;
      two_step_q      <= 1'b0;
      response_sent_q <= 1'b0;
      split_pending_q <= 1'b0;
    end else begin
      if (report_response) begin
        response_sent_q <= report.sent;
      end
      if (split_take) begin
        split_pending_q <= 1'b0;
      end

      case (resp_state_q)
        RespIdle: begin
          if (!request_empty) begin
            two_step_q <= cfg.two_step_responder;
            if (cfg.two_step_responder) begin
              resp_state_q    <= RespSplitT2;
              split_pending_q <= 1'b1;
            end else begin
              resp_state_q <= RespSend;
            end
          end
        end
        RespSplitT2: begin
          if (split_done) begin
            resp_state_q <= RespSend;
          end
        end
        RespSend: begin
          if (start_response) begin
            resp_state_q <= RespSending;
          end
        end
        RespSending: begin
          if (frame_done) begin
            if (two_step_q && response_sent) begin
              resp_state_q    <= RespSplitT3;
              split_pending_q <= 1'b1;
            end else begin
              resp_state_q <= RespIdle;
            end
          end
        end
        RespSplitT3: begin
          if (split_done) begin
            resp_state_q <= RespFollowUp;
          end
        end
        RespFollowUp: begin
          if (start_response) begin
            resp_state_q <= RespFollowUpSending;
          end
        end
        RespFollowUpSending: begin
          if (frame_done) begin
            resp_state_q <= RespIdle;
          end
        end
        default: resp_state_q <= RespIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if ((resp_state_q == RespIdle) && !request_empty) begin
      response_cf_q <= cfg.two_step_responder ? -CfW'(head.t2[TsFracW-1:0]) : head.cf;
    end
    if (report_response) begin
      t3_q <= report.stamp;
    end
    // Added 16 bits a cycle while the stamp is split, so no long carry chain sits behind the
    // queue read
    if (resp_state_q == RespSplitT3 && !follow_up_ready) begin
      follow_up_cf_q[TsFracW*follow_up_chunk_q+:TsFracW] <= follow_up_sum[TsFracW-1:0];
      follow_up_carry_q <= follow_up_sum[TsFracW];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      follow_up_chunk_q <= '0;
    end else if (resp_state_q != RespSplitT3) begin
      follow_up_chunk_q <= '0;
    end else if (!follow_up_ready) begin
      follow_up_chunk_q <= follow_up_chunk_q + 1'b1;
    end
  end

  // Stamp split. The seconds come from a product with the reciprocal of 10^9 and the nanoseconds
  // from the stamp less the seconds times 10^9. Each port has its own small multiplier for this,
  // so a response never waits for another port or for the measurement arithmetic.
  localparam int unsigned SplitDigitW = 12;
  localparam int unsigned SplitDigits = 5;
  localparam int unsigned SplitMulW = SplitDigitW * SplitDigits;
  localparam int unsigned SplitCountW = $clog2(SplitDigits + 1);

  typedef enum logic [1:0] {
    SplitIdle,
    SplitSec,
    SplitNs
  } split_state_e;

  split_state_e split_state_q;
  logic split_started_q;
  logic [FrtW-1:TsFracW] split_stamp_q;
  logic [SplitSecW-1:0] split_sec_q;
  logic split_mul_start;
  logic [SplitMulW-1:0] split_mul_a;
  logic [SplitMulW-1:0] split_mul_b;
  logic [SplitCountW-1:0] split_mul_a_digits;
  logic [SplitCountW-1:0] split_mul_b_digits;
  logic split_mul_busy;
  logic split_mul_done;
  logic [2*SplitMulW-1:0] split_product;

  function automatic logic [SplitCountW-1:0] split_digits(input int unsigned width);
    return SplitCountW'((width + SplitDigitW - 1) / SplitDigitW);
  endfunction

  assign split_mul_start = !split_started_q && (split_state_q != SplitIdle);

  always_comb begin
    if (split_state_q == SplitNs) begin
      split_mul_a = SplitMulW'(split_sec_q);
      split_mul_b = SplitMulW'(Billion);
      split_mul_a_digits = split_digits(SplitSecW);
      split_mul_b_digits = split_digits(SplitNsW);
    end else begin
      split_mul_a = SplitMulW'(split_stamp_q);
      split_mul_b = SplitMulW'(Recip);
      split_mul_a_digits = split_digits(FrtW - TsFracW);
      split_mul_b_digits = split_digits(RecipW);
    end
  end

  gi_pdly_mul #(
    .DigitW(SplitDigitW),
    .Digits(SplitDigits)
  ) u_split_mul (
    .clk     (clk),
    .rst_n   (rst_n),
    .start   (split_mul_start),
    .a       (split_mul_a),
    .a_digits(split_mul_a_digits),
    .b       (split_mul_b),
    .b_digits(split_mul_b_digits),
    .busy    (split_mul_busy),
    .done    (split_mul_done),
    .product (split_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_state_q   <= SplitIdle;
      split_started_q <= 1'b0;
      split_done      <= 1'b0;
    end else begin
      split_done <= (split_state_q == SplitNs) && split_mul_done;
      split_started_q <= (split_state_q != SplitIdle) && !split_mul_done;
      case (split_state_q)
        SplitIdle: begin
          if (split_take) begin
            split_state_q <= SplitSec;
          end
        end
        SplitSec: begin
          if (split_mul_done) begin
            split_state_q <= SplitNs;
          end
        end
        SplitNs: begin
          if (split_mul_done) begin
            split_state_q <= SplitIdle;
          end
        end
        default: split_state_q <= SplitIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (split_take) begin
      split_stamp_q <= split_stamp[FrtW-1:TsFracW];
    end
    if (split_state_q == SplitSec && split_mul_done) begin
      split_sec_q <= split_product[RecipShift+:SplitSecW];
    end
    if (split_state_q == SplitNs && split_mul_done) begin
      split_q.sec <= split_sec_q;
      split_q.ns  <= split_stamp_q[TsFracW+:SplitNsW] - split_product[SplitNsW-1:0];
    end
  end

  // Frame fields
  gi_pdly_frame_t frame;
  logic [BodyTsW-1:0] split_body;

  assign split_body = {(SecW - SplitSecW)'(0), split_q.sec, (NsW - SplitNsW)'(0), split_q.ns};

  always_comb begin
    frame = '0;
    case (frame_kind_q)
      FrameResponse: begin
        frame.msg_type = MsgPdelayResp;
        frame.two_step = two_step_q;
        frame.udp = head.udp;
        frame.domain_num = head.domain_num;
        frame.seq_id = head.seq_id;
        frame.cf = response_cf_q;
        frame.body_ts = two_step_q ? split_body : '0;
        frame.req_port_id = head.requester;
      end
      FrameFollowUp: begin
        frame.msg_type = MsgPdelayRespFollowUp;
        frame.udp = head.udp;
        frame.domain_num = head.domain_num;
        frame.seq_id = head.seq_id;
        frame.cf = follow_up_cf_q;
        frame.body_ts = split_body;
        frame.req_port_id = head.requester;
      end
      default: begin
        frame.msg_type = MsgPdelayReq;
        frame.udp = request_udp_q;
        frame.seq_id = request_seq_q;
      end
    endcase
  end

  // Only a turnaround reads the queue head. Every other frame carries zeros, because a request
  // pushed into the empty queue would otherwise change the metadata of a frame that waits.
  logic turnaround;

  assign turnaround = (frame_kind_q == FrameResponse) && !two_step_q;

  assign gen_meta = '{
          udp: frame.udp,
          turnaround: turnaround,
          in_stamp: turnaround ? head.t2 : '0,
          cf_in: turnaround ? head.cf : '0,
          report_stamp: 1'b1
      };

  gi_pdly_gen #(
    .PortIndex(PortIndex),
    .beat_t   (beat_t)
  ) u_gen (
    .clk          (clk),
    .rst_n        (rst_n),
    .start        (frame_start),
    .frame        (frame),
    .mac_addr     (cfg.mac_addr),
    .clock_id     (clock_id),
    .ipv4_addr    (ipv4_addr),
    .ipv4_checksum(ipv4_checksum),
    .busy         (frame_busy),
    .done         (frame_done),
    .gen_valid    (gen_valid),
    .gen_beat     (gen_beat),
    .gen_ready    (gen_ready),
    .report_valid (report_valid)
  );

  // Counters. Discards of the record judging and of the engine can meet in one cycle, so they
  // queue in a small backlog and leave one per cycle.
  logic [BacklogW-1:0] backlog_q;
  logic [BacklogW-1:0] backlog;

  assign backlog = backlog_q + BacklogW'(intake_discard) + BacklogW'(engine_discard);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_q <= '0;
      cnt       <= '0;
    end else begin
      backlog_q         <= (backlog == '0) ? '0 : backlog - 1'b1;
      cnt.discarded     <= (backlog != '0);
      cnt.req_sent      <= report_request && report.sent;
      cnt.resp_sent     <= report_response && report.sent;
      cnt.exchange_done <= engine_exchange;
      cnt.timeout       <= timeout;
      cnt.evt_overflow  <= overflow;
    end
  end

  // Inputs this unit has no use for
  logic unused_signals;

  assign unused_signals = ^{
    cfg.two_step_responder,
    cfg.rx_latency,
    cfg.tx_latency,
    cfg.asymmetry,
    cfg.link_delay,
    cfg.pdly_avg_shift,
    cfg.pdly_window,
    evt.domain_known,
    evt.domain_idx,
    evt.phc_stamp,
    request_count,
    split_mul_busy,
    split_product[2*SplitMulW-1:RecipShift+SplitSecW],
    split_product[RecipShift-1:SplitNsW],
    split_stamp[TsFracW-1:0]
  };

`ifndef SYNTHESIS
  a_split_free_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) split_take |-> split_state_q == SplitIdle);

  a_split_mul_free :
  assert property (@(posedge clk) disable iff (!rst_n) split_mul_start |-> !split_mul_busy);

  a_split_ns_below_second :
  assert property (@(posedge clk) disable iff (!rst_n) split_done |-> split_q.ns < Billion);

  a_split_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
                   split_done |-> (resp_state_q == RespSplitT2 || resp_state_q == RespSplitT3) && !split_pending_q);

  a_sample_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) sample_take |-> slot_full_q);

  a_report_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) report_valid |-> frame_busy);

  a_backlog_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) backlog_q < BacklogW'(4));

  a_one_record_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {request_push, response_one_step, response_two_step, follow_up_match, intake_discard}
  ));

  // The Follow_Up correction is formed in two steps inside the split wait. The history is kept in
  // flops because the simulator's sampled values go wrong inside generate blocks.
  logic [1:0] split_t3_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_t3_history <= '0;
    end else begin
      split_t3_history <= {split_t3_history[0], resp_state_q == RespSplitT3};
    end
  end

  a_follow_up_cf_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
                   resp_state_q == RespSplitT3 && split_done |-> split_t3_history[1]);

  a_response_needs_head :
  assert property (@(posedge clk) disable iff (!rst_n) resp_state_q != RespIdle |-> !request_empty);

  // Metadata holds while a frame waits
  a_gen_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid && !gen_ready |=> $stable(gen_meta));
`endif

endmodule
