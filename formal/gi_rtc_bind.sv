// Port checks of the correction pipeline

bind gi_rtc gi_rtc_props u_rtc_props (
  .clk      (clk),
  .rst_n    (rst_n),
  .req_valid(req_valid),
  .req      (req),
  .req_grant(req_grant),
  .rsp_valid(rsp_valid),
  .rsp      (rsp)
);
