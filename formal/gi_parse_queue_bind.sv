// Port checks of the ingress queue of every port

bind gi_parse_queue gi_parse_queue_props u_queue_props (
  .clk            (clk),
  .rst_n          (rst_n),
  .in_valid       (in_valid),
  .in_beat        (in_beat),
  .in_first       (in_first),
  .in_record      (in_record),
  .in_needs_answer(in_needs_answer),
  .in_lost        (in_lost),
  .trk_rsp_valid  (trk_rsp_valid),
  .trk_rsp        (trk_rsp),
  .fab_valid      (fab_valid),
  .fab_beat       (fab_beat),
  .fab_ready      (fab_ready),
  .fab_record     (fab_record)
);
