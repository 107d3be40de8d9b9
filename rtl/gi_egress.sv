// Egress front end of one port. Fabric frames and generated frames share one accept path, and
// the metadata of a frame's first beat decides how the frame leaves: corrected, sent untouched
// with its residence kept for the tracker, held until its Follow_Up correction is known,
// dropped, or passed as it came. The launch, the header check and the two-step path are
// modules of their own, and this one decodes the metadata, keeps what the frame asks for and
// counts.

module gi_egress
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type meta_t = gi_egr_meta_t,
  parameter type rtc_req_t = gi_rtc_req_t,
  parameter type rtc_rsp_t = gi_rtc_rsp_t,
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

  // Correction requests and results
  output logic                rtc_req_valid,
  output rtc_req_t            rtc_req,
  input  logic                rtc_grant,
  input  logic                rtc_rsp_valid,
  input  rtc_rsp_t            rtc_rsp,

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

  localparam int unsigned TagW = 4;

  // A held Follow_Up takes its whole PTP header and the four bytes behind it before it reads
  // its slot, and with two VLAN tags and the longest IPv4 header that is 16 beats.
  localparam int unsigned AheadDepth = 16;

  // Beats taken into the frame path
  logic take;
  beat_t take_beat;
  logic take_first;
  logic take_gen;
  logic [TagW-1:0] take_tag;
  logic [TagW-1:0] frame_tag;
  logic source_gap;

  // Metadata decode
  gi_ing_rec_t rec;
  logic ptp;
  logic known;
  logic one_step_type;
  logic two_step_type;
  logic follow_up_type;

  assign rec = fab_meta.rec;
  assign ptp = fab_meta_valid && (rec.cls == ClassPtp) && (rec.action == ActForward);
  assign known = fab_meta_valid && ((rec.cls == ClassPtp) || (rec.cls == ClassUnknownDomain)) && (rec.action == ActForward);

  always_comb begin
    one_step_type  = 1'b0;
    two_step_type  = 1'b0;
    follow_up_type = 1'b0;
    case (rec.msg_type)
      MsgSync, MsgPdelayResp: begin
        one_step_type = !rec.two_step;
        two_step_type = rec.two_step;
      end
      MsgDelayReq, MsgPdelayReq: one_step_type = 1'b1;
      MsgFollowUp, MsgPdelayRespFollowUp: follow_up_type = 1'b1;
      default: ;
    endcase
  end

  // What a first beat's frame asks for
  logic first_one_step;
  logic first_turnaround;
  logic first_residence;
  logic first_follow_up;
  logic first_drop;
  logic first_unhandled;
  logic first_udp;
  logic [MsgTypeW-1:0] first_msg_type;
  rtc_req_t first_fields;

  always_comb begin
    first_one_step   = 1'b0;
    first_turnaround = 1'b0;
    first_residence  = 1'b0;
    first_follow_up  = 1'b0;
    first_drop       = 1'b0;
    first_unhandled  = 1'b0;
    first_fields     = '0;
    if (take_gen) begin
      first_turnaround            = gen_meta.turnaround;
      first_udp                   = gen_meta.udp;
      first_msg_type              = MsgPdelayResp;
      first_fields.kind           = RtcTurnaround;
      first_fields.in_stamp_valid = 1'b1;
      first_fields.in_stamp       = gen_meta.in_stamp;
      first_fields.cf_in          = gen_meta.cf_in;
      first_fields.rr             = RrW'(1) << RrFracW;
    end else begin
      first_one_step              = ptp && one_step_type;
      first_residence             = ptp && two_step_type && rec.handle_valid;
      first_unhandled             = ptp && two_step_type && !rec.handle_valid;
      first_follow_up             = known && follow_up_type && rec.handle_valid;
      first_drop                  = ptp && follow_up_type && !rec.handle_valid;
      first_udp                   = rec.udp;
      first_msg_type              = rec.msg_type;
      first_fields.kind           = two_step_type ? RtcResidence : RtcOneStep;
      first_fields.in_stamp_valid = rec.stamp_valid;
      first_fields.in_stamp       = rec.stamp;
      first_fields.cf_in          = rec.cf_in;
      first_fields.rr             = rec.rr;
      first_fields.link_delay     = rec.link_delay;
    end
  end

  logic first_check;
  logic first_correct;
  logic take_follow_up;

  assign first_correct  = first_one_step || first_turnaround;
  assign first_check    = first_correct || first_residence || first_follow_up;
  assign take_follow_up = take && take_first && first_follow_up;

  // Frame in the hold register
  logic hold_request;
  logic hold_residence;
  logic hold_follow_up;
  logic hold_drop;
  logic hold_unhandled;
  logic hold_report;
  rtc_req_t hold_fields;
  gi_handle_t hold_handle;
  logic [NumPorts-1:0] hold_dest_mask;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_request   <= 1'b0;
      hold_residence <= 1'b0;
      hold_follow_up <= 1'b0;
      hold_drop      <= 1'b0;
      hold_unhandled <= 1'b0;
      hold_report    <= 1'b0;
    end else if (take && take_first) begin
      hold_request   <= first_correct || first_residence;
      hold_residence <= first_residence;
      hold_follow_up <= first_follow_up;
      hold_drop      <= first_drop;
      hold_unhandled <= first_unhandled;
      hold_report    <= take_gen && gen_meta.report_stamp;
    end
  end

  always_ff @(posedge clk) begin
    if (take && take_first) begin
      hold_fields    <= first_fields;
      hold_handle    <= rec.handle;
      hold_dest_mask <= fab_meta.dest_mask;
    end
  end

  // Launch
  logic leave_allowed;
  logic leave_drop;
  logic hold_first;
  logic start;
  logic discard;
  logic drop;
  logic underrun;
  logic [FrtW-1:0] egress_stamp;
  logic launch;
  beat_t launch_beat;
  logic [KeepW-1:0] launch_fcs_mask;
  logic [1:0] launch_fcs_lane;
  logic follow_up_leave;
  logic follow_up_miss;
  logic follow_up_down;
  logic launch_link_up;
  logic residence_start;

  assign leave_allowed = !hold_follow_up || follow_up_leave;
  assign leave_drop    = hold_drop || (hold_follow_up && follow_up_miss);
  assign residence_start = start && hold_residence;

  // A Follow_Up copy that saw the link down with its read in flight leaves as if the link were down
  assign launch_link_up = link_up && !follow_up_down;

  gi_egress_launch #(
    .beat_t    (beat_t),
    .rtc_req_t (rtc_req_t),
    .TagW      (TagW),
    .AheadDepth(AheadDepth)
  ) u_launch (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (launch_link_up),
    .frt_lead       (frt_lead),
    .tx_latency     (cfg.port[PortIndex].tx_latency),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_meta_valid (fab_meta_valid),
    .fab_ready      (fab_ready),
    .gen_valid      (gen_valid),
    .gen_beat       (gen_beat),
    .gen_ready      (gen_ready),
    .take           (take),
    .take_beat      (take_beat),
    .take_first     (take_first),
    .take_gen       (take_gen),
    .take_tag       (take_tag),
    .frame_tag      (frame_tag),
    .source_gap     (source_gap),
    .leave_allowed  (leave_allowed),
    .leave_drop     (leave_drop),
    .request_pending(hold_request),
    .request_fields (hold_fields),
    .hold_first     (hold_first),
    .start          (start),
    .discard        (discard),
    .drop           (drop),
    .underrun       (underrun),
    .egress_stamp   (egress_stamp),
    .launch         (launch),
    .launch_beat    (launch_beat),
    .launch_fcs_mask(launch_fcs_mask),
    .launch_fcs_lane(launch_fcs_lane),
    .mac_ready      (mac_ready),
    .mac_slot_subns (mac_slot_subns),
    .rtc_req_valid  (rtc_req_valid),
    .rtc_req        (rtc_req),
    .rtc_grant      (rtc_grant)
  );

  // Header check and control word
  logic early_decided;
  logic early_pass;
  logic [CfW-1:0] follow_up_value;
  logic follow_up_saturated;
  logic follow_up_pop;
  logic verdict_valid;
  logic verdict_pass;
  logic mismatch;

  gi_egress_check #(
    .beat_t(beat_t),
    .ctl_t (ctl_t),
    .TagW  (TagW)
  ) u_check (
    .clk                (clk),
    .rst_n              (rst_n),
    .take               (take),
    .take_beat          (take_beat),
    .take_first         (take_first),
    .take_tag           (take_tag),
    .frame_tag          (frame_tag),
    .source_gap         (source_gap),
    .first_check        (first_check),
    .first_correct      (first_correct),
    .first_follow_up    (first_follow_up),
    .first_residence    (first_residence),
    .first_udp          (first_udp),
    .first_msg_type     (first_msg_type),
    .early_decided      (early_decided),
    .early_pass         (early_pass),
    .launch             (launch),
    .launch_first       (start),
    .launch_beat        (launch_beat),
    .launch_fcs_mask    (launch_fcs_mask),
    .launch_fcs_lane    (launch_fcs_lane),
    .follow_up_value    (follow_up_value),
    .follow_up_saturated(follow_up_saturated),
    .follow_up_pop      (follow_up_pop),
    .verdict_valid      (verdict_valid),
    .verdict_pass       (verdict_pass),
    .mismatch           (mismatch),
    .dl_valid           (dl_valid),
    .dl_beat            (dl_beat),
    .ctl_valid          (ctl_valid),
    .ctl                (ctl)
  );

  // Two-step path
  gi_egress_follow #(
    .PortIndex(PortIndex),
    .rtc_rsp_t(rtc_rsp_t)
  ) u_follow (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .frt_lead       (frt_lead),
    .take_follow_up (take_follow_up),
    .take_stamp     (rec.stamp),
    .hold_follow_up (hold_follow_up),
    .handle         (hold_handle),
    .dest_mask      (hold_dest_mask),
    .stamp          (hold_fields.in_stamp),
    .cf_in          (hold_fields.cf_in),
    .link_delay     (hold_fields.link_delay),
    .early_decided  (early_decided),
    .early_pass     (early_pass),
    .hold_first     (hold_first),
    .start          (start),
    .discard        (discard),
    .drop           (drop),
    .follow_up_leave(follow_up_leave),
    .follow_up_miss (follow_up_miss),
    .follow_up_down (follow_up_down),
    .residence_start(residence_start),
    .rtc_rsp_valid  (rtc_rsp_valid),
    .rtc_rsp        (rtc_rsp),
    .verdict_valid  (verdict_valid),
    .verdict_pass   (verdict_pass),
    .trk_egr_valid  (trk_egr_valid),
    .trk_egr        (trk_egr),
    .trk_slot_valid (trk_slot_valid),
    .trk_slot       (trk_slot),
    .value          (follow_up_value),
    .value_saturated(follow_up_saturated),
    .value_pop      (follow_up_pop)
  );

  // Egress stamps of generated frames
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_report_valid <= 1'b0;
    end else begin
      stamp_report_valid <= (start || discard) && hold_report;
    end
  end

  always_ff @(posedge clk) begin
    stamp_report.sent  <= start;
    stamp_report.stamp <= egress_stamp;
  end

  // Counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt <= '0;
    end else begin
      cnt.launched           <= start;
      cnt.link_down_discard  <= discard;
      cnt.fabric_underrun    <= underrun;
      cnt.header_mismatch    <= mismatch;
      cnt.metadata_missing   <= take && take_first && !take_gen && !fab_meta_valid;
      cnt.two_step_unhandled <= start && hold_unhandled;
      cnt.follow_up_dropped  <= drop;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg, fab_meta, rec, gen_meta, hold_fields};

`ifndef SYNTHESIS
  // Metadata holds with its first beat until it is taken
  a_fabric_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fab_valid && !fab_ready && take_first |=> $stable(
      {fab_meta_valid, fab_meta}
  ));

  a_generator_meta_stable :
  assert property (@(posedge clk) disable iff (!rst_n) gen_valid && !gen_ready && take_first |=> $stable(gen_meta));

  // A frame leaves the hold register by one way only, and a generated frame is never dropped
  a_report_once :
  assert property (@(posedge clk) disable iff (!rst_n) hold_report |-> !drop);

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> hold_drop || hold_follow_up);

  a_hold_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hold_request, hold_follow_up, hold_drop}
  ) && (!hold_residence || hold_request));
`endif

endmodule
