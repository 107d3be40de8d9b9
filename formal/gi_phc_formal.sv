// Formal harness of the hardware clock

module gi_phc_formal
  import gi_pkg::*;
(
  input logic        clk,
  input gi_phc_cfg_t cfg,
  input gi_phc_cmd_t cmd,
  input logic [1:0]  capture_in
);

  logic rst_n;
  logic [FrtW-1:0] frt_lead;
  gi_time_hist_t hist;
  logic [CycleW-1:0] cycle_count;
  gi_phc_status_t status;
  logic pps_out;

  gi_phc u_phc (
    .clk        (clk),
    .rst_n      (rst_n),
    .cfg        (cfg),
    .cmd        (cmd),
    .capture_in (capture_in),
    .frt_lead   (frt_lead),
    .hist       (hist),
    .cycle_count(cycle_count),
    .status     (status),
    .pps_out    (pps_out)
  );

  gi_phc_props u_props (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg),
    .cmd   (cmd),
    .status(status)
  );

  // Reset in the first cycle only
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign rst_n = started;

  // The registers refuse a step of 10^9 ns or more
  always_comb begin
    assume (32'(cmd.step_ns) < NsPerSecond);
  end

  // The slew word in force, for the induction
  always_comb begin
    if (rst_n) begin
      assert (u_phc.slewing == (u_phc.slew_remaining != '0));
      assert (!u_phc.slewing || u_phc.slew_word == u_props.slew_word);
    end
  end

endmodule
