// Servo with its enable low in reset and in the cycle after it, as the registers drive it

module servo_env
  import gi_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,
  input  gi_cfg_t               cfg,
  input  logic [NumPorts-1:0]   evt_valid,
  input  gi_evt_rec_t [NumPorts-1:0] evt,
  input  logic [EpochW-1:0]     epoch,
  output gi_servo_step_t        step,
  output gi_servo_status_t      status,
  output gi_servo_cnt_t         cnt
);

  logic out_of_reset;
  gi_cfg_t servo_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  always_comb begin
    servo_cfg = cfg;
    servo_cfg.servo.enable = cfg.servo.enable && out_of_reset;
  end

  `DUT u_servo (
    .clk      (clk),
    .rst_n    (rst_n),
    .cfg      (servo_cfg),
    .evt_valid(evt_valid),
    .evt      (evt),
    .epoch    (epoch),
    .step     (step),
    .status   (status),
    .cnt      (cnt)
  );

endmodule
