// Layout harness that holds one port's egress path and rewriter, as gi_top builds them in
// g_port. It is laid out as one unit and is not part of the shipped file list rtl/gi.f.

module gi_egress_port
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0
) (
  input  logic                clk,
  input  logic                rst_n,
  input  gi_cfg_t             cfg,
  input  logic                link_up,
  input  logic [FrtW-1:0]     frt_lead,
  input  logic                fab_valid,
  input  gi_beat_t            fab_beat,
  input  logic                fab_meta_valid,
  input  gi_egr_meta_t        fab_meta,
  output logic                fab_ready,
  input  logic                gen_valid,
  input  gi_beat_t            gen_beat,
  input  gi_gen_meta_t        gen_meta,
  output logic                gen_ready,
  output logic                stamp_report_valid,
  output gi_stamp_report_t    stamp_report,
  input  logic                mac_ready,
  input  logic [SubnsW-1:0]   mac_slot_subns,
  output logic                mac_valid,
  output gi_beat_t            mac_beat,
  output logic                rtc_req_valid,
  output gi_rtc_req_t         rtc_req,
  input  logic                rtc_grant,
  input  logic                rtc_rsp_valid,
  input  gi_rtc_rsp_t         rtc_rsp,
  output logic                trk_egr_valid,
  output gi_trk_egr_t         trk_egr,
  input  logic                trk_slot_valid,
  input  gi_trk_slot_t        trk_slot,
  output gi_egress_cnt_t      egress_cnt,
  output gi_patch_cnt_t       patch_cnt
);

  logic dl_valid;
  gi_beat_t dl_beat;
  logic ctl_valid;
  gi_patch_ctl_t ctl;

  gi_egress #(
    .PortIndex(PortIndex)
  ) u_egress (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .link_up           (link_up),
    .frt_lead          (frt_lead),
    .fab_valid         (fab_valid),
    .fab_beat          (fab_beat),
    .fab_meta_valid    (fab_meta_valid),
    .fab_meta          (fab_meta),
    .fab_ready         (fab_ready),
    .gen_valid         (gen_valid),
    .gen_beat          (gen_beat),
    .gen_meta          (gen_meta),
    .gen_ready         (gen_ready),
    .stamp_report_valid(stamp_report_valid),
    .stamp_report      (stamp_report),
    .mac_ready         (mac_ready),
    .mac_slot_subns    (mac_slot_subns),
    .rtc_req_valid     (rtc_req_valid),
    .rtc_req           (rtc_req),
    .rtc_grant         (rtc_grant),
    .rtc_rsp_valid     (rtc_rsp_valid),
    .rtc_rsp           (rtc_rsp),
    .trk_egr_valid     (trk_egr_valid),
    .trk_egr           (trk_egr),
    .trk_slot_valid    (trk_slot_valid),
    .trk_slot          (trk_slot),
    .dl_valid          (dl_valid),
    .dl_beat           (dl_beat),
    .ctl_valid         (ctl_valid),
    .ctl               (ctl),
    .cnt               (egress_cnt)
  );

  gi_patch #(
    .PortIndex(PortIndex)
  ) u_patch (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (dl_valid),
    .in_beat      (dl_beat),
    .ctl_valid    (ctl_valid),
    .ctl          (ctl),
    .rtc_rsp_valid(rtc_rsp_valid),
    .rtc_rsp      (rtc_rsp),
    .mac_valid    (mac_valid),
    .mac_beat     (mac_beat),
    .cnt          (patch_cnt)
  );

endmodule
