// Accept path and launch of one egress port. Beats of one frame at a time come from the fabric
// or from the generator into a hold register with a look-ahead queue behind it, and both ready
// outputs are flops. The MAC grant and slot offset are registered, and the beat in the hold
// register launches in the cycle after its grant once the wire accounting frees its start of
// frame. A frame that asks for a correction sends one request to the correction pipeline.

module gi_egress_launch
  import gi_pkg::*;
#(
  parameter type beat_t = gi_beat_t,
  parameter type rtc_req_t = gi_rtc_req_t,
  parameter int unsigned TagW = 4,
  parameter int unsigned AheadDepth = 16
) (
  input  logic               clk,
  input  logic               rst_n,
  input  logic               link_up,
  input  logic [FrtW-1:0]    frt_lead,
  input  logic [CalW-1:0]    tx_latency,

  // Fabric and generated frames
  input  logic               fab_valid,
  input  beat_t              fab_beat,
  input  logic               fab_meta_valid,
  output logic               fab_ready,
  input  logic               gen_valid,
  input  beat_t              gen_beat,
  output logic               gen_ready,

  // Beats taken into the frame path
  output logic               take,
  output beat_t              take_beat,
  output logic               take_first,
  output logic               take_gen,
  output logic [TagW-1:0]    take_tag,
  output logic [TagW-1:0]    frame_tag,
  output logic               source_gap,

  // Frame in the hold register
  input  logic               leave_allowed,
  input  logic               leave_drop,
  input  logic               request_pending,
  input  rtc_req_t           request_fields,
  output logic               hold_first,
  output logic               start,
  output logic               discard,
  output logic               drop,
  output logic               underrun,
  output logic [FrtW-1:0]    egress_stamp,

  // Launched beat
  output logic               launch,
  output beat_t              launch_beat,
  output logic [KeepW-1:0]   launch_fcs_mask,
  output logic [1:0]         launch_fcs_lane,

  // MAC slot grants
  input  logic               mac_ready,
  input  logic [SubnsW-1:0]  mac_slot_subns,

  // Correction requests
  output logic               rtc_req_valid,
  output rtc_req_t           rtc_req,
  input  logic               rtc_grant
);

  localparam int unsigned CountW = $clog2(AheadDepth + 1);
  localparam int unsigned ByteCountW = $clog2(KeepW + 1);
  localparam int unsigned SpacingW = $clog2(RtcRequestSpacing);
  localparam int unsigned WaitW = $clog2(ArbWaitMax + 2);
  localparam int unsigned SubnsShift = 8;
  localparam int unsigned FcsBytes = 4;
  localparam int unsigned FcsLaneW = $clog2(FcsBytes);
  localparam int unsigned StampHalfW = FrtW / 2;
  localparam int unsigned StampCarries = 3;
  localparam int unsigned OffsetLow = SubnsShift;
  localparam int unsigned OffsetW = SubnsW + 2;
  localparam int unsigned MiddleLow = SubnsShift + SubnsW;
  localparam int unsigned MiddleW = StampHalfW - MiddleLow;
  localparam logic [WireTimeW-1:0] CycleTime = WireCycleTime;
  localparam logic signed [WireTimeW-1:0] WireFloor = -(2 ** (WireTimeW - 2));
  localparam int unsigned WireLowW = 20;
  localparam int unsigned WireHighW = WireTimeW - WireLowW;
  localparam int unsigned WireSumW = WireLowW + 2;
  localparam logic signed [WireHighW-1:0] WireFloorHigh = WireHighW'(WireFloor >>> WireLowW);
  localparam int unsigned WireNetEntries = KeepW + WireGapBytes + 1;

  // Wire time of a number of bytes less one cycle
  typedef logic signed [WireNetEntries-1:0][WireTimeW-1:0] wire_net_table_t;

  function automatic wire_net_table_t wire_net_table();
    for (int count = 0; count < WireNetEntries; count++) begin
      wire_net_table[count] = $signed(count * WireByteTime - WireCycleTime);
    end
  endfunction

  localparam wire_net_table_t WireNet = wire_net_table();

  // Wire time of a beat, with the gap behind a last beat, less one cycle. A table of
  // constants, so no multiplier sits behind the frame inputs.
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

  // Source of the beats
  logic synced;
  logic frame_open;
  logic frame_gen;
  logic fab_take;
  logic gen_take;

  assign fab_take   = fab_valid && fab_ready;
  assign gen_take   = gen_valid && gen_ready;
  assign take_gen   = gen_ready;
  assign take_beat  = gen_ready ? gen_beat : fab_beat;
  assign take       = gen_take || (fab_take && (synced || fab_meta_valid));
  assign take_first = !frame_open;
  assign take_tag   = take_first ? frame_tag + 1'b1 : frame_tag;

  // Ready cycle inside a frame without a beat
  assign source_gap = frame_open && ((fab_ready && !fab_valid) || (gen_ready && !gen_valid));

  // Hold register and look-ahead queue
  logic hold_valid;
  beat_t hold_beat;
  logic signed [WireTimeW-1:0] hold_wire_net;
  logic [ByteCountW-1:0] hold_bytes;
  logic sending;
  logic dropping;
  logic consume;
  logic hold_free;
  logic hold_release;
  logic hold_leave;
  logic pop_release;
  logic hold_load;
  logic store_direct;
  logic ahead_push;
  logic ahead_pop;
  logic ahead_full;
  logic ahead_empty;
  beat_t ahead_head;
  logic [CountW-1:0] ahead_count;
  logic push_open;

  assign consume      = dropping && hold_valid;
  assign hold_free    = start || hold_release;
  assign store_direct = take && ahead_empty && hold_free;
  assign ahead_push   = push_open && ((fab_valid && fab_ready) || (gen_valid && gen_ready));
  assign ahead_pop    = !ahead_empty && (start || pop_release);
  assign hold_load    = store_direct || ahead_pop;

  // Only a beat inside a frame is queued, and a fabric frame is open only once synced, so the
  // push is formed from state and the valid inputs come in last, off the wide take net.
  assign push_open    = frame_open && !(ahead_empty && hold_free);

  gi_fifo #(
    .T    (beat_t),
    .Depth(AheadDepth)
  ) u_ahead (
    .clk  (clk),
    .rst_n(rst_n),
    .push (ahead_push),
    .wdata(take_beat),
    .full (ahead_full),
    .pop  (ahead_pop),
    .rdata(ahead_head),
    .empty(ahead_empty),
    .count(ahead_count)
  );

  // Beat behind the hold register
  logic  next_valid;
  beat_t next_beat;

  assign next_valid = !ahead_empty || take;
  assign next_beat  = ahead_empty ? take_beat : ahead_head;

  // MAC grant and slot offset, registered at the port
  logic grant_q;
  logic [SubnsW-1:0] slot_subns_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
    end else begin
      grant_q <= mac_ready;
    end
  end

  always_ff @(posedge clk) begin
    slot_subns_q <= mac_slot_subns;
  end

  // Launch decision. A frame that may leave is a candidate in its grant cycle, where the link,
  // the spacing and the beat behind it are judged, and starts in the next cycle if the wire is
  // free by then. A discard or drop waits for no grant, and a start of the same cycle goes first.
  logic [WireTimeW-1:0] slot_time;
  logic [SpacingW-1:0] spacing;
  logic wire_free;
  logic spacing_free;
  logic next_known;
  logic next_queued;
  logic send_on;
  logic candidate;
  logic candidate_q;
  logic leave;

  // A beat waits for the beat behind it, which may hold the start of the FCS. A beat being sent
  // looks only in the queue, which keeps the fabric inputs off the launch.
  assign next_known   = hold_beat.last || next_valid;
  assign next_queued  = hold_beat.last || !ahead_empty;
  assign hold_first   = hold_valid && !sending && !dropping;
  assign slot_time    = WireTimeW'({slot_subns_q, SubnsShift'(0)});
  assign spacing_free = !request_pending || (spacing == '0);
  assign candidate    = hold_first && leave_allowed && link_up && !leave_drop && spacing_free && next_known && !start;
  assign start        = candidate_q && grant_q && wire_free;
  assign leave        = hold_first && leave_allowed && !start;
  assign discard      = leave && !link_up;
  assign drop         = leave && link_up && leave_drop;
  assign send_on      = sending && hold_valid && grant_q && next_queued;
  assign launch       = start || send_on;

  // Every way out of the hold register but a start. The start is added last, because it waits
  // for the wire decision.
  assign hold_leave   = hold_first && leave_allowed && (!link_up || leave_drop);
  assign hold_release = !hold_valid || send_on || consume || hold_leave;

  // The same for the queue's pop, which needs a queued beat anyway, so it leaves out the look at
  // the queue that send_on makes. The empty flag then reaches the wide output stage of the queue
  // through two gates instead of through the whole release.
  assign pop_release  = !hold_valid || (sending && hold_valid && grant_q) || consume || hold_leave;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_q <= 1'b0;
      hold_valid  <= 1'b0;
      sending     <= 1'b0;
      dropping    <= 1'b0;
    end else begin
      candidate_q <= candidate;

      if (hold_load) begin
        hold_valid <= 1'b1;
      end else if (hold_free) begin
        hold_valid <= 1'b0;
      end

      if (launch) begin
        sending <= !hold_beat.last;
      end

      // A discarded or dropped frame leaves the hold register one beat per cycle
      if (discard || drop || consume) begin
        dropping <= !hold_beat.last;
      end
    end
  end

  // Wire accounting, in 2^-16 ns from the start of the slot decided now. Inside a frame the
  // count may go negative, because the MAC paces the frame's bytes from its start of frame and
  // a grant gap must not push the next start back. A negative count frees the wire as zero
  // does, so between frames it runs down to the floor, where it stays.
  //
  // The count is kept in two pieces, so that no add in the loop is wider than the low piece.
  // The low piece takes the beat or the cycle, and its carry reaches the high piece one cycle
  // later. The count is thus the high piece plus the pending carry, above the low piece.
  logic [WireLowW-1:0] wire_low;
  logic signed [1:0] wire_carry;
  logic signed [WireHighW-1:0] wire_high;
  logic signed [WireTimeW-1:0] wire_on_start;
  logic signed [WireSumW-1:0] wire_on_launch;
  logic signed [WireSumW-1:0] wire_on_idle;

  assign wire_on_start  = wire_limit($signed(slot_time) + hold_wire_net, !hold_beat.last);
  assign wire_on_launch = $signed({2'b00, wire_low}) + WireSumW'(hold_wire_net);
  assign wire_on_idle   = $signed({2'b00, wire_low}) - $signed(WireSumW'(CycleTime));

  logic [WireLowW-1:0] low_next;
  logic signed [1:0] carry_next;
  logic signed [WireHighW-1:0] high_next;

  always_comb begin
    if (start) begin
      {high_next, low_next} = wire_on_start;
      carry_next = '0;
    end else begin
      {carry_next, low_next} = launch ? wire_on_launch : wire_on_idle;
      high_next = (wire_high < WireFloorHigh) ? WireFloorHigh : wire_high + WireHighW'(wire_carry);
    end
  end

  // The decision takes three flags, formed a cycle ahead: the count is below zero, the count
  // is below 2^20, and the offset of the next grant reaches the low piece. The first two read the
  // high piece for each carry the low piece may give, so the carry only selects between them. The
  // third compares the offset with each low piece the cycle may leave, and the start picks one.
  function automatic logic offset_reaches(input logic [SubnsW-1:0] subns, input logic [WireLowW-1:0] low);
    logic [WireLowW-SubnsShift-1:0] offset_steps;
    logic [WireLowW-SubnsShift-1:0] low_steps;
    offset_steps   = (WireLowW - SubnsShift)'(subns);
    low_steps      = low[WireLowW-1:SubnsShift];
    offset_reaches = (offset_steps >= low_steps) && ((low[SubnsShift-1:0] == '0) || (offset_steps != low_steps));
  endfunction

  logic below_next;
  logic within_next;
  logic reach_next;
  logic wire_below;
  logic wire_within;
  logic wire_reach;

  always_comb begin
    if (start) begin
      reach_next = offset_reaches(mac_slot_subns, wire_on_start[WireLowW-1:0]);
    end else if (launch) begin
      reach_next = offset_reaches(mac_slot_subns, wire_on_launch[WireLowW-1:0]);
    end else begin
      reach_next = offset_reaches(mac_slot_subns, wire_on_idle[WireLowW-1:0]);
    end
  end

  always_comb begin
    case (carry_next)
      2'b11: begin
        below_next  = (high_next <= 0);
        within_next = (high_next == 1);
      end
      2'b01: begin
        below_next  = (high_next < -1);
        within_next = (high_next == -1);
      end
      default: begin
        below_next  = (high_next < 0);
        within_next = (high_next == 0);
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_low    <= '0;
      wire_carry  <= '0;
      wire_high   <= '0;
      wire_below  <= 1'b0;
      wire_within <= 1'b1;
      wire_reach  <= 1'b1;
    end else begin
      wire_low    <= low_next;
      wire_carry  <= carry_next;
      wire_high   <= high_next;
      wire_below  <= below_next;
      wire_within <= within_next;
      wire_reach  <= reach_next;
    end
  end

  assign wire_free = wire_below || (wire_within && wire_reach);

  // Egress stamp, formed in the grant cycle and registered for the start in the next cycle. The
  // slot offset is a late input, so it is added only into its own ten bits, and the carry out of
  // them picks among the upper sums, which are formed beside it for every carry it can give.
  logic [OffsetLow:0] bottom_sum;
  logic [OffsetW-1:0] offset_sum;
  logic [StampCarries-1:0][MiddleW+1:0] middle_sum;
  logic [StampCarries-1:0][StampHalfW-1:0] upper_sum;
  logic [StampCarries-1:0][FrtW-MiddleLow-1:0] above_sum;
  logic [FrtW-MiddleLow-1:0] above;
  logic [FrtW-1:0] stamp_q;

  assign bottom_sum = (OffsetLow + 1)'(frt_lead[OffsetLow-1:0]) + (OffsetLow + 1)'(tx_latency[OffsetLow-1:0]);
  assign offset_sum = OffsetW'(frt_lead[MiddleLow-1:OffsetLow]) + OffsetW'(tx_latency[MiddleLow-1:OffsetLow])
                    + OffsetW'(mac_slot_subns) + OffsetW'(bottom_sum[OffsetLow]);

  for (genvar carry = 0; carry < StampCarries; carry++) begin : g_stamp_carry
    assign middle_sum[carry] = (MiddleW + 2)'(frt_lead[StampHalfW-1:MiddleLow]) + (MiddleW + 2)'(tx_latency[StampHalfW-1:MiddleLow])
                             + (MiddleW + 2)'(carry);
    assign upper_sum[carry] = frt_lead[FrtW-1:StampHalfW] + StampHalfW'(carry);
  end

  // The offset and the middle both carry at most 2
  function automatic logic [StampHalfW-1:0] pick_upper(input logic [1:0] carry,
                                                       input logic [StampCarries-1:0][StampHalfW-1:0] sums);
    case (carry)
      2'd0: pick_upper = sums[0];
      2'd1: pick_upper = sums[1];
      default: pick_upper = sums[2];
    endcase
  endfunction

  for (genvar carry = 0; carry < StampCarries; carry++) begin : g_stamp_above
    assign above_sum[carry] = {pick_upper(middle_sum[carry][MiddleW+:2], upper_sum), middle_sum[carry][MiddleW-1:0]};
  end

  always_comb begin
    case (offset_sum[SubnsW+:2])
      2'd0: above = above_sum[0];
      2'd1: above = above_sum[1];
      default: above = above_sum[2];
    endcase
  end

  always_ff @(posedge clk) begin
    stamp_q <= {above, offset_sum[SubnsW-1:0], bottom_sum[OffsetLow-1:0]};
  end

  assign egress_stamp = stamp_q;

  // Underrun. A frame with gaps counts once, at its start or at its first gap after it, so a
  // frame that does not leave never counts.
  logic frame_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_gap <= 1'b0;
    end else if (take && take_first) begin
      frame_gap <= 1'b0;
    end else if (source_gap) begin
      frame_gap <= 1'b1;
    end
  end

  assign underrun = (start && (frame_gap || source_gap)) || (source_gap && sending && !frame_gap);

  // Beat in the hold register. It loads whenever the register frees, with a beat taken or not,
  // so the fabric valid stays off the enable, and hold_valid marks a stale beat.
  always_ff @(posedge clk) begin
    if (hold_free) begin
      hold_beat     <= next_beat;
      hold_bytes    <= keep_bytes(next_beat.keep);
      hold_wire_net <= beat_wire_net(keep_bytes(next_beat.keep), next_beat.last);
    end
  end

  // FCS lanes of a launched beat, where a last beat under four bytes puts some in the beat before
  logic next_short;
  logic [ByteCountW-1:0] next_bytes;

  assign next_bytes  = keep_bytes(next_beat.keep);
  assign next_short  = next_valid && next_beat.last && (next_bytes < ByteCountW'(FcsBytes));
  assign launch_beat = hold_beat;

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

  // Ready for the next cycle, from the state this cycle leaves behind. Inside a frame a beat
  // needs a free queue entry whatever the hold register does, and a first beat needs the hold
  // register and the queue empty, so it goes straight into the hold register. At a frame
  // boundary ready goes only to a source that already waits, and a waiting generated frame
  // goes first.
  //
  // A last beat being sent whose slot is granted now leaves in the next cycle, so its hold
  // register counts as free for a first beat taken then. This is the one use of the grant
  // before its register, and it keeps the frames as close as they were before the grant was
  // registered.
  logic hold_valid_next;
  logic hold_last_next;
  logic sending_next;
  logic leaving_next;
  logic [CountW-1:0] count_next;
  logic open_next;
  logic gen_next;
  logic room_next;
  logic empty_next;
  logic gen_waiting;
  logic fab_waiting;

  assign hold_valid_next = hold_load || (hold_valid && !hold_free);
  assign hold_last_next  = hold_load ? next_beat.last : hold_beat.last;
  assign sending_next    = launch ? !hold_beat.last : sending;
  assign leaving_next    = hold_valid_next && hold_last_next && sending_next && mac_ready;
  assign count_next      = ahead_count + CountW'(ahead_push) - CountW'(ahead_pop);
  assign open_next       = take ? !take_beat.last : frame_open;
  assign gen_next        = (take && take_first) ? take_gen : frame_gen;
  assign room_next       = (32'(count_next) < AheadDepth);
  assign empty_next      = (!hold_valid_next || leaving_next) && (count_next == '0);
  assign gen_waiting     = gen_valid && !gen_take;
  assign fab_waiting     = fab_valid && !fab_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fab_ready <= 1'b0;
      gen_ready <= 1'b0;
    end else if (open_next) begin
      fab_ready <= room_next && !gen_next;
      gen_ready <= room_next && gen_next;
    end else begin
      fab_ready <= empty_next && fab_waiting && !gen_waiting;
      gen_ready <= empty_next && gen_waiting;
    end
  end

  // Frame being taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced     <= 1'b0;
      frame_open <= 1'b0;
      frame_gen  <= 1'b0;
      frame_tag  <= '0;
    end else begin
      if (fab_take && fab_meta_valid) begin
        synced <= 1'b1;
      end
      if (take) begin
        frame_open <= !take_beat.last;
        frame_gen  <= gen_next;
        frame_tag  <= take_tag;
      end
    end
  end

  // Correction request. It is offered in the cycle of the start, one cycle after the grant, as
  // the ready latency counts it, and a register holds it until the pipeline takes it. The
  // spacing counts from the grant.
  logic request;
  logic request_held;
  logic [WaitW-1:0] request_wait;
  rtc_req_t request_word;
  rtc_req_t held_word;

  assign request = start && request_pending;

  always_comb begin
    request_word          = request_fields;
    request_word.eg_stamp = egress_stamp;
  end

  assign rtc_req_valid = request || request_held;
  assign rtc_req       = request_held ? held_word : request_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_held <= 1'b0;
      spacing      <= '0;
      request_wait <= '0;
    end else begin
      request_held <= rtc_req_valid && !rtc_grant;

      if (request) begin
        spacing <= SpacingW'(RtcRequestSpacing - 1 - GrantCycles);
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
      held_word <= request_word;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{hold_bytes[ByteCountW-1:FcsLaneW], ahead_full};

  // A testbench that provokes an underrun on purpose defines GI_ALLOW_UNDERRUN
`ifdef GI_ALLOW_UNDERRUN
  localparam bit CheckUnderrun = 1'b0;
`else
  localparam bit CheckUnderrun = 1'b1;
`endif

`ifndef SYNTHESIS
  // Fabric and generator contract, a beat in every ready cycle within a frame
  a_fabric_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) CheckUnderrun && !frame_gen |-> !source_gap);

  a_generator_beat_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n) frame_gen |-> !source_gap);

  a_meta_on_first_beat :
  assert property (@(posedge clk) disable iff (!rst_n) synced && fab_take && fab_meta_valid |-> !frame_open);

  a_fabric_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fab_valid |-> (fab_beat.last ? (fab_beat.keep[0] && ((fab_beat.keep & (fab_beat.keep + 1'b1)) == '0))
                                                : (fab_beat.keep == '1)));

  a_generator_keep :
  assert property (@(posedge clk) disable iff (!rst_n)
                   gen_valid |-> (gen_beat.last ? (gen_beat.keep[0] && ((gen_beat.keep & (gen_beat.keep + 1'b1)) == '0))
                                                : (gen_beat.keep == '1)));

  a_fabric_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fab_valid && !fab_ready |=> fab_valid && $stable(
      {fab_beat, fab_meta_valid}
  ));

  a_generator_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid && !gen_ready |=> gen_valid && $stable(gen_beat));

  // One source at a time, and a ready inside a frame always has room behind it
  a_ready_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(fab_ready && gen_ready));

  a_ready_source :
  assert property (@(posedge clk) disable iff (!rst_n) frame_open && (fab_ready || gen_ready) |-> gen_ready == frame_gen);

  a_ahead_room :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push |-> !ahead_full);

  // The hold register and the queue carry one frame, the one the walk describes
  a_first_beat_direct :
  assert property (@(posedge clk) disable iff (!rst_n) take && take_first |-> store_direct && (!hold_valid || launch));

  a_last_beat_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) leaving_next |=> launch);

  a_ahead_push :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push == (take && !store_direct));

  a_ahead_not_first :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_push |-> frame_open);

  a_ahead_behind_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !ahead_empty |-> hold_valid);

  a_leave_once :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({start, discard, drop}));

  // The two pieces decide as one plain count would, which never stops at zero or the floor
  longint wire_plain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wire_plain <= '0;
    end else if (start) begin
      wire_plain <= longint'(slot_time) + longint'(hold_wire_net);
    end else if (launch) begin
      wire_plain <= wire_plain + longint'(hold_wire_net);
    end else begin
      wire_plain <= wire_plain - longint'(CycleTime);
    end
  end

  a_wire_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   candidate_q && grant_q |-> wire_free == (longint'(slot_time) >= wire_plain));

  a_wire_floor :
  assert property (@(posedge clk) disable iff (!rst_n) wire_high >= WireFloorHigh - 1);

  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_req_valid && !rtc_grant |=> rtc_req_valid);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_req_valid && !rtc_grant |=> $stable(rtc_req));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) rtc_grant |-> rtc_req_valid);

  a_request_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) request |-> !request_held);

  a_request_wait :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(request_wait) <= ArbWaitMax);

  // Lead time and port latency of the grant cycle
  logic [FrtW-1:0] lead_granted;
  logic [CalW-1:0] latency_granted;

  always_ff @(posedge clk) begin
    lead_granted    <= frt_lead;
    latency_granted <= tx_latency;
  end

  a_egress_stamp :
  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> egress_stamp == lead_granted + FrtW'(slot_time) + FrtW'(latency_granted));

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

  // The slot decided now was granted in the cycle before
  assign slot_cross_time = grant_time - ScaledCycle + longint'(slot_subns_q) * ScaledSubns;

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
