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
  logic started = 1'b0;
  logic [1:0] since_reset;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= '0;
    end else if (since_reset != 2'd3) begin
      since_reset <= since_reset + 2'd1;
    end
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
    if (started && (!rst_n || since_reset == 2'd0)) begin
      assert (!u_env.u_servo.u_mac.running);
      assert (!u_env.u_servo.cfg.servo.enable);
    end
    if (started && rst_n && since_reset == 2'd1) begin
      assert (u_env.u_servo.error_prev == '0);
    end
  end

endmodule
