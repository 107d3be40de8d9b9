// Port checks of every egress port and its rewriter

bind gi_egress gi_egress_props u_egress_props (
  .clk      (clk),
  .rst_n    (rst_n),
  .mac_ready(mac_ready),
  .fab_valid(fab_valid),
  .fab_beat (fab_beat),
  .fab_ready(fab_ready),
  .dl_valid (dl_valid),
  .dl_beat  (dl_beat)
);

bind gi_patch gi_patch_props u_patch_props (
  .clk      (clk),
  .rst_n    (rst_n),
  .in_valid (in_valid),
  .in_beat  (in_beat),
  .ctl_valid(ctl_valid),
  .ctl      (ctl),
  .mac_valid(mac_valid),
  .mac_beat (mac_beat)
);
