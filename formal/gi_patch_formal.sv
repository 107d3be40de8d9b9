// Formal harness of the rewriter, with any control words and correction results

module gi_patch_formal
  import gi_pkg::*;
(
  input logic          clk,
  input logic          in_valid,
  input gi_beat_t      in_beat,
  input gi_patch_ctl_t ctl,
  input logic          rtc_rsp_valid,
  input gi_rtc_rsp_t   rtc_rsp
);

  logic rst_n;
  logic mac_valid;
  gi_beat_t mac_beat;
  gi_patch_cnt_t cnt;

  gi_patch #(
    .PortIndex(0)
  ) u_patch (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_beat      (in_beat),
    .ctl_valid    (in_valid),
    .ctl          (ctl),
    .rtc_rsp_valid(rtc_rsp_valid),
    .rtc_rsp      (rtc_rsp),
    .mac_valid    (mac_valid),
    .mac_beat     (mac_beat),
    .cnt          (cnt)
  );

  gi_patch_props u_props (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_beat  (in_beat),
    .ctl_valid(in_valid),
    .ctl      (ctl),
    .mac_valid(mac_valid),
    .mac_beat (mac_beat)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

endmodule
