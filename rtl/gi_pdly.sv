// Peer delay for all ports. Each port judges its Pdelay records as they arrive, answers
// requests, splits the stamps of its two-step responses, times its own requests and builds its
// frames; one shared engine turns completed exchanges into meanLinkDelay and neighborRateRatio.
// Every stamp here is an FRT stamp.

module gi_pdly
  import gi_pkg::*;
  import gi_pdly_pkg::*;
#(
  parameter type evt_t  = gi_evt_rec_t,
  parameter type beat_t = gi_beat_t
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  gi_cfg_t                           cfg,

  // Event records of every port
  input  logic [NumPorts-1:0]               evt_valid,
  input  evt_t [NumPorts-1:0]               evt,

  // Generated frames toward each egress port
  output logic [NumPorts-1:0]               gen_valid,
  output beat_t [NumPorts-1:0]              gen_beat,
  output gi_gen_meta_t [NumPorts-1:0]       gen_meta,
  input  logic [NumPorts-1:0]               gen_ready,
  input  logic [NumPorts-1:0]               stamp_report_valid,
  input  gi_stamp_report_t [NumPorts-1:0]   stamp_report,

  output gi_pdly_status_t [NumPorts-1:0]    status,
  output gi_pdly_cnt_t [NumPorts-1:0]       cnt
);

  localparam int unsigned SumW = 18;
  localparam logic [SumW-1:0] FixedWords = 18'h1_26CE;

  // IPv4 header checksum of generated frames. The address is delayed with it, so a frame
  // always carries an address and a checksum that belong together.
  logic [Ipv4AddrW-1:0] address_q;
  logic [SumW-1:0] sum_q;
  logic [Ipv4AddrW-1:0] ipv4_addr;
  logic [15:0] ipv4_checksum;
  logic [16:0] fold_once;
  logic [15:0] fold_twice;

  assign fold_once  = {1'b0, sum_q[15:0]} + 17'(sum_q[SumW-1:16]);
  assign fold_twice = fold_once[15:0] + 16'(fold_once[16]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      address_q <= '0;
      sum_q <= FixedWords;
      ipv4_addr <= '0;
      ipv4_checksum <= '0;
    end else begin
      address_q <= cfg.node.ipv4_addr;
      sum_q <= FixedWords + SumW'(cfg.node.ipv4_addr[31:16]) + SumW'(cfg.node.ipv4_addr[15:0]);
      ipv4_addr <= address_q;
      ipv4_checksum <= ~fold_twice;
    end
  end

  // Ports
  logic [NumPorts-1:0] sample_req;
  gi_pdly_sample_t [NumPorts-1:0] sample;
  logic [NumPorts-1:0] sample_take;
  logic [NumPorts-1:0] restart;
  logic [NumPorts-1:0] engine_discard;
  logic [NumPorts-1:0] engine_exchange;

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    gi_pdly_port #(
      .PortIndex(port),
      .evt_t    (evt_t),
      .beat_t   (beat_t)
    ) u_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.port[port]),
      .clock_id       (cfg.node.clock_id),
      .ipv4_addr      (ipv4_addr),
      .ipv4_checksum  (ipv4_checksum),
      .evt_valid      (evt_valid[port]),
      .evt            (evt[port]),
      .gen_valid      (gen_valid[port]),
      .gen_beat       (gen_beat[port]),
      .gen_meta       (gen_meta[port]),
      .gen_ready      (gen_ready[port]),
      .report_valid   (stamp_report_valid[port]),
      .report         (stamp_report[port]),
      .sample_req     (sample_req[port]),
      .sample         (sample[port]),
      .sample_take    (sample_take[port]),
      .restart        (restart[port]),
      .engine_discard (engine_discard[port]),
      .engine_exchange(engine_exchange[port]),
      .cnt            (cnt[port])
    );
  end

  // Shared arithmetic
  gi_pdly_engine u_engine (
    .clk        (clk),
    .rst_n      (rst_n),
    .port_cfg   (cfg.port),
    .sample_req (sample_req),
    .sample     (sample),
    .sample_take(sample_take),
    .restart    (restart),
    .status     (status),
    .discard    (engine_discard),
    .exchange   (engine_exchange)
  );

  // Configuration this unit has no use for
  logic unused_cfg;

  assign unused_cfg = ^{cfg.domain, cfg.phc, cfg.trk, cfg.servo};

`ifndef SYNTHESIS
  for (genvar port = 0; port < NumPorts; port++) begin : g_check
    a_beats_back_to_back :
    assert property (@(posedge clk) disable iff (!rst_n)
                     gen_valid[port] && gen_ready[port] && !gen_beat[port].last |=> gen_valid[port]);

    a_status_link_delay_valid :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !status[port].link_delay_valid |-> status[port].link_delay == '0);
  end
`endif

endmodule
