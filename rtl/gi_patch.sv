module gi_patch
  import gi_pkg::*;
#(
  parameter int unsigned PortIndex = 0,
  parameter type beat_t = gi_beat_t,
  parameter type ctl_t = gi_patch_ctl_t,
  parameter type rsp_t = gi_rtc_rsp_t
) (
  input  logic          clk,
  input  logic          rst_n,
  input  logic          in_valid,
  input  beat_t         in_beat,
  input  logic          ctl_valid,
  input  ctl_t          ctl,
  input  logic          rtc_rsp_valid,
  input  rsp_t          rtc_rsp,
  output logic          mac_valid,
  output beat_t         mac_beat,
  output gi_patch_cnt_t cnt
);
endmodule
