// Two-step path of one egress port. A two-step Sync copy that starts leaves a residence
// request behind, and its result goes to the tracker once the copy's header check at the end
// of the delay line has passed. A Follow_Up copy with a handle waits in the hold register
// until no residence write of the port is outstanding and its own header check is decided,
// then reads its slot, and on a hit the corrected field is summed in two stages before it may
// start. Every Follow_Up copy with a handle sends exactly one read or release unless it is too
// old when it would send it, in which case it sends nothing and is dropped where it would read.
// A residence write too old when it resolves stores nothing. A copy that sees the link down
// while its read is in flight leaves discarded.

module gi_egress_follow
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type rtc_rsp_t = gi_rtc_rsp_t,
  parameter type egr_t = gi_trk_egr_t,
  parameter type slot_t = gi_trk_slot_t
) (
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   link_up,
  input  logic [FrtW-1:0]        frt_lead,

  // Frame in the hold register, and the record stamp of the frame being taken
  input  logic                   take_follow_up,
  input  logic [FrtW-1:0]        take_stamp,
  input  logic                   hold_follow_up,
  input  gi_handle_t             handle,
  input  logic [NumPorts-1:0]    dest_mask,
  input  logic [FrtW-1:0]        stamp,
  input  logic [CfW-1:0]         cf_in,
  input  logic [LinkDelayW-1:0]  link_delay,
  input  logic                   early_decided,
  input  logic                   early_pass,
  input  logic                   hold_first,
  input  logic                   start,
  input  logic                   discard,
  input  logic                   drop,
  output logic                   follow_up_leave,
  output logic                   follow_up_miss,
  output logic                   follow_up_down,

  // Residences of two-step Sync copies
  input  logic                   residence_start,
  input  logic                   rtc_rsp_valid,
  input  rtc_rsp_t               rtc_rsp,
  input  logic                   verdict_valid,
  input  logic                   verdict_pass,

  // Tracker
  output logic                   trk_egr_valid,
  output egr_t                   trk_egr,
  input  logic                   trk_slot_valid,
  input  slot_t                  trk_slot,

  // Follow_Up corrections toward the rewrite, in frame order
  output logic [CfW-1:0]         value,
  output logic                   value_saturated,
  input  logic                   value_pop
);

  localparam int unsigned OpenW = 3;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned HalfW = CfW / 2;
  localparam int unsigned LowSumW = HalfW + 2;
  localparam int unsigned HighSumW = HalfW + 2;
  localparam int unsigned AgeLimitW = ResidenceLimitW;
  localparam int unsigned AgePartW = 16;
  localparam int unsigned AgeParts = FrtW / AgePartW;
  localparam int unsigned AgeEdgePart = AgeLimitW / AgePartW;
  localparam int unsigned AgeEdgeBit = AgeLimitW % AgePartW;

  if (AgeEdgeBit == 0 || FrtW % AgePartW != 0) begin : g_age_layout
    $error("gi_egress_follow: the age limit must fall inside a part of the stamp");
  end

  typedef enum logic [2:0] {
    FollowIdle,
    FollowWait,
    FollowRead,
    FollowLow,
    FollowHigh,
    FollowReady,
    FollowPass,
    FollowMiss
  } follow_e;

  typedef struct packed {
    gi_handle_t handle;
    logic [NumPorts-1:0] dest_mask;
    logic [FrtW-1:0] stamp;
  } copy_t;

  typedef struct packed {
    logic poison;
    logic [CfW-1:0] value;
  } result_t;

  typedef struct packed {
    logic saturated;
    logic [CfW-1:0] value;
  } sum_t;

  // Age of a copy, frt_lead less its record stamp, as 16-bit differences with their borrows. The
  // fabric's stamp reaches a subtract straight from the port, so no subtract is wider than a
  // part, and the borrows are applied inside the range test, which needs no carry chain.
  typedef struct packed {
    logic [AgeParts-1:0] borrow;
    logic [AgeParts-1:0][AgePartW-1:0] part;
  } age_t;

  function automatic age_t age_parts(input logic [FrtW-1:0] lead, input logic [FrtW-1:0] record_stamp);
    age_t age;
    logic [AgePartW:0] difference;
    for (int index = 0; index < AgeParts; index++) begin
      difference = {1'b0, lead[index*AgePartW+:AgePartW]} - {1'b0, record_stamp[index*AgePartW+:AgePartW]};
      age.borrow[index] = difference[AgePartW];
      age.part[index] = difference[AgePartW-1:0];
    end
    return age;
  endfunction

  // In range when the bits from the limit up are all zeros or all ones. A part less its borrow
  // in is zero when it is the borrow, and all ones when it is the borrow less one.
  function automatic logic age_out(input age_t age);
    logic [AgeParts-1:0] borrow_in;
    logic edge_in;
    logic [AgePartW-AgeEdgeBit-1:0] edge_field;
    logic zeros;
    logic ones;
    borrow_in[0] = 1'b0;
    for (int index = 1; index < AgeParts; index++) begin
      borrow_in[index] = age.borrow[index-1] || (borrow_in[index-1] && (age.part[index-1] == '0));
    end
    edge_in = borrow_in[AgeEdgePart] && (age.part[AgeEdgePart][AgeEdgeBit-1:0] == '0);
    edge_field = age.part[AgeEdgePart][AgePartW-1:AgeEdgeBit];
    zeros = edge_in ? (edge_field == (AgePartW - AgeEdgeBit)'(1)) : (edge_field == '0);
    ones = edge_in ? (edge_field == '0) : (edge_field == '1);
    for (int index = AgeEdgePart + 1; index < AgeParts; index++) begin
      zeros = zeros && (borrow_in[index] ? (age.part[index] == AgePartW'(1)) : (age.part[index] == '0));
      ones  = ones && (borrow_in[index] ? (age.part[index] == '0) : (age.part[index] == '1));
    end
    return !(zeros || ones);
  endfunction

  // Residence writes. The copy, its result and its verdict each wait in a queue of their own,
  // in frame order, and the write is decided once all three are there.
  logic result_mine;
  logic head_changed;
  age_t head_age;
  logic head_expired;
  logic copy_empty;
  logic result_empty;
  logic verdict_empty;
  logic copy_full;
  logic result_full;
  logic verdict_full;
  copy_t copy_in;
  copy_t copy_head;
  result_t result_in;
  result_t result_head;
  logic verdict_head;
  logic resolve;
  logic store;
  logic [OpenW-1:0] open_writes;
  logic [$clog2(QueueDepth+1)-1:0] copy_count;
  logic [$clog2(QueueDepth+1)-1:0] result_count;
  logic [$clog2(QueueDepth+1)-1:0] verdict_count;

  assign result_mine = rtc_rsp_valid && (rtc_rsp.port == PortW'(PortIndex)) && (rtc_rsp.kind == RtcResidence);
  assign copy_in     = '{handle: handle, dest_mask: dest_mask, stamp: stamp};
  assign result_in   = '{poison: rtc_rsp.poison, value: rtc_rsp.value};
  assign resolve     = !copy_empty && !result_empty && !verdict_empty && !head_changed;
  assign store       = resolve && verdict_head && !result_head.poison && !head_expired;

  gi_fifo #(
    .T    (copy_t),
    .Depth(QueueDepth)
  ) u_copies (
    .clk  (clk),
    .rst_n(rst_n),
    .push (residence_start),
    .wdata(copy_in),
    .full (copy_full),
    .pop  (resolve),
    .rdata(copy_head),
    .empty(copy_empty),
    .count(copy_count)
  );

  gi_fifo #(
    .T    (result_t),
    .Depth(QueueDepth)
  ) u_results (
    .clk  (clk),
    .rst_n(rst_n),
    .push (result_mine),
    .wdata(result_in),
    .full (result_full),
    .pop  (resolve),
    .rdata(result_head),
    .empty(result_empty),
    .count(result_count)
  );

  gi_fifo #(
    .T    (logic),
    .Depth(QueueDepth)
  ) u_verdicts (
    .clk  (clk),
    .rst_n(rst_n),
    .push (verdict_valid),
    .wdata(verdict_pass),
    .full (verdict_full),
    .pop  (resolve),
    .rdata(verdict_head),
    .empty(verdict_empty),
    .count(verdict_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_writes <= '0;
    end else begin
      open_writes <= open_writes + OpenW'(residence_start) - OpenW'(resolve);
    end
  end

  // Age of the head copy, taken every cycle and used one cycle later. The register follows the
  // head with a cycle's delay, so a resolve waits one cycle after the head changes.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_changed <= 1'b0;
    end else begin
      head_changed <= resolve || (residence_start && copy_empty);
    end
  end

  always_ff @(posedge clk) begin
    head_age <= age_parts(frt_lead, copy_head.stamp);
  end

  assign head_expired = age_out(head_age);

  // Age of the Follow_Up copy, taken every cycle and used one cycle later. The hold register
  // has its record stamp only from the cycle after the take, so the take cycle works on the
  // fabric's stamp in a register of its own. The choice between the two is made after the
  // registers, which keeps the take decode off the subtracts.
  age_t take_age;
  age_t hold_age;
  logic took_q;
  logic expired;

  always_ff @(posedge clk) begin
    take_age <= age_parts(frt_lead, take_stamp);
    hold_age <= age_parts(frt_lead, stamp);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q <= 1'b0;
    end else begin
      took_q <= take_follow_up;
    end
  end

  assign expired = age_out(took_q ? take_age : hold_age);

  // Follow_Up copy in the hold register
  follow_e state;
  logic settled;
  logic leaves;
  logic wants_read;
  logic wants_pass;
  logic send_read;
  logic send_release;
  logic [CfW-1:0] slot_residence;
  logic [LowSumW-1:0] low_sum;
  logic [HighSumW-1:0] high_sum;
  logic [HighSumW-1:0] sum_high;
  logic [HalfW-1:0] sum_low;
  logic [HighSumW-1:0] high_base;
  sum_t sum;

  assign settled = hold_follow_up && hold_first && (state == FollowWait) && (open_writes == '0);
  assign wants_read = settled && link_up && early_decided && early_pass;
  assign wants_pass = settled && (!link_up || (early_decided && !early_pass));
  assign send_read = wants_read && !expired;
  assign send_release = wants_pass && !expired;
  assign leaves = hold_first && (start || discard || drop);

  // A copy that finds the link down leaves at once, discarded, with its release unless it is too old
  assign follow_up_leave = (settled && !link_up) || (state == FollowReady) || (state == FollowPass)
                         || (state == FollowMiss);
  assign follow_up_miss = (state == FollowMiss);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= FollowIdle;
    end else if (take_follow_up) begin
      state <= FollowWait;
    end else if (leaves) begin
      state <= FollowIdle;
    end else begin
      case (state)
        FollowWait: begin
          if (wants_read) begin
            state <= expired ? FollowMiss : FollowRead;
          end else if (wants_pass) begin
            state <= FollowPass;
          end
        end
        FollowRead: begin
          if (trk_slot_valid) begin
            state <= trk_slot.hit ? FollowLow : FollowMiss;
          end
        end
        FollowLow: state <= FollowHigh;
        FollowHigh: state <= FollowReady;
        default: ;
      endcase
    end
  end

  // A copy cannot leave while its read is in flight. If the link is down in that time, the copy
  // is discarded once it may leave, even with the link up again, because it was handed over
  // before the link came back and no longer waits for a residence write.
  logic down_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_seen <= 1'b0;
    end else if (take_follow_up || leaves) begin
      down_seen <= 1'b0;
    end else if (!link_up && ((state == FollowRead) || (state == FollowLow) || (state == FollowHigh))) begin
      down_seen <= 1'b1;
    end
  end

  assign follow_up_down = down_seen;

  // Follow_Up correction sat64(CF_in + residence + LD), low halves first. The low half of
  // CF_in + LD is ready long before the slot answer, because the copy waits at least three
  // cycles for it.
  logic [HalfW:0] base_low;

  always_ff @(posedge clk) begin
    base_low <= (HalfW + 1)'(cf_in[HalfW-1:0]) + (HalfW + 1)'(link_delay);
  end

  always_ff @(posedge clk) begin
    if ((state == FollowRead) && trk_slot_valid) begin
      slot_residence <= trk_slot.residence;
    end
    if (state == FollowLow) begin
      low_sum   <= LowSumW'(base_low) + LowSumW'(slot_residence[HalfW-1:0]);
      high_base <= {{2{cf_in[CfW-1]}}, cf_in[CfW-1:HalfW]} + {{2{slot_residence[CfW-1]}}, slot_residence[CfW-1:HalfW]};
    end
    if (state == FollowHigh) begin
      sum_high <= high_sum;
      sum_low  <= low_sum[HalfW-1:0];
    end
  end

  // Saturation on the way into the queue
  logic [HighSumW-HalfW:0] sum_top;

  assign sum_top = sum_high[HighSumW-1:HalfW-1];

  always_comb begin
    sum.saturated = (sum_top != '0) && (sum_top != '1);
    if (!sum.saturated) begin
      sum.value = {sum_high[HalfW-1:0], sum_low};
    end else if (sum_high[HighSumW-1]) begin
      sum.value = {1'b1, (CfW - 1)'(0)};
    end else begin
      sum.value = {1'b0, {(CfW - 1) {1'b1}}};
    end
  end

  // The upper halves are added beside the low half, so only its carry is left for the next cycle
  assign high_sum = high_base + HighSumW'(low_sum[LowSumW-1:HalfW]);

  // Corrections wait here until their frame's last beat leaves the delay line
  logic value_empty;
  logic value_full;
  sum_t value_head;
  logic [1:0] value_count;
  localparam int unsigned ValueDepth = 2;

  gi_fifo #(
    .T    (sum_t),
    .Depth(ValueDepth)
  ) u_values (
    .clk  (clk),
    .rst_n(rst_n),
    .push (start && (state == FollowReady)),
    .wdata(sum),
    .full (value_full),
    .pop  (value_pop),
    .rdata(value_head),
    .empty(value_empty),
    .count(value_count)
  );

  assign value           = value_head.value;
  assign value_saturated = value_head.saturated;

  // Tracker operations, one per cycle at most
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_egr_valid <= 1'b0;
    end else begin
      trk_egr_valid <= store || send_read || send_release;
    end
  end

  always_ff @(posedge clk) begin
    if (store) begin
      trk_egr.op        <= TrkEgrStamp;
      trk_egr.handle    <= copy_head.handle;
      trk_egr.dest_mask <= copy_head.dest_mask;
      trk_egr.residence <= result_head.value;
    end else begin
      trk_egr.op        <= send_read ? TrkEgrRead : TrkEgrRelease;
      trk_egr.handle    <= handle;
      trk_egr.dest_mask <= dest_mask;
      trk_egr.residence <= '0;
    end
  end

  logic unused_bits;
  assign unused_bits = ^{rtc_rsp.saturated, copy_count, result_count, verdict_count, value_count, value_empty, value_full};

`ifndef SYNTHESIS
  a_one_operation :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({store, send_read, send_release}));

  a_copy_room :
  assert property (@(posedge clk) disable iff (!rst_n) residence_start |-> !copy_full);

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_mine |-> !result_full);

  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_valid |-> !verdict_full);

  a_open_range :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(open_writes) <= QueueDepth);

  // Every result and verdict belongs to a copy that started
  a_result_owned :
  assert property (@(posedge clk) disable iff (!rst_n) result_count <= copy_count);

  a_verdict_owned :
  assert property (@(posedge clk) disable iff (!rst_n) verdict_count <= copy_count);

  // The tracker answers a read exactly TrkReadLatency cycles later, and only a read
  a_slot_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
                   trk_egr_valid && (trk_egr.op == TrkEgrRead) |-> ##TrkReadLatency trk_slot_valid);

  a_slot_requested :
  assert property (@(posedge clk) disable iff (!rst_n) trk_slot_valid |-> state == FollowRead);

  // A Follow_Up copy never starts before its correction is summed
  a_start_summed :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_follow_up && hold_first && start |-> (state == FollowReady) || (state == FollowPass));

  a_down_discarded :
  assert property (@(posedge clk) disable iff (!rst_n) down_seen |-> !start);

  a_value_room :
  assert property (@(posedge clk) disable iff (!rst_n) start && (state == FollowReady) |-> !value_full);

  a_value_pop :
  assert property (@(posedge clk) disable iff (!rst_n) value_pop |-> !value_empty);

  // A Follow_Up copy waits in the hold register from its first beat until it leaves
  a_follow_up_waits :
  assert property (@(posedge clk) disable iff (!rst_n) (state != FollowIdle) |-> hold_follow_up);

  // Whole age rule on frt_lead of the cycle before, against the stamp of the record taken
  localparam longint AgeLimit = longint'(1) <<< AgeLimitW;

  function automatic logic age_in_limit(input logic [FrtW-1:0] lead, input logic [FrtW-1:0] record_stamp);
    longint age;
    age = longint'(lead - record_stamp);
    return (age >= -AgeLimit) && (age < AgeLimit);
  endfunction

  logic age_taken;
  logic [FrtW-1:0] taken_stamp;
  logic [FrtW-1:0] lead_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_taken <= 1'b0;
    end else if (take_follow_up) begin
      age_taken <= 1'b1;
    end else if (leaves) begin
      age_taken <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    lead_before <= frt_lead;
    if (take_follow_up) begin
      taken_stamp <= take_stamp;
    end
  end

  logic follow_in_limit;
  logic head_in_limit;

  assign follow_in_limit = age_in_limit(lead_before, taken_stamp);
  assign head_in_limit   = age_in_limit(lead_before, copy_head.stamp);

  // A copy settles, and a residence write resolves, with the rule on the cycle before for its own record
  a_age_ready :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> age_taken && (expired == !follow_in_limit));

  a_residence_age_ready :
  assert property (@(posedge clk) disable iff (!rst_n) resolve |-> head_expired == !head_in_limit);

  a_residence_expired_unstored :
  assert property (@(posedge clk) disable iff (!rst_n) resolve && head_expired |-> !store);

  // A copy too old sends nothing to the tracker, and where it would read it is dropped as on a miss
  a_expired_silent :
  assert property (@(posedge clk) disable iff (!rst_n) settled && expired |-> !send_read && !send_release);

  a_expired_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) wants_read && expired |=> state == FollowMiss);
`endif

endmodule
