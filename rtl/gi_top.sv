// Time engine top level: eight ingress and egress paths around one clock,
// one correction pipeline and the register block.

module gi_top
  import gi_pkg::*;
#(
  parameter int unsigned ApbAddrW = 12
) (
  input  logic                               clk,
  input  logic                               rst_n,

  // MAC receive
  input  logic [NumPorts-1:0]                mac_rx_tvalid,
  input  logic [NumPorts-1:0][DataW-1:0]     mac_rx_tdata,
  input  logic [NumPorts-1:0][KeepW-1:0]     mac_rx_tkeep,
  input  logic [NumPorts-1:0]                mac_rx_tlast,
  input  logic [NumPorts-1:0]                mac_rx_terror,
  input  logic [NumPorts-1:0][CycleW-1:0]    mac_rx_sof_cycle,
  input  logic [NumPorts-1:0][SubnsW-1:0]    mac_rx_sof_subns,

  // MAC transmit
  output logic [NumPorts-1:0]                mac_tx_tvalid,
  output logic [NumPorts-1:0][DataW-1:0]     mac_tx_tdata,
  output logic [NumPorts-1:0][KeepW-1:0]     mac_tx_tkeep,
  output logic [NumPorts-1:0]                mac_tx_tlast,
  input  logic [NumPorts-1:0]                mac_tx_tready,
  input  logic [NumPorts-1:0][SubnsW-1:0]    mac_tx_slot_subns,

  // Fabric ingress, engine to fabric
  output logic [NumPorts-1:0]                fab_rx_tvalid,
  output logic [NumPorts-1:0][DataW-1:0]     fab_rx_tdata,
  output logic [NumPorts-1:0][KeepW-1:0]     fab_rx_tkeep,
  output logic [NumPorts-1:0]                fab_rx_tlast,
  input  logic [NumPorts-1:0]                fab_rx_tready,
  output gi_ing_rec_t [NumPorts-1:0]         fab_rx_record,

  // Fabric egress, fabric to engine
  input  logic [NumPorts-1:0]                fab_tx_tvalid,
  input  logic [NumPorts-1:0][DataW-1:0]     fab_tx_tdata,
  input  logic [NumPorts-1:0][KeepW-1:0]     fab_tx_tkeep,
  input  logic [NumPorts-1:0]                fab_tx_tlast,
  output logic [NumPorts-1:0]                fab_tx_tready,
  input  logic [NumPorts-1:0]                fab_tx_meta_valid,
  input  gi_egr_meta_t [NumPorts-1:0]        fab_tx_meta,

  // APB4
  input  logic                               psel,
  input  logic                               penable,
  input  logic                               pwrite,
  input  logic [ApbAddrW-1:0]                paddr,
  input  logic [31:0]                        pwdata,
  input  logic [3:0]                         pstrb,
  input  logic [2:0]                         pprot,
  output logic                               pready,
  output logic [31:0]                        prdata,
  output logic                               pslverr,

  // Miscellaneous
  input  logic [NumPorts-1:0]                link_up,
  output logic [CycleW-1:0]                  cycle_count,
  output logic                               engine_ready,
  output logic                               pps_out,
  input  logic [1:0]                         capture_in,
  output logic                               irq
);

  logic rst_sync_n;

  gi_cfg_t cfg;
  gi_phc_cmd_t phc_cmd;
  gi_phc_status_t phc_status;
  gi_time_hist_t time_hist;
  logic [FrtW-1:0] frt_lead;
  logic [NumPorts-1:0] link_up_sync;

  logic [NumPorts-1:0] rtc_req_valid;
  gi_rtc_req_t [NumPorts-1:0] rtc_req;
  logic [NumPorts-1:0] rtc_grant;
  logic rtc_rsp_valid;
  gi_rtc_rsp_t rtc_rsp;

  gi_parse_cnt_t [NumPorts-1:0] parse_cnt;
  gi_egress_cnt_t [NumPorts-1:0] egress_cnt;
  gi_patch_cnt_t [NumPorts-1:0] patch_cnt;
  gi_pdly_cnt_t [NumPorts-1:0] pdly_cnt;
  gi_trk_cnt_t trk_cnt;
  gi_servo_cnt_t servo_cnt;

  // Tracker
  logic [NumPorts-1:0] trk_req_valid;
  gi_trk_req_t [NumPorts-1:0] trk_req;
  logic [NumPorts-1:0] trk_req_ready;
  logic [NumPorts-1:0] trk_rsp_valid;
  gi_trk_rsp_t [NumPorts-1:0] trk_rsp;
  logic [NumPorts-1:0] trk_egr_valid;
  gi_trk_egr_t [NumPorts-1:0] trk_egr;
  logic [NumPorts-1:0] trk_slot_valid;
  gi_trk_slot_t [NumPorts-1:0] trk_slot;
  logic [TrkCountW-1:0] trk_live;

  // Event records, peer delay and servo
  logic [NumPorts-1:0] evt_valid;
  gi_evt_rec_t [NumPorts-1:0] evt;
  logic [NumPorts-1:0] gen_valid;
  gi_beat_t [NumPorts-1:0] gen_beat;
  gi_gen_meta_t [NumPorts-1:0] gen_meta;
  logic [NumPorts-1:0] gen_ready;
  logic [NumPorts-1:0] stamp_report_valid;
  gi_stamp_report_t [NumPorts-1:0] stamp_report;
  gi_pdly_status_t [NumPorts-1:0] pdly_status;
  gi_servo_status_t servo_status;
  gi_servo_step_t servo_step;

  // Reset release
  gi_rst_sync u_rst_sync (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
  );

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      engine_ready <= 1'b0;
    end else begin
      engine_ready <= 1'b1;
    end
  end

  // Link state
  for (genvar port = 0; port < NumPorts; port++) begin : g_link_sync
    gi_sync u_link_sync (
      .clk  (clk),
      .rst_n(rst_sync_n),
      .d    (link_up[port]),
      .q    (link_up_sync[port])
    );
  end

  // Registers
  gi_regs #(
    .AddrW(ApbAddrW)
  ) u_regs (
    .clk         (clk),
    .rst_n       (rst_sync_n),
    .psel        (psel),
    .penable     (penable),
    .pwrite      (pwrite),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .pstrb       (pstrb),
    .pprot       (pprot),
    .pready      (pready),
    .prdata      (prdata),
    .pslverr     (pslverr),
    .cfg         (cfg),
    .phc_cmd     (phc_cmd),
    .phc_status  (phc_status),
    .pdly_status (pdly_status),
    .servo_status(servo_status),
    .servo_step  (servo_step),
    .trk_live    (trk_live),
    .link_up     (link_up_sync),
    .parse_cnt   (parse_cnt),
    .egress_cnt  (egress_cnt),
    .patch_cnt   (patch_cnt),
    .pdly_cnt    (pdly_cnt),
    .trk_cnt     (trk_cnt),
    .servo_cnt   (servo_cnt),
    .irq         (irq)
  );

  // Hardware clock
  gi_phc u_phc (
    .clk        (clk),
    .rst_n      (rst_sync_n),
    .cfg        (cfg.phc),
    .cmd        (phc_cmd),
    .capture_in (capture_in),
    .frt_lead   (frt_lead),
    .hist       (time_hist),
    .cycle_count(cycle_count),
    .status     (phc_status),
    .pps_out    (pps_out)
  );

  // Correction pipeline
  gi_rtc u_rtc (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .req_valid(rtc_req_valid),
    .req      (rtc_req),
    .req_grant(rtc_grant),
    .rsp_valid(rtc_rsp_valid),
    .rsp      (rtc_rsp)
  );

  // Two-step tracker
  gi_trk u_trk (
    .clk       (clk),
    .rst_n     (rst_sync_n),
    .cfg       (cfg.trk),
    .req_valid (trk_req_valid),
    .req       (trk_req),
    .req_ready (trk_req_ready),
    .rsp_valid (trk_rsp_valid),
    .rsp       (trk_rsp),
    .egr_valid (trk_egr_valid),
    .egr       (trk_egr),
    .slot_valid(trk_slot_valid),
    .slot      (trk_slot),
    .live_count(trk_live),
    .cnt       (trk_cnt)
  );

  // Peer delay
  gi_pdly u_pdly (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .cfg               (cfg),
    .evt_valid         (evt_valid),
    .evt               (evt),
    .gen_valid         (gen_valid),
    .gen_beat          (gen_beat),
    .gen_meta          (gen_meta),
    .gen_ready         (gen_ready),
    .stamp_report_valid(stamp_report_valid),
    .stamp_report      (stamp_report),
    .status            (pdly_status),
    .cnt               (pdly_cnt)
  );

  // Servo
  gi_servo u_servo (
    .clk      (clk),
    .rst_n    (rst_sync_n),
    .cfg      (cfg),
    .evt_valid(evt_valid),
    .evt      (evt),
    .epoch    (phc_status.epoch),
    .step     (servo_step),
    .status   (servo_status),
    .cnt      (servo_cnt)
  );

  // Port paths
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    logic dl_valid;
    gi_beat_t dl_beat;
    logic ctl_valid;
    gi_patch_ctl_t ctl;
    gi_beat_t rx_beat;
    gi_beat_t fab_rx_beat;
    gi_beat_t fab_tx_beat;
    gi_beat_t tx_beat;

    assign rx_beat = '{data: mac_rx_tdata[port], keep: mac_rx_tkeep[port], last: mac_rx_tlast[port]};
    assign fab_tx_beat = '{data: fab_tx_tdata[port], keep: fab_tx_tkeep[port], last: fab_tx_tlast[port]};

    gi_parse #(
      .PortIndex(port)
    ) u_parse (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .cfg          (cfg),
      .hist         (time_hist),
      .rx_valid     (mac_rx_tvalid[port]),
      .rx_beat      (rx_beat),
      .rx_error     (mac_rx_terror[port]),
      .rx_tag       ({mac_rx_sof_cycle[port], mac_rx_sof_subns[port]}),
      .fab_valid    (fab_rx_tvalid[port]),
      .fab_beat     (fab_rx_beat),
      .fab_ready    (fab_rx_tready[port]),
      .fab_record   (fab_rx_record[port]),
      .evt_valid    (evt_valid[port]),
      .evt          (evt[port]),
      .evt_ready    (1'b1),
      .trk_req_valid(trk_req_valid[port]),
      .trk_req      (trk_req[port]),
      .trk_req_ready(trk_req_ready[port]),
      .trk_rsp_valid(trk_rsp_valid[port]),
      .trk_rsp      (trk_rsp[port]),
      .cnt          (parse_cnt[port])
    );

    gi_egress #(
      .PortIndex(port)
    ) u_egress (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .cfg               (cfg),
      .link_up           (link_up_sync[port]),
      .frt_lead          (frt_lead),
      .fab_valid         (fab_tx_tvalid[port]),
      .fab_beat          (fab_tx_beat),
      .fab_meta_valid    (fab_tx_meta_valid[port]),
      .fab_meta          (fab_tx_meta[port]),
      .fab_ready         (fab_tx_tready[port]),
      .gen_valid         (gen_valid[port]),
      .gen_beat          (gen_beat[port]),
      .gen_meta          (gen_meta[port]),
      .gen_ready         (gen_ready[port]),
      .stamp_report_valid(stamp_report_valid[port]),
      .stamp_report      (stamp_report[port]),
      .mac_ready         (mac_tx_tready[port]),
      .mac_slot_subns    (mac_tx_slot_subns[port]),
      .rtc_req_valid     (rtc_req_valid[port]),
      .rtc_req           (rtc_req[port]),
      .rtc_grant         (rtc_grant[port]),
      .rtc_rsp_valid     (rtc_rsp_valid),
      .rtc_rsp           (rtc_rsp),
      .trk_egr_valid     (trk_egr_valid[port]),
      .trk_egr           (trk_egr[port]),
      .trk_slot_valid    (trk_slot_valid[port]),
      .trk_slot          (trk_slot[port]),
      .dl_valid          (dl_valid),
      .dl_beat           (dl_beat),
      .ctl_valid         (ctl_valid),
      .ctl               (ctl),
      .cnt               (egress_cnt[port])
    );

    gi_patch #(
      .PortIndex(port)
    ) u_patch (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .in_valid     (dl_valid),
      .in_beat      (dl_beat),
      .ctl_valid    (ctl_valid),
      .ctl          (ctl),
      .rtc_rsp_valid(rtc_rsp_valid),
      .rtc_rsp      (rtc_rsp),
      .mac_valid    (mac_tx_tvalid[port]),
      .mac_beat     (tx_beat),
      .cnt          (patch_cnt[port])
    );

    assign fab_rx_tdata[port] = fab_rx_beat.data;
    assign fab_rx_tkeep[port] = fab_rx_beat.keep;
    assign fab_rx_tlast[port] = fab_rx_beat.last;
    assign mac_tx_tdata[port] = tx_beat.data;
    assign mac_tx_tkeep[port] = tx_beat.keep;
    assign mac_tx_tlast[port] = tx_beat.last;
  end

`ifndef SYNTHESIS
  // A testbench that provokes an underrun on purpose defines GI_ALLOW_UNDERRUN
`ifdef GI_ALLOW_UNDERRUN
  localparam bit CheckUnderrun = 1'b0;
`else
  localparam bit CheckUnderrun = 1'b1;
`endif

  // No port takes or offers a transfer while the engine is not ready
  a_quiet_in_reset :
  assert property (@(posedge clk)
                   !engine_ready
                   |-> !pready && (fab_tx_tready == '0) && (fab_rx_tvalid == '0) && (mac_tx_tvalid == '0));

  // Transmit beats go only into granted slots, and a frame fills every slot it is granted
  logic [NumPorts-1:0][TxReadyLatency-1:0] grant_line;
  logic [NumPorts-1:0] tx_open;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      grant_line <= '0;
      tx_open    <= '0;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        grant_line[port] <= {grant_line[port][TxReadyLatency-2:0], mac_tx_tready[port]};
        if (mac_tx_tvalid[port]) begin
          tx_open[port] <= !mac_tx_tlast[port];
        end
      end
    end
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_tx_check
    logic granted;

    assign granted = grant_line[port][TxReadyLatency-1];

    a_tx_in_slot :
    assert property (@(posedge clk) disable iff (!rst_sync_n) mac_tx_tvalid[port] |-> granted);

    a_tx_frame_whole :
    assert property (@(posedge clk) disable iff (!rst_sync_n)
                     CheckUnderrun && tx_open[port] && granted |-> mac_tx_tvalid[port]);
  end
`endif

endmodule
