// No generator loads a beat in reset or in the two cycles after it

module pdly_address_unread
  import gi_pkg::*;
(
  input logic                                clk,
  input logic                                rst_n,
  input gi_cfg_t                             cfg,
  input logic [NumPorts-1:0]                 evt_valid,
  input gi_evt_rec_t [NumPorts-1:0]          evt,
  input logic [NumPorts-1:0]                 gen_ready,
  input logic [NumPorts-1:0]                 stamp_report_valid,
  input gi_stamp_report_t [NumPorts-1:0]     stamp_report
);

  gi_pdly u_pdly (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg               (cfg),
    .evt_valid         (evt_valid),
    .evt               (evt),
    .gen_valid         (),
    .gen_beat          (),
    .gen_meta          (),
    .gen_ready         (gen_ready),
    .stamp_report_valid(stamp_report_valid),
    .stamp_report      (stamp_report),
    .status            (),
    .cnt               ()
  );

  // Reset at the start, and cycles since the last reset
  logic started;
  logic [1:0] since_reset;

  reset_start u_reset_start (
    .clk        (clk),
    .rst_n      (rst_n),
    .started    (started),
    .since_reset(since_reset)
  );

  always_comb begin
  end

  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    always_comb begin
      if (started && (!rst_n || since_reset < 2'd2)) begin
        assert (!u_pdly.g_port[port].u_port.u_gen.select);
      end
    end
  end

endmodule
