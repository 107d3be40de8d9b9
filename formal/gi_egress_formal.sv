// Formal harness of one egress port, fed with fabric frames that ask for no correction, on a
// link that stays up

module gi_egress_formal
  import gi_pkg::*;
(
  input logic               clk,
  input gi_cfg_t            cfg,
  input logic [FrtW-1:0]    frt_lead,
  input logic               fab_valid,
  input gi_beat_t           fab_beat,
  input logic               fab_meta_valid,
  input gi_egr_meta_t       fab_meta,
  input logic               mac_ready,
  input logic [SubnsW-1:0]  mac_slot_subns
);

  localparam int unsigned SequenceW = 8;

  logic rst_n;
  logic fab_ready;
  logic gen_ready;
  logic stamp_report_valid;
  gi_stamp_report_t stamp_report;
  logic rtc_req_valid;
  gi_rtc_req_t rtc_req;
  logic trk_egr_valid;
  gi_trk_egr_t trk_egr;
  logic dl_valid;
  gi_beat_t dl_beat;
  logic ctl_valid;
  gi_patch_ctl_t ctl;
  gi_egress_cnt_t egress_cnt;

  gi_egress #(
    .PortIndex(0)
  ) u_egress (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .link_up           (1'b1),
    .frt_lead          (frt_lead),
    .fab_valid         (fab_valid),
    .fab_beat          (fab_beat),
    .fab_meta_valid    (fab_meta_valid),
    .fab_meta          (fab_meta),
    .fab_ready         (fab_ready),
    .gen_valid         (1'b0),
    .gen_beat          ('0),
    .gen_meta          ('0),
    .gen_ready         (gen_ready),
    .stamp_report_valid(stamp_report_valid),
    .stamp_report      (stamp_report),
    .mac_ready         (mac_ready),
    .mac_slot_subns    (mac_slot_subns),
    .rtc_req_valid     (rtc_req_valid),
    .rtc_req           (rtc_req),
    .rtc_grant         (1'b0),
    .rtc_rsp_valid     (1'b0),
    .rtc_rsp           ('0),
    .trk_egr_valid     (trk_egr_valid),
    .trk_egr           (trk_egr),
    .trk_slot_valid    (1'b0),
    .trk_slot          ('0),
    .dl_valid          (dl_valid),
    .dl_beat           (dl_beat),
    .ctl_valid         (ctl_valid),
    .ctl               (ctl),
    .cnt               (egress_cnt)
  );

  gi_egress_props u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .mac_ready(mac_ready),
    .fab_valid(fab_valid),
    .fab_beat (fab_beat),
    .fab_ready(fab_ready),
    .dl_valid (dl_valid),
    .dl_beat  (dl_beat)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // Fabric: whole frames, numbered beats, held until taken, and no gap inside a frame
  logic frame_open;
  logic waiting;
  gi_beat_t beat_q;
  logic meta_valid_q;
  gi_egr_meta_t meta_q;
  logic [SequenceW-1:0] taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_open <= 1'b0;
      waiting <= 1'b0;
      taken <= '0;
    end else begin
      waiting <= fab_valid && !fab_ready;
      if (fab_valid && fab_ready) begin
        frame_open <= !fab_beat.last;
        taken <= taken + 1'b1;
      end
    end
    beat_q <= fab_beat;
    meta_valid_q <= fab_meta_valid;
    meta_q <= fab_meta;
  end

  always_comb begin
    if (rst_n) begin
      assume (!waiting || (fab_valid && fab_beat == beat_q && fab_meta_valid == meta_valid_q && fab_meta == meta_q));
      assume (!frame_open || !fab_ready || fab_valid);
      assume (fab_meta_valid == !frame_open);
      assume (fab_meta.rec.cls == ClassNonPtp);
      assume (fab_beat.data == {'0, fab_beat.keep, 7'd0, fab_beat.last, taken});
      assume (fab_beat.last || fab_beat.keep == '1);
      assume ((fab_beat.keep & (fab_beat.keep + 1'b1)) == '0 && fab_beat.keep != '0);
    end else begin
      assume (!fab_valid);
    end
  end

endmodule
