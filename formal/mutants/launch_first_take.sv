// Nothing starts or is sent before the first beat taken after reset

module launch_first_take
  import gi_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   link_up,
  input logic [FrtW-1:0]        frt_lead,
  input logic [CalW-1:0]        tx_latency,
  input logic                   fab_valid,
  input gi_beat_t               fab_beat,
  input logic                   fab_meta_valid,
  input logic                   gen_valid,
  input gi_beat_t               gen_beat,
  input logic                   leave_allowed,
  input logic                   leave_drop,
  input logic                   request_pending,
  input gi_rtc_req_t            request_fields,
  input logic                   mac_ready,
  input logic [SubnsW-1:0]      mac_slot_subns,
  input logic                   rtc_grant
);

  logic take;
  logic take_first;
  logic start;
  logic launch;
  logic underrun;

  gi_egress_launch u_launch (
    .clk            (clk),
    .rst_n          (rst_n),
    .link_up        (link_up),
    .frt_lead       (frt_lead),
    .tx_latency     (tx_latency),
    .fab_valid      (fab_valid),
    .fab_beat       (fab_beat),
    .fab_meta_valid (fab_meta_valid),
    .fab_ready      (),
    .gen_valid      (gen_valid),
    .gen_beat       (gen_beat),
    .gen_ready      (),
    .take           (take),
    .take_beat      (),
    .take_first     (take_first),
    .take_gen       (),
    .take_tag       (),
    .frame_tag      (),
    .source_gap     (),
    .leave_allowed  (leave_allowed),
    .leave_drop     (leave_drop),
    .request_pending(request_pending),
    .request_fields (request_fields),
    .hold_first     (),
    .start          (start),
    .discard        (),
    .drop           (),
    .underrun       (underrun),
    .egress_stamp   (),
    .launch         (launch),
    .launch_beat    (),
    .launch_fcs_mask(),
    .launch_fcs_lane(),
    .mac_ready      (mac_ready),
    .mac_slot_subns (mac_slot_subns),
    .rtc_req_valid  (),
    .rtc_req        (),
    .rtc_grant      (rtc_grant)
  );

  // Reset at the start
  logic started = 1'b0;
  logic taken;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken <= 1'b0;
    end else if (take) begin
      taken <= 1'b1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && rst_n && !taken) begin
      assert (!start && !launch && !u_launch.sending);
      assert (!u_launch.hold_valid && u_launch.ahead_empty);
      assert (take_first);
      assert (!underrun);
    end
  end

endmodule
