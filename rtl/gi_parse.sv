module gi_parse
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type rec_t = gi_ing_rec_t,
  parameter type evt_t = gi_evt_rec_t,
  parameter type trk_req_t = gi_trk_req_t,
  parameter type trk_rsp_t = gi_trk_rsp_t
) (
  input  logic          clk,
  input  logic          rst_n,
  input  gi_cfg_t       cfg,
  input  gi_time_hist_t hist,

  // MAC receive
  input  logic          rx_valid,
  input  beat_t         rx_beat,
  input  logic          rx_error,
  input  gi_sof_tag_t   rx_tag,

  // Fabric ingress
  output logic          fab_valid,
  output beat_t         fab_beat,
  input  logic          fab_ready,
  output rec_t          fab_record,

  // Event records
  output logic          evt_valid,
  output evt_t          evt,
  input  logic          evt_ready,

  // Tracker
  output logic          trk_req_valid,
  output trk_req_t      trk_req,
  input  logic          trk_req_ready,
  input  logic          trk_rsp_valid,
  input  trk_rsp_t      trk_rsp,

  output gi_parse_cnt_t cnt
);
endmodule
