module gi_egress
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type meta_t = gi_egr_meta_t,
  parameter type rtc_req_t = gi_rtc_req_t,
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
  output logic [FrtW-1:0]     stamp_report,

  // MAC transmit slot grants
  input  logic                mac_ready,
  input  logic [SubnsW-1:0]   mac_slot_subns,

  // Correction requests
  output logic                rtc_req_valid,
  output rtc_req_t            rtc_req,
  input  logic                rtc_grant,

  // Tracker copy reports
  output logic                trk_egr_valid,
  output gi_trk_egr_t         trk_egr,

  // Delay line toward the rewriter
  output logic                dl_valid,
  output beat_t               dl_beat,
  output logic                ctl_valid,
  output ctl_t                ctl,

  output gi_egress_cnt_t      cnt
);
endmodule
