// The term engine does not run in reset or in the first cycle after it

module servo_error_unread
  import gi_pkg::*;
(
  input logic                       clk,
  input logic                       rst_n,
  input gi_cfg_t                    cfg,
  input logic [NumPorts-1:0]        evt_valid,
  input gi_evt_rec_t [NumPorts-1:0] evt,
  input logic [EpochW-1:0]          epoch
);

  servo_env u_env (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (cfg),
    .evt_valid(evt_valid),
    .evt      (evt),
    .epoch    (epoch),
    .step     (),
    .status   (),
    .cnt      ()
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
    if (started && (!rst_n || since_reset == 2'd0)) begin
      assert (!u_env.u_servo.u_mac.running);
      assert (!u_env.u_servo.cfg.servo.enable);
    end
    if (started && rst_n && since_reset == 2'd1) begin
      assert (u_env.u_servo.error_prev == '0);
    end
  end

endmodule
